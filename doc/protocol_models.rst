Copan-TC protocol models
========================

Two Murphi models check the protocols that decide data correctness in the L2 slice, at the smallest sizes at which requests collide. ``model/ctc_version.m`` covers the version protocol from the descriptor commit to the scrubber, with every unit reduced to atomic steps. ``model/ctc_l2_pipe.m`` covers one set of the slice tag pipeline clock by clock, with its forwarding and its MSHR table. ``make model`` generates each verifier with rumur, compiles it with ``cc -O2 -mcx16`` and runs it. The target is not part of CI.

Version protocol model
----------------------

The model holds one slot, one tile of one single-sector line, one L1 and one slice. A version takes one of three values, so a value is reused after three commits. Three is the fewest at which one version write is held while another is applied with an older version still resident.

================= ===================================================================================================
Part              Contents
================= ===================================================================================================
Software          Writes a version other than the current one. The slot starts disabled, as after reset, and quads are issued only once the L1 holds an enabled descriptor. A write may follow a rewrite of the surface, which is allowed only while no request of the slot is outstanding. No quad is issued between a rewrite and the acknowledge of the version write that follows it.
Descriptor table  Applies a write once the scrubber releases it, broadcasts it to the L1 and to the slice in either order, and then acknowledges it.
L1                Descriptor cache with a refill that a broadcast can overtake, a reorder queue of 2 quads, 2 ways with reference counts and pending sectors, outdated quads and private lines. The miss ID of a line is its way.
Crossbar          One miss message per miss ID, delivered in any order. Fills go straight into the L1 line.
Slice             Version shadow, 2 lines, 2 MSHR entries with merging and the outdated mark, one memory read per entry, target service, and an install with the shadow check and the present check.
Scrubber          Current version ``c``, oldest version ``o``, snapshot ``s`` and a flag that the slot has been committed. A pass is a walk followed by a sweep of every L1 and L2 line. A write that aliases is held until the interval ``o`` to ``c`` has shrunk to ``c`` and every L1 miss that was outstanding when the write was held has returned. The first commit sets ``o``, ``s`` and ``c`` to the committed version.
================= ===================================================================================================

Versions are stored relative to the table's current version, which is always 0 in the model, and every stored version is rotated when a write is applied. Traces therefore show the current version as 0 and the previous one as 2. The counterexamples below are given in absolute versions.

The data generation is kept as one bit per datum. Because no request is outstanding across a rewrite, every request expects the current generation, so a line, an entry or a fill only needs to say whether its data is current or older. A rewrite marks every stored datum as older.

A field that no rule reads in the present state is undefined, so states that differ only in that field are stored once. This applies to the version and the outdated mark of a quad once it is tagged, the version of an outdated entry, the answer of a dropped refill and the version of a disabled descriptor. The verifier reports a read of an undefined field as an error, so this changes no behaviour.

A lookup in either cache, an install and a sweep step of one line are atomic here. Their timing inside the slice is the subject of the pipeline model.

Pipeline model
--------------

The model holds one set of 2 ways, an MSHR table of 2 entries, 3 request IDs of one context, and one tile of 2 lines. Each rule that advances the pipeline is one clock. An operation reads the tag row and way state of its set in the clock it enters (read), searches the MSHR CAM in the next clock (compare) and writes in the clock after (write). Memory returns, target service, descriptor broadcasts and the release of a blocked context happen between clocks.

============== ================================================================================================
Operation      Write stage
============== ================================================================================================
Lookup         A hit answers the request and writes the state word. A miss marks lines of the same address with another version stale and writes the state word if it changed one. Without a hit, a lookup that matched an entry in the compare stage merges into it, otherwise it allocates a free entry, and with none free it goes to the retry store and blocks its context.
Install        Skipped unless the entry is not outdated and its version equals the shadow, and skipped if the line is present. Otherwise the victim is an invalid way, then a stale way, then the way the arbiter named, and the row is written.
Sweep step     Invalidates the way it names if the line's version differs from the shadow.
============== ================================================================================================

A retried lookup enters only while its context is not blocked, and a new lookup only when no retry waits. The version shadow is kept as 0, and a broadcast flips every stored version and marks every entry outdated. A request that waits on an entry keeps no line or version, because data is not checked here.

The model writes the whole tag row and state word of a set from the operation's own copy, which covers register files written without a bit mask. The row written in the write stage is forwarded to both younger operations of that clock, the one in the compare stage and the one reading the set. An allocation made in the write stage is forwarded to the lookup in the compare stage. An entry frees once its data has arrived, its targets are served and each install has reached the write stage, but never while a lookup in the write stage holds a CAM match to it.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Property
     - Model
     - Form
   * - Data of the request's own generation
     - version
     - Error when a quad retires with older data
   * - Responses in request order
     - version
     - The reorder queue retires only its head, so order holds by construction. The owner invariant and the data check catch a sector delivered to the wrong quad.
   * - No lost or duplicated target
     - version
     - Invariant: a pending L1 miss is owned by exactly one miss message or entry target, and nothing owns a miss that is not pending. A fill that finds no pending sector is an error.
   * - No lost or duplicated target
     - pipeline
     - Invariants: a waiting request is a target of exactly one entry, and a request in the pipeline is in one stage. A merge into a free entry or an entry of another key is an error.
   * - No two valid lines with one tag
     - both
     - Invariant on the L1 and L2 lines, and on the tag row
   * - Resident versions between ``o`` and ``c``
     - version
     - Invariant while no version write is in progress
   * - No lookup hits a line being replaced
     - pipeline
     - Error when a lookup hits a way whose committed tag differs from the one it compared
   * - No two non-outdated entries with one key
     - pipeline
     - Invariant
   * - No deadlock
     - both
     - A draining flag, raised at any time, stops new work and the sweep. Traffic that cannot drain then leaves only rules that change nothing, which rumur reports as a deadlock.

In the version model draining starts only at the walk, which halves the states it adds. A state stuck with the scrubber elsewhere reaches the walk first, so nothing is lost.

Left out
--------

Both models leave out errors (SLVERR, DECERR, decode errors), compression and the metadata cache, way masks and partition modes, quotas and floors, more than one context, slot, L1 or slice, the data arrays and their bank timing, RRPV values (the victim is any valid way when no way is invalid or stale) and the scrubber's rate.

The version model has three version values where the RTL has 256. Cases that need four distinct versions at once are left out, for example a write of a version outside an interval ``o`` to ``c`` that already spans three values. With three values such an interval spans every value, so every write is held.

The version model also leaves out the second line of a tile and the second sector of a line, so sibling-line cases are covered only by the pipeline model. The L1 descriptor is evicted only while a version write waits, which is the only time its refill can race a broadcast. A version write of the current value is not issued. Stale marking is left out of this model.

The pipeline model uses 1-bit versions (current and other), lets any request carry either, and does not check data, only tags, keys and targets.

Running
-------

``make model`` runs each verifier under a limit of ``MODEL_TIMEOUT`` seconds (default 300, the five minutes allowed for a model) and fails when rumur is missing, when a verifier reports an error, when the limit is reached, or when it does not finish with ``No error found``. The log and the first error trace go to ``build/model``. The verifier uses every hardware thread of the machine it was generated on.

The figures below were measured by ``make model``, run on cores 2 to 7 of an 8-core machine shared with other jobs (load average 30 to 35).

============= ========== ============ ======
Model         States     Rules fired  Time
============= ========== ============ ======
ctc_l2_pipe   961,128    5,702,229    101 s
ctc_version   589,320    2,592,387    23 s
============= ========== ============ ======

The time of a run depends mostly on the load of the machine. A run of ``make model`` on the final models, on cores 2 to 7 at a load average of 10 to 27, explored the same states and fired the same rules in 59 s and 17 s.

Decisions
---------

The plan left the following points open. Each was settled as stated, and the models hold only with these settlements where a counterexample is named.

1. Software changes the memory of a surface only while no request of the slot is outstanding under any version, and commits a new version before the surface is read again (counterexample V4).
2. The scrubber takes a committed version only after every L1 descriptor cache and every slice shadow holds it, at the write acknowledge (V2).
3. A descriptor refill that a broadcast overtakes is dropped and reissued, as the plan states (V3).
4. The hold for L1 misses outstanding when an aliasing write is held is kept in the model. With decision 1 and the outdated mark, the model also passes without it (487,847 states), so it is a second guard and not needed for any check above.
5. A version write without a rewrite may come at any time, which is what creates outdated quads and old-version entries in flight.
6. The slice tag pipeline is read, compare and write, one clock each, and every write rewrites the whole row of its set.
7. The row written in the write stage is forwarded to both younger operations on the set, over the full read-to-write distance (P1).
8. An MSHR allocation in the write stage is forwarded to the lookup in the compare stage (P2).
9. An entry is not freed while a lookup that matched it has yet to merge (P3).
10. The install check and the sweep compare use the shadow in force in the write stage.
11. A lookup whose matched entry is marked outdated between its compare and write stages still merges into it. Both carry the same version, and an outdated entry serves its own targets with the data it fetched.
12. The first commit of a slot after reset sets ``o``, ``s`` and ``c`` to the committed version. Until then the slot is disabled, so no line of it can be resident, and a wrap of the version counter soon after the first commit is held only when it reaches the first committed version again.

Counterexamples
---------------

Each counterexample was produced by a copy of a model with one mechanism removed or changed, as described in its section. The copies are made in the build folder only. Every copy was run against the models as they now stand, with a verifier of one thread (rumur ``--threads 1``) so that the count of states before the error is repeatable, and every one failed as stated. Each case names the tests that cover it, and says where no test at the top level exists. Expected values come from the reference model, which follows decision 1.

V1. Outdated mark removed
~~~~~~~~~~~~~~~~~~~~~~~~~

The copy no longer marks entries outdated on a broadcast or at allocation, so only the shadow check guards installs. It fails with data of an earlier generation after 274,012 states.

1. Slot 9 is at version 5. A quad misses in the L1 and the slice, and entry E is allocated. E's data arrives and the quad is answered, but E still lives because its install has not gone through.
2. Software rewrites the surface and writes version 6, which is acknowledged.
3. Software writes version 5. The write aliases and is held while the scrubber walks, sweeps the L1 line of version 5 and walks again. It is then applied.
4. A new quad at version 5 misses in the L1, matches E in the slice and is served E's data, which was read before the rewrite.

Test (``top-version-race``). A slot holds a raw 32-bit surface at version 5, and the scrubber runs at a slow rate. For each of four tiles, a quad reads line 0 of tile T while the memory model holds beats 4 to 7 of T's read, so E outlives the quad. After the response the testbench rewrites T in memory, writes version 6, then writes version 5, which must be held, and waits for its B response. It then releases the held beats and reads line 0 of T from the same L1 and lines 0 and 1 of T from another L1. Expected: every response equals the decode of the rewritten tile, and a new read of T is issued after the second version write.

V2. Scrubber updated with the table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The copy gives the scrubber the new version when the write is applied, before the L1 has taken it. It breaks the resident-version invariant after 6,436 states.

1. Slot S is at version 0. A write of version 1 is applied, and the scrubber and the slice take version 1 while the L1 descriptor still holds version 0.
2. A quad of S is accepted with version 0, and the scrubber walks (``s`` becomes 1) and sweeps.
3. The quad misses and allocates a shared L1 line tagged version 0. It is not outdated, because the broadcast has not reached the L1.
4. The broadcast arrives, the write is acknowledged, and the next walk sets ``o`` to 1 while the line of version 0 is still resident. A write of version 0 would no longer be held.

Test. No top-level test places quads around the version write in this way. The two halves of the case are covered apart. ``l1-tag-smoke`` (commit_sweep) places a version commit from 1 clock before to 11 clocks after the acceptance of a quad that misses, and requires a quad that took the old descriptor and is not outdated to send its miss request no later than 5 clocks after the broadcast, ahead of the earliest B response. ``desc-unit`` requires the B response of a version write to come at least three clocks after its broadcast, and the descriptor table checker requires ``commit_done`` to come with ``m_dwr_done`` of that write.

V3. Refill not dropped
~~~~~~~~~~~~~~~~~~~~~~

The copy lets a refill that a broadcast overtook fill the descriptor cache. It breaks the resident-version invariant after 12,371 states.

1. Slot S is at version 0, its L1 descriptor has been evicted, and a refill reads version 0.
2. A write of version 1 is applied, broadcast and acknowledged.
3. The refill arrives and installs version 0.
4. A quad accepted after the acknowledge takes version 0 and allocates a shared line of version 0 that lies outside the scrubber's interval.

Test. No top-level test runs this sequence. ``l1-refill-race`` holds the refill answer of a slot's descriptor and places the broadcast of a new descriptor from one clock before the answer leaves to four clocks after it, and requires a quad accepted after the commit to use the new descriptor. ``desc-unit`` (its four ``refill_race_seed<N>`` cases) streams refills of one slot from every L1 while that slot is committed 60 times and checks that every refill answer carries the record of the last L1 broadcast of its slot sent before it.

V4. Software rule limited to the current version
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The copy lets software rewrite a surface while requests of earlier versions of the slot are outstanding. In the copy a quad keeps its version once tagged, and a quad that is outstanding at a rewrite expects the earlier generation. It fails with data of a later generation after 16,826 states.

1. Slot S is at version 0. Software writes version 1 without a rewrite, and a quad accepted before the L1's broadcast keeps version 0 and becomes outdated.
2. The write is acknowledged. No request of version 1 is outstanding, so software rewrites the surface and writes version 2.
3. The outdated quad misses, its entry reads the rewritten memory, and the quad returns data that is not the surface under version 0.

No design can prevent this, because the quad's read reaches memory after the rewrite. The fault lies in the software rule, which decision 1 replaces. Test: the upscaler client and the version tests of the testbench wait until every request of a slot has returned before they rewrite its surface. The reference model does not itself flag a rewrite that breaks the rule.

P1. Forwarding to the next clock only
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The copy forwards the row written in the write stage only to the operation in the compare stage. It fails with a lookup that hits a line being replaced after 44,287 states. Clocks are counted from the first lookup.

1. Clock 1: lookup A of line 0 of tile T enters. In clock 3 it misses and allocates entry E, whose data then arrives.
2. Clock 4: the install of line 0 enters. In clock 6 it writes line 0 into way 1, while the install of line 1 enters and reads the row without it.
3. Clock 8: the install of line 1 chooses way 0 and writes its whole row, which clears way 1. Lookup B of line 0 enters in the same clock and reads the row before that write.
4. Clock 10: B hits way 1 from its own copy while way 1 is invalid. Line 0 has been lost as well.

Test (L2 slice). ``l2-install-race`` places lookups of lines resident in one set at 20 delays from the last beat of a fill whose installs replace them, ``l2-tag-smoke`` looks up the replaced line 0 to 4 clocks behind an install, and ``l2-sweep-distance`` places lookups and sweep steps near the installs of two reads that end within a few clocks of each other. Expected: every lookup returns the data of its own line, and the tag checker never sees two valid ways with one tag.

P2. Allocation not forwarded to the compare stage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The copy searches the CAM only against the table at the start of the compare clock. It breaks the one-entry-per-key invariant after 172 states.

1. Clock 1: lookup A of tile T enters. Clock 2: lookup B of T with the same version enters.
2. Clock 3: A misses and allocates entry E1, while B searches the CAM and does not see E1.
3. Clock 4: B allocates E2, so T is read twice and both entries would install it.

Test (``l2-merge-back-to-back``). Two requests for one tile and version (two L1s on one sector, two L1s on both sectors of a line, one L1 on both lines, two L1s on both lines) enter the slice in consecutive clocks, and again with one or two idle clocks between them. Expected: one memory read of the tile, both requests answered, and the MSHR checker never sees two non-outdated entries with one key.

P3. Entry freed under a pending merge
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The copy frees an entry without regard to lookups that matched it. It fails with a merge into a free entry after 2,468 states.

1. Clock 1: lookup A of tile T enters. Clock 2: lookup B of T enters.
2. Clock 3: A allocates entry E, and B matches E through the forwarded allocation.
3. Before clock 4, E's data arrives, A is served, and a broadcast for the slot marks E outdated, so no install remains and E frees.
4. Clock 4: B merges into the free entry and is never answered. Had E been reallocated, B would have taken another tile's data.

Test (``l2-merge-late``). A second request for the tile of a lone miss, on the same sector or on line 1 and from another L1, is taken from 16 clocks before to 16 clocks after the last beat of the first read, and both must be answered from one read. A second form commits the slot from 8 clocks before to 8 clocks after that last beat, with the second request from 3 clocks before to 3 clocks after the commit and a request of the new version behind them. Every request must be answered, with at most one read of the tile per version.

Deadlock checks
~~~~~~~~~~~~~~~

Two further copies confirm that the deadlock check bites. A version model whose scrubber does not run for a held write while draining reports a deadlock after 2,301 states, and a pipeline model that never releases a blocked context reports one after 44,087 states.
