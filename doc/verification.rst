Copan-TC verification
=====================

The block is verified against the interface specification by a C++ Verilator testbench of ``ctc_top`` and by unit testbenches of the hardest units. Expected values come from a transaction-level reference model written from the specification alone, never from the design. Every test runs with the bound checkers of its units compiled in (``--assert``), from a random initial state (``+verilator+rand+reset+2`` seeded by the test seed), and with backpressure on every port it drives. Each build names its checker files in ``dv/checkers`` one by one, so a missing checker stops the build instead of being left out.

Test targets
------------

``make test`` makes every target below, goes on after a failure, and then counts the targets that passed. Each leaves its log in ``build/results``. The top-level runs and the five unit testbenches are described in the sections that follow. The smoke tests of the descriptor table, the L1 units, the crossbar, the L2 tag pipeline, the MSHR file, the memory port and the decompressor are described in their unit manuals, and those of the common cells, the L2 slice, the metadata cache and the scrubber only in their sources.

========================================================= ================================================================
Target                                                    Design under test
========================================================= ================================================================
test-top                                                  ``ctc_top``, the 52 runs of Tests below
model-unit                                                The reference model alone, without RTL
test-l1                                                   ``ctc_l1``, 27 tests
test-l2                                                   ``ctc_l2_slice``, 39 tests
test-decomp                                               ``ctc_decomp`` and ``ctc_decomp_locate``, 7 tests
test-scrub                                                ``ctc_scrubber`` at a small and the shipped size (``scrub-small``, ``scrub-shipped``), 7 tests each
desc-unit, desc-unit-ctx4, desc-smoke                     ``ctc_desc_table`` and ``ctc_ctrl`` in one harness, ``desc-unit-ctx4`` at ``NUM_CTX`` = 4
l1-tag-smoke                                              ``ctc_l1_tag``
l1-data-smoke, l1-data-smoke-asap7                        ``ctc_l1_data``
l1-wrapper-smoke                                          ``ctc_l1``
xbar-smoke, xbar-smoke-one-slice                          ``ctc_xbar``, the second at ``NUM_SLICE`` = 1 and ``NUM_L1`` = 2
l2-tag-smoke, l2-tag-smoke-asap7                          ``ctc_l2_tag``
l2-slice-smoke, l2-slice-errors, l2-slice-compressed      ``ctc_l2_slice``, one build with three sets of cases
mshr-smoke, mshr-smoke-asap7                              ``ctc_mshr``
mem-port-smoke                                            ``ctc_mem_port``
xlate-pass-hit to xlate-random-stalls                     ``ctc_l2_xlate``, 26 tests, one target each (see Translation unit testbench)
meta-cache-smoke, meta-cache-smoke-asap7                  ``ctc_meta_cache``
decomp-smoke                                              ``ctc_decomp`` and ``ctc_decomp_locate``
scrub-smoke                                               ``ctc_scrubber``
common-fifo-d2, common-fifo-d5, common-fifo-d8            ``ctc_fifo`` at depths 2, 5 and 8
common-skid                                               ``ctc_skid``
common-rr-arb-n4, common-rr-arb-n5                        ``ctc_rr_arb`` with 4 and 5 requesters
common-ram-sp, common-ram-sp-asap7                        ``ctc_ram_sp``
common-ram-1r1w, common-ram-1r1w-asap7                    ``ctc_ram_1r1w``
========================================================= ================================================================

A target ending in ``-asap7`` builds its design with ``CTC_ASAP7`` defined, so the RAM wrappers instantiate the ASAP7 macro models of ``rtl/common/asap7``.

Testbench harness
-----------------

Every testbench outside ``dv/desc`` and ``dv/desc_smoke`` drives its Verilated model through the clocked wrapper of ``dv/common/harness.h``, and the descriptor table testbenches hold a copy of it in ``dv/desc/desc_bench.h``. Inputs are applied with the clock low, each step makes one rising edge, and an assertion failure of a bound checker fails the step in which it fired. The unit testbenches also share the files below, so a rule of the interface specification (a packet field, the placement of a coded sector) and the bookkeeping of results are written once.

=============================== ===========================================================================================
File                            Contents
=============================== ===========================================================================================
``dv/common/harness.h``         The clocked wrapper, ``--seed``, the pass and fail lines of a bench and the scenario loop of the common-cell testbenches
``dv/common/report.h``          The failures of one test, of which the first is reported and the first few are printed as they happen
``dv/common/test_list.h``       Named tests on fixed seeds in one binary, selected by name and judged against ``dv/known_failures.txt`` (``--known``, ``--seed``, ``--list``)
``dv/common/packets.h``         Fields of the miss request, the sector fill and the descriptor record of the commit broadcast
``dv/common/tile_format.h``     Decompressor input kinds, header widths, the beats that hold a sector, and the texels of a chosen residual width
``dv/common/wide_port.h``       Fields of Verilator ports of any width
``dv/l2/slice_env.h``           Drivers, memory model and checks of one ``ctc_l2_slice`` (see L2 slice testbench)
``dv/decomp/locator.h``         The locator of ``ctc_decomp_tb``, read by both decompressor testbenches
=============================== ===========================================================================================

Counted as pairs of places that share six or more alike lines, ``dv`` holds 250 such pairs, most of them lists of declarations or port assignments of the same shape.

Top-level testbench
-------------------

The testbench (``dv/top``) drives every port of ``ctc_top`` once per clock. Inputs are applied with the clock low, outputs are sampled after the design has settled, and every handshake is decided from the values in force before the rising edge.

================== ==============================================================================
Component          Behaviour
================== ==============================================================================
Texture clients    Eight, one per port. Each offers queued quads at a random rate and holds a quad until it is taken. Response ready is random per clock. Payload inputs carry random values while valid is low.
Upscaler client    Replays the two-pass upscaler pattern on one or two ports (see Tests).
AXI4-Lite driver   One write and one read in flight. AW and W are offered after independent random delays of 0 to 3 clocks, and BREADY and RREADY are random. Bits that the register map ignores are written with random values.
Memory models      Four, one per slice (``dv/model/axi_mem.h``). Each read returns after 100 to 300 clocks, reads return out of order, beats of different IDs interleave, ARREADY is random, and SLVERR or DECERR is injected by address or at a given rate. A failing beat carries random data. A test can give single reads a latency of its own (``latency_of``), for example by address.
Scoreboard         One queue of accepted quads per port. Every response is matched against the oldest queued quad of its port, so a lost, duplicated or reordered response fails. A test that passes must end with every queue empty, and then runs 2,000 idle clocks in which any response or memory read fails it.
Watchdog           A test fails when nothing is accepted, answered or returned for 20,000 clocks while work is outstanding.
Page tables        The translation tests give a context a level-1 table and level-2 tables in the memory image (``dv/top/address_space.h``) and move its surfaces into its virtual space, with their pages in order or scattered over physical memory. Every physical page is registered with the virtual address it holds and every table with its context, so each read on a memory port names its surface, its virtual tile address and its context.
QoS scoreboard     Follows every read on the memory ports in the quality-of-service tests (``dv/top/qos_board.h``). An ID with a read outstanding is an MSHR entry in use, and the surface that holds the address gives its context. The board counts these entries per slice and context, measures the arbitration gaps of one context and counts the beats returned to each context in a window.
================== ==============================================================================

The testbench also checks the port rules that the scoreboard does not see:

* every valid and ready output and ``irq`` is low from the first edge of a reset, and no output is valid during the init walk,
* no ready output follows the valid input of its channel within a clock, and no valid output follows the ready input, which is probed every 97 clocks by flipping each input alone and settling the design again,
* some ready output rises at most 2,048 clocks after ``rst_n`` rises, and ``m_axi_rready`` stays high afterwards,
* a texture response or an AR request holds its payload until it is taken,
* a B or R response never arrives without a complete write or read,
* every memory read is a 32-byte INCR burst of 1 to 8 beats with ARCACHE 4'b0011 and ARPROT 0 that does not cross 4 KiB,
* a tile read starts at a tile address and is issued by the slice that the hash of its virtual tile address selects, and a raw tile is read as 8 beats,
* a walk read is one beat inside a page table of its context, and while a walk read is outstanding under an ID no read of another context is issued under that ID, nor a walk read while a read of another context is outstanding under it,
* a tile of a compressed surface is read as a burst of its code's length or as 8 beats, and as 8 beats for a code other than 8 only behind a metadata miss. Either the last earlier read under the same ID was the tile's metadata line, or a read of that line came earlier on the same port and no read at the length of a known code of the same line came between them. A constant or reserved tile is never read otherwise. The reads of one context leave the memory port in the order their entries were allocated, so a read at the length of a known code shows that the line was resident before the whole read was queued. With translation on, a whole read can wait for a walk while later reads pass it, so any earlier read of the line allows it,
* no read names a surface that was made before the last reset,
* an ID is reused while a read under it is outstanding only when that read is a single metadata beat, or, once translation has been turned on, when every read outstanding under it is one beat (metadata and walk reads),
* the beats outstanding on a port never exceed BEAT_CAP. A read is judged against the cap in force when it was first offered, because its address cannot be withdrawn, and a new cap is trusted 9 clocks after its B response,
* in the quality-of-service tests, the entries of a context with reads outstanding at a slice never exceed its QUOTA, and the sum over all contexts of the larger of these entries and ``max(FLOOR, 1)`` never exceeds the 64 entries of a slice. The ports show only entries whose read has been issued, which are a subset of those in use, so both rules must hold for them as well. The quotas and floors of these tests are written before traffic starts and never changed under it.

Reference model
---------------

The model (``dv/model``) holds the memory image, the register state and the descriptor history of every slot.

============== ===================================================================================
Part           Contents
============== ===================================================================================
Memory image   Sparse 40-bit byte image. Bytes never written read as a hash of their address. The testbench writes surfaces, metadata and the upscaler's intermediate surface into it, and the memory models read it when a read address is accepted.
Registers      Every register of the map with its reset value, range rules, staging buffer and commit. It predicts BRESP, RRESP and read data, and the descriptor that each VERSION write commits. A read that overlaps a write may return the value from before or after that write.
History        Every commit of a slot with the first clock of its B response, in the order of those clocks. A reset records a cleared descriptor for every slot.
Translation    The translation setting of every context (enable and table base) from the first clock of the B response of its write, the B clock and the start of every invalidation, and every page table entry change with its clock (``dv/model/page_table.h``).
Codec          Encoder and decoder of the lossless format. The encoder chooses the constant code when every texel equals the clear value, raw above 224 bytes, and otherwise the smallest code that holds the payload, with each channel based at its minimum.
============== ===================================================================================

A response is correct when its ``lane_valid`` equals the request's and every valid lane matches the descriptor in force when the quad was accepted. That is the descriptor left by the last commit of the slot whose B response began in the clock of the texture handshake or earlier. The testbench records the clock of every texture handshake and the first clock of the B response of every VERSION write, and a commit recorded out of clock order fails the run. No other descriptor is accepted, however many commits of the slot come before the response. Under that descriptor, a lane must return an error when the slot is disabled, when the slot is compressed with a texel size other than 4 bytes, or when the tile's code is reserved or its payload does not fit the code. Otherwise the lane must return the sector at its address, read raw or decoded from the memory image as it stands when the response is taken. The testbench changes the memory of a surface only when no quad of its slot is outstanding, so the image cannot differ from what the design fetched.

With translation on for the descriptor's context, the tile address is virtual, and the model walks the page tables as the interface specification defines them. A quad may meet more than one translation, because a setting write can take effect in a slice before its B response, and because a slice may hold an entry walked at any time since the last invalidation of the context. The model therefore tries every setting in force from the quad's acceptance to its response, and the tables as they stood at every clock from the start of the last invalidation write whose B response came at or before the acceptance. Each outcome is a physical tile address or a fault. The lane must return an error when every outcome is a fault, may return one when some outcome is, and otherwise must return the sector at one of the physical addresses. A failing walk read excuses a lane error under the rules below for data reads, at the beat of the lane's level-1 or level-2 entry. In every run without a setting or table change under traffic exactly one outcome exists. The tests change a mapping only to a copy with the same contents, so the outcomes that remain hold the same data, and a read of a released page is caught by address (see Address translation).

A failure names the expected descriptor (the clock of its B response, its version and base) and the first lane and byte that differ. The model then tries every other descriptor in the slot's history and names the first one that the response matches, so a quad that used a newer or older commit is reported with the descriptor it used.

A lane may return an error in place of data only because of a failing read of its tile, or of its tile's metadata line, injected by a memory model. The model keeps every failing read by the 256-byte blocks it covers, with the clock in which its address was accepted and the clock of its last beat. The error is accepted when such a read was in flight, from its address to its last beat, in some clock from the quad's acceptance to its response. A quad accepted after the last beat can still find its L1 line waiting on the failed fill, because the L1 learns of the error only when it takes that fill from the crossbar (Where requests meet in the interface specification). The fill is not visible at the ports, but it comes before the first response of the port that carries the error. Such a quad is therefore accepted only up to the first response of its port that carried a read error on the same L1 line after the read's last beat. Every lane error of every run is judged by these rules, and data that differs from the expected sector is never excused. ``lane_error`` must be 0 for every invalid lane. In ``make top-errors`` on the RTL of ``fdcb49e`` every one of the 115 lane errors caused by a read came while its read was in flight, so the allowance after the last beat was not used. The same binary run with ``--test errors`` at seeds 22 to 29 used it once, at seed 26, for a quad of port 7 accepted 16 clocks after the last beat of its failing read.

Tests
-----

``make test-top`` builds one Verilated binary and makes the runs below, each its own make target with a fixed test and seed (``--test``, ``--seed``). Every run prints its seed, one result line and a final count. ``make model-unit`` runs the unit tests of the reference model, which need no RTL.

============================== =================== ==== ==========================================================================
Run                            Test                Seed Coverage
============================== =================== ==== ==========================================================================
top-smoke                      smoke               1    A quad held on every port and an AXI4-Lite write and read held from reset, so they meet the first clock after the init walk. A dozen quads on one port after a commit.
top-registers                  registers           2    Reset values of every register and counter, range rules, SLVERR on unmapped addresses with zero read data, ERR_STATUS write-one-to-clear and ``irq``, staging conflicts, a commit of the version alone, byte strobes, and 400 random accesses against the register model.
top-random-11                  random              11   Six surfaces with texel sizes of 1, 2, 4 and 8 bytes on all eight ports, 1,500 quads per port of bilinear footprints, scattered lanes, repeated lanes, partial and empty lane masks and disabled slots. Descriptor commits that swap a slot between two bases, and legal writes of partition mode, way masks (empty ones too), weights, quotas, floors, token buckets and BEAT_CAP, all under traffic. One surface grows to 512 by 256 texels, far beyond an L1.
top-random-12                  random              12   As above with surfaces of at most 176 by 104 texels.
top-random-13                  random              13   As seed 12, with response ready at 30%, ARREADY at 30%, a beat in only half of the clocks and AXI4-Lite responses taken at 30%.
top-errors                     errors              21   Disabled slots and compressed slots with 1-, 2- and 8-byte texels, answered with errors and without memory reads. SLVERR and DECERR on beats 0, 3, 6 and 7 of a tile read merged from four ports, where each tile must be read exactly once and every sector at or after the failing beat must fail. ERR_STATUS.READ and ``irq``. The failed tiles read again cleanly. Random traffic with 5% of reads failing, then a clean sweep. Every lane error is judged by the rules of Reference model, and the run prints how many were accepted while their read was in flight and how many after it.
top-reset                      reset               31   Three resets in mid-traffic with reads, responses and a commit in flight, registers back at reset values afterwards, a reset inside the init walk, and accesses held into the first clock after each walk.
top-versions                   versions            41   24 bumps between passes over one surface, two of every three with new contents. Commits that swap a slot between two bases while four ports issue a quad per clock. Each round sends 1,200 quads per port with up to 30 commits, and rounds are repeated, at most four, until at least 10 B responses have come and 50 quads were accepted within 4 clocks of one. A tile rewritten and bumped right after its first quad is answered, while the rest of the old fill is still returning. A sibling line resident, or in flight, under another version.
top-wrap                       wrap                42   A surface read under version 7, 255 bumps without new contents, then new contents committed as version 7 again. The write must be held (STATUS.COMMIT_HELD), answered within 10,264 clocks plus slack, and the surface must then read back new.
top-upscaler                   upscaler            51   Three frames of the two-pass upscaler (see below) on ports 6 and 7 while ports 0 to 3 carry random traffic.
top-compression                compression         61   A compressed surface with constant, near-constant, coded, raw and boundary tiles (widths 8, 8, 8, 3 coded as 7, and 8, 8, 8, 4 raw), read twice, then new codes under a new version. Under a third version the left half of the surface is read first, so that the codes of the right half are resident when its tiles miss. No constant tile of the right half may then be read unless its metadata line was read again, and some coded tile must be read at its code length.
top-compression-errors         compression-errors  62   Reserved codes 9 to 15, a width of 9 in each channel, payloads longer than their codes, then SLVERR on a metadata read, followed by a clean sweep.
top-fill-cost                  fill-cost           63   The fill-cost target (see Targets).
top-random-compressed-14       random-compressed   14   Three compressed slots, every tile written by the reference encoder with constant, coded and raw tiles all present, beside three raw slots of any texel size, 1,000 quads per port. A compressed slot is swapped between two encoded copies (base and metadata base) under traffic, with the configuration writes of the random test. One compressed surface grows to 400 by 200 texels.
top-random-compressed-15       random-compressed   15   As above with surfaces of at most 160 by 88 texels.
top-random-compressed-16       random-compressed   16   As seed 15, with the backpressure and memory rates of random seed 13.
top-upscaler-compressed        upscaler-compressed 52   The upscaler run with both of its surfaces compressed (see below), beside a raw and a compressed surface of other clients.
top-throughput                 throughput          71   The throughput target (see Targets).
top-stats                      stats               81   Statistics against counts that the testbench derives (see Targets), twice, then STATS_CTRL.
top-fairness-1to1              fairness            91   The fairness target with weights 1:1 (``--weight 1``, see Quality of service).
top-fairness-3to1              fairness            92   The fairness target with weights 3:1 (``--weight 3``).
top-fairness-3to1-floor        fairness            111  As seed 92, with a FLOOR of 1 for the weight-1 context (``--weight 3``).
top-isolation                  isolation           93   The isolation target, a run with the streamer and a solo run, each from reset.
top-isolation-2                isolation           97   As seed 93.
top-isolation-3                isolation           98   As seed 93.
top-isolation-floored-streamer isolation           112  As seed 93, with a FLOOR of 1 for the streamer as well.
top-quota                      quota               94   Three contexts compete for the 64 entries of one slice with quotas of 20, 40 and 64 and a floor of 16.
top-progress-xbar              progress-xbar       95   The progress bound of the crossbar, seen at a texture port.
top-progress-xbar-slices       progress-xbar       113  As seed 95, with the heavy loops spread over every slice.
top-progress-memory            progress-memory     96   The progress bound of the memory ports.
top-partition-rewrite          partition-rewrite   101  Partition masks and modes rewritten under load, then survival of the compositor's lines (see Versions and partitions).
top-wrap-traffic               wrap-traffic        43   One slot bumped 300 times under traffic from all eight ports, then returned to recent versions.
top-version-race               version-race        44   A bump races the fill of the old version, then the old version returns.
top-wrap-outstanding           wrap-outstanding    45   A wrap onto a line resident in an L1 while a miss of the old era is held in memory.
top-wrap-blocked-port          wrap-blocked-port   46   A wrap while one port takes no response for the whole pass.
top-scrub-reset                scrub-reset         47   Resets in mid-pass and during a held write, and a version write in the first clock after the walk.
top-held-channel               held-channel        48   Reads and queued writes on the AXI4-Lite port while a version write is held.
top-scrub-rate                 scrub-rate          49   SCRUB_RATE out of range, and at 256 and 1.
top-throughput-scrub           throughput-scrub    72   The throughput target with passes running at the reset rate (``--quads 98304``).
top-held-isolation             held-isolation      125  The isolation workload of the compositor while version writes of another context are held, then alone (see Isolation).
top-partition-burst            partition-burst     102  Partition mode changes while misses of a streamer wait for their data, then survival of the compositor's lines.
top-head-of-line               head-of-line        121  A context blocked at one slice on a port that mixes contexts, beside a port of another context (see Blocked contexts and rewrites under load).
top-stats-exact                stats-exact         82   Every statistics counter against exact counts, merged reads across L1s, and STALL_CYCLES at QUOTA 1.
top-qos-rewrite                qos-rewrite         122  The memory port progress bound and token buckets while weights, buckets and BEAT_CAP are rewritten under saturated traffic.
top-quota-rewrite              quota-rewrite       123  QUOTA lowered and raised under load at one slice.
top-xbar-rewrite               xbar-rewrite        124  The crossbar progress bound while the other contexts' weights are rewritten.
top-commit-desc-miss           commit-desc-miss    131  24 slots in turn on every port, more than a descriptor cache holds, while the slots are committed one after another (see Commit point).
top-commit-back-to-back        commit-back-to-back 132  Bursts of four commits of one slot, cached on four ports and pushed out of the descriptor cache on four.
top-commit-every-base          commit-every-base   133  Random traffic on six slots whose base moves with every commit, one of them between a raw and two compressed surfaces.
top-commit-held-input          commit-held-input   134  Quads of a slot held behind a full reorder queue while the slot is committed twice.
top-commit-at-b                commit-at-b         135  Quads accepted in the clock before B and in the clock of B, with the slot cached and not cached.
top-commit-wrap-held           commit-wrap-held    136  A quad held before its tag stage while its slot goes through a whole version wrap to a compressed layout (design review DR-11).
top-xlate-mixed-141            xlate-mixed         141  Contexts 1, 3 and 5 translate and the others read physical addresses, side by side on all eight ports. Eight surfaces of random texel sizes, three of them compressed, the translated ones over pages in order or scattered, and a surface of context 3 at the same virtual addresses as one of context 1. A translated slot swapped between two copies, XLATE_INVAL writes of random masks and the configuration writes of the random test under traffic, 1,200 quads per port.
top-xlate-mixed-142            xlate-mixed         142  As seed 141, with the backpressure and memory rates of random seed 13.
top-xlate-mixed-143            xlate-mixed         143  As seed 141, with every surface larger than an L1.
top-xlate-pages                xlate-pages         144  Raster streams of bilinear quads over two surfaces of 7 and 10 pages, one with page boundaries inside tile rows, twice with a version bump between (see Address translation).
top-xlate-faults               xlate-faults        145  Invalid level-2 and level-1 entries, the fault record, ERR_STATUS.XLATE, ``irq``, faults not remembered, and the pages mapped again.
top-xlate-walk-error           xlate-walk-error    146  SLVERR on every level-2 walk read of a page, DECERR on every level-1 read, one failing walk read among many, then 4% of all reads failing under random traffic with an invalidation.
top-xlate-invalidate           xlate-invalidate    147  Eight invalidations under traffic while pages move to copies, with the old pages checked at and after each B response, and a write with an empty mask.
top-xlate-settings             xlate-settings      148  Twelve XLATE writes under traffic that turn translation off or on, and switch between a table of the surfaces' own pages and one of copies.
top-xlate-reset                xlate-reset         149  Four resets while walk reads are in flight, some with an invalidation in flight, registers at reset values afterwards, and accesses held into the first clock after each walk.
top-xlate-meta-fault           xlate-meta-fault    150  A faulting walk of an entry that other entries wait on for a metadata line, at level 2 and level 1 (design review DR-12).
top-xlate-meta-open            xlate-meta-open     157  A faulting walk joined by an entry whose own metadata read is held in memory, with other entries waiting on that line, at level 2 and level 1.
top-xlate-id-hold              xlate-id-hold       151  An entry whose constant tile is answered before its walk read leaves keeps its ID, while another context fills the slice (design review DR-13).
top-xlate-fill-cost            xlate-fill-cost     152  The fill-cost target with translation on and every page translated in every slice (design review DR-15).
top-xlate-isolation            xlate-isolation     153  The isolation target with translation on for both contexts.
top-xlate-fairness-1to1        xlate-fairness      154  The fairness target with weights 1:1 and translation on for both contexts.
top-xlate-fairness-3to1        xlate-fairness      155  The fairness target with weights 3:1 and translation on for both contexts.
top-xlate-throughput           xlate-throughput    156  The throughput target with translation on.
============================== =================== ==== ==========================================================================

The upscaler client follows the access pattern of the two-pass edge-directed interpolation in *An iterative enhanced super-resolution system with edge-dominated interpolation and adaptive enhancements* (section 3, "Two-pass edge-dominated interpolation"). The testbench generates a 24 by 16 source frame of 32-bit pixels. Pass one reads, for every diagonal target, the 2 by 2 known pixels and the eight pixels around them, with mirrored borders, as three quads. The testbench then writes the 48 by 32 intermediate surface (known pixels, diagonal pixels and zeros) into the memory image and commits a new version of its slot. Pass two reads, for every remaining target, its four direct neighbours and eight pixels at a knight's move, again as three quads. Nothing is flushed between the passes, and every sector of both passes is checked.

In upscaler-compressed both surfaces are compressed, and the testbench encodes every tile of a frame with the reference encoder when it writes the frame into the memory image. The source frame then uses a ramp of a quarter of the slope, with noise of one step, and its first tile holds the clear value, so the frames contain constant, coded and raw tiles. The run prints how many tiles of each kind were written and fails if a kind is missing.

Versions and partitions
~~~~~~~~~~~~~~~~~~~~~~~

The version tests judge every held VERSION write by its hold, measured from the W transfer of the write to the first clock of its B response, while STATUS is read continuously. A write must be held when its version lies in the circular interval from the version that was current one pass time ago (2,048 steps at the set rate), at the last release of a held write or at the first commit of the slot after reset, whichever is latest, up to the current version. The first commit sets ``o``, so no version written before it counts as resident. Such a write must read STATUS.COMMIT_HELD as 1, take more than 32 clocks, and be answered within 10,264 clocks plus the time until every quad accepted before its W transfer has been answered, plus 64. A quad is answered only after its misses have returned, so this allowance covers the return of the misses outstanding at the hold. A write that need not be held and is answered within 32 clocks counts as not held. COMMIT_HELD is not required of such a write, because its check of two to five clocks can fall between two reads of STATUS. The setups run at SCRUB_RATE 1, where no pass completes, so the versions they leave behind stay in the interval, and a held write sweeps at full rate whatever the setting. Surface memory is rewritten only while no quad of the slot is outstanding or queued, and quads of the slot resume only after the B response that follows.

=================== ==============================================================================================
Test                Stimulus and pass condition
=================== ==============================================================================================
partition-rewrite   The compositor (context 0, ports 0 and 1), two eye contexts (2 and 3, ports 2 and 3) and a streamer (context 1, ports 4 to 7, 1 MiB of fresh lines) run while WAY_MASK of contexts 0 to 3 and CONTROL are written 80 times, 150 to 600 clocks apart, with empty and full masks and every mode, STEREO_A and STEREO_B mostly 2 and 3. Then, partitioned with masks 0x000F, 0xFFFF, 0x0F00 and 0xF000, the streamer (now on ports 6 and 7) fills every way with 1 MiB. Three writes follow under load: the streamer's mask to 0xFFF0, then stereo mode with the pairs (1, 2) and (3, 1). From 8 clocks after each B response a new 32-tile working set of the compositor is read once, and after 1 MiB more of streaming it is read from a second L1 that never read it. That read must cause no L2 miss of context 0 (L2_MISSES). Lines read once stay as old as the streamer's under RRIP, so a streamer that can allocate in ways 0 to 3 evicts many of them. In a run of partition-rewrite with the streamer's mask left at 0xFFFF, made on RTL older than the release (before ``23e4e5f``) and not repeated since, the first stereo check lost 104 of 128 lines and the second 126, while the partitioned check lost none, so that check alone would not reveal a streamer outside its mask. Every texel is checked against the model throughout.
wrap-traffic        At the reset rate, one slot (a 48 by 32 surface) is bumped 300 times while all eight ports read it and two other surfaces, so lines of many versions are resident in the L1s and slices. Every 40th bump follows new contents. Six returns to versions 1 to 3 back follow, each after new contents. Every hold is judged as above, and the log prints the worst.
version-race        Line 0 of a tile is read while the memory model holds back beats 4 to 7 of the tile's read. The tile is rewritten, the next version is committed and the old version is written again, which must be held. After its B response the beats are released, and both lines are read from the L1 that held line 0 and from a fresh one. They must return the new contents, and the tile must be read again. Four tiles.
wrap-outstanding    A surface read under version 9 into the L1 of port 0 is bumped 253 times, rewritten, and bumped twice more. A quad of another tile misses, and its read is held in memory after its first beat for longer than a whole hold. Version 9 is then written. Its B response must come after the last beat of the held read and at most 10,264 clocks plus slack after it, and port 0 must then read the new contents.
wrap-blocked-port   Port 5 takes no response. 80 quads fill its reorder queue with lines of the first version, and after their misses have returned the slot is bumped 255 times and returned to the first version. The write must be held and answered within 10,264 clocks plus slack while no response is taken. The port then drains, and new contents under the next version must reach it.
scrub-reset         Three rounds. A reset at SCRUB_RATE 256 in mid-pass with quads of a wrapped slot in flight, then a reset while a write of the wrap is held. After each reset a VERSION write offered in the first clock after the walk must be answered within 32 clocks, and COMMIT_HELD must read 0. In the last round the same wrap must be held again and then return new contents on every port.
held-channel        A held write of a wrap is followed, 40 clocks after its W transfer, by three register writes with AW and W offered at once and B always ready, while STATUS and other registers are read. At most two further AW and W transfers may be taken while the write is held, the third write must wait, at least two reads must be answered in that time, and the B responses must follow in order with the responses the register model predicts.
scrub-rate          SCRUB_RATE writes of 0, 257 and 511 return SLVERR and leave 16. At 256, a version replaced 15,884 clocks (more than three full-rate passes) earlier is written again with new contents and must not be held. At 1, the same write must be held. Both surfaces are then read on every port.
throughput-scrub    A surface of another slot is read into every L1 and bumped before the throughput trace of 98,304 quads per port runs at the reset rate. After the trace the old version is written again with new contents and must not be held, which needs a pass that started after the bump to have completed during the trace. The throughput target applies as in top-throughput.
=================== ==============================================================================================

================== ===================== ==================================================================
Run                Result                Figure
================== ===================== ==================================================================
partition-rewrite  pass                  80 writes under load, 9 into stereo mode, no line of a working set lost in the three checks
wrap-traffic       pass                  7 holds, longest 7,203 clocks (bound with miss return 11,656)
throughput-scrub   pass                  4.000 lookups per clock on every L1 with a pass completed during the trace
every other test   pass
================== ===================== ==================================================================

The rows are from the run of ``make -j6 ci`` on ``2687b6a``, the final RTL (see Run time in CI).

The bound checker of ``ctc_l2_tag``, compiled into the top build, judges each install against the mask that the tag pipeline computed two clocks before its write from the ``cfg_*`` vectors it receives. The bound checker of ``ctc_ctrl`` checks that those vectors equal the register values from the seventh clock after the B handshake of a write to WAY_MASK or CONTROL, in clocks in which no other write is open. Together the two checkers cover the 8-clock rule of the interface specification for way masks and partition modes. The ``cfg_*`` vectors change in the first clock of the B response. A copy of the ``desc-unit`` testbench that compares them in every clock found this for all 1,338 changes of the vectors in its cases, on the RTL of ``2687b6a``. Of the other registers, WEIGHT, TB_RATE, TB_DEPTH and BEAT_CAP are written under load in qos-rewrite, which allows them 8 clocks (9 for BEAT_CAP), and QUOTA in quota-rewrite, which allows 8 clocks and 64 more for a read to leave the port. The beat reserve is judged by the ``walk_within_bound`` assertion of the ``ctc_mem_port`` checker (19 clocks). No test judges when a FLOOR write reaches the MSHR file or when a SCRUB_RATE write reaches the scrubber.

Commit point
~~~~~~~~~~~~

These runs check the ordering point of a commit (interface specification, Versions) where it is hardest to keep. Every commit in them points the slot at other contents, a copy of the same layout at another base or another layout, so the data of every lane shows which descriptor its quad used, and the reference model accepts only the one in force at acceptance. Versions only increase, so no write aliases except the last one of commit-wrap-held. Each run counts the quads of its slots that were answered after one or more later commits of their slot, and those accepted in the clock before the first clock of a B response or in that clock, and fails when the stimulus falls short of the counts below.

=================== ==============================================================================================
Test                Stimulus and pass condition
=================== ==============================================================================================
commit-desc-miss    Each of 24 slots holds a 32 by 8 surface and alternates between two copies. Every port sends 600 bilinear quads that visit the slots in turn, so the slot of nearly every quad is missing from the port's 16-entry descriptor cache. A commit of a random slot is queued whenever the AXI4-Lite port is idle. At least 200 quads must be answered after a later commit of their slot.
commit-back-to-back A 32 by 16 surface in four copies. Ports 0 to 3 stream it and keep it cached, and ports 4 to 7 send one quad of it for every two quads of 24 one-tile filler slots. Twelve times, after 300 clocks of traffic, three commits that move the base and one that changes only the version are queued back to back, with no AXI4-Lite delay and B always ready. All 48 B responses must come, and at least 50 quads must be answered after two later commits.
commit-every-base   Five raw slots of texel sizes 1 to 8 bytes with three or four copies each, and one slot that turns between a raw surface and two compressed surfaces whose tiles are all coded or constant. 400 random quads per port with valid at 90% and response ready at 60%, and in one of ten idle clocks of the AXI4-Lite port a commit of a random slot to its next surface. At least 100 quads must be answered after a later commit.
commit-held-input   Eight rounds, one per port. The port takes no response and receives 64 quads of a filler slot, which fill its reorder queue, then 12 quads of a 32 by 16 surface in four copies. In odd rounds 24 filler slots go first, so the slot is also missing from the descriptor cache. Once the port has taken no quad for 300 clocks, at least one quad of the slot must sit behind the 64 fillers with no response taken, so it has not reached the tag stage. The slot is then committed twice while the other ports read it, and the port is released 50 clocks after the second B response. Each VERSION write must be answered within 32 clocks of its W transfer, because no commit waits for a port that takes no response.
commit-at-b         24 commits of a 32 by 16 surface in four copies, with valid and ready always high. Ports 0 to 3 stream the slot from their descriptor caches. Before each commit ports 4 to 7 read 24 filler slots, which push the slot out of their descriptor caches. Ports 4 and 5 then offer a quad of the slot in every clock from the clock the driver takes the VERSION write until B. Ports 6 and 7 offer one quad each in the clock in which ``s_axil_bvalid`` is first high, seen before the edge. At least 24 quads must be accepted in the clock before B and 24 at B, of which at least 12 before B on ports 4 and 5 and at least 24 at B on ports 6 and 7.
commit-wrap-held    Slot 700 holds a compressed 32 by 16 surface under version 5, most of whose tiles are constant. Ports 0 to 3 read it. Port 7 then takes no response and receives 64 filler quads and six reads of the whole surface, and at least one quad of the slot must wait behind the fillers. The slot is bumped 255 times and committed as version 5 again with the same base and metadata base and the inverted clear value, a write that the scrubber holds, so the constant tiles decode differently under the two descriptors of version 5. Ports 0 to 3 read the upper tile row under the new descriptor, so its lines of version 5 are resident in the L2, and ports 4 to 6 read the lower row while port 7 is released, so the held quads' misses meet new lines and new misses. Every port then reads the whole surface. The held quads must return the old clear value after all 256 commits, and every later quad the new one.
=================== ==============================================================================================

The six runs were made with their make targets on the release RTL (``753b8f3``) with this reference model, and on the RTL of the exact commit point (``fdcb49e``). Both builds were made without coverage counters (``CTC_COVERAGE=0``). On the release RTL every run fails at its first wrong response, and the model names the descriptor that the quad used. Each case below is a quad that took a descriptor committed after its acceptance.

=================== ================================================================================================
Run                 First failure on the release RTL
=================== ================================================================================================
commit-desc-miss    Port 5, slot 540, accepted at clock 2681, returned the data of the commit whose B came at 2686 (version 16) instead of version 15
commit-back-to-back Port 5, slot 500, accepted at 2519, returned version 1 (B at 2523) instead of version 0
commit-every-base   Port 3, slot 633, accepted at 1451, returned version 2 (B at 1465) instead of version 1
commit-held-input   Port 6, slot 530, accepted at 3270, returned version 5 (B at 3275) instead of version 4
commit-at-b         Port 0, slot 560, accepted at 3199, returned version 7 (B at 3202) instead of version 6
commit-wrap-held    Port 7, slot 700, a quad held from clock 1727 under version 5 with clear value 0x5724e5b5, returned the new clear value 0xa8db1a4a of the version 5 committed at the end of the wrap (B at 9261)
=================== ================================================================================================

On the RTL of the exact commit point every run passes, also with the lane error assertion of ``ctc_l1_data_chk`` added in ``1355ced``. The counts are those the runs print, and the seconds are the wall clock of each run on the shared machine. A build with coverage counters, as in CI, passes the same runs and takes 14 to 91 seconds for each (commit-every-base the longest) on the same machine under a load of about 20.

=================== ====== ======= ==============================================================================
Run                 Result Seconds Figure
=================== ====== ======= ==============================================================================
commit-desc-miss    pass   4       256 commits, 4,800 quads, 2,271 answered after a later commit of their slot
commit-back-to-back pass   4       48 commits, closest B responses 12 clocks apart, 971 of 983 quads answered after two later commits
commit-every-base   pass   8       598 commits, 3,114 of 3,200 quads answered after a later commit, up to 31 later commits
commit-held-input   pass   7       132 quads held behind full reorder queues through two commits, every B at most 14 clocks after its W transfer
commit-at-b         pass   7       120 quads accepted the clock before B and 169 at B, of which 48 and 93 on the ports without the slot cached, 48 of them aimed at B
commit-wrap-held    pass   4       17 quads held through all 256 commits, the last write answered 3,512 clocks after the bumps because the scrubber held it
=================== ====== ======= ==============================================================================

Each run also passed at seeds 2, 3 and 4, run from the same binary outside make. The other runs of test-top that commit under traffic (smoke, errors, versions, version-race, wrap, wrap-traffic, wrap-outstanding, wrap-blocked-port, scrub-reset, held-channel, registers, reset, upscaler, upscaler-compressed, compression, fill-cost, random-11 to 13 and random-compressed-14 to 16) pass on that RTL with this model. On the release RTL top-versions and top-random-11 fail with the same kind of case (random-11: port 3, slot 988, accepted at 1520, returned the commit whose B came at 1581), and the others of that list that were run there (smoke, errors, version-race, wrap, wrap-traffic, upscaler) pass. The remaining runs of test-top, coverage and the regression were not run with this model.

Address translation
~~~~~~~~~~~~~~~~~~~

These runs check translation at the ports (interface specification, Address translation). Each ends by comparing the walk and fault counters with the reads seen at the memory ports. A context walks only while its translation is on, a walk issues one or two reads, a context counts no more faults than walks, and FILL_BYTES grows by 32 per beat, walk beats included. A walk that an invalidation discards before its first read still counts, so runs that invalidate a context under traffic check only that no walk issues more than two reads.

=================== ==============================================================================================
Test                Stimulus and pass condition
=================== ==============================================================================================
xlate-mixed         Every translated context must walk, and ERR_STATUS and XLATE_FAULT must stay clear, as no fault or read error is injected.
xlate-pages         Context 2 reads a 48 by 1,600 surface of 32-bit texels over 7 scattered pages, whose pitch of 1.5 or 2 KiB puts page boundaries inside tile rows, and a 512 by 512 surface of 2-byte texels over 10 pages in order, with bilinear quads every 8 texels across and 4 down from all ports. Each slice starts without translations, so the first pass must walk at least once for every slice and page that it reads, and no more often than it reads tiles. The second pass bumps both versions first, so every tile is read again, and may skip at most the 8 pages per context that each slice holds.
xlate-faults        Context 2 reads a surface of four scattered pages whose second page has an invalid level-2 entry, and a surface in the next 256 MiB whose level-1 entry is invalid. Quads on every tile of the unmapped page from all ports must all fail, with at least one fault counted per slice that read it, ERR_STATUS equal to XLATE alone, XLATE_FAULT holding context 2, the page and kind 1, and ``irq`` following ERR_IRQ_EN. A level-1 fault then leaves that record in place. A write-one-to-clear of ERR_STATUS.XLATE clears VALID and ``irq``, and the next level-1 fault is recorded with kind 0. The unmapped page read again must walk and fault again. After random quads over the whole surface both entries are made valid and the context is invalidated, and the same tiles must return data.
xlate-walk-error    Context 3 reads four scattered pages beside an untranslated context. With every level-2 walk read of the first page answered with SLVERR, every lane of that page must fail, ERR_STATUS must be XLATE alone, and XLATE_FAULT must hold the page with kind 2. After an invalidation every level-1 read is answered with DECERR, and every lane of the third page must fail in the same way. Then at most one level-1 read per slice fails among the walks of two pages, and all pages must read cleanly afterwards. Last, 4% of all reads fail under random traffic with an invalidation, after which ERR_STATUS may hold only READ and XLATE.
xlate-invalidate    Context 1 reads a raw surface of 8 scattered pages and a compressed one, and two ports add an untranslated context and translated context 6. In each of 8 rounds, after random traffic, up to two pages of each surface move to new physical pages with the same contents, quads on the moved pages start walks, and XLATE_INVAL names context 1, and context 6 in some rounds. At the B response no read of an old page may be outstanding. The old pages are then overwritten with random bytes, and the read log of the memory models must show no read of them accepted from that clock on. A write with an empty mask must be answered within 32 clocks while reads are in flight. Every write that invalidates a context, in this run and in xlate-mixed, xlate-walk-error and xlate-settings, must have its B response by clock max(E + 2, T) + 5 (``XLATE_DRAIN_EXTRA``). E is the clock of the later of its AW and W transfers. The control block executes the write one clock later, which the ports do not show, and its pulse reaches the slices one clock after that. T is the clock of the last R beat at the memory ports of any read of a named context whose address was accepted before B, translated or not, and issued before or after the write, so T is never earlier than the last beat of the reads that B waits for. The bound follows the parts of ``XLATE_DRAIN_EXTRA`` in the translation unit manual, which count from that last beat and not from the worst-case ``P`` and ``L`` of the interface specification. Each run prints the largest B - max(E + 2, T) of its writes.
xlate-settings      Context 5 has a raw and a compressed surface, each on pages of its own, and two tables, one mapping the pages to themselves and one to copies. Twelve writes to XLATE under traffic turn translation off, some with the base of the other table, or on with either table. From the B response of a write that leaves a translated setting, no read of the old setting's pages may be outstanding and none may be issued. A write drains only translated reads (Invalidation in the interface specification), so after a write that turns translation on, the pages that untranslated reads used stay allowed. XLATE then reads back as written, and a write to XLATE_HI alone must be answered.
xlate-reset         Four rounds, each from a reset. Contexts 0, 3 and 7 translate one surface each, one of them compressed, beside an untranslated context, with 300 quads per port. Each round ends with a reset once walk reads are in flight, in odd rounds with an XLATE_INVAL write queued. After the reset XLATE, XLATE_HI and XLATE_FAULT must read zero, no read may name a surface or table of an earlier round, and quads and an AXI4-Lite write and read are held into the first clock after the walk. A last round runs to the end.
xlate-meta-fault    Six rounds, each with a new compressed surface of context 6 whose first metadata line covers 8 KiB on each side of a page boundary, or of a 256 MiB boundary in odd rounds. The page below the boundary has an invalid level-2 entry, or an invalid level-1 entry. A quad on one tile below the boundary is followed 2 to 13 clocks later by quads on up to 14 tiles above it in the same slice, which wait for the code from the metadata read of the first entry. The first quad must fail, every waiting quad must return data without a hang, and XLATE_FAULT must name the page below the boundary with its kind.
xlate-meta-open     Four rounds, each with a new compressed surface of context 4 whose metadata line 0 lies within one page and whose line 1 straddles the boundary to the next page, or a 256 MiB boundary in odd rounds. The page below the boundary has an invalid level-2 entry, or an invalid level-1 entry. A quad on a raw tile of line 0 starts the walk, 4 clocks later a quad on a raw tile of line 1 below the boundary in the same slice misses its own metadata line and joins that walk, and 30 clocks later quads on up to six tiles of line 1 above the boundary in that slice wait for the line. The memory models answer the second tile's metadata read after 3,000 clocks and page table reads after 20, so the fault reaches the joined entry while its metadata read is outstanding. Both tiles must fail in every lane, the waiting quads must return data, and XLATE_FAULT must name the page with its kind. The reads at the memory port must show the case: one read of each metadata line, walk reads only under the ID of the first tile's metadata read, and the held line still outstanding when the last walk read returned. With the page mapped again and the context invalidated, both tiles must return data, so nothing of the failed entries was installed.
xlate-id-hold       Context 6 translates a compressed surface and has a token bucket of depth 8 that gains one beat in 256 clocks. Context 7 streams misses into slice 0 from six ports, so an entry that frees there is taken again at once. In each of 8 rounds a raw tile whose metadata line and page the slice already holds spends the bucket, and then a constant tile of a new page and a new metadata line misses. With the bucket empty, its metadata read and then its walk read each wait for a token, so the tile can be answered before its walk read is issued. The ID check of the testbench and the scoreboard of both contexts must hold. The run prints how many walk reads left after their tile was answered.
xlate-fill-cost     The fill-cost run (see Targets) with both slots in the space of context 0, over scattered pages. Every tile of both slots is read once before the samples, so that each slice holds the pages, and no walk read may be issued during the samples.
xlate-isolation     The isolation run (see Isolation) with the compositor's surfaces and the streamer's 8 MiB in spaces of their own, their pages in order, and translation turned on after each reset. The streamer enters a new page every 256 tiles and walks it in each slice.
xlate-fairness      The fairness run (see Fairness) with both loops in spaces of their own.
xlate-throughput    The throughput run with its surface in the space of context 0.
=================== ==============================================================================================

The runs were made with their make targets on ``32031c0``, which holds the control block, MSHR file and slice of ``5076000`` and the translation unit of ``98c8cbf`` with its bound checker, built with coverage counters as in CI. Every run passed. The seconds are the wall clock of each run on the shared machine under a load of about 15. Clocks of B responses count from the clock in which the write was queued.

=================== ====== ======= ==============================================================================
Run                 Result Seconds Figure
=================== ====== ======= ==============================================================================
xlate-mixed-141     pass   80      9,608 quads, 64 invalidations under traffic, 481, 474 and 13 walks by contexts 1, 3 and 5
xlate-mixed-142     pass   76      75 invalidations, 938, 268 and 4 walks
xlate-mixed-143     pass   123     154 invalidations, 807, 2,277 and 886 walks
xlate-pages         pass   46      68 walks in each pass for the 68 slice and page pairs of 3,248 tile reads
xlate-faults        pass   28      72 walks, 48 of them faults
xlate-walk-error    pass   10      15 faults, and 87 of 5,964 lanes failed in the random phase
xlate-invalidate    pass   42      B after 6 to 530 clocks with 0 to 11 walk reads in flight at the write, 32 pages given up and none read after its B, an empty mask answered after 7 clocks
xlate-settings      pass   20      B after 6 to 466 clocks, with every change between the three settings made at least once
xlate-reset         pass   14      13 to 24 walk reads in flight at each reset
xlate-meta-fault    pass   13      6 faults, 7 or 8 tiles waiting on each faulting line, one metadata read per round
xlate-id-hold       pass   111     6 of the 8 walk reads left after their constant tile was answered
xlate-fill-cost     pass   114     at most +1 clock with the metadata resident and +2 with it missing, no walk read during the samples
xlate-isolation     pass   606     L2 hit rate 87.51% beside the streamer and solo, p99 latency 552 against 559 clocks (-1.3%), 548 walk reads of the streamer for 516 slice and page pairs
xlate-fairness-1to1 pass   291     shares 0.4997 and 0.5003
xlate-fairness-3to1 pass   260     shares 0.2425 and 0.7575, against 0.2515 and 0.7485 without translation (top-fairness-3to1 on the same RTL)
xlate-throughput    pass   73      4.00 lookups per clock on every L1
=================== ====== ======= ==============================================================================

xlate-meta-open was added later and passed on ``056474f`` in 118 seconds, built with coverage counters (``make top-xlate-meta-open``). In each of its four rounds the faulting walk was answered 136 to 212 clocks after the joined entry's metadata read was issued, 2,788 to 2,864 clocks before that read returned, and 6 tiles waited on the line.

The drain bound of invalidating writes (see xlate-invalidate above) was added later and measured on ``619dbb5`` with coverage counters, by ``make top-xlate-invalidate top-xlate-settings top-xlate-walk-error top-xlate-mixed-141 top-xlate-mixed-142 top-xlate-mixed-143``. Every write kept the bound. The writes counted are those whose B response came in the run, the setup writes of XLATE and XLATE_HI included.

=================== ====== ================== =========================
Run                 Writes T later than E + 2 Largest B - max(E + 2, T)
=================== ====== ================== =========================
xlate-invalidate    12     8                  3
xlate-settings      14     12                 4
xlate-walk-error    5      1                  3
xlate-mixed-141     66     55                 3
xlate-mixed-142     70     58                 4
xlate-mixed-143     122    109                4
=================== ====== ================== =========================

The largest figure, 4 clocks, leaves one clock of the bound unused. It equals the sum of the parts of ``XLATE_DRAIN_EXTRA`` that follow the last R beat in the translation unit manual (1, 2 and 1 clocks). The same binary, run outside make with ``build/top/Vdut --test <test> --seed <seed>``, also passed xlate-invalidate, xlate-settings and xlate-walk-error at seeds 1001 to 1006, with largest figures of 3, 4 and 3 clocks. The regression (``make regress``) has not been run with the check.

No run was made on a copy of the RTL without the fixes of the design review. On the slice of ``f545fb8`` with the translation unit of ``bbbf030``, before the unit's fix of a miss that joins a walk in the clock the walk answers, top-xlate-pages failed with an 8-beat tile read issued under an ID whose earlier tile read was still outstanding. On the same RTL every run with walk reads first stopped at the ``id_reuse`` assertion of the ``ctc_mem_port`` checker, which allowed only an 8-beat tile read behind a metadata read. The checker now allows any read behind one-beat reads under the same ID, at most four in all, as the interface specification orders them (Walks).

Cover points
------------

Each cover point is reached by construction in the test named. Where the testbench counts an occurrence, the run prints it.

====================================================== ===================
Cover point                                            Test
====================================================== ===================
Quad, AXI4-Lite write and read in the first clock      smoke, reset
after the init walk
Reset with reads and responses outstanding             reset (printed)
Reset inside the init walk                             reset
Texel sizes 1, 2, 4 and 8 bytes                        random
Lanes sharing a sector, empty and partial lane masks   random
A quad whose lanes need four banks                     throughput, random
Beats of different IDs interleaved, reads reordered    every test with misses
Commit within 4 clocks of a quad's acceptance          versions (printed)
Quad accepted the clock before B and at B              commit-at-b (printed)
Commit of a slot missing from a descriptor cache       commit-desc-miss, commit-at-b
Quad held before the tag stage through commits         commit-held-input, commit-wrap-held (printed)
Commit that changes compression under traffic          commit-every-base, commit-wrap-held
Bump with new contents while old lines are resident    versions
Old fill still returning when its slot is committed    versions
Sibling line resident or in flight under another       versions
version
Version wrap onto resident lines, held write           wrap, wrap-traffic, wrap-outstanding
Old fill returning after its version was written again version-race
Reset during a pass and during a held write            scrub-reset
Writes queued behind a held write, read while held     held-channel
Mask and mode writes under load, stereo pair changes   partition-rewrite
Staging conflict, version-only commit, strobes         registers
Failing first, middle and last beat of a merged read   errors
Configuration writes under load, empty way mask        random
Constant, coded (codes 1 to 7) and raw tiles           compression
Compressed and raw slots mixed under traffic           random-compressed, upscaler-compressed
Compressed slot swapped between two encoded copies     random-compressed
Reserved code, width above 8, payload too long         compression-errors
Metadata read error                                    compression-errors
Intermediate surface read back after its bump          upscaler
A context at its MSHR quota, a floor held under        quota (printed)
contention
Every heavier context backlogged for a whole turn      progress-memory
====================================================== ===================

Targets
-------

Throughput is measured on an all-hit bilinear trace. Every L1 is first warmed with every footprint of a 32 by 32 surface of 32-bit texels. Each port then receives 65,536 bilinear footprints in raster order from a random start, with valid and response ready always high. A quad of four lanes counts as four lookups, so the figure for a port is four times its accepted quads divided by the clocks from its first to its last acceptance. The run prints the figure for every L1 and the minimum, and fails when the minimum is below 3.80 (95% of four) or when the trace caused a memory read.

The statistics check runs a directed mix on two contexts, plus disabled-slot quads of one of them, drains, and compares the counters of every context with the testbench's counts. FILL_BYTES must equal 32 times the beats that the memory models returned for that context's surfaces. L1_HITS plus L1_MISSES must equal the distinct sectors of every quad without a descriptor error, L2_HITS plus L2_MISSES must equal L1_MISSES, and after the first pass L1_MISSES and L2_MISSES must be at least the sectors new to each L1 and the tiles fetched. The mix runs a second time on the deltas.

The fill cost is measured on two slots of the same layout at port 0, with no other traffic. One slot is raw and the other compressed, and each tile of the compressed slot is written by the reference encoder (constant, near-constant, coded, raw and boundary tiles) while the raw slot holds its decoded texels at the same offset. Every read returns after exactly 200 clocks, with ARREADY and the beats always ready, and responses are always taken. A sample commits a new version of both slots, so every line and every metadata line misses, and then sends a single-lane quad to a texel of one tile position, first on the raw slot and then on the compressed slot, each after the previous one was answered. Its latency runs from acceptance to the first clock the response is valid. In half of the samples another tile of the same metadata line is read first, so the metadata is resident. The extra cost of a sample is the compressed latency minus the raw latency. The run prints the mean and maximum for resident and missing metadata and per code over 32 samples each, and fails when either maximum is above 4 clocks.

The fairness and isolation targets and the progress bound are described under Quality of service. The measured figures below, and every other figure of this section and of Quality of service, are from the run of ``make -j6 ci`` on ``2687b6a``, the final RTL. The two-core run of the same commit gave the same figures.

=============== ==================================== ============================================= ===============================
Target          Required                             Measured                                      Run
=============== ==================================== ============================================= ===============================
Throughput      3.80 lookups per clock per L1        4.00 on every L1 (65,536 quads per port)      top-throughput
Fairness 1:1    0.5 +/- 0.025 for each context       0.5004 and 0.4996                             top-fairness-1to1
Fairness 3:1    0.25 +/- 0.0125 and 0.75 +/- 0.0375  0.2515 and 0.7485                             top-fairness-3to1
Fairness 3:1    the same, weight-1 context floored   0.2503 and 0.7497                             top-fairness-3to1-floor
Isolation       L2 hit rate within 2 points of solo  equal to solo in every run (+0.00)            top-isolation, -2, -3
Isolation       p99 latency within 10% of solo       +2.2%, +2.1% and +4.3% over three seeds       top-isolation, -2, -3
Isolation       the same beside a floored streamer   +5.8%                                         top-isolation-floored-streamer
Isolation       the same beside held version writes  -1.1% p99, +0.00 points                       top-held-isolation
Progress, port  at most 221 beats of other reads     200 beats                                     top-progress-memory
Progress, xbar  at most 39 clocks (slice 0)          25 clocks                                     top-progress-xbar
Progress, xbar  at most 108 clocks (every slice)     31 clocks                                     top-progress-xbar-slices
Fill cost       at most 4 clocks more                +2 clocks at most                             top-fill-cost
=============== ==================================== ============================================= ===============================

A compressed miss costs at most two clocks more than a raw miss of the same tile position, with its metadata resident or missing. The mean is below zero because a constant tile with resident metadata is answered without a memory read.

Quality of service
------------------

The quality-of-service tests stream misses over surfaces of 32-bit texels, 128 tiles across, that are never written, so every read returns the address hash of the memory image. A quad takes one lane per tile on consecutive tiles of a loop, so four consecutive tiles fall in four slices and every lane is a raw tile read of 8 beats. A loop reads one sector of each tile per pass and the next sector on the following pass, so a loop of more lines than an L1 holds keeps missing it. The memory models answer after 100 to 300 clocks with ARREADY at 80% and a beat in 90% of clocks, and every texture port offers and takes at 90% unless stated otherwise. Each L1 holds at most 32 misses, so a context is given as many texture ports as it needs to stay backlogged.

Fairness
~~~~~~~~

Context 0 has weight 1 and context 1 has weight 1 or 3. The texture ports are divided in proportion to the weights (four and four, or two and six), and quotas, floors and token buckets keep their reset values. The ports hold about 124 of the 128 beats that BEAT_CAP allows and return about 0.59 beats per clock, so the cap is the limit and the ports are saturated. ``top-fairness-3to1-floor`` gives the weight-1 context a FLOOR of 1, so its reads also use the reserved part of the cap. After 5,000 clocks of warm-up the board counts the beats returned to each context on all four ports over 100,000 clocks. A context passes when its share of the beats is within 5% of its share of the weights, taken relative to that share, so the lighter context of the 3:1 run must receive 0.25 +/- 0.0125. The run also prints how many beats of context 1 were issued between two reads of context 0 on a port. While both are backlogged this is 8 times the weight of context 1.

Isolation
~~~~~~~~~

The compositor is context 0 on texture port 0 and the streamer is context 1 on ports 1 to 7. CONTROL.PART_MODE is partitioned, WAY_MASK is 0x000F for the compositor and 0xFFF0 for the streamer, and FLOOR of the compositor is 16. Every other register keeps its reset value, BEAT_CAP included (``--cap`` writes another cap).

The compositor offers a quad in 8% of clocks. Seven of every eight quads sweep a working set of 384 tiles (96 KiB, three times an L1 and 37.5% of the compositor's four ways) and every eighth quad reads four tiles that were never read before. The streamer reads every tile of an 8 MiB surface once. Each run starts from reset, warms the working set with one pass, reads the compositor's counters, runs the measured phase and reads the counters again. With the streamer the measured phase lasts until the streamer has fetched 8 MiB. The solo run that follows repeats the same number of compositor quads without the streamer.

The L2 hit rate is ``L2_HITS / (L2_HITS + L2_MISSES)`` of context 0 over the measured phase. The latency of a quad runs from the clock it is accepted to the first clock its response is valid, and the 99th percentile is taken over every quad of the measured phase. L1_HITS stays at zero in both runs, so every measured quad missed the L1. Because responses return in order, most quads that hit the L2 wait behind the last fresh quad, and the percentile reflects the memory reads of the fresh quads.

The reset BEAT_CAP is 128 beats, and while the compositor has a floor each port keeps part of the cap for it (Quality of service in the interface specification). ``top-isolation-2`` and ``top-isolation-3`` repeat the run with seeds 97 and 98, and ``top-isolation-floored-streamer`` gives the streamer a FLOOR of 1 as well.

``top-held-isolation`` runs the same compositor beside held version writes in place of the streamer. Context 1 owns slot 803, a 64 by 32 surface of 32-bit texels, and switches it between two versions. Ports 1 to 4 read the whole surface under the current version, and once no quad of the slot is left the contents are rewritten and the other version is committed. From the third commit on, every write names the version that was current before the last one, whose lines were read while it was current, so it aliases and must be held. Each write is judged as in the version tests (see Versions and partitions). The measured phase ends with the B response of the 14th commit, so 12 writes are held, and the solo run repeats the same number of compositor quads. The run fails when no write was held or a write that aliases was answered without a hold, and it prints the number of holds, their total and median, and the longest. New contents under a reused version also let the scoreboard show that no line of an earlier commit under that version is hit.

=================== ====== =================================================================================
Run                 Result Figure
=================== ====== =================================================================================
held-isolation      pass   12 of 14 writes held for 81,733 clocks in all, median hold 7,037 clocks, longest 7,181 (bound with miss return 10,671). L2 hit rate 87.50% with the held writes and solo. p99 latency 366 clocks against 370 solo (-1.1%)
=================== ====== =================================================================================

``make top-held-isolation`` on the sources of ``2687b6a``, built without coverage counters, gave exactly these figures. In that RTL a held sweep step leaves every other contested tag slot to a lookup.

Quotas and floors
~~~~~~~~~~~~~~~~~

The quota test sends every lane of three contexts to tiles of slice 0, so 256 L1 misses compete for its 64 entries. Context 0 has QUOTA 20 and FLOOR 16 on ports 0 and 1, context 1 has QUOTA 40 on ports 2 to 4, and context 2 keeps the reset QUOTA of 64 on ports 5 to 7. BEAT_CAP is 512, so every entry can have its read in flight and the port shows nearly every entry in use. Besides the scoreboard rules, context 0 must reach its floor of 16 entries in flight.

============================ ========= ============= ===========================
Context                      Peak      Mean          Reads in 30,000 clocks
============================ ========= ============= ===========================
0, QUOTA 20, FLOOR 16        20        17.0          1,032
1, QUOTA 40                  28        19.8          1,218
2, QUOTA 64                  28        18.4          1,126
============================ ========= ============= ===========================

Context 0 holds at least 16 entries in flight for 81.3% of the window.

Progress bound
~~~~~~~~~~~~~~

At the memory ports, context 0 with weight 1 streams misses from port 0 against contexts with weights 15, 7 and 3 on three, two and two ports. BEAT_CAP is 32, and FLOOR is 8, 24, 16 and 12 with QUOTA 16, 24, 16 and 12, so every heavier context holds more reads at each port than it may issue in one turn. The board counts the beats of other contexts' reads accepted between two consecutive reads of context 0 on the same port. The bound is the sum of ``8 * weight + 7`` over the other contexts, 221 beats. Every one of the 130 waits is 200 beats (15, 7 and 3 reads of 8 beats).

The crossbar cannot be seen at the ports, so its bound is measured through a path that adds a constant delay. Context 0 with weight 1 sends single-lane quads from port 0, which offers and takes at 100% because a held response would delay the next one. Its lanes fall on 192 tiles of slice 0 that stay in the L2 under WAY_MASK 0x00FF, so each response follows exactly one request into slice 0. Contexts with weights 15 and 7 on ports 1 to 4 and 5 to 7 sweep loops of 192 tiles each, also of slice 0, under WAY_MASK 0xFF00. Their loops stay in the L2 and are larger than an L1, so they keep the input of slice 0 busy, and no other slice sends fills. The wait of context 0 is the gap between the first valid clocks of two consecutive responses on port 0, and the bound is the sum of the other weights plus one, 23 clocks in which slice 0 takes a request. In plain clocks it is 39, with the sweep steps that the reset SCRUB_RATE of 16 adds to the interval. At least 20 quads of port 0 are outstanding at every response, and the test requires that context 0 made no memory read in the window. L2_HITS and L2_MISSES read at both ends of the window give the requests of every context per request of context 0.

``top-progress-xbar-slices`` spreads each heavy loop over every slice, 48 tiles in each, so a quarter of its requests reach slice 0 and fills of the other slices meet those of slice 0 at the L1s. Its bound allows three clocks of fill wait for each taken request, so it is four times the 23 taken clocks plus the sweep steps, 108 clocks.

In 30,000 clocks the 1,236 gaps are 23, 24 or 25 clocks (226, 472 and 538 of them), and each round carries exactly 15, 7 and 1 requests. The arbiter's shares are therefore exact, but most rounds take 1 or 2 clocks more than the 23 taken clocks, either as clocks without a grant in the crossbar or as clocks in which slice 0 takes no request. The ports cannot tell these apart. In ``top-progress-xbar-slices`` the gaps are 24 to 31 clocks with a mean of 25.6.

Blocked contexts and rewrites under load
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests follow the memory ports with the QoS scoreboard or with a log of every read (its first offer, its issue and its last beat), and read the statistics counters over AXI4-Lite between phases.

``head-of-line`` runs in partitioned mode with WAY_MASK 0x000F for contexts 4 and 6 and 0xFFF0 for context 5. Context 5 owns a working set of 384 tiles, three times an L1, which is first read into the L2, so its lanes miss the L1 and hit the L2. Port 0 alternates a single-lane quad of context 4 on a fresh tile of slice 0 with a quad of the working set, and port 1, offering and taking every clock, sweeps the working set alone. The run has three phases of 12,000 measured clocks, first with QUOTA 64 for context 4, then with QUOTA 1, so that context 4 is blocked at slice 0 for most of every memory read, and last with QUOTA 1 for contexts 4 and 6 while port 2 does for context 6 what port 0 does for context 4. Besides the scoreboard, which rejects a lost, duplicated or reordered response on every port, the test requires:

* STALL_CYCLES of context 4 to stay at zero in the first phase, where it holds at most the 32 entries of one L1, and to rise in the others, STALL_CYCLES of context 6 to rise in the last, and STALL_CYCLES of context 5 to stay at zero,
* each blocked context to make at least 10 reads in a phase, one at a time, which the board checks against QUOTA,
* at least half of the reads of context 6 in the last phase to be issued while a read of context 4 is outstanding, because each blocked context waits for its own entries,
* port 1 to take at least 90% as many quads in each later phase as in the first, because requests of other contexts that enter through other ports are not delayed by a blocked context.

The latency of the working-set quads of port 0 is printed for both phases and not judged. It includes the wait for the blocked quads ahead of them, which responses in request order require, and any head-of-line blocking of their requests, which the interface specification allows.

``stats-exact`` compares every counter of every context with counts that the testbench derives exactly. Two surfaces of eight tiles each (32-bit texels for context 2, 1-byte texels for context 6) are read by one L1 per surface pair at a time, so no line of either can be evicted from an L1 (four lines per bank at most) or from the L2. In the first phase ports 0 and 1 read one surface and ports 2 and 3 the other, 150 random quads each, one in 15 of port 0's quads on a disabled slot. L1_MISSES must equal the distinct sectors that each L1 saw, summed over the L1s of the context, L1_HITS the distinct sectors of every quad less L1_MISSES, FILL_BYTES 256 bytes per tile and 32 bytes per beat returned, and every tile must be read exactly once, because the misses of two L1s and of both lines of a tile merge into one read. L2_HITS plus L2_MISSES must equal L1_MISSES, with L2_MISSES at least the tiles read. In the second phase ports 4 to 7 read the same surfaces, and every miss must hit the L2 (L2_MISSES and FILL_BYTES zero). STALL_CYCLES stays zero throughout, since no more than 16 entries are ever in use. In the last phase context 3 has QUOTA 1 and port 0 sends 24 single-lane quads on fresh tiles of slice 1 with a fixed memory latency of 200 clocks. Its reads must be issued one at a time, its counters must read 0, 24, 0, 24 and 6,144 bytes, and STALL_CYCLES must lie between a floor and a ceiling. The floor sums, over each read after the first, the clocks from 32 clocks after the later of the last acceptance and the previous read's issue up to the previous read's last beat, because a request of the context waits for the one entry over that interval. The ceiling is the span from the first acceptance to the last response.

``qos-rewrite`` runs the traffic and settings of ``progress-memory`` (weights 1, 15, 7 and 3, floors 8, 24, 16 and 12, quotas 16, 24, 16 and 12) for 60,000 measured clocks while, every 300 to 900 clocks, one of the heavier contexts gets a new WEIGHT (1 to 15), a new TB_RATE (2 to 64) and TB_DEPTH (8 to 256), low enough that the buckets limit the heavier contexts,, or BEAT_CAP is set to 8, 16, 24, 32, 48, 64 or 80. Caps up to 80 keep every part of the beat reserve below 8 beats, so no raw read can be a reserve pick and every beat of another context belongs to the round. Each gap of context 0 at a port is judged against the sum over the other contexts of ``8 * weight + 7``, taking the largest weight a context had from the start of the gap to its end, where a setting counts until 8 clocks after the B response that replaced it. The reads of each heavier context at each port are also replayed against an upper bound of its token bucket, which starts full at 1,024 beats, gains the larger of the old and new TB_RATE per clock up to the larger TB_DEPTH while a write takes effect, and loses the beats of each read at its first offer. The bound may not fall below -16 beats, which allows for a read granted a few clocks before its offer. The testbench checks the beats outstanding against BEAT_CAP as in every test.

``quota-rewrite`` sends every lane of context 2 from all eight ports to fresh tiles of slice 0 with BEAT_CAP 512 and ARREADY always high, so a read leaves the port a few clocks after its entry is allocated. QUOTA of context 2 is then written 8, 3, 40, 1, 64 and 12, 5,000 clocks apart under load. The entries of the context with a read outstanding at slice 0 never exceed the larger of the old and new quota. From 72 clocks after a B response (8 for the write to take effect and 64 for a read to leave), a newly issued read may raise the count only up to the larger of the new quota and the entries issued before then that are still outstanding, since an allocation needs fewer entries in use than the quota and entries in use are never taken away. After each write the context must still make reads.

``partition-burst`` runs the compositor (context 0, WAY_MASK 0x000F) and a streamer (context 1, WAY_MASK 0xFFF0, ports 1 to 7, fresh tiles on every lane) with BEAT_CAP 512. The compositor first reads 128 tiles, which installs both lines of each in ways 0 to 3. Twelve cycles follow. In each, CONTROL is set to a setting under which the streamer may allocate in ways 0 to 3 (shared mode, or stereo mode pairing contexts 0 and 1), and the streamer runs for 1,500 clocks while the memory models return no beat, so its entries fill the slices with their reads issued. CONTROL is then written to partitioned mode, or to stereo mode pairing contexts 2 and 3, while the streamer keeps sending misses. The memory models return data from 9 clocks after the B response of that write, so every install of the waiting entries, and of everything after them, is an allocation that starts more than 8 clocks after the write and must use the new setting. After 3,000 clocks of streaming and a drain the next cycle starts. At the end the 128 tiles are read from an L1 that never held them and must cause no L2 miss of context 0. That read protects them under RRIP, so the control uses 128 other tiles of the compositor, read once in its ways, then streamed over for 16,000 clocks in shared mode and read from another L1. They must cause L2 misses, which shows that the check can see a wrong setting.

``xbar-rewrite`` runs the stimulus of ``progress-xbar`` (weight 1 against 15 and 7, every lane in slice 0 and resident in the L2) for 30,000 measured clocks while WEIGHT of context 1 or 2 is written to a value from 1 to 15 every 300 to 900 clocks. Each gap between the responses of port 0 is judged against the plain-clock bound of progress-xbar, ``W + 1`` plus the sweep steps at the reset SCRUB_RATE, where W sums the largest weights in force from 64 clocks before the gap to its end. The 64 clocks cover the delay from a grant in the crossbar to the response at the port.

================ ============= ==========================================================================================
Run              Result        Figure
================ ============= ==========================================================================================
head-of-line     pass          Port 1 took 2,191, 2,187 and 2,184 quads in the three phases. At QUOTA 1 context 4 made 52 reads and counted 15,749 stall clocks, and the working-set quads of port 0 waited 2,959 clocks on average against 401. With two blocked contexts, 44 of the 56 reads of context 6 overlapped a read of context 4
stats-exact      pass          Every counter exact in both phases, every tile read once, STALL_CYCLES 5,516 within 4,025 to 5,796
qos-rewrite      pass          Every gap within its bound since the arbiter cuts a carried credit when a weight is lowered (see below)
quota-rewrite    pass          After every write the entries in flight came down to the new quota, and after the raise to 64 they reached 57, the most that the floors of the seven idle contexts leave
xbar-rewrite     pass          52 weight writes, 1,797 gaps, the longest 34 clocks against its bound of 47
partition-burst  pass          No line of the working set lost after twelve mode changes over 1,792 held beats each. The control set lost lines in shared mode (128 L2 misses)
================ ============= ==========================================================================================

The quota-rewrite and partition-burst rows, and the 130 waits of progress-memory, were measured again with their own make targets on the sources of ``2687b6a``, built without coverage counters, and gave the same figures.

On RTL older than ``0bb8157``, which added the credit cut, qos-rewrite made 36 weight, 27 bucket and 31 BEAT_CAP writes, and one of its 466 gaps was above its bound. The weight of context 1 was written 15, 12, 7 and 1 at clocks 7,323, 8,084 and 8,668 while its TB_RATE was 17. Between the reads of context 0 at port 2 offered at clocks 8,807 and 9,146, context 1 was issued four reads (32 beats) with weight 1 in force since clock 8,676, where the bound allows it 15, so the gap came to 112 beats against 109. The token bucket bound came within 0.1 beats of zero without passing -16. The interface specification now cuts the carried credit of a context to ``8 * weight + 7`` beats of its new weight when the weight is lowered (Progress bound), and the arbiters do so (design review RR-4).

Test plan
---------

Each requirement, invariant and ordering rule below is mapped to the top-level run that covers it. A rule that is only seen inside the block is covered by the bound checkers or by a unit testbench, named in the table. The scoreboard is the per-port scoreboard with the reference model, which judge every response of every run.

Corner cases, invariants and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================================ ===================================== ====================================================================
Requirement or rule                              Test                                  How it checks
================================================ ===================================== ====================================================================
Version bump races a fill for the old version    version-race, versions                Beats of the old fill are held past the commit and the old version is written again. Both lines must read the new contents and the tile must be read again
Sibling line resident or in flight under         versions                              Line 0 resident or in flight under one version while line 1 is read
another version                                                                        under the next, data judged by the scoreboard
Constant tile, no data fetched                   every run with a compressed surface,  A constant tile is read only as the 8-beat read behind a metadata miss (see Top-level testbench). In compression no constant tile with a resident code is read, and ``l2-comp-constant-reads`` checks the same at the slice
                                                 compression
Version counter wraps with old lines resident    wrap, wrap-traffic, wrap-outstanding, The aliasing write must be held, answered within its bound, and the
                                                 wrap-blocked-port, scrub-reset        surface must then read new on every port
Partition masks rewritten under load             partition-rewrite, partition-burst,   80 mask and mode writes under a streamer, survival of lines outside
                                                 random                                every other mask after three writes and after twelve mode changes over waiting misses, and the bound checkers of ``ctc_l2_tag`` and ``ctc_ctrl`` on every install
Texel equals the decode under the version        every run, commit-desc-miss,          Scoreboard, with the one descriptor in force at acceptance (see
current at acceptance                            commit-every-base, commit-held-input  Reference model), on slots whose data changes with every commit
Responses in request order, none lost or         every run, head-of-line               Scoreboard, drain at the end of every phase, watchdog
duplicated
No allocation outside the way mask               partition-rewrite, isolation          Survival of the compositor's lines, and the mask check of the ``ctc_l2_tag`` checker
No allocation beyond the quota                   quota, fairness, isolation,           Entries with reads outstanding per slice and context against QUOTA
                                                 progress-memory, quota-rewrite        and the sum of floors, with the quota written under load in quota-rewrite
Lowest weight progresses within its bound        progress-memory, progress-xbar,       Beats of other reads between two reads of the weight-1 context at a
                                                 progress-xbar-slices, qos-rewrite,    port, and clocks between two of its responses. In qos-rewrite and
                                                 xbar-rewrite                          xbar-rewrite with weights, buckets and the cap rewritten under load
Retry term of the crossbar bound                 every run that contains the MSHR      ``ctc_mshr_chk.retry_within_parks`` and ``reparks_within_events`` on
                                                 file                                  every interval (formal verification manual, Concurrent forms)
Reset alone, in mid-traffic                      reset, scrub-reset                    Three resets with reads, responses and a commit in flight, one inside
                                                                                       the walk, and resets during a pass and a held write. Outputs quiet from the first edge, nothing answered afterwards, registers at reset values
Access in the first clock after each reset       smoke, reset, scrub-reset             A quad held on every texture port and an AXI4-Lite write and read
                                                                                       held from reset, after every reset of reset and scrub-reset. The quads name disabled slots, because the walk clears every slot
Synthesized netlist passes one top-level test    netlist-test, netlist-x               The data test of the reduced top against the model, replayed clock by clock on
and leaves reset from X with outputs known       (outside CI)                          its netlist in Icarus, and every control output known from reset in Icarus (Copan-TC synthesis and timing, Gate-level netlist). Both pass
Throughput, isolation, fairness, fill cost       throughput, throughput-scrub,         The targets of the requirements, measured as under Targets
                                                 isolation (three seeds and a floored
                                                 streamer), fairness (three runs),
                                                 fill-cost
Compositor isolation while version writes of     held-isolation                        p99 latency and L2 hit rate of the compositor against its solo run,
another context are held                                                               with every aliasing write held and judged against its bound
Targets with translation on                      xlate-throughput, xlate-isolation,    As under Targets, with translation on for every context of the run and,
                                                 xlate-fairness (two runs),            for fill cost, every page translated in every slice
                                                 xlate-fill-cost
Reset in mid-walk, access in the first clock     xlate-reset                           Four resets with walk reads in flight, translation registers at reset
after it                                                                               values afterwards, quads and an AXI4-Lite write and read held from reset
================================================ ===================================== ====================================================================

Ordering rules of the interface specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================================ ===================================== ====================================================================
Rule                                             Test                                  How it checks
================================================ ===================================== ====================================================================
Two lanes of one quad in one sector              random                                Repeated lanes judged by the scoreboard, one lookup by ``l1-lane-merge``
Two quads or two ports on one sector             stats-exact, errors                   Exactly one read per tile for misses of two L1s on both lines. The errors run prints the reads of its merged tiles
Same tile and slot under two versions            versions, version-race                Scoreboard, and a second read of the tile in version-race
Commit against a fill for the old version        version-race                          As above
Ordering point of a commit                       versions, commit-at-b,                Quads accepted in the clock before B and at B, cached and not
                                                 commit-back-to-back                   cached, and quads that meet several commits in a row
Outdated quads never hit, merge or install       commit-wrap-held, every run with      A quad held through a whole wrap must not meet lines of the reused
                                                 commits                               version. Data only at the top. The misses are counted by ``l1-outdated`` and the merges by ``l2-merge-late``
Staged write to a second slot                    registers                             SLVERR and no effect, against the register model
Descriptor read against a commit (order free)    registers, held-channel               The register model accepts the value from before or after the write
Mask or mode write against allocation            partition-rewrite, partition-burst    As above
Quota or floor write against allocation          random, quota-rewrite                 Data under random writes. In quota-rewrite the entries in use are kept and new ones obey the new quota from 72 clocks after the B response
Error on a read against merged targets           errors                                Every sector at or after the failing beat fails, the others may keep data
Fill error against a later lookup                errors, every run with read errors    The failed tiles are read again cleanly, and a lane error after the port has already answered a read error on that line fails (see Reference model). ``l1-error-sibling`` covers note (1)
Blocked context, requests of other ports         head-of-line                          A port of another context keeps at least 90% of its rate while a context is blocked at one slice
Head-of-line blocking within one port            head-of-line                          Allowed. Latency printed, every response in order and none lost
Two contexts blocked at one slice                head-of-line, quota                   Two contexts at QUOTA 1 at one slice overlap their reads and both count stall clocks. In quota three contexts compete for one slice
Reset against traffic                            reset, scrub-reset                    As above
Beats outstanding at most BEAT_CAP               every run, qos-rewrite                Testbench check with the cap in force 9 clocks after its B response, with caps from 8 to 80 written under saturated traffic in qos-rewrite
Token bucket                                     qos-rewrite                           Reads of each context at each port against an upper bound of its bucket
Statistics                                       stats, stats-exact, head-of-line      Sums over random traffic, then exact values of every counter, and STALL_CYCLES zero or within derived bounds
Ordering point of an invalidation                xlate-invalidate, xlate-settings      No read of a released page outstanding at B and none accepted after it.
                                                                                       With translation turned on, reads made untranslated are not drained
Time from an invalidation to its B response      xlate-invalidate, xlate-settings,     B by max(E + 2, T) + 5, with E and T as in xlate-invalidate
                                                 xlate-mixed, xlate-walk-error
Invalidation against a walk in flight            xlate-invalidate, xlate-mixed         Walks in flight at the writes (printed), data by the scoreboard under
                                                                                       the tables of every clock since the last invalidation
Page table change without an invalidation        xlate-invalidate                      Either mapping is accepted until the B response of the next
(order free)                                                                           invalidation
Misses of one page share a walk per slice        xlate-pages                           At least one walk per slice and page read and no more walks than tile
                                                                                       reads. The walks and the slice and page pairs are printed
Walk reads under the ID of their entry, which    xlate-id-hold, every run with         No read of another context under the ID of an outstanding walk read, and
keeps it until they return                       translation                           walk reads issued after their constant tile was answered (printed)
Walk fault against a metadata line being read    xlate-meta-fault                      The waiting entries take their code, the faulting tile fails, no hang
Walk faults, fault record, ERR_STATUS.XLATE,     xlate-faults, xlate-walk-error        First fault kept, cleared with ERR_STATUS.XLATE, faults not remembered,
``irq`` and the counters                                                               READ clear on a walk read error, counters against the walk reads seen
================================================ ===================================== ====================================================================

Gaps
~~~~

The audit found these gaps. The first seven are closed by the runs named, and so are the progress bound after a weight is lowered under load (qos-rewrite) and the compositor's latency while version writes of another context are held (held-isolation).

* Head-of-line blocking within a texture port had no test (head-of-line).
* STALL_CYCLES was never compared with anything, and L1_HITS, L1_MISSES and L2 counters were checked only as sums (stats-exact, head-of-line).
* The merge of misses from several L1s into one memory read was not asserted at the top (stats-exact).
* QUOTA writes under load were judged for data only (quota-rewrite).
* Weights, token buckets and BEAT_CAP were written under load only in the random runs, where no progress bound is judged, and no top-level run checked a token bucket (qos-rewrite).
* No mode write met misses whose installs were still to come (partition-burst).
* The crossbar progress bound was measured only with fixed weights (xbar-rewrite).

These remain open:

* A whole read of a constant tile whose code is already resident is missed at the top when it follows a read of its metadata line on the same port before any read at the length of a known code of that line. ``l2-comp-constant-reads`` checks the resident case at the slice.
* The first lane error of a port on an L1 line after the failing read has ended is always accepted, because the clock in which the L1 took the error fill is not visible at the ports.
* Outdated quads are judged for data only at the top.
* The capture register of the statistics counters and their saturation need more than 2\ :sup:`32` events and are not reached.
* An error in the clock of a write-one-to-clear of ERR_STATUS, and the one-clock delay of ``irq``, are not checked.

L1 unit testbench
-----------------

The L1 testbench in ``dv/l1`` drives one ``ctc_l1`` (``L1_ID`` of 6) from C++ under Verilator, with the bound checkers of the tag unit, the data unit, the FIFO and the skid buffer compiled in. It plays the three neighbours of an L1: the texture client, the descriptor table and the crossbar. Expected values come from a reference written from the interface specification and the L1 port table of the architecture manual. One binary holds every test and runs them by name.

Environment
~~~~~~~~~~~

The client offers quads from a queue and holds each one until it is accepted. The descriptor side takes refill requests and answers each after a random delay with the descriptor that is current when the answer leaves. Commits are sent as one-clock broadcasts that carry the old descriptor beside the new one. A refill answer never leaves in the clock of a broadcast, as from the descriptor table, so answers and broadcasts leave in commit order. The crossbar side takes miss requests and answers each with a fill after a random latency, one fill per clock, chosen at random among the fills that are due. A fill may carry the error bit, and an errored fill carries inverted data so that a lane which ignores the error also fails on its data. Every ready input and the fill valid are driven at random rates set per test, and each test starts from random initial state.

The memory image gives every sector its own contents for each slot and version, as if software rewrote a surface before each version bump. A hit on a line of another slot or of an older version therefore returns data that the reference rejects.

Reference and checks
~~~~~~~~~~~~~~~~~~~~

The L1 applies a broadcast in the clock after it arrives, which the descriptor table makes the first clock of the commit's B response. A quad accepted in that clock or later must use the new descriptor, and a quad accepted earlier the one before it. Every lane of a response, and every miss request, must match that one descriptor.

==================== ==================================================================================
Check                Rule
==================== ==================================================================================
Order                One response per accepted quad, in acceptance order, with the request's ``lane_valid`` and ``lane_error`` 0 for every invalid lane
Lane data            The 64-byte sector of the lane under the quad's descriptor (Surface layout)
Descriptor errors    Every valid lane errors when the slot is disabled or compressed with a texel size other than 4 bytes, and no miss is sent for it
Fill errors          A lane may error only if an errored fill of its sector was taken in or after the clock in which the quad was accepted
Miss fields          Every ``CTC_REQ`` field matches a valid lane of an outstanding quad under a descriptor that quad may use, including the metadata address and nibble and ``CTC_REQ_L1``
Outdated bit         Set only when the slot has a commit later than the descriptor of the miss
Miss table           At most 32 misses outstanding, no ID reused while outstanding, and at most one miss that is not outdated per slot, version and sector, unless an errored fill of the line was taken between the acceptance of the oldest quad that could have sent the pending miss and the new miss
Handshakes           Valid and payload held until ready on the response, miss and refill ports, and ``s_tex_req_ready`` and ``s_fill_ready`` independent of their own valid
Reset                Every valid and ready output low from the second clock of reset, ``s_tex_req_ready`` low until ``enable``, ``init_done`` within 2,048 clocks
Error pulses         One ``err_slot_disabled`` or ``err_bad_format`` pulse per quad with a faulty descriptor and a valid lane
Statistics           Per context, reported misses equal the misses sent, and hits plus misses equal the distinct sectors of the quads without a descriptor error
Miss epochs          ``epoch_pending`` holds the bit of every outstanding miss whose epoch is certain, and is zero 32 clocks after the L1 is idle
Progress             A test fails after 20,000 clocks without a transfer while work is outstanding
==================== ==================================================================================

The outdated test counts misses instead of timing them. Quads of a resident slot are held behind a quad that waits at the tag stage on a full miss table, the slot is committed, and the stall is released. Every held quad that answers with the old descriptor must have sent one outdated miss for each of its distinct sectors, so none of its lanes hit.

Tests
~~~~~

============================ ====================================================================================
Test                         Stimulus and pass condition
============================ ====================================================================================
l1-hits                      A region of four lines per bank swept twice: one miss per sector, then none
l1-misses                    8,000 quads over 24 slots with pitches up to the maximum, including 0
l1-lane-merge                Four lanes in one fresh sector, or two in each of two: one miss per sector
l1-bank-conflicts            Lanes on two to four lines of one bank, then an all-hit two-line stream at 0.475 quads per clock or more
l1-pending-hits              Three quads on each slow sector, and two quads on a sector pending for 500 clocks: one miss per sector
l1-fill-order                Fills over 1 to 600 clocks in random order, then in reverse order
l1-victim-refs               A head quad on four slow lines of bank 0 while 400 quads thrash 256 lines of that bank
l1-miss-table-full           96 fresh sectors with fills held: exactly 32 outstanding, all answered after release
l1-error-fills               Errored fill with a second quad waiting on it: both error, a later lookup sends a new miss
l1-error-sibling             Errored fill of one sector while the other sector of its line is pending, then a quad on the pending sector: it is requested again for a new line
l1-error-sibling-next-clock  As l1-error-sibling, with the quad on the pending sector accepted one to four clocks after the errored fill
l1-outdated                  Commit while quads wait before lookup, and a commit racing a refill
l1-refill-race               Refill answer with the old descriptor 0 to 4 clocks before a commit: later quads use the new one
l1-commit-point              Two quads wait for a refill through three commits and keep the first descriptor with outdated misses, then a commit 3 clocks before to 3 clocks after an acceptance
l1-descriptor-errors         Disabled and badly formatted slots mixed with good ones, with error pulse counts
l1-backpressure              Low ready rates on every port and 1,500-clock stalls of one port at a time
l1-reset                     Five resets in mid-traffic, one during the init walk, quads offered in the first clock after
l1-first-request             A quad offered in the first enabled clock after each of four resets
l1-texel-sizes               Texel sizes of 1, 2, 4 and 8 bytes, a resident region twice and the far coordinate range
l1-throughput                65,536 all-hit bilinear quads with the response always ready: 0.95 quads per clock or more
l1-throughput-two-slots      16,384 all-hit quads alternating between two slots: 0.95 quads per clock or more
l1-latency                   64 all-hit quads one at a time and 2,000 back to back, each answered exactly 14 clocks after acceptance, then 32 single-lane misses one at a time, each answered exactly 6 clocks after its fill was taken
l1-statistics                Random traffic with fill errors over eight slots, statistics compared per context
l1-epochs                    Random traffic with the miss epoch toggled every 200 to 600 clocks
l1-random-a, -b, -c          12,000 quads over 6, 12 and 40 slots with commits, fill errors and backpressure
============================ ====================================================================================

The throughput figures are quads accepted per clock between the first and last acceptance of the trace.

The expectation of l1-error-sibling was first "no second miss", from an earlier wording of the specification that allowed at most one fill of a sector in flight per L1. That wording contradicted the abandonment of a line after a fill error, so the specification was corrected (note (1) under "Where requests meet") and the test now expects the pending sector to be requested again.

The miss table check once released the other sector of a line in the clock of its errored fill. A quad accepted a few clocks before that fill can still find the line before it is abandoned and request the other sector for it, so the check reported a second miss from a later quad as a duplicate at base seeds 13, 21, 26 and 35 (l1-error-fills). The specification now names the clock from which a lookup counts as later (note (1) under "Where requests meet"), and the check follows it.

Running
~~~~~~~

``make test-l1`` builds ``build/l1/Vdut`` and runs every test with base seed 1. The seed of each test is derived from the base seed and the test name, and is printed with its result. One test is rerun with ``build/l1/Vdut --seed 1 l1-outdated``, and ``--trace`` prints every acceptance, miss, fill, broadcast and response. A test listed in ``dv/known_failures.txt`` is reported as a known failure when it fails and counted as failed when it passes.

Results
~~~~~~~

The figures below are from ``make test-l1`` on the sources of ``2687b6a``, built without coverage counters. The same target also passed in the run of ``make -j6 ci`` on that commit.

On the sources of ``fdcb49e`` with the response error check added to ``ctc_l1_data_chk``, ``make test-l1`` passed all 26 tests with l1-throughput at 1.0000 quads per clock. In l1-commit-point 4 of the quads placed around a commit took the old descriptor and 3 the new. The table below was not rerun.

============================= ================ ==================================================
Test                          Result           Figure
============================= ================ ==================================================
l1-throughput                 pass             1.000 quads per clock (4.00 lookups)
l1-throughput-two-slots       pass             1.000 quads per clock
l1-bank-conflicts             pass             0.500 quads per clock on two-line quads
l1-error-sibling              pass             the pending sector is requested again for a new line
l1-error-sibling-next-clock   pass             the same with the quad accepted 1 to 4 clocks after the errored fill
Every other test              pass
============================= ================ ==================================================

``l1-latency`` was added later. On the RTL of ``fdcb49e`` it passed with 2,064 hits answered 14 clocks after acceptance and 32 misses answered 6 clocks after their fill.

L2 slice testbench
------------------

The slice testbench drives one ``ctc_l2_slice`` with the bound checkers of the tag pipeline, the MSHR file, the memory port, the deficit-weighted arbiter and the common cells. It takes the place of the crossbar, the fill sink, the commit broadcast, the configuration vectors of ``ctc_ctrl`` and an AXI4 memory. All tests run from one binary (``build/l2/Vdut [--seed N] [test ...]``, target ``test-l2``), each on a fixed seed and from random initial state.

Miss requests come from eight simulated L1s, with at most one request outstanding per L1 and miss ID. The testbench stops sending a context two clocks after ``ctx_blocked`` rises, so a slice sees up to two more requests of a blocked context. ``m_fill_ready`` is random. The memory answers 100 to 300 clocks after the address, out of order and with bursts interleaved, with random ARREADY and injected SLVERR and DECERR, and it is reset together with the slice.

The reference is written from the interface specification. A raw request expects its sector from the memory image. When a tile is rewritten every generation is kept, and a request accepts the contents current at the last commit of its version or any later contents. A compressed request expects the decode of the lossless format. An error answer is accepted only when a read of the tile or of its metadata line delivered an error beat before the answer and was still in progress, or had ended at most 64 clocks before, when the request was taken.

Checks in every test
~~~~~~~~~~~~~~~~~~~~

================================ ===============================================================
Check                            Rule
================================ ===============================================================
Answers                          One fill per request, matching L1 and miss ID, none after reset
Data                             Sector equal to the reference
Reads                            8-beat INCR at the tile address for raw tiles, no read without a
                                 waiting request, ID not reused while outstanding, size, cache,
                                 prot and 4 KiB rules
Merging                          No second read of a tile while a read for the same slot and
                                 version is outstanding
Beat cap                         Beats outstanding never above ``cfg_beat_cap``
Quotas and floors                Entries reading per context within the quota, and the sum over
                                 contexts of max(entries, max(floor, 1)) at most 64
Handshakes                       ``m_fill`` held while stalled, outputs low in reset and during
                                 the walk, ``m_axi_rready`` high once enabled
Counters                         One ``stat_hit`` or ``stat_miss`` per request, one
                                 ``fill_stat_beat`` per beat, ``err_*`` pulses only with errors
Progress                         No request, fill, read or beat for 6,000 clocks fails the test
================================ ===============================================================

Pipeline races
~~~~~~~~~~~~~~

These tests turn the counterexamples of the protocol models into stimulus at the slice ports. Installs and CAM searches cannot be seen at the ports, so the timing is set by a fixed memory latency with ARREADY and the beats always ready, and every offset is counted from a request's acceptance or from the last beat of a read.

===================== =========================================================================================
Test                  Stimulus and pass condition
===================== =========================================================================================
l2-merge-back-to-back Two requests for one tile and version (two L1s on one sector, two L1s on both sectors of a
                      line, one L1 on both lines, two L1s on both lines), taken 1, 2 and 3 clocks apart, four of
                      each. Each tile is read exactly once and both requests are answered (model case P2).
l2-merge-late         A miss is read, and a second L1 asks for the same sector or for line 1 of the tile at every
                      offset from 16 clocks before to 16 clocks after the read's last beat, once with the fill
                      output always ready and once at 50%. Each tile is read exactly once and both requests are
                      answered once with the tile's data (model case P3). Then a commit of the slot is placed
                      from 8 clocks before to 8 clocks after the last beat, with the second request 3 clocks
                      before to 3 clocks after the commit and a request of the new version after both. Every
                      request is answered once with its own version's data, and the tile is read at most once
                      per version.
l2-sweep-distance     Two tiles whose line 0 falls in one set are read together under a 4-way mask, so their
                      last beats land 1 to 3 clocks apart in most rounds, and every line of the set is looked up
                      twice in consecutive clocks from 0 to 13 clocks after the first last beat. With two lines
                      resident no line may be read again. With four resident, the two installs evict two lines,
                      so at most two lines may be read again (model case P1).
===================== =========================================================================================

The slice holds ``s_req_ready`` low 6 and 8 clocks after a last beat, so in l2-merge-late the requests offered there are taken one clock later and those two offsets are not reached at the port.

Compressed surfaces
~~~~~~~~~~~~~~~~~~~

Compressed requests carry the metadata address and nibble of their tile, and the testbench writes codes and payloads into the memory image with the slice testbench's own encoder (``dv/l2/tile_codec.h``). A compressed request expects the decode of the tile as it stands in the image, so these tests change a tile only while no request of its slot is outstanding and then commit a new version. Besides the checks above, every compressed tile read must be 8 beats, or as long as its code. The memory model accepts a second read under an ID only behind a single metadata beat. An entry that waits on another entry's metadata line queues its 8-beat tile read before it knows the code, so for a constant tile that read may leave after the requests were answered, and it is not counted as a read without a waiting request.

========================= =========================================================================================
Test                      Stimulus and pass condition
========================= =========================================================================================
l2-comp-raw               Four tiles of code 8 on one metadata line: one metadata read and one read per tile.
l2-comp-coded             One tile of each code 1 to 7 after its metadata line is resident: one read of exactly
                          ``code`` beats per tile.
l2-comp-constant          Five constant tiles with their metadata resident: no tile read.
l2-comp-decode-error      Reserved codes 9 and 15, a payload larger than its code and a width of 9: every request
                          fails, and a reserved code causes no tile read.
l2-comp-meta-error        SLVERR on the metadata read of three tiles: all twelve requests fail.
l2-comp-constant-reads    A constant tile on a cold metadata line: exactly two reads, a 1-beat metadata read and an
                          8-beat tile read behind it under the same ID. Seven constant tiles of the now resident line:
                          no AR transfer at all.
l2-comp-sibling           Line 0 of a tile read under v1, the tile recoded, then line 1 and line 0 under v2: two tile
                          reads and two metadata reads. Line 0 in flight under v3 (or v5) for 1,500 clocks while line
                          1 is asked under v4 (or v6, with that version's metadata already resident): two tile reads,
                          and line 0 of the new version then hits.
l2-comp-version-race      A metadata read under one version, with a commit of the slot placed from 10 clocks before
                          its beat to 20 clocks after it in 16 rounds, then two more tiles of the line under the new
                          version: exactly one metadata read per version, so the raced line never serves the new
                          version.
l2-comp-meta-partition    Context 0 reads tiles on four metadata lines, context 1 then streams 500 constant tiles,
                          each on its own metadata line, and context 0 reads other tiles of its four lines. The
                          stream keeps at most six requests outstanding, so every metadata line it reads is
                          followed in flight and installed. In shared mode at least one of the four lines must be
                          read again. Partitioned, with way masks 0x000F and 0xFFF0, none may be.
l2-comp-meta-error-shared SLVERR on every read of one metadata line while 30 requests of six tiles wait on it, with
                          80 raw requests beside them: every compressed request fails, no ID is issued again before
                          the last beat of its reads, and asking the six tiles again reads the metadata line and each
                          tile once more.
l2-comp-reset             Random traffic over two compressed slots (constant, coded and raw tiles) and a raw slot,
                          reset three times with compressed reads in flight, and a compressed request offered in the
                          first clock after each walk.
========================= =========================================================================================

Measured results
~~~~~~~~~~~~~~~~

The figures below are from ``make test-l2`` on the sources of ``2687b6a``, built without coverage counters, in which all 39 tests passed. The same target also passed in the run of ``make -j6 ci`` on that commit.

=================================== ===========================================
Measurement (``make test-l2``)      Result
=================================== ===========================================
All misses at memory latency 128    1.000 beat per clock
Memory port weights 3:1             0.747 share for the heavier context
Token bucket at 32/256              0.1270 beat per clock
Floor of 16 beside a streaming peer 42 entries for the peer, never blocked
=================================== ===========================================

Every compressed-surface test passes. In l2-comp-meta-partition the stream evicts all four of context 0's metadata lines in shared mode and none when partitioned. A quota lowered under load is not checked, and mask rewrites under load are checked for data only.

Decompressor unit testbench
---------------------------

The decompressor testbench in ``dv/decomp`` drives ``ctc_decomp`` and ``ctc_decomp_locate`` side by side through a wrapper (``ctc_decomp_tb``, ``TAG_W`` of 16), with the checkers of the decompressor and the skid buffer bound. It plays the MSHR file. For every sector it drives the locator with the tile's kind, sector, code and header widths, reads three beats of the tile from the beat that the locator names, and offers them with the header, the clear value and a random tag. Beats past the bytes that memory returned for the code carry random data, as the fill storage would. Expected values come from the decoder of the reference model (``dv/model/lossless.h``), and every tile is written by the reference encoder or packed with a chosen header.

The locator is also compared with a placement computed from the lossless format. For a coded tile with ``B`` residual bits per texel, the bits of sector ``s`` run from ``48 + 16*s*B`` to ``48 + 16*(s+1)*B - 1``, which gives the first and last beat. A raw sector lies in beats ``2*s`` and ``2*s + 1``. A coded tile cannot be decoded when a width exceeds 8 or its size exceeds ``32 * code``, and a raw or constant tile always can. A coded tile without residual bits has no beat of its own, so its placement is accepted when the last beat is at most two beyond the first and lies within the ``code`` beats that memory returns.

============== ================================================================================
Check          Rule
============== ================================================================================
Data           Each sector equals the reference decode, and ``m_error`` is set exactly when the reference refuses the tile (reserved code, width above 8, payload larger than its code)
Order          One output per sector taken, in order, with its own ``m_tag``
Handshakes     ``m_valid`` and its payload held until ``m_ready``
Latency        With ``m_ready`` always high, a sector is first valid at the output at most 3 clocks after it was taken, and from the first sector taken after reset a sector is taken in every clock
Reset          ``s_ready`` and ``m_valid`` low from the second clock of reset, nothing taken before the reset appears after it
Progress       A test fails after 2,000 clocks without a transfer while sectors are waiting
============== ================================================================================

============== ================================================================================
Test           Stimulus
============== ================================================================================
decomp-locate  Every combination of the four header widths (0 to 15 each) for codes 1 to 7 and every sector, and raw and constant sectors, on the locator alone
decomp-codes   Codes 0 to 15, eight tiles each, every sector in random order, with input and output at 90%
decomp-widths  Every combination of residual widths 0 to 8 per channel (6,561 tiles) in the smallest code that holds it, or code 7 when none does, then a width of 9 to 15 in each channel
decomp-misfit  200 random width sets, each packed in every code from 1 up to the smallest that holds it (at most 7), so only a code that holds the payload decodes
decomp-random  3,600 random tiles back to back, one sector or all four, with input and output rates changed every phase from 20% to 100%. One single sector in ten is offered as a failed input, which must return ``m_error``
decomp-latency 6,000 sectors with input and output always ready
decomp-reset   Six resets of 1 to 4 clocks in mid-stream under output backpressure, each followed by a sector offered in the first clock after reset
============== ================================================================================

``make test-decomp`` builds ``build/decomp/Vdut`` and runs every test on its fixed seed (``build/decomp/Vdut [--seed N] [test ...]``). The sources are those of ``rtl/ctc_decomp.f``, so the build stops with an error when a listed file or a checker is missing, because a missing design is never counted as a pass.

Every test passed in ``make test-decomp`` on the sources of ``2687b6a``, built without coverage counters, and in the run of ``make -j6 ci`` on that commit. The latency test measured 3 clocks for every sector and took 6,000 sectors in 6,004 clocks, and the locator agreed with the format on all 1,835,136 placements.

Scrubber unit testbench
-----------------------

The scrubber testbench (``dv/scrub``) drives one ``ctc_scrubber`` from C++ under Verilator and plays every unit around it at the ports of the architecture manual (Scrubber, Sweep ports). It is built twice: at a small size, 2 L1s, 2 slices, 16 slots and 4-bit versions, so that versions wrap within a few hundred writes, and at the shipped size, 8 L1s, 4 slices, 1,024 slots and 8-bit versions. ``make test-scrub`` builds and runs both (``scrub-small`` and ``scrub-shipped``), each test from reset on a seed derived from its name.

Environment
~~~~~~~~~~~

================ ================================================================================================
Part             Behaviour
================ ================================================================================================
Descriptor table One version write at a time, offered only once ``enable`` is high. ``pending_valid`` is high from the clock after the write, and the commit read happens in the first clock in which ``commit_hold`` is low. The slices' shadows take the new version 3 clocks later, L1 lookups 4 clocks later, and ``commit_done`` pulses 5 clocks after the commit read.
L1s              256 lines each, with valid, slot and version. Lookups allocate lines at random under the L1's own copy of the descriptor, only for slots that the L1 has seen committed since reset, and half of them send a miss that returns after 5 to 400 clocks (12,000 to 13,000 for 1% of them in the epoch test) and records the ``epoch`` of its clock. ``epoch_pending`` is the OR of the outstanding misses of each epoch. A sweep read is answered in the next clock with the line as it was when read, and an invalidate clears a line only when it is valid with the named slot and version.
Slices           2,048 L2 lines and 256 metadata lines each. Installs carry the slice's shadow version and come only for slots committed since reset. ``sweep_ready`` is random per slice in the stall test and high otherwise. A taken step is applied 2 to 7 clocks later against the shadow of that clock, and invalidates an L2 line, and in the first 256 indices a metadata line, of another version.
Software         Random version writes over a few slots, the last two of the table among them. A share of them is chosen among the versions that must alias, the rest are the next version or, one in ten, any version.
================ ================================================================================================

Reference
~~~~~~~~~

The reference keeps, for every slot, the current version ``c`` as taken at ``commit_done``, with the clock at which each version became current, and the clock of the last release of a held write. A slot has no version before its first commit after reset, and that commit sets ``o`` and ``c``, so a write to a slot not yet committed never aliases and the history of a slot starts at its first commit. Passes are seen at the slice ports, from the first step offered until every slice has taken all 2,048 indices. The scrubber takes the snapshot ``s`` of a pass no later than the pass's first step, and moves ``o`` to it no earlier than the end of that pass and no later than the walk of the next one. ``o`` is therefore a version that was current at some clock between the end of the pass two before the last completed one and the start of the last completed one, or the version current at the last release if that is later. A write must be held when its version differs from ``c`` and lies in the circular interval from every such ``o`` to ``c``, and may be held when it lies in the interval from one of them.

================ ================================================================================================
Check            Rule
================ ================================================================================================
Alias rule       A write that must be held is held. A write that cannot alias is committed at most 5 clocks after ``pending_valid`` rises, the longest check that the interface specification allows.
Release          No commit names a version that a modelled L1, L2 or metadata line of the slot carries. When a write that must be held, or was held for more than 5 clocks, is released, every modelled line of the slot carries ``c``, and no L1 miss allocated before the first held clock is outstanding.
Hold bound       With every slice ready, a held write is released at most 8,192 clocks (two passes) after its first held clock, plus the time until the last miss outstanding then returns, plus 16. The bound of 10,264 clocks at the block allows for slices that leave contested slots to lookups.
L1 sweep         A sweep answer whose version differs from ``c`` is followed by a matching invalidate within 16 clocks. No invalidate clears a line of the current version, and every L1 line is read between two pass ends. Both rules wait 8 clocks after a commit of the slot.
Slice sweep      A step is held with its index until taken, a new index is offered only after every slice has taken the current one, and each slice takes every index once per pass.
Pacing           At most SCRUB_RATE + 1 steps are offered in any 256 clocks in which no write is held. With every slice ready a pass takes at most 4,096 clocks at full rate (SCRUB_RATE 256, or held throughout), and at most 2,048 x 256 / SCRUB_RATE + 2 x NUM_SLOT + 512 clocks at a lower rate.
Reset            No sweep or invalidate valid from the second clock of reset until ``enable``, and ``init_done`` within 2,048 clocks.
================ ================================================================================================

Tests
~~~~~

=========== ==================================================================================================
Test        Stimulus and pass condition
=========== ==================================================================================================
init        Four resets. A version write offered in the first enabled clock after each must not be held.
alias       200,000 clocks at full rate with every slice ready, six slots, 40% of the writes aliasing. At least 5 holds.
wrap        Every version of one slot in turn, three times over, at SCRUB_RATE 1. At least 2 holds.
stalls      SCRUB_RATE 256, 100 and 16 with every slice ready half of the time. The bounds that assume ready slices are not judged.
epochs      1% of the misses last 12,000 clocks, 70% of the writes alias. At least 3 holds.
rate        SCRUB_RATE 1, 16, 100 and 256 without aliasing writes, a pass completed at 16 and above, and at 1 a held write that must complete a pass at full rate. The held write goes to a slot that the random writes never touch, after they have stopped and the last of them is committed, and the slot is committed twice before it, because a first commit leaves nothing older in the interval.
reset       Eight resets, every second one while an aliasing write is held (at least two), each followed by a version write in the first enabled clock. A hold counts once it has outlasted the check of an ordinary write.
=========== ==================================================================================================

Results
~~~~~~~

Both builds pass every test at seed 1. The figures below are from the run of ``make -j6 ci`` on ``2687b6a``.

============= ====================================================================================
Run           Figure
============= ====================================================================================
wrap          768 commits and 3 holds at the shipped size, worst hold 6,136 clocks
epochs        14 holds at the shipped size, worst 12,883 clocks with misses of 12,000 clocks outstanding
============= ====================================================================================

Translation unit testbench
--------------------------

The translation testbench (``dv/xlate``) drives one ``ctc_l2_xlate`` from C++ under Verilator and plays the MSHR file on ``s_rd``, the memory port on ``m_rd`` and ``s_beat``, and the control block on the configuration and invalidation inputs. Each test is its own make target (``make xlate-merge``) and runs from reset on a fixed seed. All targets share the build ``build/xlate/Vdut``, which runs one test by name (``build/xlate/Vdut xlate-merge [--seed N]``). With ``XLATE_TRACE`` set in the environment it prints every take, walk read, walk answer, fault, pulse and reset with its clock. The build binds the unit's checker (``ctc_l2_xlate_chk``) and that of ``ctc_rr_arb``.

Environment
~~~~~~~~~~~

================ ================================================================================================
Part             Behaviour
================ ================================================================================================
MSHR file        64 entries, which are also the AXI IDs. An entry issues a metadata read, a tile read, or a metadata read followed by its tile read, back to back or up to 40 clocks later. A read is offered only for a context whose ``s_rd_ready`` bit is high, and an ID is used again only after all its reads have ended (last beat or ``m_fault``) and ``id_hold`` is low for it. Tests can give each context its own range of IDs.
Memory port      One queue per context of random depth (1 to 8). ``m_rd_ready[c]`` is a register, high when the queue has room and a random draw allows it. Tests can also hold a queue's ready low in every odd or every even clock. One read per clock is issued to memory, round robin over the contexts. A context can be blocked (never ready, nothing issued) or held (reads taken, none issued).
Memory           Each read returns after a random latency, reads of one ID in order and reads of different IDs out of order, beats of different IDs interleaved, and a beat in a random share of the clocks. SLVERR or DECERR (``s_beat_error``) is injected on walk reads and data reads at a set rate or on chosen reads. A walk read returns the 32 bytes of the table memory at its address as they are when the read is issued.
Page tables      Per context a level-1 table of 4,096 entries of 8 bytes at a 4 KiB aligned base and one level-2 table per level-1 region in use, in the entry format of the interface specification, with the ignored bits of every entry random. Entries never written read with VALID clear and random other bits. Tables lie at and above 0xF0_0000_0000, and data pages and virtual addresses below it. Pages of one region are clustered, so a walk beat often holds several valid entries.
Control block    One invalidation at a time. In the clock of a pulse the tables of the named contexts can be kept, rewritten in place (new pages), given new level-2 tables, or moved to a new base, and translation can be switched on or off, each with ``cfg_xlate_enable`` and ``cfg_xlate_base`` changed in that clock. Pages and regions can change validity at a rewrite.
================ ================================================================================================

Reference and checks
~~~~~~~~~~~~~~~~~~~~

The reference keeps, per context, the tables and configuration in force between pulses (an epoch), and per ID the state of its reads. A tile read taken with translation on is parked in the unit until it leaves on ``m_rd`` or fails on ``m_fault``. Every read of the unit itself on ``m_rd`` is a walk read when its address is in the table region and the tile read of its ID otherwise.

================ ================================================================================================
Check            Rule
================ ================================================================================================
Pass-through     A metadata read, or a tile read of a context with translation off, is on ``m_rd`` in the clock it is taken, with every field unchanged.
Translation      A parked tile read leaves at least one clock after it was taken, with its length, its context and PA = {page, VA[15:0]} from the tables in force when it leaves. Only in the clock of a pulse may it leave with the translation from before, a tolerance that the RTL no longer needs (xlate-inval-stage and the checker assertion ``issue_not_invalidated`` check the stricter rule). It never leaves when its page is unmapped in those tables, and leaves with its VA when translation is off by then.
Hits             In the directed tests a read of a page translated before, with every queue ready and no other read of the unit, is on ``m_rd`` exactly one clock after it was taken.
Walk reads       ARLEN 0, 32-byte aligned, under the ID of a parked tile read of the same context, at the level-1 entry address of its VA or the level-2 entry address given by the level-1 entry. A level-2 read that starts a walk needs a level-1 read of its region since the last pulse or reset. At most two walks of a context and one walk of a page are in flight. In the merge test both reads are under the ID of the first miss.
Beats            A walk beat never reaches ``m_beat``. Every other beat is on ``m_beat`` in its own clock with ID, data, error and last unchanged, and ``m_beat_valid`` is low without a beat.
Faults           ``m_fault`` names only a parked tile read, and only after a walk of its page ended with an invalid entry or an error and while that walk could still have been joined (up to 2 clocks after its last ``m_fault``). Every entry of the page taken from the walk's first read to 2 clocks before its answer must fail, unless a walk of the page succeeded since the last pulse. Each ``fault_valid`` matches one faulting walk in context, page and kind, and every faulting walk that was not discarded is reported.
Invalidation     ``inval_done`` comes once per pulse, never before the last beat of every tile read of the named contexts that left with a translated address before the pulse, and at most 64 clocks after the last of those beats, of the beats of discarded walks and of reads that left in the clock of the pulse or the next. A walk in flight at the pulse reports no fault.
``id_hold``      High for an ID from the clock a walk read under it is on ``m_rd`` until the clock of its beat, and low for every ID at the end of a test.
Handshakes       ``m_rd_valid`` only for a context whose ``m_rd_ready`` bit is high. ``s_rd_ready[c]`` only when ``m_rd_ready[c]`` is high, all of ``s_rd_ready`` low in a clock in which ``m_rd`` carries a read of the unit, and ``s_rd_ready`` unchanged by ``s_rd_valid`` in the same clock.
Counts           One ``walk_valid`` per walk seen on ``m_rd`` while no pulse or reset cut a walk short, and at least one otherwise.
Reset            Every output valid, ``s_rd_ready`` and ``id_hold`` low from the second clock of reset.
Progress         A test fails when a read neither leaves nor fails within 20,000 clocks, or when the reads are not all ended in its final drain.
================ ================================================================================================

A walk answer that comes in the clock of a pulse, or at most 2 clocks before it, may be used or discarded, and so may a walk read whose address is the same under the tables before and after a pulse, which happens when tables are kept or rewritten in place.

Tests
~~~~~

==================== ==================================================================================================
Test                 Stimulus and pass condition
==================== ==================================================================================================
xlate-pass-hit       Four contexts with translation off stream metadata and tile reads while each of four others walks one page and then hits it 8 times, half of them behind a metadata read. Every hit takes exactly one clock.
xlate-merge          Six misses of one page, three with metadata reads, make one walk of two reads under the first miss's ID and one ``walk_valid``. A second page of the region then reads only its level-2 entry, and a page of another region its level-1 entry again.
xlate-slots          Five misses of different pages behind walk reads of 200 clocks. Walks start in the order of the misses, within 2 clocks, the third only after a walk answer, while a miss of another context walks and leaves before that answer.
xlate-slot-queue     Misses of one page, mapped and then unmapped at level 2, queued behind two busy walk slots with a miss of another page.
xlate-slot-race      The same queue with the walk of the queued page answering 4 clocks before to 4 clocks after the other slot frees.
xlate-slot-flood     60 misses of one context over 60 pages, one in five behind a metadata read, with walk reads of 300 clocks, so that most of them wait for a slot. A resident page of another context still hits in one clock.
xlate-slot-order     Both slots busy with walks of 100 and 400 clocks and a miss queued, then a miss of another page taken from 8 clocks before to 4 clocks after the shorter walk ends, 13 cases. The queued miss walks first.
xlate-fault-level1   Three misses of a page whose level-1 entry is invalid, each failed once, one report of kind 0 and one walk read, then one more miss that must walk and be reported again. Two contexts.
xlate-fault-level2   The same with an invalid level-2 entry and kind 1.
xlate-walk-error     An error answer to a level-1 walk read, and then to a level-2 read after the region's level-1 entry is cached, with four waiters each. Every waiter fails, one report of kind 2, and the next miss of the page walks again and translates.
xlate-inval-walk     A pulse that moves the tables while a walk is at level 1, with a translated read still in memory and a walk of another context beside it, then one while the level-2 read is out, translation switched off under a waiting miss and on again, a pulse with nothing in flight, a pulse with the tables kept (the named context walks again, the other keeps its hits), and a read held in the memory port queue for 500 clocks after the pulse.
xlate-inval-queued   32 rounds of a walk read held in the unit by a blocked queue across one or two pulses, at either level, after an earlier walk of the page was discarded or not, with a crowd of walks in two contexts or not, held 60 or 600 clocks.
xlate-inval-answer   168 cases of a pulse from 4 clocks before to 2 clocks after a walk answer at either level, with the queue held around the answer for 0, 2 or 4 clocks, the tables kept or given new level-2 tables, and the other slot busy with two misses queued or not.
xlate-inval-stage    Four rounds of a read of a resident page taken in the clock before a pulse that keeps the tables, so that its lookup stage falls in the pulse clock. The read must not leave in that clock, its page must be walked again, and ``inval_done`` must come before the read's last beat.
xlate-id-hold        A walk read of 400 clocks under the first of two misses, then a pulse that unmaps the page, so that a new walk of 20 clocks can fail the first miss while its discarded read is out. Eight rounds with a third miss taken 0 to 3 clocks after the pulse.
xlate-cross-context  Traffic of four contexts with 8 IDs each, then context 1's queue blocked for 4,000 clocks while context 3's walks take 3,000 clocks. Contexts 0 and 2 drain within 2,000 clocks and a hit of context 0 takes one clock.
xlate-ready-toggle   Six misses of context 3 wait on one walk while the queues of contexts 1 and 2 are ready in alternate clocks, so that their level-2 reads are picked in every clock and never sent. The six reads leave within 32 clocks of the walk answer.
xlate-reset          Six resets of 1 to 4 clocks under traffic with walks and invalidations in flight. A miss offered from the first clock after reset is taken in the first or second clock and walks again.
xlate-tlb            Eight pages of context 0 hit after their walks, 32 walks of context 1, and the eight pages still hit with no walk. Eight new pages of context 0 then replace them and all hit, which holds for round robin, least recently used and first in first out replacement.
xlate-answer-race    A miss taken 4 clocks before to 2 clocks after the answer of the walk of its page, mapped or unmapped, with the other slot idle or busy.
xlate-random-plain   100,000 clocks of random traffic on all contexts, translation on for a random set, queues ready 70 to 100% of the clocks, latency 20 to 150.
xlate-random-errors  As above with 5% walk read errors, 2% data read errors and an invalidation every 500 clocks on average, latency 20 to 200.
xlate-random-inval   Heavier traffic with queues of 1 to 4 reads ready 50 to 100% of the clocks, latency 100 to 300, pulses every 250 clocks on average and translation switched in one pulse in ten.
xlate-random-reset   The cases of xlate-slot-order and xlate-ready-toggle, then walk and data read errors, invalidations, translation switched in one pulse in twenty, and eight resets under traffic.
xlate-random-hits    Six pages per context, one in twenty unmapped and none changed at a pulse, 8 IDs per context, so most tile reads hit.
xlate-random-thrash  64 pages per context, 4 IDs per context, two resets.
xlate-random-stalls  Two contexts at a time with their queues blocked for 1,500 to 3,000 clocks, 40 times, with walk errors and invalidations.
==================== ==================================================================================================

Results
~~~~~~~

Every test passed in ``make -k -j2 xlate-pass-hit ... xlate-random-stalls`` on the RTL and checker of ``5acb9fc``, built with coverage counters. The seven random tests also passed at seeds 100 to 119 and the directed tests at seeds 200 to 209 (``build/xlate/Vdut <test> --seed N``). The first RTL of the unit failed xlate-answer-race, xlate-slot-race and five random tests: a miss that joined a walk also stayed queued for a slot, and was later released, failed or walked a second time. ``make test``, ``make coverage`` and the mutant runs were not run with these tests. The checker assertions that carry the formal properties of the unit (formal verification manual, Address translation) were added on ``75ecee0``, and all 23 tests passed again on that commit (``make -j2 xlate-pass-hit ... xlate-random-stalls``). The later test xlate-inval-stage failed on the earlier RTL, where a read whose lookup fell in the pulse clock left with the dropped translation and ``inval_done`` waited for its last beat. A read of an invalidated context in the lookup stage in the pulse clock is now looked up again, the checker asserts that no read of the context leaves in that clock (``issue_not_invalidated``), and all 27 tests passed (``make -k -j4 xlate-pass-hit ... xlate-random-stalls``).

xlate-slot-order and xlate-ready-toggle were added for two mutants that survived xlate-random-reset (see the mutation manual). All 25 tests passed in ``make -j2`` of every target on the RTL of ``be8d89f`` with coverage counters, the two new tests also at seeds 200 to 209 and xlate-random-reset at seeds 100 to 119. ``make test`` and ``make coverage`` were not run.

================== ====================================================================================
Run                Figure
================== ====================================================================================
xlate-merge        six waiters on ``m_rd`` within 7 clocks of the level-2 answer
xlate-inval-walk   ``inval_done`` 2 clocks after the last beat of the read translated before the pulse, and 2 clocks after the pulse with nothing in flight
xlate-id-hold      7 of 8 rounds failed the first miss while its discarded walk read was out
xlate-reset        s_rd_ready was low in the first clock after every reset, so each miss was taken in the second
xlate-random-hits  430 walks for 6,217 translated reads, 4,780 of them on ``m_rd`` one clock after they were taken
================== ====================================================================================

Coverage
--------

Every test build carries Verilator's coverage counters (``--coverage-line --coverage-toggle --coverage-expr --coverage-user``), except that the top-level build has no toggle counters (see Run time in CI). Each build binds a small module (``dv/coverage``) into its top, and its final block writes the counts of that model to ``build/results/coverage`` when the test ends. A test that builds several models writes one file per model. ``make coverage`` merges the counts with ``verilator_coverage`` and reports four measures per unit (the folder under ``rtl/``) and overall, and the count of every cover property. The reference model test (model-unit) runs no RTL and is left out.

``make test`` records a checksum of the sources it ran on (``Makefile``, ``mk``, ``rtl``, ``dv``, ``sw`` and ``scripts``). ``make coverage`` reports on the counts of that run when the checksum still holds, and otherwise runs ``make test`` first, so it also works alone from a clean tree. The mutant copies are built without counters (``CTC_COVERAGE=0``), and a test run with ``CTC_COVERAGE=0`` leaves no counts, which ``make coverage`` reports as an error.

The merged data is left in ``build/coverage/merged.dat``, the report in ``build/coverage/report.txt``, every uncovered line, branch, toggle bit and expression term by unit in ``build/coverage/uncovered.txt``, and every source file annotated with the count of each of its points in ``build/coverage/annotated``. ``make coverage-report`` judges the data of the last run again.

Counting
~~~~~~~~

Verilator 5.052 places these points. The type and the comment are fields of each point in ``coverage.dat``.

============ ============== ====================================================================
Type         Comment        Placed on
============ ============== ====================================================================
``line``     ``block``      The statements of a process, task or function that run whenever it runs
``branch``   ``if``,        Each arm of an ``if`` that is not part of an ``else if`` chain, the
             ``else``       missing ``else`` included
``line``     ``elsif``      Each arm of an ``else if`` chain that is followed by another ``else if``
``line``     ``if``,        The last ``if`` of a chain and its final ``else``
             ``else``
``line``     ``case``       Each ``case`` item, the ``default`` included when it is written
``branch``   ``cond_then``, Each arm of a ``?:`` on the right of an assignment, continuous
             ``cond_else``  assignments included
``toggle``   signal, bit    A rise (``0->1``) and a fall (``1->0``) of each bit of a port, net or
             and direction  variable, continuous assignments included
``expr``     terms          One row of the truth table of a logical expression, up to 32 rows
                            per expression (``--coverage-expr-max``)
``user``     label          Each ``cover property``
============ ============== ====================================================================

Verilator does not separate lines and branches by type, because case items and the arms of ``else if`` chains are typed as lines. The report takes the four figures as follows.

* Lines. Every line or branch point names the source lines that it spans, and a source line counts as covered when every point attached to it was hit. This is the rule of ``verilator_coverage --annotate`` ("lines with all attached points covered"), so an arm that was never taken leaves its own lines uncovered and also the line of its condition. Continuous assignments without a ``?:``, declarations and port lists carry no such point.
* Branches. Every line or branch point except ``block`` counts as one branch, whatever its type. These are the arms of every ``if``, ``case`` and ``?:``. A case without a ``default`` has no point for the values that no item names.
* Toggle. A bit counts as covered when both its rise and its fall were seen. This is the measure that reaches a unit written in continuous assignments, such as ``ctc_xbar``. It is counted in the unit builds only, so ``ctc_top`` has no toggle points. Signals and arrays above ``--coverage-max-width`` (256 bits) carry no toggle point, so the storage arrays of ``ctc_ram_sp`` and ``ctc_ram_1r1w`` have none.
* Expressions. Every row counts once. A row gives the values of the terms that decide the expression and the result they give (``(valid==1 && full==0) => 1``).

Points are merged over instances, parameter sets and builds by file, line, column and comment, so a point counts as hit when any instance in any test hit it.

Only files under ``rtl/`` are counted. The testbench wrappers, the checkers, the coverage module and the C++ are not, and neither are the ASAP7 macro models in ``rtl/common/asap7``, which stand in for PDK macros. ``dv/coverage/coverage.vlt`` switches the counters off in those files, which also saves run time. The cover properties of the checkers are kept. Verilator places points only in code that a build elaborates. The macro branches of ``ctc_ram_sp`` and ``ctc_ram_1r1w`` are selected by ``CTC_ASAP7``, which only the six ASAP7 smoke builds define, so their figures come from those tests alone, and a macro geometry that no instance uses has no points at all. The same holds for any generate branch that no build selects.

Exclusions
~~~~~~~~~~

Every exclusion is a row of ``dv/coverage/exclusions.tsv`` with its measure, file, line (or ``*``), the comment or signal it matches and its reason. The report takes the matching points out, prints every row with the number of points it took out, and fails when a row matches nothing, so the table stays true when the RTL moves. A region switched off in the RTL with ``// verilator coverage_off`` is listed as a ``region`` row, and the report fails when the RTL and the table disagree on such a region.

======== ================================ =====================================================================
Measure  Point                            Reason
======== ================================ =====================================================================
region   ``ctc_ctrl_regs.v``, ``default`` Context register words 6 and 7 set ``write_error`` and never reach
         of the context register write    the write ``case``, so its ``default`` item cannot be taken.
branches ``ctc_scrubber.v``, the missing  The check state enters CHECK_READ in the clock that sets
         ``else`` of ``op_check_reg`` in  ``op_check_reg``, both from ``check_go``, and one reset clears both,
         CHECK_READ                       so ``op_check_reg`` is always set in CHECK_READ.
======== ================================ =====================================================================

Cover points
~~~~~~~~~~~~

The cover properties below stand for the corner cases of the requirements and for the cover points of the test plan that a checker can see. Each is reported by its checker and label.

======================================== ==================================================================
Cover point (checker.label)              Reached when
======================================== ==================================================================
ctc_l2_tag_chk.install_after_commit      A fill is installed after its slot was committed to another version (a version bump races a fill)
ctc_l2_tag_chk.other_version_resident    A lookup finds its line resident under another version
ctc_l2_tag_chk.sibling_other_version     A line is installed while the last install of the other line of its tile carried another version
ctc_mshr_chk.sibling_in_flight           A miss reaches the decision stage while a tile read of the same slot and tile under another version is in flight
ctc_decomp_chk.constant_sector           A sector of a constant tile is decoded
ctc_decomp_chk.coded_sector              A sector of a coded tile is decoded
ctc_decomp_chk.raw_sector                A sector of a raw tile is passed through
ctc_decomp_chk.failed_sector             A sector whose tile or metadata read failed is offered
ctc_decomp_chk.decode_error              A reserved code, a width above 8 or a payload too long for its code is refused
ctc_scrubber_chk.write_held              A version write is held because its version may still be resident (the counter wraps with lines resident)
ctc_scrubber_chk.held_write_released     A held version write is released
ctc_scrubber_chk.l1_line_invalidated     A sweep invalidates an L1 line of an old version
ctc_l2_tag_chk.way_mask_under_load       WAY_MASK changes while lookups are in the tag pipeline
ctc_l2_tag_chk.mode_under_load           The partition mode or a stereo pair changes while lookups are in the tag pipeline
ctc_l2_tag_chk.stereo_pair_changed       The stereo pair changes while stereo mode stays on
ctc_l2_tag_chk.empty_allocation_mask     A request is taken whose context may allocate in no way
ctc_mshr_chk.error_several_targets       A tile beat carries SLVERR or DECERR while two or more targets wait on its entry
ctc_xbar_chk.reset_under_traffic         Reset is asserted in the clock after a request or fill was valid at the crossbar
ctc_ctrl_chk.reset_with_access_open      Reset is asserted with an AXI4-Lite write or read accepted and not answered
ctc_desc_table_chk.reset_in_walk         Reset is asserted during the init walk
ctc_scrubber_chk.reset_in_pass           Reset is asserted during a sweep pass
ctc_scrubber_chk.reset_while_held        Reset is asserted while a version write is held
ctc_ctrl_chk.access_after_walk           An AXI4-Lite write or read is accepted in the first clock after the init walk
ctc_xbar_chk.request_input_full          An L1 request waits at a full crossbar input
ctc_xbar_chk.fill_input_held             A slice fill waits at the crossbar
ctc_l2_tag_chk.hit_queue_full            A request waits because the hit queue has no credit
ctc_mshr_chk.file_full                   All 64 entries of a slice are in use while a miss that merges into none is in the decision stage
ctc_xbar_chk.context_blocked             A slice blocks a context at the crossbar (quota reached or entries kept for floors)
ctc_mshr_chk.quota_reached               A miss is refused while its context holds QUOTA entries or more
ctc_mshr_chk.floor_reached               A miss of a context at its reserve and below its quota is refused because the free entries are kept for the floors of other contexts
ctc_mshr_chk.retry_parked_again          A retry reaches the decision stage and is parked again
ctc_ctrl_chk.write_waits_while_held      An AXI4-Lite write is offered while a version write is held
ctc_ctrl_chk.read_while_held             An AXI4-Lite read is answered while a version write is held
ctc_desc_table_chk.staging_conflict      A descriptor word is written for one slot while another slot is staged
ctc_desc_table_chk.version_only_commit   A VERSION write commits with nothing staged
ctc_desc_table_chk.partial_strobes       A descriptor word is written with some byte strobes low
ctc_desc_table_chk.texel_1_byte          An enabled descriptor of 1-byte texels is committed
ctc_desc_table_chk.texel_2_bytes         An enabled descriptor of 2-byte texels is committed
ctc_desc_table_chk.texel_4_bytes         An enabled descriptor of 4-byte texels is committed
ctc_desc_table_chk.texel_8_bytes         An enabled descriptor of 8-byte texels is committed
ctc_mem_port_chk.setting_during_walk     FLOOR or BEAT_CAP changes while the parts of the beat reserve are being formed
ctc_mem_port_chk.pick_during_walk        A reserve pick is issued under the old parts while new parts are being formed
ctc_init_walk_chk.walk_ended             An initialization walk runs to its end
ctc_l2_tag_chk.sweep_slot_given_up       A sweep step waits while a lookup takes the contested tag slot
ctc_l2_sweep_chk.meta_lookup_lost        A metadata lookup loses its slot to a sweep step
ctc_l2_xlate_chk.cover_walk_merge        A tile read misses on a page that a walk slot of its context is walking and joins that walk
ctc_l2_xlate_chk.cover_both_slots_busy   Both walk slots of a context are busy
ctc_l2_xlate_chk.cover_fault_level1      A walk faults on a level-1 entry with VALID 0
ctc_l2_xlate_chk.cover_fault_level2      A walk faults on a level-2 entry with VALID 0
ctc_l2_xlate_chk.cover_walk_read_error   A walk faults on a walk read answered with an error
ctc_l2_xlate_chk.cover_inval_during_walk An invalidation names a context that has a walk in flight
ctc_mshr_chk.fault_with_metadata_open    A translation fault reaches an entry whose own metadata read is still outstanding, which only an entry that joined another entry's walk can meet
======================================== ==================================================================

The six points of ``ctc_mshr_chk`` without translation are reached in ``mshr-smoke``. Its case ``file_full_miss_waits`` fills all 64 entries from eight contexts while memory holds the data, then sends one more miss. ``fault_with_metadata_open`` is reached in every round of ``top-xlate-meta-open``, 4 times in ``make top-xlate-meta-open`` on ``056474f`` and 4 times in the ``make coverage`` of ``.ci/run`` on ``6936f8d``, where all 60 written points were hit and the 47 of the test plan were met. The other cover points of the test plan (lanes that share a sector, a quad on four banks, interleaved and reordered beats, and the failing beat of a merged read) are seen only by the L1 tag and memory port checkers, which have no cover properties for them yet. They are reached by construction in the tests named in the plan. The two points of ``ctc_mem_port_chk`` are reached in ``mem-port-smoke``, in its case of settings written under traffic.

Pass rule
~~~~~~~~~

``make coverage`` fails when a test fails, when a test leaves no coverage file, or when a line of the merged data cannot be parsed. It also fails when an exclusion matches nothing or a region switched off in the RTL has no row. The target is 90% on each of the four measures for every unit and overall, and every cover point hit. A missed target is reported and fails the run unless ``dv/known_failures.txt`` lists it, with the names ``coverage-<unit>-<measure>`` (``lines``, ``branches``, ``toggle`` or ``expr``, and ``overall`` for the whole design) and ``coverage-<checker>.<label>``. A listed target that is met fails as well, so the list stays true. A cover point that no build compiles counts as not hit.

Results
~~~~~~~

The figures below are from ``make coverage`` within the run of ``make -j6 ci`` on a clean clone of ``2687b6a``, the final RTL (see Run time in CI). Every test target passed, and the two-core runs of the same commit and of the release (``edcbc97``) gave the same report, the latter with 45 cover points.

========= ============= ====== ============= ====== =============== ====== ============= ======
Unit      Lines         %      Branches      %      Toggle bits     %      Expr. terms   %
========= ============= ====== ============= ====== =============== ====== ============= ======
common    172 / 176     97.7   89 / 93       95.7   6,330 / 6,680   94.8   208 / 214     97.2
ctrl      221 / 221     100.0  116 / 116     100.0  5,556 / 5,934   93.6   190 / 193     98.4
desc      144 / 144     100.0  54 / 54       100.0  2,104 / 2,120   99.2   159 / 159     100.0
l1        815 / 815     100.0  268 / 268     100.0  13,231 / 13,292 99.5   613 / 619     99.0
l2        1,349 / 1,350 99.9   559 / 560     99.8   35,247 / 35,682 98.8   2,200 / 2,224 98.9
scrub     163 / 163     100.0  91 / 91       100.0  772 / 773       99.9   135 / 135     100.0
top       5 / 5         100.0  2 / 2         100.0  none                   50 / 50       100.0
xbar      17 / 17       100.0  2 / 2         100.0  12,027 / 12,098 99.4   44 / 44       100.0
Overall   2,886 / 2,891 99.8   1,181 / 1,186 99.6   75,267 / 76,579 98.3   3,599 / 3,638 98.9
========= ============= ====== ============= ====== =============== ====== ============= ======

An earlier run of ``make coverage`` on ``b4f5cea`` with toggle counters in the top-level build as well gave 2,085 of 2,159 toggle bits (96.6%) for ``ctc_top``. That figure was not measured on the final RTL.

Every cover point then written was hit, 44 in all, among them the 39 of the test plan (``COVER_POINTS`` in ``mk/coverage.mk``), from twice (``file_full``, in ``mshr-smoke``) to over a million (``context_blocked`` and ``request_input_full``). ``build/coverage/report.txt`` lists them all. Since that run ``ctc_mshr_chk.retry_parked_again`` was added, so 45 points are written and 40 of them are in the test plan. The new point was hit 4,107 times in one run of ``make mshr-smoke``, but the count of 45 has not yet been measured by ``make coverage``.

Regression
----------

``make regress`` repeats every test whose stimulus is drawn from its seed at 20 further seeds, 1001 to 1020, outside CI. At each seed it runs the unit binaries ``build/l1/Vdut``, ``build/l2/Vdut``, ``build/decomp/Vdut`` and both scrubber builds once, each with every test inside it, the seven random tests of the translation unit (``xlate-random-*``) in one run of ``build/xlate/Vdut``, and the top-level tests random, random-compressed, upscaler, upscaler-compressed, errors, reset, versions, wrap-traffic, version-race, partition-rewrite, partition-burst, stats-exact, compression-errors, xlate-mixed, xlate-faults, xlate-walk-error, xlate-invalidate, xlate-settings and xlate-reset once each. The top-level runs that measure a target (throughput, fill cost, fairness, isolation, quotas and progress) and the directed top-level runs are not repeated, and neither are the directed tests of the translation unit and the smoke tests, whose seeds are fixed in their sources. The target is meant to be run niced with at most three jobs (``nice make -j3 regress``). Without the coverage counters, a top-level run took from 1 second (compression-errors) to 4.8 minutes (partition-rewrite) in the run of Results, and the whole target took 64 minutes on three jobs, builds included. Earlier runs on a more heavily loaded machine took up to 13 minutes for one run of partition-rewrite, and the time-out below is set from that figure.

Every run writes its log to ``build/regress``. The target then counts the result line of every test in every log and writes ``build/regress/summary.txt`` with the runs, passes, known failures and failures of each test. A log without its closing count line is reported as unfinished and fails the target.

The last run was made at ``fb28e39``, which has the exact commit point and the registered install choice, by ``nice make -j2 CTC_COVERAGE=0 regress`` and, after an hour, by the remaining 219 jobs under ``nice make -j5`` followed by ``make regress-summary``, on the 8-core machine while layouts, synthesis and other test runs shared it (load about 15). All 360 jobs ran to their closing count line: 2,000 runs of 100 tests passed, none failed and none timed out. The longest job was partition-rewrite at seed 1005 (846 seconds), and the jobs add up to 26,300 seconds. That run predates the translation entries, which were run on their own as below.

Every job is stopped after ``REGRESS_TIMEOUT`` seconds of wall clock (2,400 by default, about three times the longest run), because the cycle watchdog of a testbench does not fire when the model itself stops advancing. A stopped job prints a ``TIMEOUT`` line with its seconds, is listed as timed out in the count and fails the target. A time-out is never counted as a pass.

``make regress-summary`` takes the same count over the logs already in ``build/regress`` and runs nothing, so a regression made job by job (``make regress-<job>``) is counted by the same rules. A job without a log is reported as not run and fails the count, as does an unfinished or timed-out one.

A failure at a regression seed is listed in ``dv/known_failures.txt`` as the test name followed by ``@`` and the seed (``scrub-small-alias@1002``). Each run reads only the entries of its own seed, with the suffix removed, so an entry never applies at the base seed or at another seed. A listed run that passes fails the target, as in ``make test``.

Results
~~~~~~~

The figures below were measured on commit 2f67ab0, whose RTL and testbench are those of the release (``8c9d5f7``), by one run of ``nice -n 3 make -j3 CTC_COVERAGE=0 regress`` on a shared 8-core machine that was also running synthesis and layout. The binaries were built without the coverage counters, which change neither the design nor the testbench. The ``regress`` target of that commit had no time-out. The longest job (partition-rewrite at seed 1016) took 286 seconds, well inside the later limit of 2,400. Every one of the 360 jobs ran to its closing count line, and none was left out. The run took 64 minutes of wall clock, of which the build of the top-level model took 9 minutes, and its jobs add up to 176 minutes.

============================================== ===== ====== ===== ======
Test                                           Runs  Passed Known Failed
============================================== ===== ====== ===== ======
every test of the L1 binary (25)               20    20     0     0
every test of the L2 binary (39)               20    20     0     0
every test of the decompressor binary (7)      20    20     0     0
every test of the small scrubber build (7)     20    20     0     0
every test of the shipped scrubber build (7)   20    20     0     0
top-compression-errors                         20    20     0     0
top-errors                                     20    20     0     0
top-partition-burst                            20    20     0     0
top-partition-rewrite                          20    20     0     0
top-random                                     20    20     0     0
top-random-compressed                          20    20     0     0
top-reset                                      20    20     0     0
top-stats-exact                                20    20     0     0
top-upscaler                                   20    20     0     0
top-upscaler-compressed                        20    20     0     0
top-version-race                               20    20     0     0
top-versions                                   20    20     0     0
top-wrap-traffic                               20    20     0     0
============================================== ===== ====== ===== ======

Every run passed, and ``dv/known_failures.txt`` holds no entry for a regression seed. A unit binary runs each of its tests once per seed, so the 1,700 unit runs are 85 tests at 20 seeds, and with the 260 top-level runs the regression made 1,960 runs.

The same count, 1,960 runs with every run passing, was measured earlier on ``d9a7b88``, before the slice's storage reductions (the clear values and the metadata line table of the MSHR file in register files, the header store macro of the fill window, the reserve walk of the memory port, and the free vector and line slot search of the target pool) and before the oldest line slot was moved off the line pick (``689e0ac``).

The failures of an earlier, partial regression on older RTL were fixed before both runs. They were testbench faults in scrub-small-rate, scrub-shipped-rate and scrub-shipped-reset, a version write check of five clocks that the interface specification then did not allow (it now allows two to five, see Version reuse in the interface specification), and a shortfall of the stimulus of top-versions, which now repeats its commit race until enough quads have met a commit. A failure of l2-error-random at seed 1009 on that RTL was never reduced. Every run that failed then passes in both later runs.

The translation entries were run on their own at ``056474f``, by ``taskset -c 2-7 make -j3 -k CTC_COVERAGE=0`` with the 20 jobs ``regress-xlate-<seed>`` and the 120 jobs ``regress-top-xlate-<test>-<seed>`` named as targets, on the 8-core machine while layouts and other builds shared it. All 140 jobs ran to their closing count line and none timed out. The 20 unit jobs took 4 minutes of wall clock and the 120 top-level jobs 27, after a top-level build of 13 minutes. xlate-mixed takes the profile of the random test from its seed modulo 3, so the 20 seeds cover all three, and its longest job (seed 1007) ran the profile with surfaces larger than an L1.

============================================== ===== ====== ===== ====== ============= =============
Test                                           Runs  Passed Known Failed Seconds a job Seconds in all
============================================== ===== ====== ===== ====== ============= =============
the random tests of the translation unit (7)   20    20     0     0      19 to 41      576
top-xlate-mixed                                20    20     0     0      31 to 214     2,356
top-xlate-faults                               20    20     0     0      13 to 35      425
top-xlate-walk-error                           20    20     0     0      13 to 25      387
top-xlate-invalidate                           20    20     0     0      27 to 53      811
top-xlate-settings                             20    20     0     0      18 to 35      550
top-xlate-reset                                20    20     0     0      13 to 26      332
============================================== ===== ====== ===== ====== ============= =============

The entries add 140 unit runs and 120 top-level runs, 5,437 seconds of jobs, to each regression, which now has 500 jobs. The whole target has not been run with them.

Run time in CI
--------------

``.ci/run`` installs the build packages, checks the tools and runs ``make -j<cores> ci``. The ``ci`` target runs the six targets of the test command side by side under one job server, each into ``build/ci/<target>.log``, then prints the logs in the order of the test command with the wall-clock seconds of each target, and counts each target once. ``test`` is the first goal, because the top-level model and its runs are the longest pole. It names its runs of over a minute first, longest first (``TEST_LONG_RUNS`` in the ``Makefile``), then ``test-top`` and the unit targets, so that on two cores no long run is left alone at the end. ``coverage`` waits for ``test`` and then only merges and reports. Every mutant run is a make target (see the mutation manual), and the C++ build of a model takes its compile jobs from the job server, as the formal jobs take their solvers, so ``make -jN ci`` runs at most N jobs at once. The timed runs below were made while the mutants still ran through ``xargs`` outside the job server and a model build ran its own two compile jobs, which oversubscribed two cores while the mutants overlapped the tests. The run has not been timed since.

Where no commit is named, a figure of this section was measured on RTL older than the release, and its commit was not recorded.

Five changes cut the processor time of a run.

* The coverage counters are built into the test models, so ``make coverage`` no longer builds and runs every test a second time.
* Verilator splits a large model into files for the clock loop and files it marks slow (constructors, initial blocks and the registration of every coverage point). The build's optimization level (``-O1``, ``-O2``) now reaches only the clock-loop files and the testbench, and the slow files are compiled with ``-O0``, as Verilator does by default. Before, the level was passed with ``-CFLAGS`` and reached every file.
* The mutant copies are built without the coverage counters.
* The Verilator runtime library is compiled once for each setting of the coverage counters into ``build/verilated`` and copied into every build directory between verilation and the C++ build, instead of being compiled by every build. Mutant copies use the library of the tree that started them.
* A mutant copy compiles its model as one file (``VM_PARALLEL_BUILDS=0``, passed to the generated makefile through ``VERILATOR_MAKE_FLAGS``). Without coverage counters and with one build job its model has one unit of clock-loop code and a few small slow files, and the split build spent about a fifth of its time on two precompiled headers. The mutant builds of mshr-smoke, xbar-smoke, desc-unit and l1-tag-smoke, made side by side in both forms, took 142 processor seconds as one file against 167 split.

Every Verilator build leaves its wall-clock and processor seconds in ``build.seconds`` in its build directory, and every test run in ``build/results/<run>.seconds``.

Verilator groups the files of a model into as many compile units as the build has jobs (``--build-jobs``, from ``VERILATOR_BUILD_JOBS``, 2 by default). The top-level model is therefore compiled as two units of clock-loop code at ``-O1`` and two units of slow code, and each clock-loop unit is the longest single job of the run. Its C++ is 95 MB without coverage counters (20 MB of it slow) and 154 MB with them (67 MB slow), so the counters add about 15% to the clock-loop code and the rest lands in the slow files. Under a parallel make these units are compiled in slots taken from the job server, and without one the build runs ``VERILATOR_BUILD_JOBS`` compiles at once.

The top-level build carries line, expression and cover counters but no toggle counters. With toggle counters the top-level runs took two and a half times as long (``top-fill-cost`` 116 processor seconds against 45 without any counters), and those runs are most of the processor time of ``make test``. Toggles are therefore counted in the unit builds only, and the signals of ``ctc_top`` itself have no toggle points.

The last full run before these changes took 40 minutes on 8 cores and 247 processor minutes. Two whole runs of ``make -j6 ci`` were made on clean clones, each on six cores of an 8-core machine whose other two cores ran a two-core copy of the run. Processor seconds are the sums of the ``.seconds`` records and exclude the formal jobs.

=================================== ================= ======================= ==========================
Run                                 ``make ci`` (min) ``make test`` (min)     Processor minutes
=================================== ================= ======================= ==========================
Toggle counters in every build      79                72                      155 runs, 76 builds
No toggle counters in the top build 45                44                      102 runs, 86 builds
=================================== ================= ======================= ==========================

In the second run the top-level runs took 94 processor minutes, the three isolation runs and the floored streamer about 9 minutes each, and the top-level build 24 minutes of wall clock.

Two cores
~~~~~~~~~

Two whole runs of ``.ci/run`` were timed on two cores, each on a clean clone with an empty ``HOME`` and limited with ``taskset -c 0,1``, so that ``nproc`` gave 2 and the test command was ``make -j2 ci``. Both passed. The other six cores of the 8-core machine ran other builds and layouts at the same time, and the scheduler also placed some of their unpinned processes on the two cores, so the processor time of each run (user and system, from ``/usr/bin/time -v``) is below twice its wall clock. The same load makes the processor seconds of one build vary from run to run. The top-level build, which no change touched, took 778 processor seconds in the first run and 1,049 in the second.

The seconds of each target are the wall clock that ``make ci`` prints for it. The targets run side by side, so they overlap.

=============================== ============ =========== ======= ======= ====== ==== ==== ========
Commit                          ``.ci/run``  Processor   test    mutants formal lint elab coverage
                                (min)        (min)       (s)     (s)     (s)    (s)  (s)  (s)
=============================== ============ =========== ======= ======= ====== ==== ==== ========
``d9a7b88``                     79.5         122         4,734   1,260   648    43   62   36
``e695140``                     73.5         141         4,346   1,150   734    39   86   61
=============================== ============ =========== ======= ======= ====== ==== ==== ========

The processor time of the two runs went as follows, in minutes. The figures are the sums of the ``.seconds`` records, and those of the formal jobs are the process time that ``sby`` reports.

========================================================= =========== ===========
Part                                                      ``d9a7b88`` ``e695140``
========================================================= =========== ===========
Top-level runs (46)                                       58.0        63.2
Top-level build                                           13.0        17.5
Other test builds (33, before ``mshr-smoke-asap7``)       18.7        23.1
Other test runs                                           3.2         5.2
Mutants, 11 unmutated copies and 30 rows, builds and runs 17.1        17.3
Formal jobs                                               6.8         8.5
Lint, elab, coverage and the rest                         5.3         6.3
========================================================= =========== ===========

In the first run the longest runs were top-isolation-floored-streamer (496 processor seconds), the three isolation runs (331 to 349), top-fairness-3to1-floor (314) and top-partition-rewrite (249). Verilation of the top-level model took 84 of its 778 build seconds, and the C++ compiler the rest.

Two further changes were measured and not taken.

* Builds that name no optimization level at ``-O0`` instead of ``-O1``. Built side by side on the loaded cores, the builds of l2-slice-smoke, mshr-smoke and desc-smoke took 326, 177 and 30 processor seconds at ``-O0`` against 357, 317 and 32 at ``-O1``, but the runs became several times slower (l2-slice-compressed 251 processor seconds against 32, mshr-smoke 76 against 6, xbar-smoke 31 against 5).
* The top-level model at ``-O2``. Each of its two clock-loop units had taken over 19 processor minutes, without finishing, when the build was stopped, against 13 minutes for the whole build at ``-O1``. Its runs would have to become about a quarter faster to pay for that, which was not measured.

The second run finished 6 minutes sooner, mostly because of the load around it. Its processes had the two cores nearly to themselves (191% of one core against 153%), and every part took more processor time than in the first run except the mutants, whose builds took 866 processor seconds against 887. The two changes are small against that spread, and their saving over a whole run is not shown. The order of the second run can be read in its log: the longest runs started first, and the last to finish were unit runs of a few seconds.

A third run in the same way on ``2687b6a``, which adds the slice's storage reductions and the line slot change, passed in 71.0 minutes of wall clock with 140 processor minutes (196% of one core): ``test`` 4,194 s, ``mutants`` 1,062 s, ``formal`` 542 s, ``elab`` 67 s, ``coverage`` 66 s and ``lint`` 29 s. At the same time the other six cores ran ``make -j6 ci`` of the same commit, which passed in 47 minutes, and two layout runs.

A run on ``fc53312``, with address translation, on the 8-core machine (``make -j8 ci``, empty HOME, clean clone) took 1,982 s (33.0 minutes) while a seed regression of five jobs ran beside it for its first 20 minutes: ``test`` 1,916 s, ``mutants`` 1,079 s, ``formal`` 655 s, ``elab`` 172 s, ``lint`` 85 s and ``coverage`` 64 s. ``coverage`` failed there on an exclusion row whose line had moved and on the cover point ``ctc_mshr_chk.fault_with_metadata_open``. The row was mended, the point listed in ``dv/known_failures.txt``, and ``make coverage-report`` on the data of that run passed with 46 points of the test plan hit. The longest run, ``top-xlate-isolation``, started late in that run, and the long translation runs now lead ``TEST_LONG_RUNS``. A run on ``804a390``, with those changes, on the 8-core machine with nothing else running passed all six targets in 1,199 s (20.0 minutes): ``test`` 1,140 s, ``mutants`` 492 s, ``formal`` 211 s, ``elab`` 69 s, ``coverage`` 57 s and ``lint`` 27 s, with the same coverage figures. A run on ``fb28e39``, before translation, on two cores pinned with ``taskset`` while the other cores ran layouts, synthesis and tests at a load of about 15, took 8,350 s (139.2 minutes). Other jobs also ran on those cores, so that the top-level build took 2,121 s of wall clock for 660 s of processor time, and the figure is no measure of an idle two-core machine, which has not been timed.

A fourth run on ``edcbc97``, the release, with the mutant runs and model compiles taking their slots from the make job server, the checker additions and the end-of-test check of the top-level tests, passed in 4,071 s (67.9 minutes) of wall clock on two cores pinned with ``taskset``, while the other cores ran layouts: ``test`` 4,011 s, ``mutants`` 1,085 s, ``formal`` 498 s, ``elab`` 69 s, ``coverage`` 58 s and ``lint`` 28 s. The top-level build took 966 s and the four isolation runs 310 to 349 s each. Every coverage figure of Coverage and every simulation figure of this manual came out the same, and all 45 cover points were hit.

The four runs are well inside the 120 minutes of CI on two cores. The top-level runs and build are nearly 60% of the processor time, and neither the order of the jobs nor the compiler settings tried here cut them. Further savings would come from building one model for test-l2 and l2-slice-smoke, which verilate the same RTL with the same checkers (the build of l2-slice-smoke took 103 and 147 processor seconds), from ``ccache`` for the mutant copies, which compile the testbench of their test up to seven times, and from two cores that no other work shares.

Known failures
--------------

``dv/known_failures.txt`` lists tests that are expected to fail, one per line with the test name first and the reason after it. A listed test that fails is reported as a known failure and not counted. A listed test that passes is reported as an unexpected pass and counted as failed, so the list stays true.
