L2 slice tag pipeline
=====================

``ctc_l2_tag`` holds the tags, way state and data of one 256 KiB slice, 128 sets of 16 ways of 128-byte lines. It takes one operation per clock: an install from the MSHR file (highest priority), a sweep step from the scrubber, a retried request, or a new request from the crossbar. A lookup that hits returns its sector through a small output queue, and a lookup that misses is passed to ``ctc_mshr`` on ``m_miss``, which is never refused. An install writes one line of an MSHR entry into a victim way chosen inside the context's allocation mask. The unit also keeps the slice's version shadow of all 1,024 slots.

``ctc_l2_tag`` joins the tag pipeline ``ctc_l2_tag_pipe`` (issue, pipeline registers, forwarding, init walk, and the tag, way state and shadow arrays), the data array ``ctc_l2_tag_data`` (the sixteen data banks) and the output queue. Inside the pipeline, ``ctc_l2_tag_decide`` forms the hit, stale marks, victim choice and the next tag and state words, and ``ctc_l2_tag_shadow`` holds the version shadow. The pipeline drives the data access and the hits for the queue, and it takes the queue's entry count back for its credit:

=================== === ===== ==============================================================
Signal              Dir Width Meaning
=================== === ===== ==============================================================
data_read_valid     out 1     A lookup hit at Decide, read its sector
data_write_valid    out 1     An install writes its line at Decide
data_way            out 4     Victim of an install, else the hit way
data_sector         out 1     Sector of the lookup
data_set            out 7     Set of the operation
data_write_data     out 1024  Install payload (both sector halves)
hit_valid           out 1     Hit entering the output queue, one clock after Output
hit_miss_id         out 5     ``CTC_REQ_MISS_ID`` of the hit
hit_l1              out 3     ``CTC_REQ_L1`` of the hit
fifo_count          in  4     Entries in use in the output queue
=================== === ===== ==============================================================

Its other ports are those of ``ctc_l2_tag`` without ``m_fill``, and it takes ``bcast_version`` (the ``CTC_DESC_VERSION`` field) in place of ``bcast_desc``.

Ports
-----

The ``s_retry``, ``s_inst``, ``m_inst_done`` and ``m_miss`` signals are those of the architecture manual's tag pipeline and MSHR table. ``s_inst_data`` carries sector half ``h`` of the line in bits ``[512*h +: 512]``. The remaining ports are:

=================== === ========= ==============================================================
Signal              Dir Width     Meaning
=================== === ========= ==============================================================
enable              in  1         Block initialized, gates every ready output
init_done           out 1         Init walk finished
cfg_part_mode       in  2         ``CONTROL.PART_MODE``
cfg_stereo_a        in  3         ``CONTROL.STEREO_A``
cfg_stereo_b        in  3         ``CONTROL.STEREO_B``
cfg_way_mask        in  8 x 16    ``WAY_MASK`` of each context
bcast_valid         in  1         Commit broadcast, registered inside
bcast_slot          in  10
bcast_desc          in  128       Only ``CTC_DESC_VERSION`` is used
s_req_valid         in  1         Request from the crossbar
s_req_ready         out 1
s_req_data          in  138       ``CTC_REQ_*``
m_fill_valid        out 1         Sector of a hit
m_fill_ready        in  1
m_fill_data         out 521       ``CTC_FILL_*``, L1 and miss ID of the request, error 0
stat_hit            out 1         A new request hit at its first lookup
stat_miss           out 1         A new request missed at its first lookup
stat_ctx            out 3         Context of the request
sweep_valid         in  1         Sweep step, held until taken
sweep_ready         out 1         Step taken when valid and ready are high
sweep_index         in  11        Set ``sweep_index[6:0]``, way ``sweep_index[10:7]``
=================== === ========= ==============================================================

Retried requests are looked up like new ones but are not counted in the statistics. A request whose ``CTC_REQ_OUTDATED`` bit is set counts as a miss.

Storage
-------

================== ===================== ============================ ===================================
Array              Size                  Wrapper                      ASAP7 macros
================== ===================== ============================ ===================================
Tags               128 x 704             ``ctc_ram_1r1w``             11 x ``fakeregfile_128x64``
Way state          128 x 64              ``ctc_ram_1r1w``             1 x ``fakeregfile_128x64``
Data               16 banks of 256 x 512 ``ctc_ram_sp``               32 x ``fakeram7_256x256``
Version shadow     3 copies of 128 x 64  ``ctc_ram_1r1w``             3 x ``fakeregfile_128x64``
================== ===================== ============================ ===================================

The set of a line is the XOR of the 7-bit groups of its 33-bit line address ``L`` (address bits 39:7, so ``L[0]`` is the line within the tile):

.. code-block:: text

   set = L[6:0] ^ L[13:7] ^ L[20:14] ^ L[27:21] ^ {2'b00, L[32:28]}

Every set bit is the parity of a different group of address bits, and none of these groups is a combination of the slice hash, so the lines of one slice spread evenly over the sets. Because ``L[6:0]`` follows from the set and ``L[32:7]``, a way stores only the upper 26 address bits.

============= ====== =====================================================
Way field     Bits   Contents
============= ====== =====================================================
address       43:18  ``L[32:7]``
slot          17:8   Descriptor slot
version       7:0    Version the line was fetched under
valid         3      Way state, line present
stale         2      Way state, line of an old version, evicted first
rrpv          1:0    Way state, re-reference prediction value
============= ====== =====================================================

Way ``w`` occupies bits ``[44*w +: 44]`` of a tag word and ``[4*w +: 4]`` of a state word. Each data bank is numbered ``{way[2:0], half}`` and addressed by the row ``{way[3], set}``, so a hit reads one bank and an install writes the two banks of its way in the same clock. The shadow holds eight slots per word, slot ``s`` in byte ``s[2:0]`` of word ``s[9:3]``.

Pipeline
--------

Every operation passes through five stages, one clock each, and a hit takes a sixth. No stage after issue ever stalls. A sweep step uses the same stages but reads its shadow version at Compare (see Sweep steps).

======= ==================================================================================
Stage   Work
======= ==================================================================================
Issue   The operation is chosen, its set is hashed, and the tag, state and shadow reads
        are started.
Read    The array outputs are taken, with the write of the previous clock forwarded. The
        shadow version of the slot is compared with the operation's version and the
        allocation mask of its context is formed.
Compare The 16 ways are compared on address, slot and version. Each way is also compared
        with the shadow version for stale marking.
Decide  Hit, stale marks, victim and the new tag and state words are decided and the
        arrays are written. The data access (hit way or victim, sector, set, line data)
        is registered.
Output  The data bank is read (hit) or written (install) from the access register. A miss
        is driven on ``m_miss`` and a finished install on ``m_inst_done``. Statistics are
        driven here.
Data    A hit enters the output queue with the bank output.
======= ==================================================================================

The way chosen at Decide drives only the access register, and the 32 data macros see a decode of flops, because the forwarding, the hit and victim choice and the way multiplexer together do not fit one clock ahead of the macro pins. An operation accepted in clock ``t`` reaches Output in clock ``t + 4``, so ``m_miss`` and ``m_inst_done`` come in ``t + 4`` and a hit is first offered on ``m_fill`` in ``t + 6``. Back-to-back lookups run at one per clock while ``m_fill`` is taken.

Lookups
-------

A lookup hits a valid way whose address, slot and version equal the request's, unless the request's ``CTC_REQ_OUTDATED`` bit is set. A hit sets the way's RRPV to 0 and reads the request's sector. Every other lookup is a miss and goes to ``m_miss`` unchanged, with ``m_miss_outdated`` set when the request is marked outdated or its version differs from the slot's shadow version. Stale lines still hit requests of their own version.

Every operation, lookup or install, marks stale each valid way with the same address and slot whose version differs from the shadow version of that slot.

Installs
--------

An install is skipped when a valid way already holds the same address, slot and version. It is refused, and writes nothing, when its version differs from the shadow version or its allocation mask is empty. Otherwise it picks a victim inside the mask and writes tag, state and both data halves:

1. the lowest-numbered invalid way,
2. else the lowest-numbered stale way (including ways marked by this install),
3. else, with ``m`` the largest RRPV in the mask, the lowest-numbered way at ``m``. Every way of the mask is first raised by ``3 - m``.

The new line gets RRPV 2 and a clear stale bit. ``m_inst_done`` is raised for every install, written, skipped or refused.

=========== ================================================================
Mode        Allocation mask of context ``c``
=========== ================================================================
shared      all 16 ways
partitioned ``cfg_way_mask[c]``
stereo      ``cfg_way_mask[a] | cfg_way_mask[b]`` when ``c`` is ``a`` or ``b``
            (``cfg_stereo_a``, ``cfg_stereo_b``), else ``cfg_way_mask[c]``
=========== ================================================================

The mask is taken from the configuration inputs in the Read stage, one clock after the install is accepted and two clocks before its write. Lines are hit wherever they reside.

Sweep steps
-----------

A sweep step names one way of one set. Installs always go first. Of the remaining issue slots, a step takes every slot that no lookup can use, and it shares the slots that a lookup wants with the lookups. A lookup can use a slot when a retry or a new request is offered and the output queue credit allows it. A step that takes such a slot sets ``sweep_yield_reg``, and while that register is set the next slot that a lookup can use goes to the lookup, which clears it. Lookups therefore get at least every other slot that they contend for, even while the scrubber offers a step in every clock, and a step is refused in at most one clock that is not taken by an install.

===================== ========================= ===========================================
Install offered       Step offered, lookup can  Slot goes to
                      use the slot
===================== ========================= ===========================================
yes                   any                       the install
no                    step only                 the step
no                    both, register clear      the step, and the register is set
no                    both, register set        the lookup (a retry before a new request),
                                                and the register is cleared
no                    lookup only               the lookup, and the register is cleared
===================== ========================= ===========================================

``s_retry_ready`` and ``s_req_ready`` do not depend on the lookups' own valid inputs. ``sweep_ready`` does, because a step gives way only to a lookup that is offered. The step clears the way's state word (valid, stale and RRPV) when the way is valid and its version differs from the shadow version of its slot in force at Decide. It writes nothing else and produces no output. A step accepted in clock ``t`` writes in ``t + 3``.

The slot is part of the way's tag, so the shadow can only be addressed once the tag is known. At Compare the tag word already holds every write up to the one being decided in that clock, and the way's slot addresses a third copy of the shadow that only sweep steps read. Decide then combines the sources below, the first that applies winning:

========================================================== =====================================
Condition at Decide (step accepted in ``t``)               Shadow version used
========================================================== =====================================
A broadcast of the slot registered in ``t + 3``            The broadcast version
The install accepted in ``t - 1`` wrote the swept way      The install's own version, for that
                                                           install's slot
A broadcast of the slot registered in ``t + 2`` (Compare)  The broadcast version
Otherwise                                                  The sweep copy read at Compare
========================================================== =====================================

An install that writes a line has passed its check against the shadow (it would have been refused otherwise), so its version stands for the shadow until a later broadcast. The result is the shadow in force in the clock the step writes: every broadcast whose ``bcast_valid`` came in ``t + 2`` or earlier counts, and a later one does not. Lines installed by the step's neighbours are judged as if the operations ran one at a time, and a lookup accepted after the step never hits a cleared way.

Write forwarding
----------------

The tag and state arrays are read at Issue and written at Decide, three clocks later. The three operations accepted in the three clocks after an operation have read the arrays before its write lands, and each of them takes the write through one register of the last written set (its full tag and state words, and the way whose tag it replaced):

======================== ==================================================================
Younger operation        How the write reaches it
======================== ==================================================================
Accepted 3 clocks later  Its array read missed the write, so Read takes both words instead
Accepted 2 clocks later  Compare takes both words before its 16-way compare
Accepted 1 clock later   Its compare ran while the write was decided, so Decide takes the
                         state word and replaces the compare result of the written way by
                         a compare with the installed tag, made a stage earlier
======================== ==================================================================

Each case applies only when the sets are equal. Hits, stale marks and aging are forwarded the same way, because the whole state word is carried. The result equals running the operations one at a time in the order they were accepted. A lookup of a line that an install is replacing therefore misses at every distance, and the data bank, always used at Output, is read after any earlier write to it.

``m_inst_done`` of an install accepted in clock ``t`` comes in ``t + 4``, after every lookup accepted before ``t`` has delivered its miss (at ``t + 3`` or earlier). Every lookup accepted after ``t`` sees the install's tags. An MSHR entry can therefore leave its CAM at ``m_inst_done`` without losing a request.

Version shadow
--------------

The shadow is written by a read-modify-write of one 64-bit word per broadcast. ``bcast_valid`` in clock ``T`` is registered, the word is read in ``T + 1`` from a copy that only the broadcast reads, and all three copies are written in ``T + 2``. Reads issued in the clock of a write take the written word from a bypass register. Operations accepted in ``T + 2`` or later see the new version.

Operations already in flight compare the registered broadcast with their own slot and version in every stage, and a mismatch marks them as carrying an old version:

* an install accepted in ``T - 2`` or later whose version differs from the committed one is refused,
* a lookup accepted in ``T - 3`` or later whose version differs from the committed one misses with ``m_miss_outdated`` set.

An install accepted earlier writes its line in clock ``T`` or before, ahead of the commit's B response.

Output queue
------------

Hits enter a seven-entry queue (``ctc_fifo``) that drives ``m_fill``. A lookup is accepted only while the queue entries in use plus the lookups between Read and Decide and the hits at Output and Data number fewer than seven, so no hit is ever dropped. Installs need no credit and are taken whenever the unit runs.

Initialization
--------------

After reset the unit writes a zero state word to each of the 128 sets and a zero word to each shadow word, one per clock, and raises ``init_done`` after the last. All ready outputs stay low until ``enable`` and ``init_done`` are both high. No broadcast may arrive during the walk.

Checks
------

The checker ``ctc_l2_tag_chk``, bound into ``ctc_l2_tag_pipe``, asserts the handshakes of the four inputs, one operation per clock, nothing before the walk ends, one ``m_inst_done`` per install, the output queue credit, unique valid tags in every written set, that a hit reads a way whose tag (in the checker's own copy of the arrays) equals the request's, and that installs stay inside the allocation mask. It keeps its own copy of the shadow, updated in the clock after each broadcast, for the sweep rules:

=================================== ===================================================================
Assertion                           Rule
=================================== ===================================================================
sweep_written_in_time               A step taken in ``t`` is at Decide in ``t + 3`` with its set and way
sweep_leaves_current_lines          After a step's write, its way is invalid or holds the checker's
                                    shadow version of its slot
sweep_only_clears                   A step writes only to clear its way
swept_line_not_hit                  No lookup hits a cleared way until an install writes it again
lookup_refused_for_sweep_only       A lookup that can use the slot is refused only for an install or a
                                    step
sweep_every_other_slot              After a step took a slot from a lookup, no step takes a slot that a
                                    lookup can use until a lookup has been taken
sweep_refused_once                  A step offered is refused in at most one clock without an install
=================================== ===================================================================

``ctc_l2_tag_fill_chk``, in the same file and bound into ``ctc_l2_tag``, asserts the handshake of ``m_fill`` and that no hit finds the output queue full.

``dv/checkers/ctc_l2_sweep_chk.sv`` holds ``ctc_l2_sweep_chk``, bound into ``ctc_l2_slice``, which checks the sweep fork of the slice. It is compiled into every build of the slice and of the top. A step is refused by the slice in at most one clock in which neither pipeline that still waits for it takes an install (``sweep_step_refused_once``), and after a metadata lookup has lost its slot to a step no further lookup loses one until a lookup has been taken (``meta_lookup_every_other``).

The formal job ``ctc_l2_tag`` proves by induction that every stage, including a sweep step at Decide, sees the tags that the arrays hold once every earlier write has landed.

Smoke test
----------

``make l2-tag-smoke`` runs ``dv/l2_tag_smoke`` on ``ctc_l2_tag`` alone against a sequential reference of the tag rules, which applies every operation in the order the unit accepts it. Misses, hit data, install results and first-lookup statistics are compared with the reference.

===================== ================================================================== =================
Case                  Stimulus                                                           Expected
===================== ================================================================== =================
basic                 Cold miss, install, hits, a commit, stale and outdated lookups     reference
masks_and_rrip        Partitioned and stereo masks, SRRIP aging, an empty mask           victim ways
hazard                A lookup 0 to 4 clocks after an install replacing its line         1 miss, 2 hits
commit_race           Installs and lookups 3 clocks before to 3 after a commit           refused, outdated
hit_rate              256 hits back to back                                              at most 264 clocks
sweep_basic           Steps over a set with current, old and invalid ways                2 ways cleared
sweep_distance        A step 4 clocks before to 4 after an install writing its way, or   reference, new
                      a lookup of its line, in the same set                              line kept
sweep_commit_race     A step 5 clocks before to 3 after a commit of its line's slot,     cleared only under
                      forward and back to the line's version, and an install one clock   the shadow in
                      ahead of the step with a commit two clocks after it                force at Decide
random_traffic        40 rounds of lookups, retries, installs and steps on three sets    reference
reset                 Reset under traffic, then a lookup in the first clock after the    accepted, misses
                      walk
===================== ================================================================== =================

