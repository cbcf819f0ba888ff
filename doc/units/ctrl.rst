Control block
=============

``ctc_ctrl`` is the AXI4-Lite slave of the configuration port. It owns the global and per-context registers, the statistics counters and ``irq``, and forwards accesses to the descriptor window (0x8000 to 0xFFFF) to ``ctc_desc_table``. The front end in ``ctc_ctrl`` queues the three request channels and runs independent write and read engines. The register file is ``ctc_ctrl_regs`` and the counters are ``ctc_ctrl_stats``. The parameters ``NUM_L1``, ``NUM_SLICE`` and ``NUM_CTX`` default to the shipped configuration. A context number at or above ``NUM_CTX`` addresses nothing, so its registers and counters return SLVERR.

Ports
-----

The configuration port carries the ``s_axil_*`` signals of the interface specification, and the statistics inputs (``l1_stat_*``, ``l2_stat_*``, ``fill_stat_*``, ``ctx_blocked``, ``err_event``) are those of the architecture manual. The ``err_event`` bits CONFIG and XLATE are driven low at the top, because the block sets those bits itself. The remaining ports are:

=================== === ============== =========================================================
Signal              Dir Width          Meaning
=================== === ============== =========================================================
enable              in  1              Block initialized; every ready output is low while low
m_dwr_valid         out 1              Descriptor word write, held until ``m_dwr_ready``
m_dwr_ready         in  1
m_dwr_slot          out 10             ``awaddr[14:5]``
m_dwr_word          out 3              ``awaddr[4:2]``
m_dwr_data          out 32
m_dwr_strb          out 4
s_dwr_done          in  1              Write finished; B follows in the next clock
s_dwr_error         in  1              With ``s_dwr_done``: SLVERR
m_drd_valid         out 1              Descriptor word read, held until ``m_drd_ready``
m_drd_ready         in  1
m_drd_slot          out 10             ``araddr[14:5]``
m_drd_word          out 3              ``araddr[4:2]``
s_drd_done          in  1              Read finished; R follows in the next clock
s_drd_data          in  32
commit_held         in  1              ``STATUS.COMMIT_HELD``; closes AW and W while high
cfg_part_mode       out 2              ``CONTROL.PART_MODE``
cfg_stereo_a        out 3              ``CONTROL.STEREO_A``
cfg_stereo_b        out 3              ``CONTROL.STEREO_B``
cfg_way_mask        out NUM_CTX x 16   ``WAY_MASK[c]``
cfg_weight          out NUM_CTX x 4    ``WEIGHT[c]``
cfg_quota           out NUM_CTX x 7    ``QUOTA[c]``
cfg_floor           out NUM_CTX x 7    ``FLOOR[c]``
cfg_tb_rate         out NUM_CTX x 9    ``TB_RATE[c]``
cfg_tb_depth        out NUM_CTX x 16   ``TB_DEPTH[c]``
cfg_beat_cap        out 10             ``BEAT_CAP``
cfg_scrub_rate      out 9              ``SCRUB_RATE``
cfg_xlate_enable    out NUM_CTX        ``XLATE[c].ENABLE``
cfg_xlate_base      out NUM_CTX x 28   Table base bits 39:12 of context c, from ``XLATE_HI[c]`` and ``XLATE[c]``
xlate_inval_valid   out 1              Invalidation pulse, one clock, to every slice
xlate_inval_mask    out NUM_CTX        Contexts invalidated by the pulse
xlate_inval_done    in  NUM_SLICE      One pulse from each slice when its part of the invalidation is complete
xlate_fault_valid   in  NUM_SLICE      A walk of that slice faulted
xlate_fault_ctx     in  NUM_SLICE x 3  Its context
xlate_fault_page    in  NUM_SLICE x 24 Its virtual page, VA[39:16]
xlate_fault_kind    in  NUM_SLICE x 2  0 invalid level-1 entry, 1 invalid level-2 entry, 2 walk read error
xlate_walk_valid    in  NUM_SLICE      A walk of that slice started
xlate_walk_ctx      in  NUM_SLICE x 3  Its context
irq                 out 1              ``|(ERR_STATUS & ERR_IRQ_EN)``, registered
=================== === ============== =========================================================

Every ``cfg_*`` output is a register, so a register write reaches the units in the clock after it executes, well inside the 8 clocks the interface specification allows.

Channel handling
----------------

AW, W and AR each enter a two-entry queue (``ctc_fifo``) whose ready is registered, so the slave takes one transfer per clock on every channel and never makes a ready depend on the valid of its channel. ``s_axil_awready`` and ``s_axil_wready`` are the queue ready ANDed with ``enable`` and with the inverse of ``commit_held``, and ``s_axil_arready`` is the queue ready ANDed with ``enable``. AW and W are paired in arrival order, whichever comes first.

The write engine executes the paired heads when the B register is free or being emptied and no descriptor write or invalidation is in flight. A register write is decided in that clock and its B is valid in the next. A descriptor write is registered onto ``m_dwr_*`` and its B is valid in the clock after ``s_dwr_done``. Because no other write executes while it is in flight and it starts only with the B register free, the B register is always free at that clock. The read engine works the same way on the AR head, with the R register and ``m_drd_*``. The two engines share nothing, so a held commit, a slow write or an invalidation that waits for memory never delays a read.

A write that invalidates translations follows the same pattern. These are a write to ``XLATE_INVAL`` with ``wstrb[0]`` set and a nonzero mask, and any write to ``XLATE`` or ``XLATE_HI``, whatever its strobes and value. In the clock after it executes, ``xlate_inval_valid`` is high for one clock with the mask (the one context for ``XLATE`` and ``XLATE_HI``), and the new ``cfg_xlate_*`` values appear in that same clock. A register with one bit per slice is set by the pulse and cleared by each ``xlate_inval_done``, and B is valid in the clock after the last done arrives, which may be the clock of the pulse. Only one invalidation is ever in flight, because the next write cannot execute before that B. A mask of zero sends no pulse and answers as any register write.

=========================== ================================================
Access (request taken at a) Response valid
=========================== ================================================
Register or counter write   a + 2
Register or counter read    a + 2
Invalidating write          d + 1, pulse at a + 2, d the clock of the last done
Staged descriptor write     a + 4
VERSION write, not held     a + 9, broadcast at a + 6
Descriptor read             a + 7
=========================== ================================================

Back-to-back transfers run at one per clock for registers while B and R are taken. An SLVERR on any access sets ``ERR_STATUS.CONFIG`` when the access is decided, which for a descriptor write is the clock of ``s_dwr_done``. The read data of an SLVERR is zero.

Register file
-------------

Writes apply the byte strobes first: a byte whose strobe is clear keeps its current value, and the rules are checked on the merged value. A write that breaks a rule has no effect and returns SLVERR.

============ ==================================================================
Register     Write rule
============ ==================================================================
CONTROL      PART_MODE of 3 is refused
ERR_STATUS   Bits with 1 in ``wdata[6:0]`` and ``wstrb[0]`` set are cleared
BEAT_CAP     8 to 512
SCRUB_RATE   1 to 256
STATS_CTRL   ``wdata[0]`` with ``wstrb[0]`` clears every counter, reads as zero
WEIGHT       1 to 15
QUOTA        1 to 64, and not below the context's FLOOR
FLOOR        Not above the context's QUOTA, and the sum over contexts of
             ``max(FLOOR, 1)`` with the new value at most 64
TB_RATE      1 to 256
TB_DEPTH     8 or more
XLATE        Always taken; bits 11:1 are not stored and read as zero
XLATE_HI     Always taken; bits 31:8 read as zero
XLATE_INVAL  Always taken, reads as zero
ID, STATUS   Writes are ignored and return OKAY
XLATE_FAULT  Writes are ignored and return OKAY
============ ==================================================================

The floor rule uses a register holding the sum over contexts of ``max(FLOOR, 1)``, which starts at ``NUM_CTX`` and is updated with every accepted FLOOR write, so the check costs one subtract, one add and one compare. The register checker recomputes the sum every clock and compares.

The unit checker keeps its own copy of ``CONTROL`` and of every ``WAY_MASK``, applies each write with its strobes in the order of the B responses, and counts only writes answered OKAY. From 6 clocks after the B response of such a write to ``CONTROL`` or a ``WAY_MASK``, and while no other write is open, it asserts that ``cfg_part_mode``, ``cfg_stereo_a``, ``cfg_stereo_b`` and ``cfg_way_mask`` equal the copy. Together with the tag checker's assertion that every install lies in the installing context's mask, this checks the 8-clock rule for partition writes.

``ERR_STATUS`` bits are set by the one-clock ``err_event`` pulses, by the block's own SLVERRs and by translation faults. A set and a W1C clear of the same bit in one clock leave the bit set, so no event is lost. ``irq`` is registered and follows ``ERR_STATUS & ERR_IRQ_EN`` one clock later.

The fault inputs are registered, keeping only the lowest-numbered slice that faulted in a clock. In the next clock the registered fault sets ``ERR_STATUS.XLATE`` and, if ``XLATE_FAULT.VALID`` is clear, loads page, context and kind into ``XLATE_FAULT`` and sets VALID. A W1C of ``ERR_STATUS.XLATE`` also clears VALID and leaves the other fields as they were. When the clear and a new fault meet in one clock, the new fault is recorded and both bits stay set. VALID is therefore never set while ``ERR_STATUS.XLATE`` is clear.

Statistics
----------

Each context has eight 48-bit counters. The accumulation is pipelined so that no stage holds more than one wide add.

======= ======================================================================
Stage   Work
======= ======================================================================
Events  Every event input is registered.
Sum     Per context: the hits and the misses of the L1 reports of that context
        (up to 8 reports of 0 to 4), the L2 hits, L2 misses and beats of that
        context (up to 4 each, beats times 32 for FILL_BYTES), and the OR over
        slices of ``ctx_blocked`` for STALL_CYCLES, and the walks and faults
        of that context (up to 4 each) for XLATE_WALKS and XLATE_FAULTS.
        The sums are registered.
Add     Each counter adds its sum and saturates at 2\ :sup:`48` - 1.
======= ======================================================================

An event in clock ``t`` is counted by the counter in clock ``t + 3``. A STATS_CTRL write is registered into a clear pulse that overrides the add, so the clear removes every event up to the clock before the write executes and none from that clock on.

Reading the low word of a counter loads its bits 47:32 into a single capture register together with the counter number. A read of the high word of the captured counter returns the captured value, and a high-word read of any other counter returns its live value. The capture holds until the next low-word read of any counter, a STATS_CTRL clear or reset. Software that reads the low word and then the high word of one counter, with no other low-word read in between, gets a consistent 48-bit value.

Reset
-----

Reset returns every register to the reset value of the interface specification, empties the queues, clears the counters, the capture, the fault record and the invalidation in flight, and drops ``irq``. No invalidation pulse is sent while reset is asserted. The ready outputs stay low until ``enable`` rises, and a transfer offered in that clock is taken. The verification of this unit is described with the descriptor table. The unit bench answers every invalidation from four modelled slices, each after a delay the test sets, and checks that B rises exactly one clock after the slowest done. The bound checker asserts that no pulse is sent in reset or while a done is outstanding, that every done answers a pulse, that B is never valid while a done is outstanding, that B follows the last done by one clock, and that a translation setting changes only in the clock of a pulse whose mask names its context.
