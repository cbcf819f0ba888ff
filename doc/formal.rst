Formal verification
===================

The properties that simulation misses most easily are proved with SymbiYosys on the RTL as shipped. Each job in ``formal/`` reads the unit's sources unchanged, instantiates the unit in a wrapper (``formal/<unit>_props.sv``), drives every input freely under the assumptions stated below, and checks immediate assertions in the wrapper. The wrapper reads internal state through hierarchical references. Yosys reads the sources with ``read_slang``, and every job uses the ``smtbmc`` engine with the Bitwuzla solver.

Sizes
-----

The geometry of the L2 slice and the depth of the L1 reorder queue come from ``ctc_defs.vh``, so those proofs run at the shipped size. The MSHR file and the version scrubber have size parameters, and their jobs run at reduced sizes at which requests still collide. With 8 entries and 3 contexts, floors and quotas can fill the file, a context can be held at its quota while another is below its floor, and misses of all three contexts merge into, allocate beside and park behind each other. Two metadata lines in flight let a third compressed miss find both places taken. At 4 entries the three contexts still compete for the IDs, and a metadata read and a tile read still share one. The request format is unchanged, so keys, target IDs and data keep their shipped widths.

================ ========================================================================
Unit             Size proved
================ ========================================================================
ctc_mshr_quota   3 contexts, 8 entries, 4-bit quotas and floors
ctc_mshr         8 entries, 32 target nodes, 3 contexts, 4-bit quotas and floors, retry
                 store of 8 per context, 2 metadata lines in flight, and for
                 ``ctc_mshr-release`` 4 entries, 16 target nodes and 3-bit quotas and
                 floors
ctc_mshr_service 2 entries, 8 target nodes, 4 line slots
ctc_l2_tag       128 sets of 16 ways, version shadow of 1,024 slots
ctc_l1_data      reorder queue of 64 quads, 256 lines, 32 miss IDs
ctc_scrubber     4 slots, 3-bit versions, one L1, one slice, sweep of 4 indices, gap of 3
                 clocks
ctc_l2_xlate     2 contexts, 2 walk slots per context, and 8 IDs with a micro-TLB of 8
                 ways per context for ``ctc_l2_xlate-safety``, 4 IDs with 1 way per
                 context for ``ctc_l2_xlate-merge`` and ``ctc_l2_xlate-reach``
================ ========================================================================

The MSHR wrapper also sets ``TAG_STAGES`` to 1 and ``XBAR_STAGES`` to 0, which only lowers the retry store depth that elaboration requires, to 7. A miss's context field keeps its 3 bits, so the wrapper assumes that every miss names one of the 3 contexts and proves that the compare and decision stages hold only such misses (``stage_contexts``).

The walk slots of ``ctc_l2_xlate`` are indexed by the context field, so the unit elaborates only with ``NUM_CTX`` equal to two to the power of ``CTC_CTX_W``. Its job reads the definitions first through ``formal/ctc_l2_xlate_ctx.vh``, which sets ``CTC_CTX_W`` to 1, and reads all files as one unit (``read_slang --single-unit``), so the include guard skips the RTL's own includes and the unit has 2 contexts with a 1-bit context field. The micro-TLB size is the unit parameter ``TLB_WAYS`` (8 in the shipped build, with ``TLB_WAY_W`` of 3). The safety task keeps the shipped micro-TLB and sets the wrapper's ``ENTRIES``, ``IW``, ``WAYS`` and ``WAY_W`` with ``read_slang -G``. The merge and reach tasks use 1 way per context, so that a second page of a context replaces the first within the bound of the cover search.

Method
------

A job in ``prove`` mode runs k-induction with a depth of 1, except ``ctc_scrubber-safety``, which runs it with a depth of 3. The assertions are evaluated in the clock they describe, so the induction step assumes every assertion in one clock and proves it in the next. The wrappers therefore state helper invariants (pipeline contents, counters against the entry state) alongside each property, and a pass proves all of them for every reachable state, without a bound. A job in ``bmc`` mode checks every trace from reset up to the stated depth and proves nothing beyond it. A job in ``cover`` mode searches for a trace to each cover statement of its wrapper up to the stated depth and fails if any is not reached.

Every wrapper holds ``rst_n`` low in the first clock and lets it fall again at any later clock. Assertions are checked from the clock after the first reset. A chosen entry, target or quad is taken from a free input in the first clock and then held.

Running in CI
-------------

``make formal`` is one of the CI targets. It runs every job of ``FORMAL_JOBS`` in ``mk/formal.mk`` under ``build/formal``, prints one line per job with its status and wall-clock seconds, and ends with a count of passed and failed jobs. A job that fails or is undecided fails the target. The recipe of each job is marked recursive, so ``sby`` takes a slot from the make job server for every process it starts (Yosys and each solver), and ``make -jN formal`` runs at most N of them over all jobs. The jobs are listed longest first so that a small N packs well.

The whole CI run must finish well inside 120 minutes on a 2-core machine, so the jobs of ``make formal`` together should take no more than about 15 minutes of CPU time, each on one core.

Results
-------

Every job passed in both runs of ``make formal`` on ``2687b6a``, which holds the final RTL and the final wrappers. The first ran within ``make -j6 ci`` on six cores of an 8-core machine that also ran a two-core CI run and layout runs, and the second within the two-core ``.ci/run`` (verification manual, Run time in CI). The first pair of figures is from the run on six cores and the second from the two-core run. CPU seconds are the process time that ``sby`` reports for the job and depend far less on the load than the wall clock. The BMC depth is in clocks from the first reset. All ten passed again within the two-core ``.ci/run`` of the release (``edcbc97``), whose wrappers and RTL are the same, in 498 s for the target, the longest ``ctc_l1_data`` at 241 s. All 13 jobs of the current ``FORMAL_JOBS``, with the inductive translation safety job and the MSHR jobs with free translation inputs, passed within ``.ci/run`` on ``6936f8d`` on the 8-core machine beside a layout run, in 540 s for the target, the longest ``ctc_l1_data`` at 408 s and ``ctc_l2_xlate-safety`` at 210 s.

====================== ================ ===================== ========== ======= ====== ====== ====== ======
Job                    Unit             Properties            Mode       Result  CPU s  Wall s CPU s  Wall s
====================== ================ ===================== ========== ======= ====== ====== ====== ======
ctc_l1_data            ctc_l1_data      return order          induction  pass    295    769    246    262
ctc_mshr-targets       ctc_mshr         targets served once   BMC 11     pass    115    294    90     91
ctc_scrubber-bound     ctc_scrubber     hold bound            BMC 70     pass    67     184    64     64
ctc_l2_tag             ctc_l2_tag       tag forwarding        induction  pass    33     95     29     29
ctc_mshr-pool          ctc_mshr_service target pool           induction  pass    75     208    56     57
ctc_mshr-merge         ctc_mshr         merging               induction  pass    13     32     13     13
ctc_mshr-visible       ctc_mshr         entry lemmas          induction  pass    7      13     7      7
ctc_scrubber-safety    ctc_scrubber     aliasing, residency   induction  pass    4      9      4      4
ctc_mshr-release       ctc_mshr         release after reads   induction  pass    5      12     5      5
ctc_mshr_quota         ctc_mshr_quota   quotas and floors     induction  pass    1      3      1      1
====================== ================ ===================== ========== ======= ====== ====== ====== ======

The jobs took 615 and 515 seconds of CPU time in all, within the 15 minutes stated under Running in CI. Memory was not recorded in these runs. In earlier runs of the same jobs one at a time, the largest resident size of one process was 419 MB for ``ctc_mshr-targets`` and at most 162 MB for every other job that was measured. The CPU time of one job moves several times with the load of the machine: ``ctc_mshr-pool`` took 43 seconds in an earlier run alone at a load average of about 30, and 164 seconds at load averages of 35 to 57.

At the shipped size the MSHR properties took 945 seconds of CPU time with release and targets bounded and without the merge and quota proofs, and the merge induction alone took 2,254 seconds. The release induction at 8 entries passed its base case, but its induction step was stopped after 345 seconds of CPU time without a result, while the same wrapper at 4 entries passes in under 10 seconds. The release job therefore runs at 4 entries and the other MSHR jobs at 8.

The three ``ctc_l2_xlate`` jobs were added after these runs. The safety job in its inductive form first ran within ``make formal`` in the ``.ci/run`` of ``6936f8d`` (210 s of wall clock beside a layout run). Their figures, from runs one at a time, are given under Address translation. Added to the 615 seconds of the first run above, their 157 seconds of CPU time come to about 770 seconds, within the 15 minutes.

The four jobs of ``formal/ctc_mshr_props.sv`` were run again after its translation inputs were made free (see Translation inputs), and then within the ``make formal`` of ``.ci/run`` on ``6936f8d``, where all four passed. Each column pair below comes from one run of ``make -j4 formal-ctc_mshr-targets formal-ctc_mshr-merge formal-ctc_mshr-visible formal-ctc_mshr-release`` on six cores of the 8-core machine at a load average of about 18, first with the inputs tied low (``f639ef7``) and then with them free, one run directly after the other. All eight passed.

================ ============ ============ ============ ============
Job              Tied CPU s   Tied wall s  Free CPU s   Free wall s
================ ============ ============ ============ ============
ctc_mshr-targets 63           95           82           110
ctc_mshr-merge   21           52           11           35
ctc_mshr-visible 6            25           5            24
ctc_mshr-release 4            20           4            20
================ ============ ============ ============ ============

The free inputs add about 20 seconds of CPU time to ``ctc_mshr-targets``. The other three jobs moved within the spread of the load.

Yices was tried in place of Bitwuzla on ``ctc_scrubber-safety`` and was slower. It needed 158 seconds of wall clock to reach step 22, which Bitwuzla passed in under a minute on the same machine.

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
entries_conserved     Helper: entries in use over all contexts plus free entries equal the entry
                      count
reset_state           Helper: nothing is in use and no permission is held after reset
===================== =========================================================================

The configuration may change in any clock, and the rules are checked against the quota and reserves from which the permission was computed, one clock earlier. This matches the interface specification, which lets an allocation in flight use the old or the new setting.

========================== ==================================================================
Assumption                 Reason
========================== ==================================================================
Legal configuration        ``q`` from 1 to the entry count, ``f`` at most ``q``, sum of ``r``
                           at most the entry count, in every clock (the register block
                           refuses other writes)
Allocation with permission ``ctc_mshr`` allocates only when ``may_alloc`` of the context is
                           set
Release of a held entry    ``ctc_mshr`` frees an entry of the context recorded at its
                           allocation, so the context holds at least one entry
Contexts in range          Allocations and releases name one of the 3 contexts
========================== ==================================================================

At the shipped size of 8 contexts and 64 entries the induction step did not finish within 15 minutes, and it had to be split by the context of the previous allocation into eight jobs of about 5 minutes of CPU time each. At the reduced size the step needs no split, and ``ctc_mshr_quota`` proves every assertion in one job.

MSHR merging
------------

The MSHR jobs instantiate ``ctc_mshr`` with all its submodules at the reduced size and take raw and compressed misses alike. The metadata cache's answers (``s_look_*``), its install handshake and its completions are free inputs, so an entry can hit with any code, miss and read its metadata line, join a line in flight, or fail through a metadata read error or a reserved code. The translation inputs (``s_fault_*`` and ``id_hold``) are free under the assumptions given under Translation inputs, so a tile read can also end with a fault and an ID can be held after its reads have ended. For ``ctc_mshr-visible``, ``ctc_mshr-merge`` and ``ctc_mshr-release`` the outputs of the line service (``pick_line``, ``pick_inst_taken``, ``fill_done_*``, ``inst_drop_*``, ``list_nonempty``, ``node_available``) are cut with ``cutpoint`` and become free inputs. This admits every behaviour of the real service and more, so a pass still holds for the RTL. Two assumptions keep the cut outputs to what the RTL can do: an install is taken only for a line whose install is ready, as the service's pick input is wired, and an install completion or a dropped install (after a decode error) arrives only for an install the service has taken.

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
stage_contexts        Helper: the compare and decision stages hold misses of the 3 contexts
                      only
used_matches_entries  Lemma: the occupancy of each context in ``ctc_mshr_quota`` equals its
                      valid entries
alloc_permitted       Lemma: an allocation is made only with the permission of its context
release_held          Lemma: a release names a context that holds an entry
===================== =========================================================================

The key holds neither the L1 nor the line of the tile, so ``merge_taken`` covers merges across L1s and across the two lines of a tile. The lemmas are proved by ``ctc_mshr-visible``, the first four of them are assumed by ``ctc_mshr-merge``, and both jobs run in ``make formal``. The last three lemmas discharge, inside ``ctc_mshr``, the assumptions of the quota job on allocations and releases. With the forwarding of the decision stage's allocation removed from ``ctc_mshr_cam`` in a copy of the RTL, the merge job fails ``match_complete`` in its induction step, and a BMC of the same wrapper fails ``match_complete`` and ``merge_taken`` 4 clocks after reset. The lemma job assumes nothing that the merge job proves, so the two form one sound proof. Visibility follows the unit manual: valid, not outdated, not failed, and an install still to do or in flight. An entry that waits on its metadata code is visible, so misses of all contexts and of both lines of a tile merge into it. An outdated miss never merges, and the entry it allocates is never visible. An entry that fails through its metadata, a reserved code or a read error leaves the CAM in the clock after the failure.

============================ ============================================================
Assumption                   Reason
============================ ============================================================
Legal quotas and floors      As for the quota job
Beats only for open reads    A beat names an ID with a read issued and its last beat not yet
                             received. Reads under one ID return in issue order, and the
                             last beat of a read is the one that completes its
                             ``m_rd_len``
Misses of known contexts     The context field of a miss names one of the 3 contexts
============================ ============================================================

MSHR release and targets
------------------------

``ctc_mshr-release`` proves by induction that an entry and its ID are released only after the last beat of every read under the ID, with the line service cut as above. The wrapper follows every read at the ports, in issue order per ID, from ``m_rd`` to the beat with ``s_beat_last``. A compressed entry whose metadata missed reads its metadata line and its tile under its own ID, and the tile read may be issued while the metadata read is still open. The wrapper also keeps a copy of each context's read queue, with the place of every queued entry, which makes the linked lists of ``ctc_mshr_reads`` inductive without a bound. With the read count dropped from the release condition of ``ctc_mshr`` in a copy of the RTL, the job fails ``free_after_beats`` in its induction step, and a BMC of the same wrapper fails it 6 clocks after reset.

===================== =========================================================================
Assertion             Statement
===================== =========================================================================
free_after_beats      An entry is never released while a read issued under its ID has beats
                      outstanding
read_not_reissued     A read is issued under an ID only when no read under it is open, or
                      when the one open read is the entry's own metadata read
read_open_matches     Helper: the reads open at the ports under each ID equal
                      ``read_count`` of that entry
reads_consistent      Helper: ``read_count`` is the open metadata read plus the open tile
                      read, an open metadata read is the first read under its ID and has no
                      beat yet, a queued metadata read belongs to a queued entry, a queued
                      entry has no tile read open, a free entry has no read and no metadata
                      activity, and the resolve stage pushes only a fresh, valid entry
queues_consistent     Helper: each read queue of ``ctc_mshr_reads`` matches its copy (head,
                      tail, length, successors) and an entry is queued exactly when
                      ``read_queued`` is set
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
walk_once             While the target holds its node, the node is walked only from the chain
                      of a slot
fill_holds_target     After its walk the target is offered on ``m_fill`` until taken
entry_kept            The entry of the target is not released while the target is in the unit
installs_match_port   Helper: installs in flight equal those taken on ``m_inst`` and not yet
                      completed, plus those held by a line slot or in the completion delay
===================== =========================================================================

A walked node is free in the next clock, and the lowest free node is picked first, so a node can carry another target and be walked again while the first target still waits in the fill register. ``walk_once`` therefore applies only while the target holds its node. Its earlier form also covered the wait in the fill register, which the recycle queue never reached within the bound, and it failed 10 clocks after reset once nodes came from the free vector.

Together these show that an added target leaves exactly once, as data or error, or returns once through the retry store. The job is bounded at 11 clocks from the first reset, which covers a miss, its allocation and read, and the whole path of a target from its miss to ``m_fill``, but not the last beat of a read or the reuse of its ID. A target that stays in a chain forever without being walked is not caught by a safety property. The job assumes that an L1 does not reuse a miss ID before its fill, that beats follow the rule of the merge jobs, that faults and holds follow the rules under Translation inputs, and that the tag pipeline completes only installs taken on ``m_inst``.

The pool and the line slots are proved without a bound by ``ctc_mshr-pool`` (below), which covers ``node_kept``, ``walk_once``, ``walk_own_slot``, ``detach_to_slot`` and ``slot_kept`` for every node and slot. The properties at the ports of ``ctc_mshr`` have no inductive form yet. Such a form also needs the pending count of every entry against its nodes, its chains and the fill register (for ``entry_kept``, and for the empty lists that an allocation relies on), the single copy of the target across the compare and decision stages, the retry store and its output queue (for ``add_once`` and ``retry_once``), and a bound on the parks of each context. The wrapper drives ``s_miss`` freely, so nine parks of one context can overfill its retry store of 8. In the slice the crossbar stops a blocked context first (interface specification, Progress bound), and the bound checker asserts this as ``retry_no_overflow``. The inductive form needs an assumption that models the crossbar and the tag pipeline to the same timing, and it has not been written.

``ctc_mshr-pool`` instantiates ``ctc_mshr_service``, which holds ``ctc_mshr_targets``, on its own, at 2 entries and 8 nodes with the 4 line slots of the shipped unit. Its inputs are free, so any line can be picked with or without an install, decoded sectors arrive for any list at any time, and ``m_fill`` and ``m_inst`` are taken at will. The wrapper records the list or slot chain of every node in use and its place, counted from the end of the list, where the node that points to itself has place 0. A node is then free exactly when it is in no list, no chain and not in the pick register, and the places make each list one chain without a cycle from its head, so a walk meets every node of its chain once and no node of another.

===================== =========================================================================
Assertion             Statement
===================== =========================================================================
nodes_partitioned     Every node is in exactly one of the free vector, the pick register, and
                      one list or slot chain
add_takes_free        An add takes the pick register, which holds a node in no list or chain
walk_own_chain        A walk gives back a node of a chain held by the walking slot
detach_to_slot        Detaching a line with a non-empty list always opens a line slot
slot_kept             A slot is released only when none of its chains holds a node
busy_in_ring          Every busy line slot lies in ring order from the oldest slot up to the
                      slot of the next allocation
oldest_busy           The oldest slot is busy whenever any slot is
inst_in_busy          A slot with an install to make is busy
inst_choice_oldest    The registered install choice names the oldest busy slot with an
                      install
inst_choice_entry     The entry and line at the install port are those of the chosen slot
inst_choice_valid     The install port is valid exactly when the chosen slot has both
                      sectors loaded and neither failed
inst_choice_drop      The install is dropped exactly when the chosen slot has both sectors
                      loaded and one failed
lists_linked          Helper: the successor of a node in use is in the same list at the next
                      lower place, and a node that points to itself has place 0
places_distinct       Helper: no two nodes of one list share a place, and every place is below
                      the number of nodes in the list
members_reachable     Helper: a node in use belongs to a non-empty list, or to a chain of a
                      busy slot, whose head is in the same list at a place no lower
heads_in_list         Helper: the head of every non-empty list and chain is a node of it
===================== =========================================================================

============================ ============================================================
Assumption                   Reason
============================ ============================================================
A node for every add         ``ctc_mshr`` adds only while ``node_available`` is set, because
                             the pool holds as many nodes as the L1s hold sector misses
                             (checked in simulation by ``pool_never_empty_on_add``)
A merge names its own list   On a merge ``s2_entry`` is the matched entry, so ``merge_list``
                             equals ``add_list``
An allocation finds its list An add without a merge goes to an empty list (checked in
empty                        simulation by ``alloc_lists_empty``)
============================ ============================================================

The invariants name no size, but the induction step grows quickly with the pool. At 2 entries and 8 nodes it passes in about a minute of CPU time (``make formal-ctc_mshr-pool``, see Results). At 2 entries and 16 nodes it was stopped without a result after about 2 minutes of CPU time, and at 4 entries and 16 nodes after about 4 minutes, at load averages of 30 to 57. The job therefore runs at 8 nodes, below the 16 and 32 nodes of the other MSHR jobs, and the larger pools are covered only by the BMC of ``ctc_mshr-targets`` and by simulation.

Two faults were planted one at a time in a copy of ``ctc_mshr_targets.v``, each a change of one line, and the wrapper was run as a BMC of 6 clocks. With the bit of the picked node no longer cleared in ``free_next``, ``nodes_partitioned`` fails 2 clocks after reset. With the new node no longer passed to ``detach_head`` of list 0 when an add meets the detach of its list, ``members_reachable`` fails 3 clocks after reset. Neither fault was run against the induction or in simulation.

Compressed descriptors
----------------------

Compressed misses, metadata hits with every code, metadata misses, joins to a metadata line in flight, metadata read errors and reserved codes all reach the MSHR jobs. The merging properties therefore hold for an entry that waits on its metadata code, and the release properties for an ID that carries a metadata read and a tile read. Every property also holds on the traces in which a constant tile issues no tile read and in which an entry fails and is released. Apart from ``place_has_reader`` and ``waiter_has_place`` (see Translation inputs), simulation alone covers the properties of ``ctc_mshr_meta`` itself (a metadata place is released only after its data, its install and every waiting or matching miss, and a waiting entry takes its code from the right line), the decoded data, and the drop of an install after a decode error, which the cut line service does not show.

Translation inputs
------------------

Every MSHR job drives ``s_fault_valid``, ``s_fault_id`` and ``id_hold`` from free inputs. The wrapper follows the reads of each ID at the ports as for the beats, and tells the metadata read from the tile read by ``m_rd_meta``. A fault ends the tile read in the wrapper's count, as it does in ``read_count`` of the entry.

======================= ===================================================================
Assumption              Reason
======================= ===================================================================
Fault of a held read    A fault names an ID whose tile read has been issued, has not ended
                        and has returned no beat, because the translation unit fails only
                        a read that it still holds. The fault ends the read, so each tile
                        read faults at most once. A beat of the same ID in the clock of the
                        fault is a metadata beat
Hold of an ID in use    A bit of ``id_hold`` rises only while the tile read of its ID is
                        open or in the clock after it ended, because a walk starts only from
                        a tile read held in the translation unit. Once set, the bit may stay
                        set for any time, and it need not fall
======================= ===================================================================

``ctc_mshr-release`` proves the following by induction at 4 entries, and ``ctc_mshr-targets`` checks ``fault_fill_error`` by its BMC of 11 clocks.

====================== =========================================================================
Assertion              Statement
====================== =========================================================================
fault_fill_error       A target that waits in a list or chain of its entry when the entry's
                       tile read faults, or that is added in that clock, is served on
                       ``m_fill`` with ``CTC_FILL_ERROR`` set
fault_before_install   A tile read faults only when no install of its entry has been taken
                       since the entry was allocated
fault_installs_nothing No install is taken for an entry whose tile read has faulted, until the
                       entry is allocated again
hold_not_allocated     An allocation never takes an entry whose ``id_hold`` bit is set
place_has_reader       A metadata place in use whose line has not arrived has an owner in use
                       whose metadata read is queued or open, or whose beat is in the answer
                       register of ``ctc_mshr_meta``
hold_in_use            Helper: every entry whose ``id_hold`` bit is set is valid
tile_before_install    Helper: an entry with its tile read queued or open has not finished a
                       read, taken an install or faulted, a faulted entry is failed, and the
                       entry in the resolve stage has none of these and, if compressed, no
                       code yet
answers_in_use         Helper: the answer and resolve registers of ``ctc_mshr_meta`` name valid
                       entries other than the one in the resolve stage, and only valid entries
                       wait on a place
waiter_has_place       Helper: an entry that waits on a place, or joins one in the resolve
                       stage, names a place in use
====================== =========================================================================

``reads_consistent`` also requires the wrapper's open metadata read of each ID to be the one that ``ctc_mshr_meta`` has issued and not yet received.

A walk of the line service in the clock of the fault still sees the entry unfailed, so the target it loads keeps what the line served, as with a constant code. ``fault_fill_error`` therefore follows the targets still waiting after that clock. With ``fill_once`` and the other target assertions it shows that every waiting target of a faulted read leaves exactly once, with an error, within the bound. Installs are checked where the line service takes them (``pick_inst_taken``), because the release job cuts the service. ``ctc_mshr-pool`` proves that the install port offers only an install that a line slot took (``inst_in_busy``, ``inst_choice_entry``), so a faulted read installs nothing at the port either. A port form in the target BMC would be vacuous, because no install reaches ``m_inst`` within 11 clocks (a tile of 8 beats must arrive first).

A bit of ``id_hold`` set for a free entry could meet an allocation of that entry, and the assumption excludes this as the contract of the translation unit does. Within it, an entry whose bit is set has an open tile read or is not released, so it stays valid and the allocation, which takes only a free entry, never reaches it.

The fault ends only the tile read, and the entry is released only after every beat under its ID (``free_after_beats``). ``place_has_reader`` and ``waiter_has_place`` together show that an entry waiting on the metadata line of a faulted entry always has that line's read still to come, so the fault never leaves it waiting on a line that will not arrive. Only the install of the line (``m_meta_inst``) is visible at the ports. That the beat arrives and that each waiting entry then takes its code are liveness properties and are not proved. The hold and metadata properties need the read helpers of the release job, so they run at 4 entries only.

A copy of the wrapper with cover statements, outside ``make formal``, reached the following. In the release wrapper a fault came at step 6, a fault with the metadata read of its ID still open at step 7, a fault of an owner whose place had an entry waiting at step 7, the install of that owner's line on ``m_meta_inst`` at step 8, and the waiting entry taking its code at step 9. In the target wrapper a fault came at step 6 and a target that waited on it was served at step 9.

L2 tag forwarding
-----------------

The job instantiates ``ctc_l2_tag`` with its arrays and data banks and reads the stage registers and arrays of its tag pipeline (``u_pipe``). All inputs are free, and nothing is assumed beyond the first reset.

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
queue_bound           Helper: the queue holds at most 64 quads
queue_room            Helper: the queue is ready for a push only while it holds fewer than 64
                      quads
head_in_queue         Helper: the head register holds a quad only when the queue is not empty
slots_bound           Helper: at most two response slots are in use
slots_flags           Helper: the valid and full flags and the write slot of the output stage
                      agree with the number of slots in use
watched_seen          Helper: the marked quad is answered only after it has been pushed
watched_ahead         Helper: while the marked quad is pushed and not yet answered, the quads
                      ahead of it are fewer than the quads in flight
head_copy, pass_mark, Helper: the mark in the head register, the pass register, the data stage
data_mark,            and both response slots follows the same numbering
oldest_slot_mark,
second_slot_mark
===================== =========================================================================

Because the marked quad is any quad and the mark is data that the unit only copies, the proof shows for every quad that it leaves in push order, exactly once. Fills, line and miss allocations and response backpressure are free inputs without assumptions.

Planted faults
--------------

Each proof was run once on a copy of the sources under ``build/formal`` with one line changed. A BMC of the same wrapper from reset then finds a trace at the step given. Where a helper assertion failed first, the BMC was repeated with the helpers left out so that the trace breaks the property itself, except for the L2 job, whose first 128 clocks are the init walk and whose BMC took 19 minutes. The faults of the scrubber's safety job were run through its induction only, and the row names the assertion that failed first. No BMC trace was produced for them. The faults of the translation jobs were run on copies outside the repository, each against the job named in its row. Those of ``ctc_l2_xlate-safety`` were run through its induction at the size of the job, and the row names every assertion that failed in the induction step. They were run on the wrapper of ``02d4fe3``, which still limited reads on ``s_rd`` to 2 beats. A step that fails under that assumption also fails without it. The micro-TLB fault was also run as a BMC of 14 clocks, at the size of the reach task and with the helpers left out.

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
mshr-targets   ctc_mshr.v               a fault no longer sets ``failed_reg``                BMC trace breaks fault_fill_error
                                                                                             at step 10
mshr-release   ctc_mshr.v               ``!failed_reg[i/2]`` dropped from ``inst_ready``     induction fails, BMC trace breaks
                                                                                             fault_installs_nothing at step 8
mshr-release   ctc_mshr.v               the read count dropped from ``data_complete`` of a   induction fails at
                                        constant tile                                        tile_before_install, BMC trace
                                                                                             breaks fault_before_install at
                                                                                             step 9
mshr-release   ctc_mshr.v               ``!id_hold[i]`` dropped from ``freeable``            induction fails at hold_in_use,
                                                                                             BMC trace breaks
                                                                                             hold_not_allocated at step 9
mshr-release   ctc_mshr.v               a fault lowers the read count by two                 induction fails at
                                                                                             free_after_beats, BMC trace
                                                                                             breaks place_has_reader at step 9
l2_tag         ctc_l2_tag_pipe.v        ``r_forward`` tied to 0                              induction fails, BMC trace breaks
                                                                                             read_stage_current at step 131
l1_data        ctc_l1_data_rob.v        ``fetch_ptr`` no longer advances past the head       induction fails, BMC trace breaks
                                                                                             response_in_order at step 8
scrubber       ctc_scrubber.v           ``check_aliases`` tied to 0                          induction fails at
                                                                                             clear_does_not_alias
scrubber       ctc_scrubber.v           the walk sets ``o`` to ``c`` instead of ``s``        induction fails at l1_resident
scrubber       ctc_scrubber.v           a held write released once ``pending_version``       induction fails at held_closed
                                        leaves the interval instead of once ``o`` equals
                                        ``c``
scrubber       ctc_scrubber.v           the sweep compares an L1 line with ``o`` instead of  induction fails at l1_swept
                                        ``c``
bound          ctc_scrubber_props.sv    hold limit lowered from 38 to 30 clocks              BMC trace breaks held_released
                                                                                             at step 52
xlate-merge    ctc_l2_xlate_walk.v      ``look_match[1]`` tied to 0                          induction fails at miss_joins,
                                                                                             job undecided
xlate-safety   ctc_l2_xlate.v           ``read_take`` dropped from ``own_use_reg``           induction fails at ports_shared
xlate-safety   ctc_l2_xlate.v           a lookup from the go set takes ``s_rd_ctx`` into     induction fails at
                                        ``stage_ctx_reg``                                    stage_contents, tile_held,
                                                                                             tile_page
xlate-safety   ctc_l2_xlate.v           ``go_reg`` kept when its read is taken               induction fails at held_states
xlate-safety   ctc_l2_xlate.v           the park RAM written only for 1-beat reads           induction fails at held_fields
xlate-safety   ctc_l2_xlate.v           every tile read taken as a held read, also with      induction fails at id_lifetime
                                        translation off
xlate-safety   ctc_l2_xlate.v           ``wait_slot_reg`` set only when the read starts a    induction fails at wait_on_page,
                                        walk, not when it joins one                          waiter_has_walk
xlate-safety   ctc_l2_xlate.v           a walk read sent with the length of the lookup stage induction fails at
                                                                                             reads_in_order
xlate-safety   ctc_l2_xlate.v           ``!read_wait[i]`` dropped from ``go_request``        induction fails at slot_owner,
                                                                                             stage_contents
xlate-safety   ctc_l2_xlate.v           ``read_wait`` dropped from ``id_hold``               induction fails at
                                                                                             hold_covers_walks
xlate-safety   ctc_l2_xlate.v           a walk answer with a fault also releases its waiters induction fails at held_states,
                                        (``go_next`` without ``!done_fault``)                one_state, wait_ends
xlate-safety   ctc_l2_xlate.v           a reported failure stays in ``fail_reg``             induction fails at held_states
xlate-safety   ctc_l2_xlate_track.v     ``ahead`` set by a walk read even when the read      induction fails at beats_tracked
                                        ahead of it ends in that clock
xlate-safety   ctc_l2_xlate_track.v     ``!ahead_reg[s_beat_id]`` dropped from ``walk_beat`` induction fails at
                                                                                             other_beat_passed
xlate-safety   ctc_l2_xlate_queue.v     the successor link written at the head instead of    induction fails at queue_links
                                        the tail
xlate-safety   ctc_l2_xlate_queue.v     ``nonempty`` cleared by every pop                    induction fails at
                                                                                             queue_length_kept
xlate-safety   ctc_l2_xlate_walk.v      a read that starts a walk waits on slot 0 whatever   induction fails at slot_owner,
                                        slot it starts                                       wait_on_page
xlate-safety   ctc_l2_xlate_walk.v      a slot waits for its beat once picked, whether or    induction fails at
                                        not its read is sent                                 slot_read_out, beats_tracked
xlate-safety   ctc_l2_xlate_walk.v      ``younger`` set without the ID compare               induction fails at slot_siblings
xlate-safety   ctc_l2_xlate_walk.v      the level-2 address indexed by ``VA[29:20]``         induction fails at slot_chosen
xlate-safety   ctc_l2_xlate_walk.v      level-1 and level-2 word selects swapped in          induction fails at
                                        ``beat_word``                                        level1_cached, slot_chosen
xlate-safety   ctc_l2_xlate_walk.v      the installed page taken from entry bits 35:12       induction fails at tlb_chosen
xlate-safety   ctc_l2_xlate_walk.v      the level-1 tag taken from ``VA[27:16]``             induction fails at level1_cached
xlate-safety   ctc_l2_xlate_walk.v      the cached level-1 entries not dropped by an         induction fails at level1_cached
                                        invalidation
xlate-safety   ctc_l2_xlate_walk.v      a walk read charged to the context of the slot's low induction fails at
                                        bit                                                  walk_while_held
xlate-safety   ctc_l2_xlate_walk.v      ``look_match[1]`` tied to 0                          induction fails at miss_joins
xlate-safety   ctc_l2_xlate_tlb.v       the micro-TLB entries not dropped by an invalidation induction fails at tile_page,
                                                                                             tlb_chosen, BMC trace without
                                                                                             the helpers breaks tile_page at
                                                                                             step 11
============== ======================== ==================================================== ================================

The four faults of the release job were each run against its induction and a BMC of the same wrapper to 14 clocks, and the fault of the target job against its BMC of 11 clocks. Where another assertion failed first in the BMC, every assertion but the one named was left out of the copy of the wrapper, so that the trace breaks the property itself. The L2 fault was first planted in ``ctc_l2_tag.v``. After the tag pipeline moved into ``ctc_l2_tag_pipe.v``, its induction was run again with the fault there and failed at read_stage_current, and its BMC was not repeated.

Version aliasing rule
---------------------

The job instantiates ``ctc_scrubber`` with 4 slots, 3-bit versions, one L1, one slice, a sweep of 4 indices and a gap of 3 clocks, so that a version value is reused after eight commits. A pass at full rate takes 11 clocks when the slice takes every step as it is offered, and 15 clocks when it refuses every step once. The wrapper stands in for the descriptor table, one L1 line and one L2 line per slot, and the misses of each epoch.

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

``SCRUB_RATE`` is free in every clock within 1 to 256. In the safety task the slice's ``s_slice_sweep_ready`` is a free input, so a step may wait any number of clocks. In the bound task the slice refuses every step in the clock it is first offered and takes it in the next, which is the most that the L2 tag pipeline and the metadata cache leave to lookups when no install competes. A reset may come at any clock and clears the wrapper's lines and table as the block's reset would.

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
held_released         A write is held at most 38 clocks, not counting clocks in which a miss of
                      the old epoch is pending
===================== =========================================================================

The bound of 38 clocks is two passes of 15 clocks plus 8 clocks for the check and the release. It follows the rule that gives the 10,264 clocks of the interface specification at the shipped size, where a pass takes at most 5,128 clocks.

``ctc_scrubber-safety`` proves the first four assertions by k-induction with a depth of 3, for every reachable state and without a bound. The wrapper states helper invariants for it, each checked with the properties:

==================================== ========================================================
Helpers                              Statement
==================================== ========================================================
one_operation, record_forwarded      At most one operation is in the record stage, and the
                                     record it sees equals the RAM word of its slot
quiet_in_init, cleared_in_init,      During the init walk no write, check or commit is in
lines_clear_in_init                  progress, the slots already walked are zero, and no line
                                     is valid
snapshot_inside                      For a used slot, ``s`` lies in the interval from ``o`` to
                                     ``c``
table_does_not_alias,                The table's version of a used slot never aliases its
table_is_record, shadow_is_table,    record. Without a commit in flight the table, the record,
shadow_known                         the slice shadow and the committed flags agree
pending_copies, applied_*,           The write in flight, its commit waiting for the port and
waiting_*, committing_*,             the commit in the record stage carry the table's version,
commit_before_next, old_is_record    the shadow follows the table 4 clocks after the apply,
                                     and a commit reaches the record before the next one is
                                     reported
no_commit_in_check, check_reading,   The check of a write reads the pending slot and version,
held_copy, clear_does_not_alias,     a held write's copy of ``o`` and ``c`` equals its record,
held_seen_state                      and a write found clear does not alias its record, with
                                     ``o`` equal to ``c`` if it was held
phase_known, write_state_known,      No state register holds an unused code. The walk visits
gap_index, pass_index,               the slots in order, a sweep offer and an
walk_in_order, walk_drained,         L1 request carry the last index taken, and the sweep
walk_last_clear, gap_count,          pipelines of the L1 and the slice are empty at the start
gap_no_request, gap_late,            of a sweep and, except for the last step's clear, at the
offer_latest, request_latest,        start of a walk
sweep_starts_drained
\*_lines, \*_slot                    The L1 pipeline stages carry lines and slots of the
                                     reduced size
l1_resident, l2_resident             Every valid line lies in the interval from ``o`` to ``c``
                                     of a used slot, or carries the table's version while that
                                     version's commit is in flight
l1_swept, l2_swept, busy_not_walked  A line that the sweep of the current pass has compared,
                                     and whose slot has not been walked since, lies in the
                                     interval from ``s`` to ``c``. A line is in a sweep
                                     pipeline only between its step and the next walk
answer_has_line, compare_has_line,   A line outside the interval from ``s`` to ``c`` that is
clear_has_line                       in the L1 sweep pipeline is the one the answer captured,
                                     so its invalidate names its version
==================================== ========================================================

The residency rule rests on ``l1_swept`` and ``l2_swept``. A walk moves ``o`` to ``s``, so it needs every line of the slot to lie between ``s`` and ``c``, which the sweep of the pass has made true and which later commits and installs keep. Before these helpers were written both rules were checked by BMC to 30 clocks, about two passes. The proof holds for the reduced size only. It has one L1 and one slice with one line per slot, and an L1 line of the old version is created only between the apply of a write and its commit, so misses that return later under the old epoch are covered by the release rule and not by this proof.

``ctc_scrubber-bound`` checks ``held_released`` alone by BMC to a depth of 70 clocks from the first reset, so a hold that starts in any of the first 31 clocks is followed past its limit of 38 clocks. With a limit of 30 the BMC finds a longer hold at step 52, and with a limit of 34 it finds none, so the longest hold that it reaches lasts 31 to 34 clocks. With the slice refusing every step once, that covers a write held in any phase of the first two passes. It leaves out holds that start later, and stalls of the slice beyond one clock per step, which are install clocks that the bound does not count.

Address translation
-------------------

The job instantiates ``ctc_l2_xlate`` with its micro-TLB, walk slots, slot queue and read tracking at the size given under Sizes. The wrapper plays the MSHR file on ``s_rd``, the memory port on ``m_rd`` and ``s_beat``, and the control block on the configuration and invalidation inputs. ``m_rd_ready``, ``enable`` and the time of every beat are free, so a queue may stay full and a read may return at any later clock. Every read is followed at the ports, in issue order per ID, from ``m_rd`` to the beat with ``s_beat_last``, and it is marked as a walk read when the walk pick of the unit drives ``m_rd``. A tile read taken with translation on is held from ``s_rd`` until it leaves on ``m_rd`` or on ``m_fault``.

One context and one virtual page are chosen freely in the first clock and then held. The context's table base and the two page table entries of the page are chosen in the first clock and again in every clock of an invalidation that names the context. Until the next such clock, memory holds the chosen level-1 entry at the address given by the table base and the page, and the chosen level-2 entry at the address given by that level-1 entry and the page. A walk read sent before the invalidation, or in its clock, may be answered with any data after it. Every other word of memory is free and may differ from one read to the next. Either entry may be invalid, and any walk read may be answered with an error.

=================== =========================================================================
Assertion           Statement
=================== =========================================================================
walk_unique         No two walk slots of one context that are busy and not discarded walk the
                    same page
miss_joins          A micro-TLB miss on a page that a live slot of its context walks starts
                    no walk and does not queue for a slot. It waits on that slot, or takes
                    the walk's answer if it arrives in the same clock
one_source          At most one of a pass-through read, a tile read and a walk read drives
                    ``m_rd`` in a clock
passed_through      A read on ``s_rd`` that is not held leaves on ``m_rd`` in the same clock
                    with every field unchanged
accept_free         A tile read is held only for an ID with no tile read held
tile_held           A tile read leaves on ``m_rd`` only while held, with its ID and context
fault_held          ``m_fault`` names a held read, never one that leaves on ``m_rd`` in the
                    same clock
walk_while_held     A walk read is sent only under the ID of a held read of its context
waiter_has_walk     A read that waits on a walk names a slot of its own context that is busy
                    and not discarded
one_state           A held read is at most one of released, waiting and failed
wait_ends           A wait ends with the read either released or failed
state_held          A read that is released, waiting or failed is held
walk_beat_absorbed  A beat of a walk read never reaches ``m_beat`` and is the last beat of
                    its read
other_beat_passed   Every other beat reaches ``m_beat`` in the same clock with its ID and
                    last flag
hold_covers_walks   ``id_hold`` is set for every ID with a walk read queued in a slot or
                    outstanding at the ports
tile_page           A tile read of the chosen context and page that leaves with translation
                    on carries its length and ``{page, VA[15:0]}`` from the level-2 entry
                    chosen at the last invalidation of the context, and both entries
                    chosen then are valid
tile_untranslated   A tile read that leaves with translation off for its context carries its
                    virtual address
read_room           Helper: no ID has more than the 4 reads that the wrapper follows
ports_shared        Helper: a read in the lookup stage and a picked walk read were chosen a
                    clock earlier, when ``s_rd_ready`` was withheld, never both, and no
                    context's slot queue is pushed and popped in one clock
stage_contents      Helper: the lookup stage holds its read's context, tile address and
                    length, in the stage registers or the park RAM's read register, and
                    its ID has no walk read still to send
held_states         Helper: a held read is in exactly one of the lookup stage, the go set,
                    a wait, the slot queue, the failed set and the ``m_fault`` register,
                    and a read that is not held is in none of them. Only a read in the go
                    set or the stage carries the priority of a popped read
held_fields         Helper: the context register and the park RAM entry of a held read
                    match the read, whose address bits 7:0 are zero
id_lifetime         Helper: a held read's ID has taken its tile read and not sent it, an ID
                    whose tile read was sent has no walk read left to send, and an ID
                    without a tile read has at most one read in flight
wait_on_page        Helper: a waiting read names a live slot of its context that walks
                    its page
reads_in_order      Helper: the reads in flight under an ID are at most a metadata read, a
                    walk read and a tile read, in that order, a walk read is 1 beat long,
                    and the beats counted for the oldest read do not exceed its length
beats_tracked       Helper: ``walk_out``, ``ahead`` and the pass-through count of
                    ``ctc_l2_xlate_track`` agree with the reads in flight, and a walk read
                    is in flight under an ID exactly when a slot with that ID waits for
                    its beat
queue_links         Helper: every queued read has a place of its own below the length of
                    its context's queue, and the head, tail and successor links of
                    ``ctc_l2_xlate_queue`` follow the places
queue_length_kept   Helper: each context's queue length counts its queued reads, and
                    ``nonempty`` is set exactly when it is not zero
slot_owner          Helper: a busy slot belongs to the current lifetime and context of its
                    ID, the read that started a live slot waits on it, and the read of a
                    discarded slot with a read still to send is in the go set
slot_read_out       Helper: a slot that waits for its beat has a walk read in flight
slot_siblings       Helper: two busy slots with one ID are the two slots of one context,
                    the older is discarded, and the younger is marked ``younger`` and has
                    not sent its read
slot_chosen         Helper: a live slot of the chosen context that reads the chosen
                    level-1 entry or the chosen page's level-2 entry holds that entry's
                    address, and its read in flight is marked as a read of that entry
tlb_chosen          Helper: a valid micro-TLB entry of the chosen context for the chosen
                    page holds the chosen page, both chosen entries are valid, and every
                    victim pointer names a way that exists
level1_cached       Helper: when the cached level-1 entry of the chosen context covers the
                    chosen page, it holds the chosen level-2 table base and the chosen
                    level-1 entry is valid
=================== =========================================================================

Together ``accept_free``, ``tile_held`` and ``fault_held`` show that a held read leaves at most once, as a read or as a failure, and ``wait_ends`` and ``one_state`` that a wait ends in exactly one of the two. That a wait ends at all is a liveness property and is not proved. ``waiter_has_walk`` shows the safety part of it: a waiting read always names a live walk, whose answer releases or fails it. ``tile_page`` applies to reads that hit the micro-TLB as well as to reads released by a walk, whether the walk reads the level-1 entry or takes it from its cache. Because the entries are chosen again at every invalidation, it also shows that no translation installed before an invalidation, and no answer to a walk read sent before it, is used after it. A read that leaves in the clock of the invalidation still uses the old translation, which the invalidation's drain waits for.

A discarded walk may still have its read to send, and its read then stays in the go set until the walk read has left, because ``go_request`` excludes IDs with a walk read waiting. ``walk_while_held`` therefore holds also for discarded walks, and only the beat of a walk read can return after its read has ended.

======================= ===================================================================
Assumption              Reason
======================= ===================================================================
Ready of its context    ``s_rd`` shows a read only while ``s_rd_ready`` of its context is
                        set
ID lifetime             An ID carries at most one metadata read and then at most one tile
                        read. The MSHR file frees it, at a free input, only when every read
                        under it has returned, its tile read is no longer held and
                        ``id_hold`` is clear
Read shape              A tile read has address bits 7:0 zero. A read on ``s_rd`` may have
                        any length
Memory order            A beat names an ID with a read open, reads of one ID return in issue
                        order, and the last beat completes the read's length. Beats of
                        different IDs interleave freely
Invalidation            One pulse at a time until ``inval_done``. A context's enable and
                        table base change only in the clock of a pulse that names it
Page table              The chosen entries as above
======================= ===================================================================

``ctc_l2_xlate-merge`` proves ``walk_unique`` and ``miss_joins`` by k-induction with a depth of 1 and needs no helper, because a slot's page changes only when a walk starts, which requires that no live slot of the context walks that page, and a discarded slot never becomes live again. ``ctc_l2_xlate-safety`` proves every assertion of the table, these two included, by k-induction with a depth of 1, for every reachable state and without a bound. The helpers tie the wrapper's copies (the reads in flight under each ID, the held reads, the places in the slot queue and the chosen entries) to the registers of the unit, the park RAM and the micro-TLB, so that all of them hold in a clock whenever all held in the clock before. The same wrapper also passed on ``9e7f125`` in two runs outside ``make formal``, at 4 IDs in 11 seconds of CPU time, and at 4 contexts and 4 IDs in 53 seconds, with ``CTC_CTX_W`` set to 2 in ``formal/ctc_l2_xlate_ctx.vh`` and ``NUM_CTX`` to 4. Both kept 8 micro-TLB ways per context. The job itself runs at 2 contexts and 8 IDs.

``ctc_l2_xlate-reach`` runs the same wrapper in cover mode to 14 clocks and fails unless every trace below is reached. This shows that the assumptions admit the cases that the assertions are about, so the proof does not hold for want of them.

=================== ====== ================================================================
Cover               Step   Trace
=================== ====== ================================================================
waiter_discarded    4      An invalidation discards a walk that a read waits on
miss_joined         5      A miss joins a walk in flight and waits on it
level2_answer       6      A walk read of the chosen level-2 entry is answered without error
waits_for_slot      7      A miss finds both slots of its context busy and queues
beat_ahead_of_walk  7      A metadata beat passes while a walk read under its ID is out
waiter_failed       8      A read fails on ``m_fault``
entry_replaced      9      A walk answer replaces a valid micro-TLB entry of its context
released_page_left  11     A read released by a walk leaves with the chosen page
queued_read_walks   11     A read that queued for a slot starts its own walk
=================== ====== ================================================================

The three jobs passed on ``9e7f125``, one after another with ``make formal-ctc_l2_xlate-<task>`` on cores 2 to 7 of an 8-core machine at a load average of about 19, while other proofs ran beside them. They passed again on ``c553947``, whose RTL looks up again a read that is in the lookup stage in the clock of an invalidation of its context, in 583 s (safety), 158 s (reach) and 5 s (merge) of wall clock at a load average of about 17.

=================== ========== ======= ====== ======
Job                 Mode       Result  CPU s  Wall s
=================== ========== ======= ====== ======
ctc_l2_xlate-safety induction  pass    95     101
ctc_l2_xlate-reach  cover 14   pass    60     65
ctc_l2_xlate-merge  induction  pass    2      4
=================== ========== ======= ====== ======

Concurrent forms
----------------

Every assertion of the wrappers has a simulation form in the bound checkers of ``dv/checkers``, checked by every Verilator test that compiles the checker, or is listed below as having none. The checkers follow every entry, target, quad and line where a wrapper follows one chosen freely, and they compare against their own copies of the arrays instead of reading the RAMs.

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
stage_contexts                     none                                              holds by construction at the
                                                                                     shipped size, where the 3-bit
                                                                                     field names the 8 contexts
used_matches_entries               ``ctc_mshr_chk.used_matches_entries``             for every context, against the
                                                                                     context that the checker records
                                                                                     at each allocation
alloc_permitted                    ``ctc_mshr_chk.alloc_permitted``
release_held                       ``ctc_mshr_chk.release_held``                     against the context recorded at
                                                                                     allocation
reads_consistent                   ``ctc_mshr_chk.reads_consistent``,                for every entry, and for the
                                   ``push_idle_entry``                               resolve stage only in a clock
                                                                                     that pushes (``r_push``). The
                                                                                     read lengths of the wrapper's
                                                                                     memory and the metadata unit's
                                                                                     own resolve stage are left out
queues_consistent                  ``ctc_mshr_chk.read_queue_order``,                keeps a queue per context, pushed
                                   ``read_queue_members``,                           on ``r_push`` and popped by each
                                   ``read_queue_room``                               tile read, and requires every read
                                                                                     to name the front of its
                                                                                     context's queue and the queued
                                                                                     entries to be those with
                                                                                     ``read_queued`` set. The links of
                                                                                     the RTL queues are not read
entry_kept                         ``ctc_mshr_chk.free_after_targets``
node_kept, walk_once,               ``ctc_mshr_service_chk.add_takes_free``,          for every node
walk_own_slot                      ``walk_own_chain``
detach_to_slot                     ``ctc_mshr_service_chk.detach_to_slot``
slot_kept                          ``ctc_mshr_service_chk.slot_kept``                for every slot
fill_holds_target                  none                                              internal to the line service,
                                                                                     ``targets_conserved`` and
                                                                                     ``fill_once`` check its outcome
nodes_partitioned, add_takes_free, ``ctc_mshr_service_chk``, same names
walk_own_chain, lists_linked,
members_reachable, heads_in_list
places_distinct                    ``ctc_mshr_service_chk.heads_in_list``            counts the nodes of each list
                                                                                     against the place of its head,
                                                                                     which with ``lists_linked``
                                                                                     gives distinct places
installs_match_port                ``ctc_l2_tag_chk.inst_done_matched``,             counts installs, does not
                                   ``ctc_mshr_chk.inst_done_expected``               split them by entry
fault_fill_error                   ``ctc_mshr_chk.fault_fill_error``                 for every target, marked in the
                                                                                     clock after the fault unless it
                                                                                     is then on ``m_fill``
fault_before_install               ``ctc_mshr_chk.fault_before_install``             installs offered at ``m_inst``
                                                                                     instead of taken by a line slot
fault_installs_nothing             ``ctc_mshr_chk.fault_installs_nothing``           as above
hold_not_allocated, hold_in_use    ``ctc_mshr_chk.free_without_hold``                the release side only. The
                                                                                     testbench of ``mshr-smoke`` sets
                                                                                     every bit of ``id_hold`` before
                                                                                     the misses of its fault case,
                                                                                     which the contract does not allow
place_has_reader                   ``ctc_mshr_meta_chk.place_has_reader``            any owner, valid or not
waiter_has_place                   ``ctc_mshr_meta_chk.waiter_has_slot``,
                                   ``join_live_slot``
tile_before_install,               none                                              relate the entry to the wrapper's
answers_in_use                                                                       record of installs and faults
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
quads_counted                      ``ctc_l1_data_chk.quads_counted``
queue_bound                        ``ctc_l1_data_chk.rob_count_bound``
queue_room                         ``ctc_l1_data_chk.no_push_when_full``
queue_pointers                     ``ctc_l1_data_chk.queue_pointers``
head_in_queue                      ``ctc_l1_data_chk.head_in_queue``
next_in_queue                      ``ctc_l1_data_chk.rob_copies_queued``
next_copy                          none                                              compares a register with the
                                                                                     queue storage, which the
                                                                                     checker does not read
slots_bound                        ``ctc_l1_data_chk.slots_bound``
slots_flags                        ``ctc_l1_data_chk.slots_flags``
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
held_released                      ``ctc_scrubber_chk.hold_bound``                   10,264 clocks at the shipped size
one_operation, walk_in_order,      ``ctc_scrubber_chk``, same names                  ``pass_index`` has none, because
check_reading, no_commit_in_check,                                                   the checker does not know the slot
phase_known, gap_index,                                                              count
offer_latest, walk_drained
other scrubber helpers             none                                              relate the scrubber to the
                                                                                     wrapper's table, lines and slice
                                                                                     pipeline, or read the record RAM
walk_unique, miss_joins,           ``ctc_l2_xlate_chk``, same names                  for every context and ID
one_source, waiter_has_walk,
one_state, wait_ends, state_held,
walk_beat_absorbed,
other_beat_passed, read_room
passed_through                     ``ctc_l2_xlate_chk.metadata_passes``,             compare the ID and address
                                   ``untranslated_passes``
accept_free, tile_held, fault_held ``ctc_l2_xlate_chk.accept_free``, ``issue_held``,
                                   ``fault_held``, ``fault_not_issued``
walk_while_held                    ``ctc_l2_xlate_chk.walk_read_while_held``         without the context
hold_covers_walks                  ``ctc_l2_xlate_chk.hold_in_flight``,
                                   ``hold_queued``, ``walk_read_holds``
tile_page                          ``ctc_l2_xlate_chk.release_installs``,            against the page that the last
                                   ``released_page``                                 walk of the read's page
                                                                                     installed, not against memory
tile_untranslated                  none                                              the testbench's reference checks
                                                                                     every address on ``m_rd``
ports_shared, stage_contents,      none                                              relate the unit's registers to
held_states, held_fields,                                                            the wrapper's copies of the
id_lifetime, wait_on_page,                                                           reads, the slot queue and the
reads_in_order, beats_tracked,                                                       chosen entries
queue_links, queue_length_kept,
slot_owner, slot_read_out,
slot_siblings, slot_chosen,
tlb_chosen, level1_cached
================================== ================================================= =================================

``l2_in_interval`` relates the scrubber's records to the lines of every slice, which no single checker sees. Its simulation form is therefore split. The scrubber checker requires that every slice takes each sweep index of a pass once and in order before the next walk moves ``o``, and the L2 tag checker requires that a line left valid by its sweep step carries the slice's shadow version. Together they give the property for every line that was resident when its pass began.

``ctc_l2_xlate_chk`` was run in ``make xlate-merge``, ``xlate-slots`` and ``xlate-random-plain`` on a copy of the sources with two faults planted one at a time. With ``look_match[1]`` tied to 0, ``miss_joins`` fails in xlate-random-plain, while xlate-merge and xlate-slots still pass. With bit 0 of the translated page inverted in ``stage_page``, ``released_page`` fails in xlate-merge and xlate-random-plain, where the testbench's own address check fails as well. With the new assertions the checker passed all 23 tests of ``make -j2 xlate-pass-hit ... xlate-random-stalls``.

The checker forms of the translation inputs (``ctc_mshr_chk.fault_fill_error``, ``fault_before_install`` and ``fault_installs_nothing``, and ``ctc_mshr_meta_chk.place_has_reader``) passed in ``make mshr-smoke``, ``mshr-smoke-asap7``, ``test-l2``, ``l2-slice-smoke``, ``l2-slice-errors``, ``l2-slice-compressed`` and all 70 top-level runs of ``make test``, which are every test that compiles these checkers. Two faults were planted one at a time in a copy of ``ctc_mshr.v`` and run in ``make mshr-smoke``. With a fault no longer setting ``failed_reg``, the case ``translation_fault_and_hold`` fails, and with ``!failed_reg[i/2]`` dropped from ``inst_ready``, ``random_traffic`` and ``random_compressed_traffic`` fail on install data. The new assertions stay silent under both, because the faulted tile of that case never receives data, so its targets are never answered and no install of it is offered. They have not been seen to fail.

``ctc_l2_tag_chk`` was run with a planted fault (``r_forward`` tied to 0), which ``read_stage_current``, ``compare_stage_current``, ``decide_stage_current``, ``sweep_line_current`` and ``last_write_current`` report in ``make l2-tag-smoke``. ``ctc_scrubber_chk`` was run with a pass ended one step early, which ``sweep_pass_complete`` reports in ``make scrub-smoke``. ``ctc_l1_data_chk`` was run in ``make l1-data-smoke`` with three faults planted one at a time in ``ctc_l1_data``. The full flag of the output stage set with one slot in use is reported by ``slots_flags``, a push pointer that steps by two by ``queue_pointers``, and a head register that leaves reset valid by ``head_in_queue``, ``quads_counted``, ``rob_copies_queued`` and ``rob_count_bound``.

The retry term of the crossbar bound (interface specification, Progress bound) has no formal job and is checked in simulation by two assertions of ``ctc_mshr_chk``. Under ``retry_within_parks``, the retries taken on ``m_retry`` in every interval must be at most the requests in the retry stores at its start, plus the requests parked at the decision stage in it, plus the 2 that may wait in the output queue. The store count at the start of each interval is used rather than its limit of 128. Under ``reparks_within_events``, the retries parked again at the decision stage in every interval must be at most 8 for each allocation and each limit write from two clocks before the interval to its end, plus 8 for the retries already on their way. Each assertion keeps one running value, the largest excess of any interval that ends in the current clock. Together they check ``R = S + M + 8 * (A + Q) + 10``.

A request carries no mark that tells a retry from a first lookup, so the checker tells them apart by time. A retry that misses reaches ``s_miss`` a fixed number of clocks after it is taken (4 in the slice, from issue to the miss output of the tag pipeline) and the decision stage two clocks later. The tag pipeline issues one lookup per clock, so no other request can hold that place, and ``retry_loop_latency`` checks that the request on ``s_miss`` at that time carries the retry's target. The testbench of ``mshr-smoke`` models the tag pipeline with 8 clocks and defines ``CTC_MSHR_RETRY_LOOP`` as 8. Its loop holds 12 retries instead of 8, so there the allowance per event and the start term are 12. A limit write is seen as a change of one QUOTA or FLOOR field at the slice inputs. A write of the value already in force is not counted, which makes the checked bound tighter than the stated one, because such a write changes no permission.

The faults below were planted one at a time in a copy of the sources, each a change of one line of the RTL, and run in ``make mshr-smoke``. Each of ``floor_reachable``, ``quota_held``, ``permission_kept``, ``entries_conserved``, ``reset_state``, ``match_complete``, ``match_sound``, ``merge_taken``, ``merge_into_key``, ``visible_by_alloc``, ``key_by_alloc``, ``installs_bounded``, ``read_open_matches``, ``fill_once``, ``retry_once``, ``add_once``, ``used_matches_entries``, ``alloc_permitted``, ``release_held``, ``reads_consistent``, ``push_idle_entry``, ``read_queue_order``, ``retry_within_parks`` and ``reparks_within_events`` failed under at least one of them. In two rows the assertion that fails first under the fault was turned off in the copy, as the table says, so that the one behind it could be seen to fail. The metadata cache checker holds the sweep rule of the L2 tag checker for metadata lines (``ctc_meta_cache_chk.sweep_leaves_current_lines``). It leaves out a line installed under an old version in the clock before the step, unless a broadcast of its slot arrives in the install clock, because that step takes the line's own version for the shadow and the MSHR file never sends such an install. It was run the same way in ``make meta-cache-smoke``.

================= ============================================== =====================================================
File              Change                                         Assertions that failed
================= ============================================== =====================================================
ctc_mshr_cam.v    ``forward_hit`` tied to 0                      ``match_complete``, ``merge_taken``,
                                                                 ``merge_into_key``, ``unique_key``, ``single_match``
ctc_mshr.v        ``s2_match_live`` without the mask of visible  ``match_sound``, ``merge_into_key``,
                  entries                                        ``alloc_lists_empty``, ``targets_conserved``
ctc_mshr.v        ``failed_reg`` takes ``meta_fail`` alone and   ``visible_by_alloc``, ``installs_bounded``
                  drops earlier failures
ctc_mshr.v        the entry key written on every add instead of  ``key_by_alloc``
                  every allocation
ctc_mshr.v        ``freeable`` without the ``inst_busy_reg``     ``installs_bounded``, ``visible_by_alloc``,
                  term                                           ``free_after_targets``, ``free_invisible``
ctc_mshr.v        the last beat sets ``read_busy_reg`` instead   ``read_open_matches``, ``free_after_reads``,
                  of clearing it                                 ``id_not_reissued``, ``reads_consistent``,
                                                                 ``push_idle_entry``
ctc_mshr.v        bit 0 of the walked payload inverted           ``fill_once``, ``retry_once``, ``add_once``,
                                                                 ``miss_id_free``
ctc_mshr.v        ``s2_add`` on every miss of the decision stage ``add_once``, ``retry_once``, ``fill_once``,
                                                                 ``pool_bound``
ctc_mshr.v        ``free_ctx`` read at ``free_idx_reg`` instead  ``used_matches_entries``, ``quota_held``,
                  of ``free_pick``                               ``entries_conserved``, ``permission_kept``
ctc_mshr_decide.v ``s2_alloc`` without ``may_alloc``             ``alloc_permitted``, ``quota_kept``, ``floor_kept``
ctc_mshr_fetch.v  ``push_entry`` taken from the allocation       ``push_idle_entry``, ``read_queue_order``,
                  stage instead of the resolve stage             ``read_queue_room``, ``reads_consistent``,
                                                                 ``id_not_reissued``
ctc_mshr_reads.v  ``m_rd_id`` taken from the tail of its         ``read_queue_order``, ``id_not_reissued``,
                  context's queue                                ``reads_consistent``
ctc_mshr_retry.v  a context eligible for a retry while its       ``retry_within_parks``, ``retry_no_overflow``,
                  store is empty, with ``retry_once`` off        ``miss_id_free``, ``add_once``, ``fill_once``
ctc_mshr_retry.v  ``eligible`` without the ``may_alloc`` term    ``reparks_within_events``
ctc_mshr_quota.v  ``used_reg[c] < quota_reg[c]`` to ``<=`` in    ``quota_kept``, ``permission_kept``
                  ``allow_idle``
ctc_mshr_quota.v  every permission withdrawn in the clock after  ``floor_reachable``
                  an allocation
ctc_mshr_quota.v  the free count lowered by an allocation that   ``entries_conserved``, ``permission_kept``
                  meets a release
ctc_mshr_quota.v  ``may_alloc_reg`` reset to all ones            ``reset_state``
ctc_mshr_quota.v  a release that meets an allocation of its      ``release_held``, ``quota_held``,
                  own context lowers ``used_reg``, with          ``entries_conserved``, ``permission_kept``
                  ``used_matches_entries`` off
ctc_mshr_quota.v  a release raises ``used_reg`` instead of       ``quota_held``, ``entries_conserved``,
                  lowering it                                    ``permission_kept``
ctc_meta_cache.v  ``sweep_bump_now`` tied to 0                   ``sweep_leaves_current_lines``
================= ============================================== =====================================================
