Copan-TC protocol models
========================

Three Murphi models check the protocols that decide data correctness, at the smallest sizes at which requests collide. ``model/ctc_version.m`` covers the version protocol from the descriptor commit to the scrubber, with every unit reduced to atomic steps. ``model/ctc_l2_pipe.m`` covers one set of the slice tag pipeline clock by clock, with its forwarding and its MSHR table. ``model/ctc_xlate.m`` covers address translation in one slice against invalidation, with walks and reads in flight and AXI IDs reused. ``make model`` generates each verifier with rumur, compiles it with ``cc -O2 -mcx16`` and runs it. The target is not part of CI.

Version protocol model
----------------------

The model holds one slot, one tile of one single-sector line, one L1 and one slice. A version takes one of three values, so a value is reused after three commits. Three is the fewest at which one version write is held while another is applied with an older version still resident.

================= ===================================================================================================
Part              Contents
================= ===================================================================================================
Software          Writes a version other than the current one. The slot starts disabled, as after reset, and quads are issued only once the B response of its first commit has been seen. A write may follow a rewrite of the surface, which is allowed only while no request of the slot is outstanding. No quad is issued between a rewrite and the B response of the version write that follows it.
Descriptor table  Applies a write once the scrubber releases it. The broadcast then enters the stream to the L1, and the slice shadow is updated. B follows once the slice holds the new version and no refill answer is ahead of the broadcast in the stream.
Stream            One ordered stream from the table to the L1 that carries refill answers and the broadcast. The table reads a refill answer when the request is sent, so an answer read after the write was applied is behind the broadcast.
L1                Descriptor cache of the slot with one refill in flight, a reorder queue of 2 quads that take their descriptors in order, 2 ways with reference counts and pending sectors, outdated quads and private lines. The miss ID of a line is its way.
Crossbar          One miss message per miss ID, delivered in any order, carrying the outdated mark. Fills go straight into the L1 line.
Slice             Version shadow, 2 lines, 2 MSHR entries with merging and the outdated mark, one memory read per entry, target service, and an install with the shadow check and the present check.
Scrubber          Current version ``c``, oldest version ``o``, snapshot ``s`` and a flag that the slot has been committed. A pass is a walk followed by a sweep of every L1 and L2 line. A write that aliases is held until the interval ``o`` to ``c`` has shrunk to ``c`` and every L1 miss that was outstanding when the write was held has returned. The first commit sets ``o``, ``s`` and ``c`` to the committed version.
================= ===================================================================================================

B is one step of the model. In it the L1 applies the broadcast to its descriptor cache and the scrubber takes the new version. A quad that was accepted before B and has not yet taken a descriptor takes the old one from the broadcast, and every quad of the slot that has not reached the tags becomes outdated. An outdated quad never hits in the L1, and its request neither hits nor merges in the slice.

Each descriptor is named by its age, the number of commits applied in the table since it was current there, with every age from 2 on as one value. The cache entry and a refill answer carry an age, and a broadcast carries the old descriptor (age 1) and the new one (age 0). Every quad keeps as a ghost the age of the descriptor that is current at its acceptance under the rule of the interface specification, which is 1 while a write has been applied but not answered and 0 otherwise. Ages grow by one when a write is applied. When a quad takes its descriptor the two ages must be equal and below 2. Because an age counts commits and not version values, a descriptor of an earlier commit that has the same version as the current one is still told apart.

Versions are stored relative to the table's current version, which is always 0 in the model, and every stored version is rotated when a write is applied. Traces therefore show the current version as 0. The counterexamples below are given in absolute versions.

The data generation is kept as one bit per datum. Because no request is outstanding across a rewrite, every request expects the current generation, so a line, an entry or a fill only needs to say whether its data is current or older. A rewrite marks every stored datum as older.

A field that no rule reads in the present state is undefined, so states that differ only in that field are stored once. This applies to the ghost age of a quad once it has its descriptor, the version and the outdated mark of a quad once it is tagged, the version of an outdated entry or request, the age of an evicted descriptor and the version of the previous descriptor outside a commit. The verifier reports a read of an undefined field as an error, so this changes no behaviour.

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

Translation model
-----------------

The model holds one slice, a mapped context that translates and a plain context that never does, one virtual page, two walk slots of the mapped context and two MSHR entries, whose indexes are their AXI IDs. It is not clocked. Every rule is one step (a handshake, a lookup, a memory event or a register write), and the verifier tries every order of steps. The issue of a read from a memory port queue is one step, so the waits for tokens, the beat cap and the arbiter are covered by the freedom of its order.

============== ==========================================================================================================
Part           Contents
============== ==========================================================================================================
Software       Rewrites the level-1 entry or the level-2 entry of the page, writes ``XLATE_INVAL``, writes the table base (a rewrite of every entry in the clock of the invalidation) or writes the enable bit. Page table entries are rewritten only while no invalidation is in progress.
MSHR file      An entry of the mapped context knows its metadata code, reads the metadata line itself, or waits on the entry that reads it. It then hands its tile read to the translation unit, after its metadata read. An entry of the plain context sends one untranslated tile read, and one plain entry is live at a time. An entry frees when its reads have ended, its code is known and no walk read holds its ID.
Translation    The micro-TLB entry of the page and the cached level-1 entry, each with a valid bit, a lookup stage, two walk slots, per ID the count of reads sent and not yet returned, and per ID a drain mark. A walk reads the level-1 entry unless it is cached, then the level-2 entry, under the ID of the entry that started it. Each walk read records how many reads of its ID are ahead of it, and a returning read is taken as a walk answer when a walk read of its ID has none ahead.
Memory port    One FIFO queue per context, 2 reads deep for the mapped context and 1 for the plain one. A read is sent only into a queue with room, and the heads of the two queues are issued in any order.
Memory         Returns the reads of one ID in order and reads of different IDs in any order. A walk answer carries a valid or an invalid entry, chosen when it returns. An error response is not modelled apart, because it fails a walk exactly as an invalid entry does.
============== ==========================================================================================================

A ghost age is kept with every translation: in the micro-TLB, in the cached level-1 entry, in each walk slot (the level-1 answer it holds and the entry its read took from memory) and in each tile read that holds a translated address. A rewrite of a page table entry makes every translation read from it superseded. An invalidation write makes every superseded translation of its context forbidden. A walk read takes its entry from memory when it is issued from the memory port, the earliest point at which memory can read it, so that a walk read in flight across a rewrite returns a superseded answer. Tile reads that hold a translation at the invalidation write are also marked as translated before the write.

States that differ only in a field that no rule reads are stored once. The fields of a free entry, an idle walk slot, an empty queue place and a missing translation are undefined.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Property
     - Model
     - Form
   * - Descriptor current at acceptance
     - version
     - Error when a quad takes a descriptor whose age differs from its ghost, or one of age 2 or more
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
     - all
     - A draining flag, raised at any time, stops new work and the sweep. Traffic that cannot drain then leaves only rules that change nothing, which rumur reports as a deadlock.
   * - Only current translations after an invalidation
     - translation
     - Error when a tile read leaves the translation unit with a forbidden translation, that is one superseded before an invalidation write and used after it
   * - Reads of old translations end before B
     - translation
     - Error when B comes while a tile read marked as translated before the write has not returned
   * - No walk beat taken as fill, and no fill taken as a walk beat
     - translation
     - Error when the unit passes a walk answer to the MSHR file, or takes another read as a walk answer or another walk's answer as its own. Error when a beat reaches an entry that does not expect it.
   * - Every waiting entry released or failed once
     - translation
     - Error when a walk releases or fails an entry that does not wait on it. Invariant: every entry that waits on a walk names a live, not discarded walk of its page. An entry whose walk is discarded waits again from the lookup.
   * - A walk keeps its ID
     - translation
     - Invariant: while a walk slot is busy, the entry whose ID it uses is live. Invariant: each ID's count of reads sent equals the reads of that ID in the queues and in memory.
   * - A faulted walk still delivers the metadata read
     - translation
     - Invariant: every metadata read in flight belongs to a live entry that waits for it, and every entry that waits on a metadata line has a live reader whose read is unsent or in flight. The reader may have failed.
   * - Every entry frees
     - translation
     - Liveness: from every state a state with every entry free, every walk slot idle and no invalidation in progress can be reached
   * - Cases reached
     - translation
     - Cover: an invalidation waits for a translated read, two walk reads of one ID are in flight, an entry waits for a walk slot, an entry waits on the metadata line of an entry whose walk has faulted, a plain read and a walk read are in flight together, and translation is off while a translated read is in flight. A cover that is never reached fails the run.

In the version model draining starts only at the walk, which halves the states it adds. A state stuck with the scrubber elsewhere reaches the walk first, so nothing is lost.

Left out
--------

The version and pipeline models leave out errors (SLVERR, DECERR, decode errors), compression and the metadata cache, way masks and partition modes, quotas and floors, more than one context, slot, L1 or slice, the data arrays and their bank timing, RRPV values (the victim is any valid way when no way is invalid or stale) and the scrubber's rate.

The version model has three version values where the RTL has 256. Cases that need four distinct versions at once are left out, for example a write of a version outside an interval ``o`` to ``c`` that already spans three values. With three values such an interval spans every value, so every write is held.

The version model also leaves out the second line of a tile and the second sector of a line, so sibling-line cases are covered only by the pipeline model. A version write of the current value is not issued. Stale marking is left out of this model.

In the descriptor path the version model leaves out the following:

* The clock. A quad is accepted before or after the step B, so acceptance in the clock of B stands for acceptance after it, and the fixed delays of the broadcast and of the refill port are not modelled.
* The travel of a refill request. The table is read when the request is sent, which covers a read on either side of the commit but not the order in which the table's RAM port serves refill reads and commits.
* Other slots in the descriptor cache. The entry of the slot is evicted only while a version write is in progress, which is the only time its refill can race a broadcast, and a refill answer finds the entry empty.
* Disabled slots. Quads are issued only after the B response of the first commit, so a quad never takes the disabled descriptor left by reset.
* The descriptor fields other than the version. They are represented by the age, and lines do not carry the age of the descriptor they were fetched under. A quad that keeps an old descriptor until its version value returns (the case of the review finding on version reuse) is therefore covered by the outdated rule in the model, not by its data check, because the data check sees only the generation of the surface memory.

The pipeline model uses 1-bit versions (current and other), lets any request carry either, and does not check data, only tags, keys and targets.

The translation model leaves out the clock, and with it the bound on the wait for B and the one clock that a micro-TLB hit adds. It leaves out other slices, other translating contexts and a mask that names several contexts, the page number inside the level-1 and level-2 tables, data, the fault record and the statistics, reset, errors on metadata and tile reads, the merging of requests and their targets, and the beats of a read, which return as one step. It has one page, so the micro-TLB never replaces an entry and every miss of the context joins or starts a walk of that page. With two pages (``PAGES`` set to 2) it passed as well, with 1,976,068 states in 168 s on two threads, which is too slow for ``make model`` on a loaded machine. An entry that waits for a walk slot may take any slot that frees, not the first in order of arrival. A metadata code of 0 that arrives while the tile read waits for its walk does not change the model, because the tile read is never withdrawn (decision 22).

Running
-------

``make model`` runs each verifier under a limit of ``MODEL_TIMEOUT`` seconds (default 300, the five minutes allowed for a model) and fails when rumur is missing, when a verifier reports an error, when the limit is reached, or when it does not finish with ``No error found``. The log and the first error trace go to ``build/model``. The verifier uses every hardware thread of the machine it was generated on.

The figures below were measured by ``make model`` (the translation model by ``make model-ctc_xlate``) on an 8-core machine shared with other jobs (load average 14 to 21).

============= ========== ============ ======
Model         States     Rules fired  Time
============= ========== ============ ======
ctc_l2_pipe   961,128    5,702,229    58 s
ctc_version   487,044    2,008,490    9 s
ctc_xlate     468,246    2,939,784    38 s
============= ========== ============ ======

The time of a run depends mostly on the load of the machine.

Decisions
---------

The plan left the following points open. Each was settled as stated, and the models hold only with these settlements where a counterexample is named.

1. Software changes the memory of a surface only while no request of the slot is outstanding under any version, and commits a new version before the surface is read again (counterexample V4).
2. The scrubber takes a committed version at B, together with the L1s and never before them, and every slice shadow holds it before B (V2).
3. Refill answers and broadcasts reach an L1 in one ordered stream, and B comes only after every answer that was read before the write was applied has reached the L1 (V3).
4. The hold for L1 misses outstanding when an aliasing write is held is kept in the model. With decision 1 and the outdated mark, the model also passes without it (609,627 states), so it is a second guard and not needed for any check above.
5. A version write without a rewrite may come at any time, which is what creates outdated quads and old-version entries in flight.
6. The slice tag pipeline is read, compare and write, one clock each, and every write rewrites the whole row of its set.
7. The row written in the write stage is forwarded to both younger operations on the set, over the full read-to-write distance (P1).
8. An MSHR allocation in the write stage is forwarded to the lookup in the compare stage (P2).
9. An entry is not freed while a lookup that matched it has yet to merge (P3).
10. The install check and the sweep compare use the shadow in force in the write stage.
11. A lookup whose matched entry is marked outdated between its compare and write stages still merges into it. Both carry the same version, and an outdated entry serves its own targets with the data it fetched.
12. The first commit of a slot after reset sets ``o``, ``s`` and ``c`` to the committed version. Until then the slot is disabled, so no line of it can be resident, and a wrap of the version counter soon after the first commit is held only when it reaches the first committed version again.
13. The L1 applies a broadcast to its descriptor cache at B and no earlier. A quad accepted before B that has no descriptor yet, whether it waits for a refill or has not been looked up, takes the old descriptor from the broadcast, is outdated, and ignores the refill answer that follows (V5).
14. A quad that has taken the old descriptor keeps it through later commits of its slot. It is outdated, so it never hits, and its requests neither hit nor merge in the slice.

The translation model settled these points. Each is written into the interface specification or the manual of ``ctc_l2_xlate``.

15. The memory port keeps the reads of one context in order, and memory returns the reads of one ID in order. The translation unit tells walk beats from other beats only by counting, for each walk read, the reads of its ID that are still outstanding when it is sent.
16. A walk sends its reads under the ID of the entry that started it, and that entry is not freed while a walk read under its ID is waiting to be sent or outstanding, even when the entry has ended by a fault of another walk (X1).
17. A walk read that exists when its walk is discarded is still sent, and its answer is absorbed when it returns. The discarded walk keeps its slot until then (X3). A copy that drops the reads of a discarded walk that have not been sent yet, and has no ID hold, also passes (244,036 states), because a read already sent stays ahead of every read that could end its entry. The ID hold is kept because it does not depend on that order.
18. At the invalidation pulse the unit drops the context's micro-TLB entries and its cached level-1 entry (X5), discards every walk of the context (X6), and sends every tile read that it still holds, whether looked up or released, back to the lookup (X4). Those reads are translated again after the write.
19. B waits for every tile read of the context that left the unit with a translated address before the pulse, and for nothing else (X2). It does not wait for discarded walks, whose reads may still be sent and return after B, nor for tile reads still inside the unit.
20. The invalidation covers the page table entries that software wrote before the invalidation write. Entries written between the write and its B may be seen or not.
21. Metadata reads are never translated, and the metadata read of an entry is sent before its tile read. An entry whose walk faults therefore still delivers its metadata read to the entries waiting on that line.
22. A tile read that the MSHR file has handed to the unit is never withdrawn. It ends with its last beat or with a fault, also when the metadata code that arrives meanwhile says the tile is constant.
23. A fault is not cached. Every entry that waits on the walk ends once with the fault, and a later miss of the page walks again.
24. An entry whose walk is discarded is neither released nor failed by it. It is looked up again, and a new walk counts as a new wait.

Counterexamples
---------------

Each counterexample was produced by a copy of a model with one mechanism removed or changed, as described in its section. The copies are made in the build folder or in ``/tmp`` only. Copies V1, V2, V3 and V5 and the version model's deadlock copy were run against the version model with the commit at B, and V4 against the version model before that change, in which the L1 applied a broadcast when it arrived. The pipeline copies and the translation copies were run against their models as they now stand. Every copy ran with a verifier of one thread (rumur ``--threads 1``) so that the count of states before the error is repeatable, and every one failed as stated. Each case names the tests that cover it, and says where no test at the top level exists. Expected values come from the reference model, which follows decision 1.

V1. Outdated mark removed
~~~~~~~~~~~~~~~~~~~~~~~~~

The copy no longer marks entries outdated on a broadcast or at allocation, so only the shadow check guards installs. It fails with data of an earlier generation after 237,050 states.

1. Slot 9 is at version 5. Software writes version 6, which is applied in the table and the slice. A quad accepted before B takes version 5 and misses in the L1 before B, so it is not outdated.
2. After B its request reaches the slice, where the shadow already holds 6, and allocates entry E. E's data arrives and the quad is answered, but E still lives because its install has not gone through.
3. Software rewrites the surface and writes version 5. The write aliases and is held while the scrubber walks, sweeps the L1 line of version 5 and walks again. It is then applied.
4. A new quad at version 5 misses in the L1, matches E in the slice and is served E's data, which was read before the rewrite.

Test (``top-version-race``). A slot holds a raw 32-bit surface at version 5, and the scrubber runs at a slow rate. For each of four tiles, a quad reads line 0 of tile T while the memory model holds beats 4 to 7 of T's read, so E outlives the quad. After the response the testbench rewrites T in memory, writes version 6, then writes version 5, which must be held, and waits for its B response. It then releases the held beats and reads line 0 of T from the same L1 and lines 0 and 1 of T from another L1. Expected: every response equals the decode of the rewritten tile, and a new read of T is issued after the second version write.

V2. Scrubber takes the version before B
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The copy gives the scrubber the new version when the write is applied, before the L1 takes it at B. It breaks the resident-version invariant after 11,286 states.

1. Slot S is at version 5. A quad of S is accepted, misses in the descriptor cache, and its refill reads version 5.
2. A write of version 6 is applied. The scrubber and the slice take version 6, and the refill answer reaches the L1 ahead of the broadcast. The quad takes version 5, which is correct because it was accepted before B.
3. The scrubber walks S (``s`` becomes 6) and sweeps, and only then the quad misses and allocates a shared L1 line of version 5. It is not outdated, because B has not come.
4. B comes, and the next walk sets ``o`` to 6 while the line of version 5 is still resident. A write of version 5 would no longer be held.

Test (``top-commit-walk``), the review finding DR-14 at the top level. The raced slot is 1023, the last slot of the walk, and the raced lines are line 0 of four tiles whose line falls in bank 0 and set 0, the first four lines of L1 0 that the sweep reads. Each trial starts from reset with ``SCRUB_RATE`` at 256. Slot 512 is committed at versions 1 and 2 and then written back to version 1, which is held until a walk of slot 512 releases it. The B of that write places the walk of slot 1023 in the same pass, because the walk takes one slot per clock. The commit of version 6 to slot 1023 is placed with its B at an offset from that walk, and quads of version 5 on the four raced lines are accepted on port 0 in the four clocks from 8 clocks before that B. One pass and 400 clocks after the B, when the next walk and the sweep of L1 0 are over, version 5 is written back with a new base. That write is answered at once if the scrubber took version 6 before the walk read slot 1023, and held otherwise. The offset starts at -8 and rises by one until a return is held, or falls by three first if the first return is held. A held return is abandoned by the reset of the next trial, except the last, which is followed to its B. Expected: every response equals the decode under the descriptor current at acceptance, the scrubber checker's ``resident_in_interval`` assertion holds at every sweep step, and at least two trials found version 6 taken before the walk.

On the RTL with the commit at B the test passes in 31,487 clocks. The returns were answered at once at offsets -8 and -7 and held at -6. It was also run on a copy of that RTL in the build folder whose scrubber takes the committed version from the descriptor table's commit read, about five clocks before B, instead of from its done pulse. There the returns were answered at once from -8 to -5, and at offset -4 the scrubber checker's ``resident_in_interval`` assertion failed at clock 44,042, when the sweep after the next walk found a raced line of version 5 outside the interval. The failure is seen by the checker and not in the data, because the write back to version 5 comes after that sweep has removed the line. An earlier form of the test, which wrote version 5 back at once and judged only the data, passed on the same copy. Its return was held until the next walk, and the sweep steps taken at full rate before the release removed the raced lines.

V3. Refill answer passed by B
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The copy lets B come while a refill answer read before the write was applied is still in the stream. It fails with a quad that takes a descriptor other than the one current at its acceptance after 1,290 states.

1. Slot S is at version 5. A quad is accepted, misses in the descriptor cache, and its refill reads version 5.
2. A write of version 6 is applied, the slice takes it, and B comes before the answer has reached the L1. The waiting quad takes version 5 from the broadcast, which is correct.
3. The answer arrives and installs version 5 in the cache over the broadcast.
4. A quad accepted after B takes version 5.

Test (``top-commit-refill``, described under V5). It covers the order of answers and broadcasts only as far as a refill racing a commit reaches the top-level ports. At the unit level, ``l1-refill-race`` holds the refill answer of a slot's descriptor and places the broadcast of a new descriptor from one clock before the answer leaves to four clocks after it, and ``desc-unit`` (its four ``refill_race_seed<N>`` cases) streams refills of one slot from every L1 while that slot is committed 60 times and checks that every refill answer carries the record of the last L1 broadcast of its slot sent before it.

V5. Release rule
~~~~~~~~~~~~~~~~

The copy keeps the rule of release 1.0. The L1 applies a broadcast when the table applies the write, before B. A refill answer in the stream at that moment is dropped and read again, and a quad that has no descriptor yet takes whatever the cache holds when it is looked up. It fails with a quad that takes a descriptor other than the one current at its acceptance after 227 states.

1. Slot S is at version 5. A write of version 6 is applied, and the L1 applies the broadcast.
2. A quad of S is accepted before B. It misses in the descriptor cache, and its refill reads version 6.
3. The answer arrives and the quad takes version 6, although version 5 is current at its acceptance.

A second copy, which also accepts quads only while no version write is in progress, fails after 242 states with the case of the architecture plan's section Commit point. The quad is accepted before the write arrives, the write is applied and broadcast before the quad is looked up, and its refill reads version 6.

Test (``top-commit-refill``). For each lead from 4 clocks before to 16 clocks after the VERSION write is queued, a quad is offered to a fresh slot whose new descriptor has a different base and different memory contents. In one series the slot has never been sampled on the quad's port, so its descriptor misses in the cache, and in the other the descriptor is cached by an earlier quad. The AXI4-Lite and texture handshakes have no random delays, so each lead gives one acceptance clock, and memory answers in 30 to 60 clocks. Expected: every response equals the decode under the descriptor current at the quad's acceptance clock, that is the one left by the last commit whose B came at or before it, and no other. At least four quads of each series must be accepted before B and four after it.

``top-commit-refill`` fails on the release RTL. Its first failure is a quad of the series with the descriptor missing, accepted at clock 1998 with lead 2, that returned the data of the descriptor whose B came at clock 2007. On the RTL with the commit at B it passes, with 15 quads accepted before B and 6 after in each series.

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

X1. ID freed under a walk read
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The copy frees an entry, and allocates its ID again, without regard to walk reads under that ID. It fails with the beat of another read taken as a walk answer after 27,467 states.

1. Entry E (ID 1) of the mapped context hands over its tile read, misses the micro-TLB and starts walk W1, whose level-1 read is not yet sent.
2. Software writes the table base. W1 is discarded, E looks up again and starts W2 in the other slot, also under ID 1.
3. The unit sends W2's read before W1's. W2's read is issued and returns an invalid entry, so E's tile read ends with a fault and E frees ID 1 while W1's read still waits in the mapped context's queue.
4. An entry of the plain context takes ID 1. Its tile read passes W1's read through the plain context's queue, returns first, and is taken as W1's answer because no read of ID 1 is counted ahead of W1. The plain entry loses its data, and W1's beat would later reach it as fill data.

A top-level test does not exist yet. It must translate one context and not another, hold the translated context's reads at its memory port (``TB_RATE`` of 1 and a full queue), invalidate while a walk read waits to be sent, make the walk that follows fault, and then miss with the other context in the same slice. Expected: every response of the other context equals the reference decode, and the translation checker's ID hold assertion never fails.

X2. B without the drain
~~~~~~~~~~~~~~~~~~~~~~~

The copy gives B as soon as the invalidation is written. It fails with a read translated before the write still outstanding at B after 11,916 states.

1. Entry E misses, walks the level-1 and level-2 entries, and its tile read leaves with the translated address.
2. Software writes the table base, and B follows at once while the tile read is outstanding, so software may reuse the old physical page while it is still read.

A top-level test does not exist yet. The memory model must hold the last beat of a translated tile read, and the testbench writes ``XLATE_INVAL`` for its context. Expected: B comes after that beat and within the bound of the interface specification.

X3. Walk slot freed at the discard
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The copy frees a walk slot when the walk is discarded, although its read is outstanding. It fails with a walk beat passed to the MSHR file after 919 states.

1. Entry E misses and its walk sends the level-1 read.
2. Software writes the table base, and the slot is freed.
3. The read returns, no walk claims it, and the unit passes it to E as fill data.

A top-level test does not exist yet. It invalidates a context while its walk reads are in flight and checks that every response equals the reference decode.

X4. Released read kept at the pulse
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The copy lets a tile read that has its translated address, but has not yet left the unit, keep it across the invalidation pulse. It fails with a read translated before the write still outstanding at B after 8,182 states.

1. Entry E walks both levels, and its tile read is released with the translated address but waits for room in the memory port queue.
2. Software writes the table base. No read of the context has left the unit, so nothing is marked for the drain, and B follows while E's read still holds the old address.

The same test as X2, with the translated context's memory port queue full at the write.

X5. Level-1 entry kept at the pulse
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The copy keeps the cached level-1 entry across the invalidation. It fails with a read sent after the write with a translation that the write removed after 38,859 states.

1. Entry E walks both levels, which installs the page and the level-1 entry.
2. Software writes the table base. The micro-TLB entry is dropped, and E looks up again.
3. The new walk starts at level 2 from the old level-1 entry, reads the old table, and E's tile read leaves with the old page.

A top-level test does not exist yet. It moves a context to a second page table whose level-1 entry points at other level-2 tables and checks that reads after B use the new tables.

X6. Discarded walk installs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The copy treats the answer of a discarded walk like any other. It fails with a read sent after the write with a translation that the write removed after 11,988 states.

1. Entry E misses, and its level-1 read is issued to memory, which reads the old table.
2. Software writes the table base, the walk is discarded, and E waits in the lookup.
3. The answer returns, and the walk goes on to level 2 and installs a page from the old table, which E's tile read then uses.

The test of X5 covers it when the level-1 read of the first walk is in flight at the write.

Deadlock checks
~~~~~~~~~~~~~~~

Further copies confirm that the deadlock check bites. A version model whose scrubber does not run for a held write while draining reports a deadlock after 325 states, and a pipeline model that never releases a blocked context reports one after 44,087 states. A translation model whose discarded walks never send a read that they have not sent yet, so that they keep their slot and the ID for ever, reports a deadlock after 7,121 states. The same copy with deadlock detection off (rumur ``--deadlock-detection off``) violates the liveness property after 199,464 states.
