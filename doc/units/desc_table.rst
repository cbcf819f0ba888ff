Descriptor table
================

``ctc_desc_table`` holds the committed descriptor of every one of the 1,024 slots and is the ordering point of a commit. The records sit in one single-port RAM of 1,024 x 128 bits (``ctc_ram_sp``, four ``fakeram_256x128`` under ASAP7) in the ``CTC_DESC_*`` layout. The staging buffer, the pending requests and the pipeline are flops. One RAM port is shared by the init walk, the read and the write back of a commit, descriptor reads from ``ctc_ctrl`` and refill reads from the eight L1 descriptor caches. The ports are exactly those of the architecture manual (Descriptor table and control), with the parameter ``NUM_L1`` (default ```CTC_NUM_L1``).

State
-----

=================== =================== =====================================================
State               Size                Contents
=================== =================== =====================================================
Descriptor RAM      1,024 x 128         Committed records, ``CTC_DESC_*`` layout
Staging owner       10                  Slot that owns the buffer
Staged words        7                   One bit per word 0x00 to 0x18
Staged strobes      7 x 4               Bytes written since the last commit
Staged data         7 x 32              Byte values, valid where the strobe bit is set
Pending version     1 + 10 + 8 + 1      Valid, slot, value, ``wstrb[0]``, shown to the scrubber
Pending read        1 + 10 + 3          Valid, slot, word
Refill queues       8 x 2 x 10          One ``ctc_fifo`` per L1, registered ready
Pipeline            3 stages            Client of each RAM access, slot, record
Old record          128                 Record of the committing slot before the commit
=================== =================== =====================================================

RAM port schedule
-----------------

One client uses the port per clock, in this priority:

======== =================== ====== ===============================================================
Priority Client              Access Condition
======== =================== ====== ===============================================================
1        Init walk           Write  From reset until every slot has been written with zero
2        Commit write back   Write  Third clock after the commit read
3        Commit read         Read   A version write is pending and not held
4        Descriptor read     Read   A read is pending
5        Refill read         Read   Round robin over the L1 queue heads
======== =================== ====== ===============================================================

Only a version write reads or writes the RAM. A staged write updates the staging buffer in the clock it is taken and gives ``m_dwr_done`` (with ``m_dwr_error`` on a conflict) in the next clock.

Pipeline
--------

=========== ======= ==========================================================================
Stage       Clock   Work
=========== ======= ==========================================================================
Issue       t       The port schedule drives the RAM. The client and slot are registered.
Read        t + 1   The RAM output is registered with its client and slot.
Data        t + 2   A refill answer is driven from the data registers on ``m_refill_rsp_*``.
                    A descriptor read selects its word, which leaves on ``m_drd_data`` with
                    ``m_drd_done`` at t + 3. A commit merges the staged bytes of its slot and
                    the new version into the committed record and empties the buffer.
Write back  t + 3   The merged record is written to the RAM and driven on ``m_bcast_*`` with
                    ``m_bcast_valid`` in the same clock, for the slice shadows. The record
                    read at t is kept as the old record.
Done        t + 5   ``m_dwr_done``, ``commit_done`` and ``m_l1_bcast_valid`` of the version
                    write. ``m_bcast_slot`` and ``m_bcast_desc`` still carry the slot and
                    the merged record, and ``m_l1_bcast_old_desc`` the old record.
=========== ======= ==========================================================================

A refill request taken in clock ``t`` is answered at ``t + 3`` at the earliest. With no commit and no descriptor read in flight the port answers one refill per clock, and because each L1 queue holds two requests behind a registered ready, a single L1 also gets one answer per clock. A version write taken at clock ``x`` with ``commit_hold`` low is broadcast to the slices at ``x + 4``, and broadcast to the L1s and done at ``x + 6``. ``ctc_ctrl`` registers the done, so ``s_axil_bvalid`` of the write rises at ``x + 7``, and that is the clock in which every L1 writes the broadcast into its descriptor cache.

Commit ordering
---------------

The commit point is the first clock of the B response, which is the clock after ``m_dwr_done``. The slices need the new version earlier, so that a miss of a quad accepted before B reaches its slice as an outdated request, and they take ``m_bcast_*`` at the write back. The L1s must not see the new descriptor before B. They register ``m_l1_bcast_valid`` with the done pulse, together with the slot and record on ``m_bcast_slot`` and ``m_bcast_desc`` and the old record on ``m_l1_bcast_old_desc``, and write the broadcast one clock later. The old record is needed because a quad that is waiting for its descriptor in an L1 when the broadcast is written takes it.

The L1 broadcast has no slot and record of its own, because ``m_bcast_slot`` and ``m_bcast_desc`` are the pending slot register and the merged record register, which hold from the write back to the done pulse in every case. ``s_dwr_ready`` is low from the clock after a write is taken through the clock of its ``m_dwr_done``. The next version write, held or not, is therefore taken at W + 3 at the earliest, its slot reaches the pending slot register at W + 4 and its merged record reaches the record register at W + 7. Refill answers and descriptor reads use registers of their own. The checker assertion ``bcast_payload_stable`` holds both outputs fixed from ``m_bcast_valid`` until the following ``m_l1_bcast_valid``.

Refill answers leave the table two clocks after their RAM read, and the L1 broadcast leaves two clocks after the write back. The port serves one client per clock, so an L1 receives answers and broadcasts in the order of the RAM accesses, and never both in one clock. A refill read of the committing slot issued before the write back, even between the commit read and the write back, returns the old record and reaches the L1 before the broadcast. One issued after the write back returns the new record and reaches the L1 after it. No refill has to wait for a commit.

Descriptor reads are not held back either. A read of a slot while a commit of that slot is in flight returns the old or the new word, as the interface specification allows.

A copy of the top-level testbench with a monitor bound to ``ctc_top`` printed the clock of each event of a commit. Relative to the write back ``W`` they were as below for each of the first 51 commits of ``top-versions`` (seed 41), on the RTL of ``fdcb49e``. Later commits were not printed.

================================================ =======
Event                                            Clock
================================================ =======
Write back and ``m_bcast_valid``                 W
Version shadow RAM write in slice 0              W + 2
``m_l1_bcast_valid``, ``m_dwr_done``             W + 2
L1 0 writes the broadcast into its cache         W + 3
``s_axil_bvalid`` rises (B)                      W + 3
Scrubber commit waits for its record port        W + 3
Scrubber record written                          W + 4
================================================ =======

Staging
-------

A staged write to slot ``s`` is taken when the buffer holds no word or is owned by ``s``. It sets the owner, the word bit and the strobe bits of the bytes it writes. A write whose strobes are all clear still marks its word and takes the buffer, so a later staged write to another slot returns SLVERR until ``s`` is committed. A staged write to another slot while any word bit is set leaves the buffer unchanged and returns ``m_dwr_error``.

The version write of ``s`` merges, byte by byte, every staged byte into the committed record when the buffer is owned by ``s``, takes ``wdata[7:0]`` as the version when ``wstrb[0]`` is set, and clears the word and strobe bits. A version write to a slot that does not own the buffer commits its version alone and leaves the buffer as it was. Register bits outside the fields of a word are dropped by the merge, so they read as zero.

Commit hold
-----------

A version write is taken into the pending register and issues its commit read in the first clock, from the next one on, in which ``commit_hold`` is low. A hold raised from a register in the clock in which the version write is taken therefore stops the commit. While a commit is held, descriptor reads and refills keep the port, and no other descriptor write can arrive because ``ctc_ctrl`` keeps one write in flight.

The scrubber sees the pending write through ``pending_valid``, ``pending_slot`` and ``pending_version``, which are the pending register itself. ``pending_valid`` is high from the clock after the write is taken until the clock of its commit read. A version write with ``wstrb[0]`` clear keeps the committed version, so it can never alias. It does not raise ``pending_valid``, and ``commit_hold`` does not apply to it. ``commit_held`` is the AND of ``pending_valid`` and ``commit_hold``.

``commit_done`` is raised together with ``m_dwr_done`` of every version write, with ``commit_slot`` from the pending register and ``commit_version`` from the merged record, which is the version committed after the strobes were applied.

Reset and initialization
------------------------

Reset clears the control state. RAM contents are not reset. From the first clock after ``rst_n`` rises the init walk writes a zero record into one slot per clock and raises ``init_done`` after the last one, 1,024 clocks after reset ends. Until then ``s_dwr_ready``, ``s_drd_ready`` and ``s_refill_ready`` are low. The refill ports open one clock before the top registers ``enable``, which does no harm because an L1 accepts no quad, and so asks for no refill, before ``enable``.

Verification
------------

The table and ``ctc_ctrl`` are tested together through the wrapper ``dv/desc/ctc_desc_harness.v``, which registers the table's ``init_done`` into ``enable`` as the top does. The C++ testbench in ``dv/desc`` keeps a reference model of the register file, the staging buffer and the committed descriptors written from the interface specification. It drives AW and W on independent random delays, so either may come first, applies random backpressure on B and R, drives eight refill requesters, and checks every response, every broadcast record and every refill answer against the model. A broadcast must belong to the oldest unanswered write, which must be a VERSION write of that slot, and its B must come at least three clocks later. At the L1 broadcast, ``m_bcast_slot`` and ``m_bcast_desc`` must still carry that slot and record, and ``m_l1_bcast_old_desc`` the model's record from before the commit, and ``s_axil_bvalid`` of the write must rise exactly one clock after the L1 broadcast. A refill answer must equal the record that the L1s hold at the clock of the answer, which is the old record from the slice broadcast of a commit of its slot until that commit's L1 broadcast, and must not come in the clock of an L1 broadcast. The bound checkers are compiled in with ``--assert``. The table's checker also requires that ``pending_valid`` shows the waiting version write with a stable slot and version while it is held, that no commit read is issued while ``commit_held`` is high, that ``commit_done`` comes with ``m_dwr_done`` of every version write and carries the slot and version of its broadcast, that the L1 broadcast comes with that done pulse and no refill answer, and that ``m_bcast_slot`` and ``m_bcast_desc`` do not change between a broadcast and its L1 broadcast. A refill answer of the committing slot between the two broadcasts must carry the old record, and any other refill answer of the slot of the last L1 broadcast must carry its record. ``make desc-unit`` and ``make desc-smoke`` run the tests. The smoke test checks a few of the same cases with literal values.

=========================== =============================================================================
Test                        Checks
=========================== =============================================================================
reset_values                Every register, counter and a sample of slots after reset, the ``cfg_*``
                            outputs, the init walk length
register_rules              Each range, quota and floor rule with SLVERR and no effect, byte strobes,
                            writes to RO registers and reserved words
unmapped_and_irq            SLVERR on unmapped reads and writes, ``ERR_STATUS.CONFIG``, W1C,
                            ``irq`` through ``ERR_IRQ_EN``, sticky ``err_event`` bits
staged_commit               Staged commit with byte strobes, the record layout, staged values not
                            visible, version strobe clear, version-only commit
second_slot_slverr          SLVERR on a second slot, version write of a non-owner, zero-strobe staging
commit_hold                 No broadcast and no B while held, ``STATUS.COMMIT_HELD``, write channel
                            closed, reads served, order after release
hold_without_version        A hold with no version write waiting stops nothing, then holds the next
                            version write
back_to_back                64 register writes and 64 reads at one per clock on every channel
refill_throughput           Eight L1s and one L1 alone, one answer per clock
refill_race (4 seeds)       Refills of one slot streaming from all L1s while it is committed 60 times,
                            descriptor reads racing the commits
random (4 seeds)            2,500 random register and descriptor operations with refills
statistics                  Random events on every input against the counter model, STATS_CTRL
capture_and_saturation      High-word capture across a carry, saturation at 2\ :sup:`48` - 1 of an L1
                            counter and of a walk counter beside its neighbours
reset_under_traffic         Reset in mid-traffic, readies low during the walk, a transfer held from
                            reset taken in the first enabled clock, state cleared
=========================== =============================================================================

The capture and saturation test presets counters through a public signal, because reaching a carry into bit 32 by events alone would take millions of clocks. All 20 cases of ``desc-unit`` and the 7 checks of ``desc-smoke`` passed in the run of ``make -j6 ci`` on ``2687b6a``, the final RTL (verification manual, Coverage).

``bcast_payload_stable`` was first run on ``dc69f66``, where the L1 broadcast still had slot and record ports of its own. ``desc-unit``, ``desc-unit-ctx4``, ``desc-smoke``, ``top-versions`` and the eight ``top-commit-*`` runs passed there, and they passed again at ``a7007ec`` without those ports, with logs byte for byte equal to those of ``fb28e39``.

An L1 broadcast one clock early (``m_l1_bcast_valid`` driven from ``done_wait_reg``), planted in a copy of the RTL of ``fdcb49e``, made 13 of the 20 cases of ``make desc-unit`` fail, by ``version_done_l1_bcast`` or by a refill answer in the clock of the L1 broadcast.

Record registers that refill answers also load (``write_desc_reg`` and ``write_old_desc_reg`` written when ``data_refill_reg`` is set), planted in a copy of the RTL of ``a7007ec`` and run without coverage counters, made 9 of the 20 cases of ``make desc-unit`` fail. ``bcast_payload_stable`` fired in 8 of them.

Each fault below was planted alone in a copy of the RTL of ``2687b6a`` and ``make desc-unit`` was run in that copy, without coverage counters. Every one makes the test fail, and the unchanged copy passes all 20 cases.

=============================== ================================================================= ==========================================
Fault                           Edit                                                              Failing cases of ``desc-unit``
=============================== ================================================================= ==========================================
``m_dwr_done`` one clock early  Done of a version write taken from ``write_commit_reg``           13, by ``done_after_bcast`` and
                                                                                                  ``commit_done_with_done``
Staging conflict check removed  ``stage_conflict`` tied to 0                                      5 (second_slot_slverr, random at every
                                                                                                  seed), by ``stage_owner_kept``
Floor sum rule loosened         The reserve sum may exceed 64 by one in ``ctc_ctrl_regs``         4 (register_rules, random at seeds 1, 7
                                                                                                  and 42), by OKAY where SLVERR is due or
                                                                                                  by ``reserve_sum_bound``
=============================== ================================================================= ==========================================
