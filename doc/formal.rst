Formal verification
===================

The properties that simulation misses most easily are proved with SymbiYosys on the RTL as shipped. Each job in ``formal/`` reads the unit's sources unchanged, instantiates the unit in a wrapper (``formal/<unit>_props.sv``), drives every input freely under the assumptions stated below, and checks immediate assertions in the wrapper. The wrapper reads internal state through hierarchical references. Yosys reads the sources with ``read_slang``, and every job uses the ``smtbmc`` engine with the Bitwuzla solver.

Sizes
-----

The entry count of the MSHR file, its target pool, the geometry of the L2 slice and the depth of the L1 reorder queue all come from ``ctc_defs.vh``, so those proofs run at the shipped size. Only the version scrubber has size parameters, and its job runs at a reduced size because its properties span whole passes over every slot and line.

============== ========================================================================
Unit           Size proved
============== ========================================================================
ctc_mshr_quota 8 contexts, 64 entries, 7-bit quotas and floors
ctc_mshr       64 entries, 256 target nodes, 8 contexts, retry store of 16 per context
ctc_l2_tag     128 sets of 16 ways, version shadow of 1,024 slots
ctc_l1_data    reorder queue of 64 quads, 256 lines, 32 miss IDs
ctc_scrubber   4 slots, 3-bit versions, one L1, one slice, sweep of 4 indices, gap of 3
               clocks
============== ========================================================================

Method
------

A job in ``prove`` mode runs k-induction with a depth of 1. The assertions are evaluated in the clock they describe, so the induction step assumes every assertion in one clock and proves it in the next. The wrappers therefore state helper invariants (pipeline contents, counters against the entry state) alongside each property, and a pass proves all of them for every reachable state, without a bound. A job in ``bmc`` mode checks every trace from reset up to the stated depth and proves nothing beyond it.

Every wrapper holds ``rst_n`` low in the first clock and lets it fall again at any later clock. Assertions are checked from the clock after the first reset. A chosen entry, target or quad is taken from a free input in the first clock and then held.

Running in CI
-------------

``make formal`` is one of the CI targets. It runs every job of ``FORMAL_JOBS`` in ``mk/formal.mk`` under ``build/formal``, prints one line per job with its status and wall-clock seconds, and ends with a count of passed and failed jobs. A job that fails or is undecided fails the target. The recipe of each job is marked recursive, so ``sby`` takes a slot from the make job server for every process it starts (Yosys and each solver), and ``make -jN formal`` runs at most N of them over all jobs. The jobs are listed longest first so that a small N packs well. ``make formal-long`` runs the jobs of ``FORMAL_LONG_JOBS``, which are kept out of CI because of their run time.

CI allows ``make formal`` about 25 minutes of wall clock on 8 cores and 60 minutes of CPU time in total, and a CI machine may have as few as 2 cores.

Results
-------

The figures below are from one ``make -j3 formal`` from a clean ``build/formal`` on an 8-core machine shared with synthesis runs and Verilator builds (load average 16 to 21). The run was started while ``ctc_mshr-merge`` and the quota step jobs were still in ``FORMAL_JOBS``. The job server held it to three processes at a time, and each solver received a quarter to a half of a core, so the wall-clock seconds are two to four times those of an idle machine. CPU seconds are the process time that ``sby`` reports for the job and depend far less on the load. Memory is the largest resident size of one process of the job, in MB. The BMC depth is in clocks from the first reset.

====================== =============== ===================== ========== ======= ====== ====== ======
Job                    Unit            Properties            Mode       Result  CPU s  Wall s MB
====================== =============== ===================== ========== ======= ====== ====== ======
ctc_scrubber-safety    ctc_scrubber    aliasing, residency   BMC 30     pass    451    1608   103
ctc_l1_data            ctc_l1_data     return order          induction  pass    342    1348   99
ctc_mshr-targets       ctc_mshr        targets served once   BMC 11     pass    465    918    1555
ctc_mshr-release       ctc_mshr        release after reads   BMC 11     pass    366    769    734
ctc_scrubber-bound     ctc_scrubber    hold bound            BMC 70     pass    150    348    131
ctc_mshr-visible       ctc_mshr        entry lemmas          induction  pass    113    225    563
ctc_l2_tag             ctc_l2_tag      tag forwarding        induction  pass    80     175    162
ctc_mshr_quota-base    ctc_mshr_quota  quotas and floors     BMC 3      pass    1      4      -
ctc_mshr-merge         ctc_mshr        merging               induction  pass    2254   4462   514
ctc_mshr_quota-step_0  ctc_mshr_quota  quotas and floors     induction  pass    297    608    56
====================== =============== ===================== ========== ======= ====== ====== ======

The eight jobs of ``make formal`` passed and took 1,968 seconds of CPU time (33 minutes). They were all done 55 minutes after the start, while ``ctc_mshr-merge`` and ``ctc_mshr_quota-step_0`` held one or two of the three slots. The longest of them, ``ctc_mshr-targets``, took 465 seconds of CPU time, so on 8 idle cores the target needs about as long as that job, and on 2 cores about half its CPU time.

In the last run of ``.ci/run`` on an otherwise idle 8-core machine, with the RTL that adds the memory port's request stage, the L1 spare pass and the reorder queue's next register, ``make -j8 formal`` printed ``formal: 8 passed, 0 failed``, and the jobs took 3 (``ctc_mshr_quota-base``), 69 (``ctc_l2_tag``), 92 (``ctc_mshr-visible``), 118 (``ctc_scrubber-bound``), 280 (``ctc_mshr-release``), 325 (``ctc_scrubber-safety``), 360 (``ctc_l1_data``) and 402 (``ctc_mshr-targets``) seconds of wall clock. ``make formal-long`` was not run on that RTL: ``ctc_mshr-merge`` and the quota steps ``step_3`` to ``step_7`` last passed, or were last run, before those changes.

``ctc_mshr-merge`` passed after 2,254 seconds of CPU time (38 minutes), more than the wall-clock budget of the whole target, and earlier runs took from 7 to 34 minutes of wall clock depending on the other work on the machine. It was the last job to finish, and the whole run took 4,464 seconds of wall clock. ``ctc_mshr_quota-step_0`` took 297 seconds of CPU time, and the eight step jobs together need about 37 minutes at the rate of the three that were measured. With either of them the target exceeds its budget, so both run in ``make formal-long``, outside CI. The other seven step jobs were stopped in this run when they were moved, so their lines read as failed. ``step_1`` and ``step_2``, run afterwards with ``make -j2 formal-ctc_mshr_quota-step_1 formal-ctc_mshr_quota-step_2``, passed in 285 and 258 seconds of CPU time.

Before the job server was used, every ``prove`` job started its base case and its induction step at once, so ``make -j8 formal`` ran up to twice as many solvers as cores. Yices was tried in place of Bitwuzla on ``ctc_scrubber-safety`` and was slower. It needed 158 seconds of wall clock to reach step 22, which Bitwuzla passed in under a minute on the same machine. A trial on ``ctc_mshr_quota-step_0`` was stopped after 136 seconds of CPU time, before it finished, so it decides nothing.

MSHR quotas and floors
----------------------

The job instantiates ``ctc_mshr_quota`` alone. Allocations and releases are free inputs, restricted to what ``ctc_mshr`` presents.

===================== =========================================================================
Assertion             Statement
===================== =========================================================================
quota_kept            An allocation finds its context below the quota in force one clock earlier
floor_kept            An allocation finds an entry free and either finds its context below its
                      reserve ``r = max(f, 1)``, or leaves more entries free than the sum of the
                      other contexts' shortfalls below their reserves
floor_reachable       A context below its reserve and its quota holds a permission whenever an
                      entry is free, unless an entry was released or the configuration changed
                      in the previous clock
quota_held            No context holds more entries than its quota unless that quota was lowered
                      since reset
permission_kept       Helper: every permission still satisfies the allocation rule on the
                      current occupancy
entries_conserved     Helper: entries in use over all contexts plus free entries equal 64
reset_state           Helper: nothing is in use and no permission is held after reset
===================== =========================================================================

The configuration may change in any clock, and the rules are checked against the quota and reserves from which the permission was computed, one clock earlier. This matches the interface specification, which lets an allocation in flight use the old or the new setting.

========================== ==================================================================
Assumption                 Reason
========================== ==================================================================
Legal configuration        ``q`` from 1 to 64, ``f`` at most ``q``, sum of ``r`` at most 64,
                           in every clock (the register block refuses other writes)
Allocation with permission ``ctc_mshr`` allocates only when ``may_alloc`` of the context is
                           set
Release of a held entry    ``ctc_mshr`` frees an entry of the context recorded at its
                           allocation, so the context holds at least one entry
========================== ==================================================================

The induction step does not finish within 15 minutes with the allocating context left free, because the solver then has to relate the shortfall sums before and after an allocation at an unknown context. The step is therefore split into eight jobs, each assuming that the allocation of the previous clock, if any, came from one context. The eight cases cover every transition, and ``ctc_mshr_quota-base`` checks the reset state without the split. The eight step jobs together need more CPU time than CI allows beside the other jobs, so they run in ``make formal-long``, while ``ctc_mshr_quota-base`` stays in ``make formal``. Simulation still checks ``quota_kept`` and ``floor_kept`` in every CI run (see Concurrent forms).

MSHR merging
------------

The MSHR jobs instantiate ``ctc_mshr`` with all its submodules and cover raw descriptors only: the compressed path (metadata lines in flight and the decompressor) is held at reset by assumptions, so it is covered by simulation alone. The figures of the MSHR jobs are from a run after the compressed path was added, one job at a time (visible 180 s, release 460 s, targets 405 s, merge 2,028 s). For ``ctc_mshr-visible`` and ``ctc_mshr-merge`` the outputs of the line service and the target pool (``pick_valid``, ``pick_line``, ``pick_inst_taken``, ``fill_done_*``, ``list_nonempty``, ``node_available``) are cut with ``cutpoint`` and become free inputs. This admits every behaviour of the real units and more, so a pass still holds for the RTL. Two assumptions keep the cut outputs to what the RTL can do: an install is taken only for a line whose install is ready, as the service's pick input is wired, and an install completion arrives only for an install the service has taken.

===================== =========================================================================
Assertion             Statement
===================== =========================================================================
unique_key            No two entries visible to the CAM hold one key ``{slot, version, tile}``
merge_taken           A miss in the decision stage that is not outdated and whose key equals
                      that of a visible entry merges into that entry and allocates nothing
merge_into_key        A merge goes to the one visible entry whose key equals the miss's key
match_complete        Helper: the registered compare result has a bit for every visible entry
                      with the miss's key, including an entry allocated in the previous clock
match_sound           Helper: every bit of the compare result is a visible entry with that key
alloc_free            Lemma: the entry chosen for the next allocation is free
visible_by_alloc      Lemma: an entry becomes visible only in the clock after its own
                      allocation, with the key of the allocating miss
key_by_alloc          Lemma: the key of an entry changes only at its allocation
installs_bounded      Lemma: an entry has at most one install per line in flight or still to do,
                      a free entry has none in flight and none to do unless it is outdated or
                      failed, and no completion is applied to an entry without an install
===================== =========================================================================

The lemmas are proved by ``ctc_mshr-visible`` and assumed by ``ctc_mshr-merge``. ``ctc_mshr-visible`` runs in ``make formal`` and ``ctc_mshr-merge`` in ``make formal-long``. The lemma job assumes nothing that the merge job proves, so the two form one sound proof. Visibility follows the unit manual: valid, not outdated, not failed, and an install still to do or in flight. An outdated miss never merges, and the entry it allocates is never visible.

============================ ============================================================
Assumption                   Reason
============================ ============================================================
Legal quotas and floors      As for the quota job
Beats only for open reads    A beat names an ID with a read issued and its last beat not yet
                             received, and the eighth beat of a read is the last
============================ ============================================================

MSHR release and targets
------------------------

These two jobs are bounded, because their inductive form needs invariants over the linked lists of the read queues and the target pool. Each further clock of depth costs the full unit about twice the time of the one before, and a depth of 11 is the deepest that finishes within a few minutes. Eleven clocks cover a miss, its allocation, its read and a premature release, and the whole path of a target from its miss to ``m_fill``, but not the last beat of a read or the reuse of its ID.

``ctc_mshr-release`` cuts the line service and the target pool as above and tracks every read at the ports: a read is open from ``m_rd`` until the beat with ``s_beat_last`` under its ID.

===================== =========================================================================
Assertion             Statement
===================== =========================================================================
free_after_beats      An entry is never released while a read issued under its ID has beats
                      outstanding
read_not_reissued     An ID is issued again only after the last beat of its previous read
read_open_matches     The open reads seen at the ports are the entries with ``read_busy`` set
===================== =========================================================================

``ctc_mshr-targets`` follows one target, an L1 number and miss ID chosen freely, through the unit. The target is owned by the MSHR file from its miss until its sector is taken on ``m_fill`` or the request is handed back on ``m_retry``. Inside the unit it is followed from the node it is added in, through the line slot that detaches its list, to the fill register. The ready vector of the lines and the quota permission are cut, so any line may be picked and any miss may allocate, which reaches the service path in fewer clocks.

===================== =========================================================================
Assertion             Statement
===================== =========================================================================
fill_once             A sector for the target is taken on ``m_fill`` only while the target is
                      owned, and only from the fill register that its walk loaded
retry_once            A retry of the target is sent only while it is owned and in no list
add_once              The target is added to a list only while it is owned and in no list
node_kept             The node holding the target is not handed out again before it is walked
detach_to_slot        Detaching the target's list always opens a line slot
slot_kept             The line slot holding the target's chain is not freed before the target
                      is walked
walk_own_slot         The target's node is walked by the slot that holds its chain
walk_once             The target's node is walked only while a slot holds it
fill_holds_target     After its walk the target is offered on ``m_fill`` until taken
entry_kept            The entry of the target is not released while the target is in the unit
installs_match_port   Helper: installs in flight equal those taken on ``m_inst`` and not yet
                      completed, plus those held by a line slot or in the completion delay
===================== =========================================================================

Together these show that an added target leaves exactly once, as data or error, or returns once through the retry store. A target that stays in a chain forever without being walked is not caught by a safety property, and the bounded depth leaves longer traces unchecked. The job assumes that an L1 does not reuse a miss ID before its fill, that beats follow the rule of the merge jobs, and that the tag pipeline completes only installs taken on ``m_inst``. The release job uses the beat rule and the install assumption of the merge jobs.

Compressed descriptors
----------------------

The MSHR jobs assume that no miss has ``CTC_REQ_COMP`` set and that the state of ``ctc_mshr_meta`` and ``comp_reg`` stays at reset, so nothing of the compressed path is proved. Simulation alone covers:

- merging while an entry waits on its metadata code, and the match of a compressed miss against the eight metadata lines in flight in ``ctc_mshr_meta``,
- the metadata read and the tile read that share one ID, the rule that the first beat under the ID while the metadata read is open is the metadata beat, and the release of the entry and its ID only after the last beat of both reads,
- the release of a metadata place only after its data, its install and every waiting or matching miss,
- entries that fail through a metadata read error or a reserved code, and their release,
- constant tiles answered without a tile read, and sectors decoded from coded tiles, including a sector that the decompressor returns with an error,
- the install of both lines from one decode, and the drop of the install after a decode error.

A compressed entry can have its metadata read and its tile read open under one ID, so ``read_open_matches``, ``free_after_beats`` and ``read_not_reissued`` are proved only for an ID that carries one read at a time.

L2 tag forwarding
-----------------

The job instantiates ``ctc_l2_tag`` with its arrays and data banks. All inputs are free, and nothing is assumed beyond the first reset.

======================== ======================================================================
Assertion                Statement
======================== ======================================================================
hit_resident             A lookup that hits reads a way that, in the tag and state arrays at
                         its data read, is valid and holds the request's line, slot and version
read_stage_current       Helper: the Read stage's tags and state, after forwarding, equal the
                         arrays now
compare_stage_current    Helper: the same for the Compare stage
decide_stage_current     Helper: the same for the Decide stage
decide_compare_current   Helper: the Decide stage's 16-way compare result, after the patch of a
                         replaced way, equals a compare with the arrays now
last_write_current       Helper: the last-write register equals the arrays at its set
sweep_line_current       Helper: a sweep step in the Decide stage sees the slot and version that
                         the arrays hold in its way
walk_idle                Helper: no operation is in flight during the init walk
======================== ======================================================================

The arrays hold every write of the operations accepted earlier, so the helpers state that forwarding gives each stage the result of running the operations one at a time. An install that replaces the line at any distance behind a lookup is therefore seen by it.

L1 return order
---------------

The job instantiates ``ctc_l1_data`` with its fill path and all 64 queue entries. One quad, chosen freely, is pushed with its mark: an invalid lane carrying the descriptor error bit. That bit is never read by the control logic, because only valid lanes without an error are pending, and it is copied to ``m_tex_rsp_lane_error``. Every other quad is pushed without it.

===================== =========================================================================
Assertion             Statement
===================== =========================================================================
response_in_order     The response numbered n carries the mark exactly when the marked quad was
                      pushed n-th, with the marked quad's lane_valid
response_pushed       No response is given without a quad pushed and not yet answered
quads_counted         Helper: quads pushed and not answered equal those in the queue, the last
                      read pass, the data stage and the response slots
queue_marks           Helper: each queue entry holds the mark exactly when it is the marked
                      quad, numbered from the head
queue_pointers        Helper: the push pointer is the head pointer plus the queue count
next_in_queue         Helper: the head register and the register behind it hold no more quads
                      than the queue counts
next_copy             Helper: the register behind the head holds the queue entry that follows
                      the head
head_copy, pass_mark, Helper: the mark in the head register, the pass register, the data stage
data_mark,            and both response slots follows the same numbering
oldest_slot_mark,
second_slot_mark
===================== =========================================================================

Because the marked quad is any quad and the mark is data that the unit only copies, the proof shows for every quad that it leaves in push order, exactly once. Fills, line and miss allocations and response backpressure are free inputs without assumptions.

Planted faults
--------------

Each proof was run once on a copy of the sources under ``build/formal`` with one line changed. A BMC of the same wrapper from reset then finds a trace at the step given. Where a helper assertion failed first, the BMC was repeated with the helpers left out so that the trace breaks the property itself, except for the L2 job, whose first 128 clocks are the init walk and whose BMC took 19 minutes.

============== ======================== ==================================================== ================================
Job            File                     Change                                               Outcome
============== ======================== ==================================================== ================================
quota          ctc_mshr_quota.v         ``used_reg[c] < quota_reg[c]`` to ``<=`` in          induction fails, BMC trace breaks
                                        ``allow_idle``                                       quota_kept at step 4
mshr-visible   ctc_mshr.v               second free entry no longer excludes the entry       induction fails, BMC trace breaks
                                        being allocated                                      alloc_free at step 4
mshr-merge     ctc_mshr_cam.v           ``forward_hit`` tied to 0                            induction fails, BMC trace breaks
                                                                                             merge_taken at step 4
mshr-release   ctc_mshr.v               ``!read_busy_reg[i]`` dropped from ``freeable``      BMC trace breaks free_after_beats
                                                                                             at step 5
mshr-targets   ctc_mshr_service.v       a walk always ends its list                          BMC trace breaks slot_kept at step 8
l2_tag         ctc_l2_tag.v             ``r_forward`` tied to 0                              induction fails, BMC trace breaks
                                                                                             read_stage_current at step 131
l1_data        ctc_l1_data_rob.v        ``fetch_ptr`` no longer advances past the head       induction fails, BMC trace breaks
                                                                                             response_in_order at step 8
scrubber       ctc_scrubber.v           ``check_aliases`` tied to 0                          BMC trace breaks no_alias_commit
                                                                                             at step 23
scrubber       ctc_scrubber.v           the walk sets ``o`` to ``c`` instead of ``s``        BMC trace breaks l1_in_interval
                                                                                             at step 23
scrubber       ctc_scrubber.v           a held write released once ``pending_version``       not found by BMC to depth 30,
                                        leaves the interval instead of once ``o`` equals     release_when_closed fails in
                                        ``c``                                                scrub-small-stalls
bound          ctc_scrubber_props.sv    hold limit lowered from 28 to 20 clocks              BMC trace breaks held_released
                                                                                             at step 42
============== ======================== ==================================================== ================================

Version aliasing rule
---------------------

The job instantiates ``ctc_scrubber`` with 4 slots, 3-bit versions, one L1, one slice, a sweep of 4 indices and a gap of 3 clocks, so that a version value is reused after eight commits and a pass at full rate takes 12 clocks. The wrapper stands in for the descriptor table, one L1 line and one L2 line per slot, and the misses of each epoch.

================== ==========================================================================
Part               Behaviour in the wrapper
================== ==========================================================================
Descriptor table   Starts a VERSION write of any slot and value at any clock when none is in
                   flight, shows it on ``pending_valid`` and applies it in the first clock in
                   which ``commit_hold`` is low. The slice shadow takes it 4 clocks later and
                   ``commit_done`` follows one clock after that. A write with ``wstrb[0]``
                   clear is applied at once without ``pending_valid``. A slot is disabled
                   until its first commit.
L1 line            Line ``s`` belongs to slot ``s``. It is allocated at any clock for an
                   enabled slot with the table's version, or with the version before the
                   write in flight while that write is between apply and done (an L1 that
                   has not yet seen the broadcast). It is evicted at any clock. A sweep
                   request is answered in the next clock, and an invalidate clears the line
                   only if it still holds the version named.
L2 line            Installed at any clock with the shadow version of an enabled slot, evicted
                   at any clock. A sweep step takes effect 3 clocks after it is taken,
                   against the shadow in force then, which is the latest the gap allows.
Misses             One pending flag per epoch. A miss is added with the current ``epoch`` and
                   leaves at any clock.
================== ==========================================================================

``SCRUB_RATE`` is free in every clock within 1 to 256, and the slice is always ready for a sweep step. A reset may come at any clock and clears the wrapper's lines and table as the block's reset would.

===================== =========================================================================
Assertion             Statement
===================== =========================================================================
no_alias_commit       When the table applies a VERSION write of ``n``, the slot's record is
                      unused, ``n`` equals ``c``, or ``n`` lies outside the circular interval
                      from ``o`` to ``c``
l1_in_interval        While no version write is in progress and the commit has reached the
                      record, every valid L1 line of a slot belongs to a used slot and carries
                      a version in the interval from ``o`` to ``c``
l2_in_interval        The same for every valid L2 line
held_closed           When the table applies a write that was held, the slot's record is used
                      and ``o`` equals ``c``
held_released         A write is held at most 28 clocks, not counting clocks in which a miss of
                      the old epoch is pending
===================== =========================================================================

The bound of 28 clocks is two passes of 12 clocks plus 4 clocks for the check and the release. It follows the rule that gives the 8,192 clocks of the interface specification at the shipped size, where a pass takes at least 3,080 clocks and is allowed 4,096. A BMC of the same wrapper with a bound of 20 finds a hold of 21 clocks at step 42, so the bound is close to the worst case.

The job runs as two BMC tasks, because k-induction would need invariants over the passes in flight and the ``abc pdr`` engine did not converge within 15 minutes. The ``abc bmc3`` engine goes no deeper either: it reached a depth of 21 clocks of the safety task in 17 seconds, and each further clock took about 1.7 times as long as the one before. ``ctc_scrubber-safety`` checks the first four assertions to a depth of 30 clocks from the first reset, which covers the init walk of 4 clocks and two passes at full rate, enough for a first commit, a second commit and the walks that move ``o`` past the first. Each further clock of depth costs several minutes. ``ctc_scrubber-bound`` checks ``held_released`` alone to a depth of 70 clocks, so a hold that starts in any of the first 41 clocks is followed past its limit of 28 clocks. At full rate that covers a write held in any phase of the first three passes.

Concurrent forms
----------------

Every assertion of the wrappers has a simulation form in the bound checkers of ``dv/checkers``, checked by every Verilator test that compiles the checker, or is listed below as having none. The checkers follow every entry, target, quad and line where a wrapper follows one chosen freely, and they compare against their own copies of the arrays instead of reading the RAMs. A form marked as proposed is not yet in its checker. The checker files that hold them are edited by their units, and the text of each proposed form has been compiled into a copy of its checker and run in the unit's smoke test without a failure.

================================== ================================================= =================================
Formal assertion                   Checker assertion                                 Notes
================================== ================================================= =================================
quota_kept                         ``ctc_mshr_chk.quota_kept``
floor_kept                         ``ctc_mshr_chk.floor_kept``
floor_reachable                    ``ctc_mshr_chk.floor_reachable``                  for every context
quota_held                         ``ctc_mshr_chk.quota_held``                       for every context, so a context
                                                                                     given a quota below the reset
                                                                                     value of 64 is exempt from then
                                                                                     on, as in the proof
permission_kept                    ``ctc_mshr_chk.permission_kept``                  for every context
entries_conserved                  ``ctc_mshr_chk.entries_conserved``
reset_state                        ``ctc_mshr_chk.reset_state``
unique_key                         ``ctc_mshr_chk.unique_key``                       every pair of entries
match_complete                     ``ctc_mshr_chk.match_complete``                   for every entry
match_sound                        ``ctc_mshr_chk.match_sound``                      for every entry,
                                                                                     ``single_match`` is weaker
merge_taken                        ``ctc_mshr_chk.merge_taken``                      for every entry
merge_into_key                     ``ctc_mshr_chk.merge_into_key``                   for every entry,
                                                                                     ``merge_needs_fresh_request`` is
                                                                                     weaker
alloc_free                         ``ctc_mshr_chk.alloc_into_free_entry``            checked at each allocation
                                                                                     instead of for the registered
                                                                                     choice
visible_by_alloc                   ``ctc_mshr_chk.visible_by_alloc``                 for every entry
key_by_alloc                       ``ctc_mshr_chk.key_by_alloc``                     for every entry
installs_bounded                   ``ctc_mshr_chk.installs_bounded``                 for every entry
free_after_beats                   ``ctc_mshr_chk.free_after_reads``,
                                   ``free_after_last_beat``
read_not_reissued                  ``ctc_mshr_chk.id_not_reissued``
read_open_matches                  ``ctc_mshr_chk.read_open_matches``                counts the reads of an ID so
                                                                                     that metadata reads are
                                                                                     included, and requires one
                                                                                     open while ``read_busy`` is set
fill_once                          ``ctc_mshr_chk.fill_once``                        for every target, and the
                                                                                     wrapper's rule on miss IDs is
                                                                                     checked as ``miss_id_free``
retry_once                         ``ctc_mshr_chk.retry_once``                       for every target
add_once                           ``ctc_mshr_chk.add_once``                         for every target
entry_kept                         ``ctc_mshr_chk.free_after_targets``
node_kept, detach_to_slot,         none                                              internal to the line service and
slot_kept, walk_own_slot,                                                            the target pool,
walk_once, fill_holds_target                                                         ``targets_conserved`` and
                                                                                     ``fill_once`` check their
                                                                                     outcome
installs_match_port                ``ctc_l2_tag_chk.inst_done_matched``,             counts installs, does not
                                   ``ctc_mshr_chk.inst_done_expected``               split them by entry
hit_resident                       ``ctc_l2_tag_chk.hit_line_resident``
read_stage_current                 ``ctc_l2_tag_chk.read_stage_current``             tags are compared once the set
                                                                                     has been written since reset
compare_stage_current              ``ctc_l2_tag_chk.compare_stage_current``          as above
decide_stage_current               ``ctc_l2_tag_chk.decide_stage_current``           as above
decide_compare_current             ``ctc_l2_tag_chk.decide_compare_current``         as above
sweep_line_current                 ``ctc_l2_tag_chk.sweep_line_current``             as above
last_write_current                 ``ctc_l2_tag_chk.last_write_current``             as above
walk_idle                          ``ctc_l2_tag_chk.walk_idle``
response_in_order                  ``ctc_l1_data_chk.response_lanes``,               by sequence number instead of a
                                   ``retire_in_order``,                              mark
                                   ``response_after_retire``
response_pushed                    ``ctc_l1_data_chk.response_after_retire``,
                                   ``retire_in_order``
quads_counted                      ``ctc_l1_data_chk.quads_counted``                 proposed, ``in_flight_bound`` is
                                                                                     weaker
queue_bound                        ``ctc_l1_data_chk.rob_count_bound``
queue_room                         ``ctc_l1_data_chk.no_push_when_full``
queue_pointers                     ``ctc_l1_data_chk.queue_pointers``                proposed
head_in_queue                      ``ctc_l1_data_chk.head_in_queue``                 proposed
next_in_queue                      ``ctc_l1_data_chk.rob_copies_queued``
next_copy                          none                                              compares a register with the
                                                                                     queue storage, which the
                                                                                     checker does not read
slots_bound                        ``ctc_l1_data_chk.slots_bound``                   proposed
slots_flags                        ``ctc_l1_data_chk.slots_flags``                   proposed
queue_marks, head_copy, pass_mark, ``ctc_l1_data_chk.response_lanes``                each quad is followed by its
data_mark, oldest_slot_mark,                                                         sequence number at the ports
second_slot_mark                                                                     instead of through each register
watched_seen, watched_ahead        none                                              state of the wrapper's own
                                                                                     counters
no_alias_commit                    ``ctc_scrubber_chk.commit_only_clear``,           through the check state and the
                                   ``held_only_aliasing``                            held copy of ``o`` and ``c``
held_closed                        ``ctc_scrubber_chk.release_when_closed``          on the held copy of ``o`` and
                                                                                     ``c``
l1_in_interval                     ``ctc_scrubber_chk.resident_in_interval``         for the L1 lines the sweep reads
l2_in_interval                     ``ctc_scrubber_chk.sweep_pass_complete``,         split at the slice boundary, see
                                   ``sweep_step_in_order``,                          below
                                   ``ctc_l2_tag_chk.sweep_leaves_current_lines``
held_released                      ``ctc_scrubber_chk.hold_bound``                   8,192 clocks at the shipped size
================================== ================================================= =================================

``l2_in_interval`` relates the scrubber's records to the lines of every slice, which no single checker sees. Its simulation form is therefore split. The scrubber checker requires that every slice takes each sweep index of a pass once and in order before the next walk moves ``o``, and the L2 tag checker requires that a line left valid by its sweep step carries the slice's shadow version. Together they give the property for every line that was resident when its pass began.

``ctc_l2_tag_chk`` was run with a planted fault (``r_forward`` tied to 0), which ``read_stage_current``, ``compare_stage_current``, ``decide_stage_current``, ``sweep_line_current`` and ``last_write_current`` report in ``make l2-tag-smoke``. ``ctc_scrubber_chk`` was run with a pass ended one step early, which ``sweep_pass_complete`` reports in ``make scrub-smoke``.

The faults below were planted one at a time in a copy of the sources, each a change of one line of the RTL, and run in ``make mshr-smoke``. Each of ``floor_reachable``, ``quota_held``, ``permission_kept``, ``entries_conserved``, ``reset_state``, ``match_complete``, ``match_sound``, ``merge_taken``, ``merge_into_key``, ``visible_by_alloc``, ``key_by_alloc``, ``installs_bounded``, ``read_open_matches``, ``fill_once``, ``retry_once`` and ``add_once`` failed under at least one of them. The metadata cache checker holds the sweep rule of the L2 tag checker for metadata lines (``ctc_meta_cache_chk.sweep_leaves_current_lines``). It leaves out a line installed under an old version in the clock before the step, because the step compares the tag it read before that install and the MSHR file never sends such an install. It was run the same way in ``make meta-cache-smoke``.

================ ============================================== =====================================================
File             Change                                         Assertions that failed
================ ============================================== =====================================================
ctc_mshr_cam.v   ``forward_hit`` tied to 0                      ``match_complete``, ``merge_taken``,
                                                                ``merge_into_key``, ``unique_key``, ``single_match``
ctc_mshr.v       ``s2_match_live`` without the mask of visible  ``match_sound``, ``merge_into_key``,
                 entries                                        ``alloc_lists_empty``, ``targets_conserved``
ctc_mshr.v       ``failed_reg`` takes ``meta_fail`` alone and   ``visible_by_alloc``, ``installs_bounded``
                 drops earlier failures
ctc_mshr.v       the entry key written on every add instead of  ``key_by_alloc``
                 every allocation
ctc_mshr.v       ``freeable`` without the ``inst_busy_reg``     ``installs_bounded``, ``visible_by_alloc``,
                 term                                           ``free_after_targets``, ``free_invisible``
ctc_mshr.v       the last beat sets ``read_busy_reg`` instead   ``read_open_matches``, ``free_after_reads``,
                 of clearing it                                 ``id_not_reissued``
ctc_mshr.v       bit 0 of the walked payload inverted           ``fill_once``, ``retry_once``, ``add_once``,
                                                                ``miss_id_free``
ctc_mshr.v       ``s2_add`` on every miss of the decision stage ``add_once``, ``retry_once``, ``fill_once``,
                                                                ``pool_bound``
ctc_mshr_quota.v ``used_reg[c] < quota_reg[c]`` to ``<=`` in    ``quota_kept``, ``permission_kept``
                 ``allow_idle``
ctc_mshr_quota.v every permission withdrawn in the clock after  ``floor_reachable``
                 an allocation
ctc_mshr_quota.v the free count lowered by an allocation that   ``entries_conserved``, ``permission_kept``
                 meets a release
ctc_mshr_quota.v ``may_alloc_reg`` reset to all ones            ``reset_state``
ctc_mshr_quota.v a release raises ``used_reg`` instead of       ``quota_held``, ``entries_conserved``,
                 lowering it                                    ``permission_kept``
ctc_meta_cache.v ``sweep_bump_now`` tied to 0                   ``sweep_leaves_current_lines``
================ ============================================== =====================================================
