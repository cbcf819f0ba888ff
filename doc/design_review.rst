Design review
=============

The architecture plan was reviewed before design work by reviewers who had no part in it and who read only the requirements and the plan. They worked concrete cases through the plan and reported only faults they could show with a failing case. A second review of the plan followed with three further cases, and the exact commit point was reviewed after release 1.0. Every finding of the first table was fixed in the plan before the affected unit was written. In every table the last column names the make target, test case or assertion that covers the finding, or says that none does. A measured figure in that column is the one recorded by the named target in the verification manual or the unit manual, and the figures were not run again for this table.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-1
     - Slot 5 moves to a new base and pitch. A quad accepted between the base and pitch acknowledges computes its address from the new base and the old pitch, installs that line under the old version, and later old-version hits return it.
     - Data corruption
     - Non-version words are staged. The version write commits the whole descriptor atomically, and staging a word of a second slot before the commit returns SLVERR.
     - ``desc-unit`` (staged_commit, second_slot_slverr), ``top-versions`` (base swaps under traffic), ``top-registers``
   * - DR-2
     - A tile with metadata code 0 needs no fetch, but no slice unit can reach the descriptor's clear value, so garbage is installed and returned.
     - Data corruption
     - The miss request carries the clear value captured at acceptance, and the MSHR entry keeps it.
     - ``test-l1`` checks the clear value in every miss request. At the slice, ``test-l2`` (l2-comp-constant, l2-comp-constant-reads: constant tiles answered with the clear value and, with their metadata resident, no AR transfer), and ``top-compression``, ``top-random-compressed-14`` to ``-16``.
   * - DR-3
     - Beats 0 and 1 of a tile read return OK and sector 0 is served, then beat 2 returns SLVERR. The entry frees, its ID is reused, and beats 3 to 7 of the old burst are taken as the new tile, while the served target is answered a second time.
     - Data corruption, duplicated response
     - An entry and its ID are released only after the last beat of every read issued under the ID. An error answers only the targets not yet served.
     - ``test-l2`` (l2-error-mid-burst, l2-error-random), ``mshr-smoke``, ``top-errors`` (failing beats 0, 3, 6 and 7 of a read merged from four ports)
   * - DR-4
     - Floors of 16, 24 and 24 sum to 64 and the UI context has floor 0. The UI can never allocate, and its first miss waits in its retry store for ever.
     - Hang
     - Every floor counts as at least one entry, and the sum of ``max(f, 1)`` must be at most 64, otherwise the write returns SLVERR.
     - ``desc-unit`` (register_rules), ``test-l2`` (l2-floor-reserve, l2-retry-store)
   * - DR-5
     - After a version bump every metadata line of the intermediate surface misses. Each compressed miss waits for the metadata read and then issues the tile read, about 128 clocks more than a raw miss.
     - Fill-cost target missed
     - On a metadata miss the entry issues the metadata read and an 8-beat tile read under the same ID. Entries waiting on that metadata line issue their tile reads at once.
     - ``top-fill-cost`` (a compressed miss may cost at most 4 clocks more than a raw miss, with the metadata resident or missing), ``top-upscaler-compressed`` (the intermediate surface read back compressed after its bump), ``test-l2`` (l2-comp-constant-reads: one metadata beat and the 8-beat tile read under the same ID)
   * - DR-6
     - Two contexts weighted 3:1 each issue 32 entries per slice at once. The queue forms inside memory, bandwidth splits 50:50, and a compositor read waits behind about 384 streamer beats.
     - Fairness and isolation targets missed
     - A programmable cap on outstanding read beats per port keeps the backlog at the port, where the DWRR and token buckets choose.
     - ``test-l2`` (l2-beat-cap, l2-port-weights), ``mem-port-smoke``
   * - DR-7
     - The scrubber's drain waited for L1 retire. A texture unit holding its response ready low froze every pass, the oldest version stopped advancing, and after 255 bumps the AXI4-Lite write channel stalled for ever.
     - Hang
     - No drain on retire. Outdated quads allocate private lines and slices check every install against their version shadow, so a pass is a fixed walk and sweep.
     - ``test-l1`` (l1-outdated), ``test-l2`` (l2-version-race, l2-outdated-request), ``top-wrap-blocked-port`` (a port that takes no response for the whole pass while a held write waits), ``top-wrap-traffic`` (every hold under traffic on all eight ports against the hold bound of 10,264 clocks plus the return of the outstanding misses), ``test-scrub`` (rate: a held write completes a pass at full rate at SCRUB_RATE 1, and the hold bound in every test with ready slices).
   * - DR-8
     - A compressed stream over 8 MiB needs twice the shared metadata cache and evicts every compositor metadata line, adding a round trip to about 6% of the compositor's misses and doubling its 99th-percentile latency.
     - Isolation target missed
     - The metadata cache is 16 sets by 16 ways and allocates under the L2 way masks and partition mode.
     - ``test-l2`` (l2-comp-meta-partition: a 500-line compressed stream of one context evicts all four of the other's metadata lines when shared and none under disjoint masks)
   * - DR-9
     - With L2 tags in a one-port RAM, an install reads the 16 tags and writes the victim a few stages later, in the clock the next operation reads. Installs take two slots and the pipeline falls short of port rate.
     - Throughput
     - Tags and way state are held in 1R1W register files with forwarding of pending writes.
     - ``l2-tag-smoke`` (256 back-to-back hits within 264 clocks, installs between lookups), ``test-l2`` (l2-bandwidth)
   * - DR-10
     - Entries 3 and 7 receive interleaved beats from a compliant interconnect. One decoder stream mixes them and installs both tiles wrongly. A harness memory model that never interleaves hides it.
     - Data corruption
     - Fill storage is addressed by RID and beats are counted per entry. The memory models of the testbenches interleave beats.
     - Every ``test-l2`` and ``test-top`` run (the memory models interleave beats of different IDs), ``mshr-smoke``
   * - SR-1
     - Slot 9 at version 5 has a miss waiting for a slow token bucket. The surface is rewritten and the driver writes version 6, then 5. A new request at version 5 merges into the old entry, decodes new raw data as coded, and the result is installed under version 5.
     - Data corruption
     - An MSHR entry becomes outdated when a commit of its slot reaches the slice, or at allocation when its version differs from the shadow. Outdated entries take no merges and install nothing. Outdated quads never hit and their misses are marked, so they neither merge nor install. The scrubber's hold of an aliasing write also waits for every miss outstanding when it was held.
     - ``test-l2`` (l2-version-reuse), ``test-l1`` (l1-outdated), ``top-versions``, ``top-version-race`` (the old version returns while beats of the old fill are held in memory), ``top-wrap-outstanding`` (the hold waits for a miss outstanding when it began), ``test-scrub`` (epochs: no release while an L1 miss from before the hold is outstanding).
   * - SR-2
     - The tag read and the compare are separate stages, so an install entering at clock 0 writes at clock 2. A lookup of the replaced line entering at clock 2 reads the old tag, gets no bypass, hits, and then reads the new line's data.
     - Data corruption
     - Every pending tag and way-state write is forwarded to, or stalls, every younger operation on the same set over the full distance from tag read to write.
     - ``test-l2`` (l2-install-race, over 20 delays), ``l2-tag-smoke`` (lookup of the replaced line 0 to 4 clocks behind the install)
   * - SR-3
     - One-port fill storage cannot take a beat every clock and also serve 64-byte sector reads for installs and targets, so a saturated port reaches only 16 to 21 bytes per clock.
     - Throughput
     - Fill storage is built from 1R1W register files, and one sector read feeds both the install and every waiting target of that sector.
     - ``test-l2`` (l2-bandwidth: 1.000 beat per clock at a memory latency of 128 clocks)

Later findings
--------------

The protocol models and a review of the integrated RTL found three more cases.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - PM-1
     - Software rewrites a surface while a request of an older version of its slot is still outstanding, which the rule then allowed because only the current version counted. The old request reads the new contents.
     - Data corruption
     - The software rule now forbids a rewrite while any request of the slot is outstanding, under any version.
     - ``model-ctc_version`` in ``make model`` (a copy of the model under the weaker rule fails, counterexample V4 of the protocol models)
   * - RV-1
     - A lookup of tile T accepted one clock before T's last install is issued reaches the MSHR compare after the entry has left the CAM, allocates a new entry and reads T a second time.
     - Bandwidth (data correct)
     - Install completion is applied two clocks late inside the MSHR file, so the entry stays visible until every miss that could match it has been decided.
     - ``test-l2`` (l2-merge-late, which fails on the design without the fix)
   * - RV-2
     - A texture port sends quads of a context that is blocked at one slice, then a quad of another context for another slice. The second request waits about 1,000 clocks behind the first in the port's request queue.
     - Isolation within one port
     - None in the RTL. Miss requests of one port leave it in order, as the plan intended, and the specification now states this head-of-line blocking. Clients of different ports are not affected.
     - ``top-head-of-line`` (a port without the blocked contexts keeps at least 90% of its quads, and the delay inside the mixed port is printed, not bounded)

Review of the quality-of-service change
---------------------------------------

The isolation target was first met by lowering the reset ``BEAT_CAP`` to 128 beats and reserving part of it for contexts with an MSHR floor, and the crossbar progress bound was recounted in clocks in which the slice takes requests. That change was reviewed by a reviewer with no part in it, who worked cases through the changed specification and the memory-port RTL with a port-level testbench. The findings and their outcome follow.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - QR-1
     - Weights 3:1 with FLOOR 1 on the weight-1 context, both saturated. Its reserve reads are not charged to its deficit, so it takes 0.284 to 0.286 of the bandwidth against a share of 0.25.
     - Fairness target missed
     - Reserve reads are charged to the deficit, which may go negative by at most the context's part of the reserve and is repaid at later visits. A read in the round takes only beats that no context holds in flight or in its unused part.
     - ``top-fairness-3to1-floor`` (0.2503 and 0.7497), ``mem-port-smoke``
   * - QR-2
     - The cap counts each beat for the whole loop (issue register, latency, place in the burst), so 128 beats carry about 0.94 beat per clock at 400 ns, and an idle reserve leaves a quarter of the port unused.
     - Port bandwidth below the sizing
     - None in the RTL. The reset cap stays at the requirements' sizing of 32 lines at 400 ns, and the unit manual states the bandwidth measured with and without floors (0.934, 0.921 and 0.691 beat per clock at a fixed latency of 128 clocks).
     - ``mem-port-smoke`` (bandwidth cases)
   * - QR-3
     - Compositor FLOOR 16 beside a streamer with FLOOR 1. The streamer's round grants fill the whole cap, the reserve is used up, and compositor reads wait up to 69 clocks.
     - Isolation target missed
     - Each floored context gets its own part of the reserve in proportion to its floor, from a constant table of reciprocals, and a reserve read must fit its own part.
     - ``top-isolation-floored-streamer`` (p99 +5.8%), ``mem-port-smoke``
   * - QR-4
     - The crossbar bound counted only clocks in which the slice takes requests, while installs, retries, fill waits and sweep steps (2,048 in a row while an aliasing write is held) can keep the slice from taking any.
     - Bound unstated
     - The bound is stated in clocks as W + 1 taken clocks plus the slice's refusals in tag-pipeline priority order. Retries have no bound in this form, and the specification says so.
     - ``top-progress-xbar`` (25 clocks against 39), ``top-progress-xbar-slices`` (31 against 108), the ``progress_bound`` assertion of ``ctc_xbar_chk``
   * - QR-5
     - A compressed miss whose metadata read fits the reserve but whose 8-beat tile read no longer fits waits in the round for the cap, tens of clocks more than a raw miss.
     - Fill-cost target missed under load
     - A one-beat read enters the reserve only when 9 beats fit in its context's part, so the tile read behind it also leaves from the reserve.
     - Not covered by a directed test. ``top-fill-cost`` measures one miss at a time and stays within the 4-clock target
   * - QR-6
     - A FLOOR write to zero moves a context's beats in flight to the unfloored class, the interface said reserve reads pass only a read waiting for the cap, and the register map did not say that a floor enrols a context in the reserve.
     - Documentation
     - The exception, the "cap or share" wording and the reserve effect of FLOOR and BEAT_CAP are stated in the interface specification.
     - None needed

Review of the compression and scrubber RTL
------------------------------------------

The metadata cache, the compressed path of the MSHR file, the decompressor, the scrubber and the sweep ports were read by a reviewer with no part in them, against the specification, with directed and random unit cases. A top-level test of weight rewrites under load added at the same time found a fourth case. The top-level test of compositor isolation beside held version writes found RR-5, and writing the sweep assertion of the metadata cache checker found RR-6.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - RR-1
     - A compressed miss whose metadata read fails (or returns a reserved code) and whose tile read then returns SLVERR leaves ``ERR_STATUS.READ`` clear, because a read error was reported only for an entry that had not failed yet.
     - Error reporting
     - Every tile beat with an error pulses the read error, whatever failed the entry first.
     - ``l2-slice-errors`` (``l2-slice-read-after-meta-error``, ``l2-slice-read-after-decode-error``)
   * - RR-2
     - The scrubber holds a sweep step while the L2 tag pipeline and the metadata cache take installs in alternate clocks. Each unit saw its sweep valid drop without taking the step, because the slice gated it with the other unit's ready, and both checkers fired.
     - Assertion failure on legal traffic
     - The slice offers the step to both pipelines, keeps it offered to each until that one has taken it, and completes the step when both have.
     - ``l2-slice-compressed`` (``l2-slice-compressed-sweeps``)
   * - RR-3
     - A broadcast of a slot offered three clocks before a metadata install of that slot did not refuse the install, while the unit manual names the two clocks before the issue in which a broadcast is applied.
     - Manual and RTL disagree, no wrong data in the slice
     - The refusal window covers broadcasts offered from three clocks before the issue to one after it, as the manual states.
     - ``meta-cache-smoke`` (``meta-cache-refuse-window``, ``model_lookups``)
   * - RR-4
     - A context whose weight is lowered from 12 to 1 while its token bucket limits it keeps the credit of its old weight, and takes 32 beats in one gap of the weight-1 context, where the bound with the new weight allows 15 (112 beats in the gap against 109).
     - Progress bound missed after a weight write
     - The arbiter cuts a carried credit to the new weight's quantum plus the largest carry from the clock in which the new weight arrives, in the memory port and in the crossbar, and the specification states it.
     - ``top-qos-rewrite``, ``deficit_follows_weight`` in ``ctc_dwrr_arb_chk``
   * - RR-5
     - A context bumps one descriptor's version until a write aliases a resident line. While the write is held the scrubber offers a sweep step to every slice in every clock, and sweep steps went ahead of every lookup in the L2 tag pipeline, so the compositor's L2 lookups at every slice waited up to two passes of 2,048 steps (about 4,100 clocks, 12.8 us) once per hold. The crossbar progress bound carried the same term.
     - Isolation lost, progress bound of 4,096 clocks per pass
     - Installs keep their priority. A sweep step takes every slot that no lookup can use, and after it takes a slot from a waiting lookup the next contested slot goes to a lookup, in the L2 tag pipeline and in the metadata cache. A pass at full rate is bounded by 5,128 clocks, a hold by 10,264 clocks, and the sweep term of the crossbar bound by the lookups taken plus one. The retry term is stated from the retry path.
     - ``top-held-isolation``, ``sweep_every_other_slot`` and ``sweep_refused_once`` in ``ctc_l2_tag_chk``, ``sweep_step_refused_once`` in ``ctc_l2_sweep_chk``, ``top-wrap-traffic``
   * - RR-6
     - A metadata install writes way 0 of a set in clock ``t``, a sweep step of that way is at Write in ``t + 1``, and a broadcast of the line's slot offered in ``t`` lands at the step. The install is outside its refusal window, and the step left the line valid because it ignored every way written one clock ahead, so an outdated line outlived its step against the rule that the sweep compare uses the shadow in force when the tag is written. The line stays within the scrubber's interval, because the outcome is that of a step taken just before the install and the next pass removes it before the walk moves ``o`` past its version.
     - Specification and RTL disagree, no wrong data
     - The step compares the installed line's own slot and version, and a broadcast of that slot landing at Write replaces the version, as in the L2 tag pipeline. The checker skips a line installed under an old version only when no broadcast of its slot arrives in the install clock.
     - ``meta-cache-smoke`` (``sweep_bump_beats_install``, ``model_lookups``), ``sweep_leaves_current_lines`` in ``ctc_meta_cache_chk``

Review of the commit point
--------------------------

The exact commit point (architecture plan, section Commit point) changed the plan after release 1.0. It was reviewed the same way by a reviewer with no part in it, who read only the requirements and the changed plan. The findings on the commit point follow, and both were fixed in the plan before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-11
     - Quad Q of slot S takes version 5 (base A, raw) and is held before the tag stage by texture backpressure. Software commits S 256 times and ends at a new version 5 (base A, compressed). Because the plan then let an outdated quad hit, Q hits or merges with lines of the new version 5, or installs its raw bytes as the current version 5 line.
     - Data corruption
     - An outdated quad never hits. Its lines stay private, and its requests carry the outdated mark to the slice, where they neither hit, merge, mark lines stale nor install. A quad that takes the old descriptor from a broadcast is outdated too.
     - ``top-commit-wrap-held`` (fails on a copy whose L1 drops the outdated mark at the tag banks and in its miss requests: a quad accepted after the wrap's B returns the clear value of the old version 5, from a line that the held quad created)
   * - DR-14
     - The scrubber takes version 6 of slot 1023 at clock u and the L1s at B = u + 4. The walk passes the slot at u + 1, the sweep reads an invalid L1 way at u + 2, and at u + 3 the L1 allocates that way for a quad accepted before B, under version 5. After commits of versions 7 to 4 the next walk sets ``o`` to 6, a write of version 5 is not held, and quads of the new version 5 hit the old line.
     - Data corruption
     - The scrubber takes the new version at B, together with the L1s and never before them.
     - ``top-commit-walk`` (fails through the scrubber checker on a copy whose scrubber takes the version about five clocks before B), ``model-ctc_version`` in ``make model`` (a copy whose scrubber takes the version when the table applies the write fails, counterexample V2 of the protocol models)

The reviewer also worked these cases through the changed plan and found it sound: a descriptor-cache miss with a commit of its slot before the refill answer, two commits of one slot back to back while a quad waits, a quad accepted exactly at B with a descriptor miss, and quads accepted before B that miss in the L2 after the shadow update.

Review of address translation
-----------------------------

Per-context address translation (architecture plan, section Address translation) was reviewed in the same way, by the reviewer of the commit point. The findings below were fixed in the plan before its RTL was written. The runs named were made on the RTL with its fixes, and a row that names a copy of the RTL or of a model without its fix says how that copy failed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-12
     - Entry A misses metadata line L and the page of its metadata misses the micro-TLB. Entry B finds L pending and waits for A's code. A's walk finds an invalid entry, A fails and never reads L, so B never gets a code, its context reaches its quota and its L1 queues never retire.
     - Hang
     - Metadata bases stay physical, so a metadata read is never translated. An entry whose tile walk faults still receives the metadata read it issued.
     - ``top-xlate-meta-fault`` (a faulting tile walk at level 1 or 2 while up to 14 entries of its slice wait on its metadata line, which must answer them without a hang)
   * - DR-13
     - Entry A (ID 5) issues its metadata read and starts a walk of its tile page whose read waits for tokens. The code is constant, A serves its targets and frees ID 5 to entry N of another context. The walk read then leaves under ID 5 and its beat lands in N's fill storage as texels.
     - Data corruption across contexts
     - The entry that started a walk keeps its ID until every read of the walk has returned.
     - ``top-xlate-id-hold`` (walk reads that leave after their constant tile was answered while another context fills the slice, with no read of another context under the ID of an outstanding walk read). ``mshr-smoke`` (translation_fault_and_hold, which fails on a copy whose entries are released while their ID is held). The protocol model ``ctc_xlate`` fails on a copy in which an entry frees its ID while a walk read under it is outstanding (``doc/protocol_models.rst``). In this design the failing case of the finding cannot arise in its own form, because an entry issues its tile read right behind its metadata read and keeps it until it returns, so the ID hold guards the reads of discarded walks.
   * - DR-15
     - The compositor samples three compressed surfaces whose metadata lie in three pages. Two metadata translations per context thrash, so about one compressed miss in 16 per slice waits 100 to 300 clocks for a walk before its metadata read, about 6 clocks per compressed miss on average against a target of 4.
     - Target missed (fill cost)
     - Metadata bases stay physical under translation, and the fill-cost target is measured with translation on.
     - ``top-xlate-fill-cost`` (at most 4 clocks more per compressed miss with the tile pages translated in every slice)

Cases that held
---------------

The reviewers also worked these cases through the plan and found it sound: L1 throughput on a bilinear footprint (one line per bank), the coded stream order (a sector's bits never end later than its raw bytes), misses in flight (16 tiles needed against 64 entries), the target pool (equal to the 256 sector misses the L1s can hold), and the timing of the pitch multiply, the 16-way compare, the 64-entry CAM, the DWRR choice and the victim choice at 3.125 ns.
