# Copan-TC

Copan-TC is a read-only, two-level texture cache for a standalone VR headset GPU. Eight texture units each look up four 64-byte sectors per clock in their own 32 KiB L1, misses cross an 8x4 crossbar to a 1 MiB L2 of four slices, and each slice fetches from memory through its own 256-bit AXI4 read master. Surfaces are described by 1,024 versioned descriptors. Every line carries the version it was fetched under, so a surface is replaced by committing a new version and the cache is never flushed. The RTL is Verilog-2005, with SystemVerilog only in bound checkers.

```
 s_axil --> ctc_ctrl --> ctc_desc_table --commit broadcast--> L1 descriptor caches, slice version shadows
                              |  ^ commit hold
                         ctc_scrubber --sweep--> L1 tags, L2 tags, metadata tags
 tex k  --> ctc_l1 (tag, miss table, data banks, 64-quad reorder queue) --> tex k response     k = 0..7
               |  ^
               v  |
           ctc_xbar   8x4 requests (per-context DWRR), 4x8 sector fills
               |  ^
               v  |
           ctc_l2_slice: ctc_l2_tag <-> ctc_mshr <-> ctc_meta_cache
                                           ^
                              ctc_decomp <-+- fill storage <-- ctc_l2_xlate <-- ctc_mem_port <--> m_axi p      p = 0..3
```

## Status

Main holds release 1.0 of Copan-TC with three changes to its RTL. A commit now takes effect for quads in exactly the first clock of its B response, so every quad uses the descriptor current at its acceptance. The MSHR install choice is registered, with which the slice met 320 MHz after placement before translation was added. Each slice now translates the tile reads of contexts that run in their own virtual address space (`ctc_l2_xlate`), the first feature of the requirements' later work. Translation is tested in its own testbench and at the top, and it has a protocol model, formal jobs and mutants. The slice with it synthesizes at 320 MHz but misses 320 MHz after placement, and the translation unit is laid out in two pieces that route clean. The deliverable is the RTL of `rtl/` (`rtl/ctc_top.f` is the shipped build), the bound checkers, testbenches and reference model of `dv/`, the SymbiYosys jobs, the protocol models and the ASAP7 flow configuration. Main has every feature listed below. No test, regression seed, mutant base run, formal job or protocol model run shows corrupt data or a hang, and `dv/known_failures.txt` is empty. Measured results gives every figure with the make target that measured it, Synthesis and layout gives the layout table, and Known issues lists every target missed and every check not run, with its best figure and reason. The open items that bear on a tape-out are these:

- The slice met 320 MHz after placement by +7.5 ps before translation was added (`make synth-place UNIT=ctc_l2_slice` at `51d060c`), before clock tree synthesis and routing. With the translation unit it synthesizes at +962.7 ps but misses 320 MHz after placement by 1309.0 ps (`caceed5`), on a path from the memory port's queue ready through the MSHR read pick and the translation unit's pass-through back to the memory port. That path needs an RTL change.
- Of the 29 layout pieces, 20 have a routed row with every net, no DRC violation and no negative setup or hold slack at WC and BC, and 9 have not been laid out. The macros have one typical Liberty view, which the constraints derate to each corner, and the seven pieces with macros were laid out with that derate. The row of `ctc_ctrl` predates the current RTL of its piece. The logic of the large units outside every piece, the full top and the wires between pieces have not been laid out.
- The gate-level checks run on a reduced top of one L1 and one slice, with translation, and not on the full top.
- The full top has not been synthesized with the translation unit.

## Features

- Eight L1s of 32 KiB: four tag banks chosen by Morton-tiled address bits, 16 sets by 4 ways per bank, 128-byte lines of two sectors, a 16-entry descriptor cache, hit under miss with 32 outstanding sector misses, and a 64-quad reorder queue that returns quads in request order. The L1 number is a strapped input, so the eight L1s are one module.
- An 8x4 crossbar with hashed slice selection, per-context queues and deficit-weighted round robin, and a 4x8 fill network.
- Four L2 slices of 256 KiB, 16 ways, with a version check on every hit, stale lines evicted first, SRRIP within each context's allocation mask, and write forwarding over the whole tag pipeline.
- 64 MSHR entries per slice with merging across L1s and across the two lines of a tile, per-context quotas and reserved floors, per-context retry stores, and fill storage addressed by read ID so that interleaved AXI4 returns are accepted.
- Compression on fill: an 8 KiB metadata cache per slice (16 sets by 16 ways, allocated under the way masks and partition mode), metadata and tile reads under one ID on a metadata miss, and a decompressor that expands one 64-byte sector per clock in three clocks for constant, coded and raw tiles.
- An AXI4 read master per slice with 64 IDs, an outstanding-beat cap with a part reserved for contexts that have an MSHR floor, per-context DWRR charged in beats and token buckets. SLVERR and DECERR answer every waiting request with an error and install nothing.
- Descriptors staged and committed atomically by the version write. A commit takes effect for quads in exactly the first clock of its B response: a quad accepted before it uses the old descriptor however long it waits and however many later commits pass, and a quad accepted in it or later uses the new one. Outdated requests never hit, merge or install.
- A version scrubber that tracks the oldest resident version of every slot, sweeps every L1, L2 and metadata tag in the background, and holds a version write that would alias a resident line until the sweep has passed.
- Per-context address translation in every slice: a micro-TLB per context of 8 fully associative page entries and one level-1 entry, looked up in one registered stage, two walk slots per context with misses of a page merged onto its walk, walk reads under the ID of the entry that started them through the memory port's arbitration and charged to its context, faults that fail the waiting tile reads and are recorded for software, and an invalidation register whose B response is its ordering point. Metadata reads stay physical.
- Run-time partitioning (shared, way-partitioned, stereo), weights, quotas, floors and token buckets, per-context statistics and an error interrupt.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL by unit, `rtl/include/ctc_defs.vh`, and one `.f` file list per build (`rtl/ctc_top.f` is the shipped build) |
| `dv/` | Bound checkers (`dv/checkers`), unit and top-level testbenches, the C++ reference model (`dv/model`), the mutation table (`dv/mutants`), known failures (`dv/known_failures.txt`) |
| `doc/` | `interface.rst` (ports, registers, contract), `architecture.rst` with the unit manuals of `doc/units/`, `design_review.rst`, `verification.rst`, `protocol_models.rst`, `formal.rst`, `mutants.rst`, `synthesis.rst` |
| `sw/ctc_regs.h` | Register header |
| `model/` | Murphi protocol models |
| `formal/` | SymbiYosys jobs and their property wrappers |
| `syn/` | Elaboration script, ASAP7 flow configuration and constraints, the module sharing script, and the timing, cell count and layout report scripts |
| `scripts/` | Mutant draw and run scripts (`scripts/mutants`) and the coverage report script (`scripts/coverage`) |

## Build and test

The test command, which CI runs through `.ci/run`, is:

```
make -j"$(nproc)" ci
```

`make ci` runs the six targets `lint`, `elab`, `test`, `mutants`, `coverage` and `formal` side by side under one job server, from which every model compile, test run, mutant run and solver takes its slot, writes each to `build/ci/<target>.log`, prints the logs in that order followed by the longest builds and runs, and fails when any target fails. Each target can also be run alone.

| Target | What it does |
|---|---|
| `lint` | Verible format check, then Verilator `-Wall` and slang `-Wextra -Werror` on the shipped build and on each common cell |
| `elab` | Yosys reads the whole design with `read_slang` and fails on any latch, combinational loop, undriven or multiply driven net |
| `test` | Every unit and top-level testbench, with assertions on, fixed seeds, backpressure and resets under traffic; every build carries the coverage counters |
| `mutants` | Plants each one-line fault of `dv/mutants/mutants.tsv` in a copy of the RTL and runs the test named for it, one make job per copy (`make -jN mutants`) |
| `coverage` | Reports lines, branches, toggled bits and expression terms per unit against 90%, and the checkers' cover properties, from the counts of the last `make test`; when the sources changed after it, runs `make test` first (`doc/verification.rst`). `coverage-report` judges the last data again |
| `formal` | Runs the SymbiYosys jobs of `formal/` (`doc/formal.rst`) |
| `regress` | Runs every random unit and top-level test at 20 further fixed seeds; outside CI |
| `model` | Runs the Murphi protocol models (needs the Debian package `rumur`); outside CI |
| `synth`, `synth-unit UNIT=<top>`, `synth-place UNIT=<top>` | ASAP7 synthesis, and placement for a unit, with a timing report at the slow corner through OpenROAD-flow-scripts (`syn/config.mk`, `syn/constraints.sdc`); outside CI, results in `doc/synthesis.rst` |
| `pnr`, `pnr-piece PIECE=<piece>`, `pnr-report` | Place and route of every layout piece to the end of routing, timed at both corners, one report row per piece; outside CI, results in `doc/synthesis.rst` |
| `netlist-synth`, `netlist-test`, `netlist-x` | Synthesizes a reduced top (one L1, one slice), runs a data test on its RTL against the reference model while recording every port in every clock, replays the record on the netlist in Icarus and compares every output in every clock, and runs the netlist from X in Icarus; outside CI, results in `doc/synthesis.rst` |

The tools expected on the machine are Verilator 5.052 with `verilator_coverage`, slang, Yosys with `read_slang`, Verible, eqy, SymbiYosys with Bitwuzla, python3 and g++. `.ci/run` installs the Debian build packages it needs and fails when one of these tools is missing. The layout and netlist targets also need OpenROAD-flow-scripts in `FLOW_HOME` and Icarus Verilog.

## Measured results

Each figure below was measured by the make target named beside it. The simulation, mutant, coverage and formal figures come from `.ci/run` on a clean clone of `f53fff5`, which has the RTL, testbenches and CI files of the delivery (later commits change only the README, the manuals in `doc/` and the layout flow), run with an empty HOME on the 8-core machine (`make -j8 ci`) with nothing else running. It passed all six targets in 18.7 minutes. The seed regression ran at `fb28e39`, before translation, and its translation entries on their own at `056474f`, as its row says.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| L1 lookups per clock, all-hit bilinear trace of 64K quads, all eight L1s | 3.80 (95% of 4) | 4.00 on every L1 | `top-throughput` |
| The same with scrubber passes running at the reset SCRUB_RATE | 3.80 | 4.00 on every L1 | `top-throughput-scrub` |
| Fill bandwidth share, weights 1:1 | 0.5 within 5% | 0.4996 | `top-fairness-1to1` |
| Fill bandwidth share, weights 3:1 | 0.25 within 5% | 0.2515 | `top-fairness-3to1` |
| Fill bandwidth share, weights 3:1, weight-1 context with a floor | 0.25 within 5% | 0.2503 | `top-fairness-3to1-floor` |
| Compositor L2 hit rate beside an 8 MiB stream, three seeds | within 2 points of solo | equal to solo in every run | `top-isolation`, `-2`, `-3` |
| Compositor 99th-percentile miss latency beside an 8 MiB stream, three seeds | within 10% of solo | +2.2%, +2.1%, +4.3% | `top-isolation`, `top-isolation-2`, `top-isolation-3` |
| The same beside a streamer that has a floor | within 10% of solo | +5.8%, hit rate equal to solo | `top-isolation-floored-streamer` |
| The same beside another context whose version writes are held (12 of 14 writes held, longest hold 7,181 clocks) | within 10% of solo, hit rate within 2 points | -1.1%, hit rate equal to solo | `top-held-isolation` |
| Compressed miss cost over an uncompressed one, metadata resident or missing | at most 4 clocks | at most +2 clocks | `top-fill-cost` |
| Slice memory bandwidth, all misses, 128-clock latency | 1 beat per clock | 1.000 beat per clock | `test-l2` (l2-bandwidth) |
| Memory port progress of a weight-1 context (weights 15, 7, 3) | at most 221 beats of other reads | 200 beats | `top-progress-memory` |
| Crossbar progress of a weight-1 context, heavy traffic in slice 0 | at most 39 clocks | 25 clocks | `top-progress-xbar` |
| Crossbar progress of a weight-1 context, heavy traffic in every slice | at most 108 clocks | 31 clocks | `top-progress-xbar-slices` |
| Crossbar progress of a weight-1 context while other weights are rewritten | at most the bound of the weights in force (47 clocks) | 34 clocks | `top-xbar-rewrite` |
| Longest hold of an aliasing version write under traffic on all eight ports | 10,264 clocks plus the return of its misses | 7,206 clocks (bound with miss return 11,641) | `top-wrap-traffic` |
| Mutants killed or proved equivalent | 30 drawn, at most 2 waived | 38 rows (30 of the first draw and 8 drawn on the translation unit): 35 killed, 1 proved equivalent (M22), 2 waived (M14, M35) | `mutants` |
| Line, branch, toggle and expression coverage of the RTL, every unit | 90% | lines 3,326 of 3,333, branches 1,374 of 1,380, toggle bits 87,113 of 88,307 (unit builds only), expression terms 4,124 of 4,170; every unit at least 97.7%, 95.7%, 94.8% and 97.4% (the translation unit is counted in `l2`: 1,670 of 1,673 lines, 704 of 706 branches) | `coverage` |
| Cover points | every point of the test plan hit | 47 of the test plan (`COVER_POINTS`, with seven of translation) all hit, 60 written in all and every one hit; `ctc_mshr_chk.fault_with_metadata_open` is hit 4 times, by `top-xlate-meta-open` | `coverage` |
| SymbiYosys jobs | every job proved or bounded as stated | 13 of 13 passed (three of translation: walk merging and the safety properties by induction, and the cover traces), 183 s of wall clock for the target within the 8-core run, the translation safety proof 84 s | `formal` |
| Protocol models | no error | 487,044 states (version protocol with the commit point), 961,128 states (slice tag pipeline) and 468,246 states (translation against invalidation), no error, 6 s, 19 s and 65 s on a loaded machine (limit 300 s each) | `model` |
| Seed regression, every random unit and top-level test at seeds 1001 to 1020 | every run passes | 2,000 runs of 100 tests, 2,000 passed and none failed, none timed out, at `fb28e39` (the exact commit point and the registered install choice, before the tag pipeline module, the one broadcast bus and translation). The translation entries (7 unit tests and 6 top-level tests) ran on their own at `056474f`: 260 runs, all passed, none timed out | `regress` |
| L1 lookups per clock, all-hit bilinear trace, translation on for every context | 3.80 | 4.00 on every L1 | `top-xlate-throughput` |
| Fill bandwidth share with translation on for both contexts, weights 1:1 and 3:1 | 0.5 and 0.25 within 5% | 0.4997 and 0.2425 | `top-xlate-fairness-1to1`, `top-xlate-fairness-3to1` |
| Compositor L2 hit rate and 99th-percentile miss latency beside an 8 MiB stream, translation on for both, the streamer missing its micro-TLB on every new page (548 walk reads) | within 2 points and 10% of solo | hit rate equal to solo, -1.3% | `top-xlate-isolation` |
| Compressed miss cost over an uncompressed one with translation on, the tile pages' translations resident | at most 4 clocks | at most +2 clocks | `top-xlate-fill-cost` |
| Reads of pages released by an invalidation, after its B | none | none of 32 released pages read after B, B 7 to 287 clocks after the write in its rounds | `top-xlate-invalidate` |
| B of a write that invalidates translations, after the later of E + 2 and T (E its last AW or W transfer, T the last R beat of any read of a named context accepted before B) | at most `XLATE_DRAIN_EXTRA`, 5 clocks | at most 4 clocks, over 289 writes (`619dbb5`) | `top-xlate-invalidate`, `top-xlate-settings`, `top-xlate-walk-error`, `top-xlate-mixed-141` to `-143` |
| Slice after synthesis at 320 MHz with the translation unit, WC | no negative setup slack | +962.7 ps, no failing endpoint, 390,661 standard cells and 98 macros, with the macro derate (`723019a`); the same slack before the derate at `bde190f` (404,441 standard cells) and `caceed5` (390,811, with the parked reads in a macro) | `synth-unit UNIT=ctc_l2_slice` |
| Quads that meet a commit of their slot, each checked against the descriptor in force at its acceptance | every quad uses the descriptor of the last commit whose B came no later than its acceptance | pass; on the release 1.0 RTL the six `top-commit-*` runs of `dv/top/commit_tests.cpp` and `top-commit-refill` fail with a quad that used the next commit's descriptor | `top-commit-desc-miss`, `-back-to-back`, `-every-base`, `-held-input`, `-at-b`, `-wrap-held`, `top-commit-refill`, `top-commit-walk` |
| Slice after placement at 320 MHz, WC | no negative setup slack | -1309.0 ps after detailed placement, 3,031 failing endpoints, with translation (`caceed5`, `repair_timing` not finished); +7.5 ps, no failing endpoint, before translation (`51d060c`, after `repair_timing`); both with the macros at their typical view, before the macro derate | `synth-place UNIT=ctc_l2_slice` |
| Full top after synthesis at 320 MHz, WC | no negative setup slack | +1202.1 ps on data paths, +466.5 ps from the unbuffered `rst_n`, no failing endpoint, 3,702,685 cells and 528 macros (RTL of `bc14fc4`, before translation and the macro derate) | `synth` |
| Place and route of the layout pieces at 320 MHz, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | 20 of 29 pieces have a passing row, the seven with macros laid out with the macro derate and one (`ctc_ctrl`) from before the current RTL of its piece, 9 not laid out (table in Synthesis and layout) | `pnr-piece PIECE=<piece>` |
| Reduced top (one L1, one slice) netlist started from X in Icarus | every control output known from reset, an access in the first clock after reset completes | pass, 2,600 clocks after reset checked (RTL of `354f82d`, with address translation) | `netlist-x` |
| Data test of the reduced top, one context reading through page tables beside contexts with translation off, replayed clock by clock on its netlist in Icarus, every output bit compared with the RTL run against the reference model | pass | pass, 5,785 clocks at seed 1, every output bit equal in every clock (RTL of `354f82d`, translated case included) | `netlist-test` |
| CI run time, `.ci/run` on 2 cores | well inside 120 minutes | 86.6 minutes (5,193 s) for `bf7f5e0`, with translation, on a clean clone with an empty HOME, pinned with `taskset` to two cores that no other job used while the other six ran layouts, synthesis and tests at a load of about 17 (the top-level build took 618 s of wall clock for 600 s of processor time); 139.2 minutes for `fb28e39` when other jobs shared the two cores | `ci` |
| CI run time on 8 cores | 30 minutes | 18.7 minutes (1,121 s), `.ci/run` on a clean clone of `f53fff5` with an empty HOME on the 8-core machine with nothing else running, all six targets passed (the top-level build took 400 s of wall clock for 673 s of processor time); 32.5 minutes (1,952 s) for `347992c`, with the same tests, while three layout runs shared the machine | `ci` |

Coverage is counted per unit in four measures. Lines and branches count only statements inside `always` blocks and the arms of `if`, `case` and `?:`, so a unit written mostly in continuous assignments, such as `ctc_xbar` or `ctc_top`, has few of them. Toggle coverage counts the bits of every port, net and variable of at most 256 bits that have both risen and fallen, and expression coverage counts the rows of the truth table of each logical expression that were seen. Every exclusion is a row of `dv/coverage/exclusions.tsv` with its reason.

The memory port holds at most `BEAT_CAP` beats (reset 128, the 32 lines of the requirements' sizing at 400 ns). With the requirements' memory latency of 100 to 300 clocks the port is limited by the cap, so a streaming context gets less than the port's 32 bytes per clock. The unit manual of the memory port gives the bandwidth with and without floors.

## Synthesis and layout

The full top synthesizes at 320 MHz at the ASAP7 slow corner (`make synth`): 3.70 million standard cells and 528 macros, worst setup slack +1202.1 ps on data paths and +466.5 ps from the unbuffered `rst_n`, with the RTL of `bc14fc4`, which predates address translation, the one broadcast bus of the descriptor table and the tag pipeline module, and with the macros at their typical view, before the macro derate. Identical instance bodies are merged after elaboration, so the eight L1s and the four slices are each synthesized once.

The slice moved four tables out of flops (the fill window's header store, the target pool's recycle queue, the MSHR clear values and metadata lines) and forms its memory port's reserve parts through one multiplier. It synthesizes to 340,654 standard cells and 97 macros with a worst setup slack of +1003.1 ps at `36e15a7`, against 385,976 cells and +939.4 ps before (`make synth-unit UNIT=ctc_l2_slice`). The slice before those changes (`d6f6ef7`) was placed with `repair_timing` run to its end and misses 320 MHz by 10.3 ps on 8 endpoints (`make synth-place UNIT=ctc_l2_slice`), in two path families of the MSHR line slots. One of them was taken off the line pick in the RTL at `689e0ac`. At that commit the slice (340,649 standard cells after synthesis) missed by 10.0 ps on 3 endpoints after `repair_timing`, in the family from the oldest line slot through the install port into the tag pipeline. With the install choice formed a clock ahead from the next state of the line slots (`51d060c`, 341,375 standard cells after synthesis) the slice meets 320 MHz after placement with `repair_timing`: worst setup slack +7.5 ps and no failing endpoint at WC (`make synth-place UNIT=ctc_l2_slice`). After placement `ctc_l1`, `ctc_xbar`, `ctc_desc_table`, `ctc_ctrl`, `ctc_meta_cache`, `ctc_decomp` and `ctc_scrubber` meet 320 MHz with at least +513 ps, each at the RTL of its last run. These synthesis and placement figures were timed before the macro derate, with the macros at their typical view. Details are in `doc/synthesis.rst`.

`make pnr` lays out the block in 29 pieces from the one flow configuration and constraint file. `ctc_desc_table`, `ctc_ctrl` and `ctc_scrubber` are under 40,000 cells and are laid out whole. The three large units are laid out as submodules, a repeated submodule (an L1 tag bank, a crossbar port) is laid out once, the fill network is laid out with two of its eight outputs, and the translation unit is laid out with half of its read IDs and a quarter of its micro-TLB entries, beside its micro-TLBs at full size.

| Unit | Pieces | Left out |
|---|---|---|
| `ctc_l1` | `ctc_l1_tag_split`, `ctc_l1_data_fill`, `ctc_l1_miss_table`, `ctc_l1_addr_gen`, `ctc_l1_desc_cache`, `ctc_l1_tag_bank`, `ctc_l1_data_rob`, `ctc_l1_data_out` | The commit stage logic outside the banks and miss table, the 16 data macros with their bank selection, the unit glue |
| `ctc_xbar` | `ctc_xbar_port`, `ctc_xbar_fill_reduced` | The 32 request queues and eight input skid stages of `ctc_xbar` itself, six of the eight outputs of the fill network |
| `ctc_l2_slice` | `ctc_l2_tag_fill_fifo`, `ctc_l2_tag_data`, `ctc_meta_cache`, `ctc_mem_port`, `ctc_decomp`, `ctc_mshr_targets`, `ctc_mshr_service`, `ctc_mshr_meta`, `ctc_mshr_reads`, `ctc_mshr_cam`, `ctc_mshr_quota`, `ctc_mshr_fill_store`, `ctc_mshr_retry`, `ctc_l2_tag_pipeline`, `ctc_l2_xlate_tlb`, `ctc_l2_xlate_reduced` | The MSHR entry table and window logic, the header store macro, the slice glue and fill output skid, 32 of the 64 read IDs of the translation unit |

Every piece is timed on its own ports with the block's port budgets. The port delays refer to the clock pin of one of the piece's own flops next to a port, so they follow the built clock tree at WC and at BC, and the wires between pieces are left out. The platform's macros have one typical Liberty view (0.7 V, 25 C), which the flow loads at both corners. The constraints derate every macro instance to bound it at both corners, late delays and setup and hold times by 1.6 and early delays by 0.67, from the spread of the platform's flop clock-to-output time between its TT library and its SS and FF libraries (`doc/synthesis.rst`, Constraints). The seven pieces with macros were laid out with the derate, and `make pnr-report` fails a row in which a macro lacks it. Hold is repaired with a margin of 25 ps, because the flow repairs hold only at clock tree synthesis and global routing. The tag pipeline piece (`ctc_l2_tag_pipeline`) is the module `ctc_l2_tag_pipe`, the stages of `ctc_l2_tag` from issue to the data access with the tag, way state and shadow macros. The table gives every piece that was routed, with the commit of its run. A row whose commit predates a change of its piece's RTL says so. Timing is in ps, area in um2.

| Piece | Cells after routing | Cell area | Macros | Nets routed | DRC | Setup WC / BC | Hold WC / BC | Result | Commit | Make target |
|---|---|---|---|---|---|---|---|---|---|---|
| `ctc_scrubber` | 4,044 | 359.9 | 8 | 3,718 of 3,718 | 0 | +1760.5 / +1822.0 | +68.9 / +29.3 | pass | `5986ac8` | `pnr-piece PIECE=ctc_scrubber` |
| `ctc_desc_table` | 7,821 | 854.3 | 4 | 7,010 of 7,010 | 0 | +1760.6 / +1821.3 | +68.9 / +5.3 | pass | `d4c9ee9` | `pnr-piece PIECE=ctc_desc_table` |
| `ctc_l1_tag_split` | 4,367 | 484.9 | 0 | 4,441 of 4,441 | 0 | +1568.5 / +1755.0 | +76.0 / +31.1 | pass | `e5c70f0` | `pnr-piece PIECE=ctc_l1_tag_split` |
| `ctc_l1_miss_table` | 568 | 64.5 | 0 | 482 of 482 | 0 | +2044.1 / +2294.1 | +104.4 / +54.2 | pass | `6c7bec3` | `pnr-piece PIECE=ctc_l1_miss_table` |
| `ctc_l1_data_fill` | 10,226 | 1401.9 | 0 | 10,073 of 10,073 | 0 | +1788.7 / +2160.7 | +67.5 / +24.9 | pass | `986b430` | `pnr-piece PIECE=ctc_l1_data_fill` |
| `ctc_l1_addr_gen` | 14,600 | 1953.8 | 0 | 14,021 of 14,021 | 0 | +1536.9 / +2083.1 | +83.9 / +27.4 | pass | `bc14fc4` | `pnr-piece PIECE=ctc_l1_addr_gen` |
| `ctc_mshr_retry` | 4,070 | 473.1 | 3 | 3,923 of 3,923 | 0 | +1324.8 / +1923.5 | +62.5 / +16.4 | pass | `5986ac8` | `pnr-piece PIECE=ctc_mshr_retry` |
| `ctc_mshr_quota` | 4,058 | 472.8 | 0 | 3,859 of 3,859 | 0 | +1462.1 / +2164.6 | +60.9 / +30.5 | pass | `e5c70f0` | `pnr-piece PIECE=ctc_mshr_quota` |
| `ctc_mshr_fill_store` | 9,622 | 728.3 | 16 | 9,847 of 9,847 | 0 | +1365.3 / +1958.8 | +171.6 / +42.2 | pass | `723019a` | `pnr-piece PIECE=ctc_mshr_fill_store` |
| `ctc_mshr_cam` | 10,446 | 1145.1 | 0 | 12,685 of 12,685 | 0 | +1904.7 / +2210.6 | +38.1 / +24.8 | pass | `46b263a` | `pnr-piece PIECE=ctc_mshr_cam` |
| `ctc_mshr_reads` | 8,283 | 912.9 | 0 | 7,834 of 7,834 | 0 | +509.3 / +1250.5 | +69.5 / +51.7 | pass | `6c7bec3` | `pnr-piece PIECE=ctc_mshr_reads` |
| `ctc_l2_tag_fill_fifo` | 19,683 | 2824.7 | 0 | 18,962 of 18,962 | 0 | +1513.4 / +1976.9 | +83.4 / +36.8 | pass | `6c7bec3` | `pnr-piece PIECE=ctc_l2_tag_fill_fifo` |
| `ctc_ctrl` | 23,980 | 3405.8 | 0 | 22,893 of 22,893 | 0 | +1395.6 / +1783.0 | +40.5 / +29.6 | pass | `57eaaf7`, before the translation registers | `pnr-piece PIECE=ctc_ctrl` |
| `ctc_meta_cache` | 29,090 | 3258.5 | 28 | 29,108 of 29,108 | 0 | +538.9 / +1498.4 | +37.9 / +28.2 | pass | `723019a` | `pnr-piece PIECE=ctc_meta_cache` |
| `ctc_l1_tag_bank` | 28,878 | 3790.9 | 0 | 27,618 of 27,618 | 0 | +411.1 / +1131.6 | +85.5 / +51.6 | pass | `fb28e39` | `pnr-piece PIECE=ctc_l1_tag_bank` |
| `ctc_l2_tag_pipeline` | 39,405 | 5184.5 | 15 | 39,616 of 39,616 | 0 | +1090.4 / +1577.9 | +27.4 / +13.6 | pass | `7f1a8d4` | `pnr-piece PIECE=ctc_l2_tag_pipeline` |
| `ctc_l1_desc_cache` | 24,194 | 3108.4 | 0 | 23,319 of 23,319 | 0 | +948.4 / +1428.7 | +88.3 / +26.7 | pass | `876632d` | `pnr-piece PIECE=ctc_l1_desc_cache` |
| `ctc_xbar_port` | 30,378 | 3643.2 | 0 | 30,178 of 30,178 | 0 | +922.0 / +1563.5 | +98.8 / +28.6 | pass | `876632d` | `pnr-piece PIECE=ctc_xbar_port` |
| `ctc_l2_xlate_tlb` | 17,149 | 2426.8 | 0 | 16,100 of 16,100 | 0 | +611.3 / +1213.5 | +103.9 / +51.5 | pass | `caceed5` | `pnr-piece PIECE=ctc_l2_xlate_tlb` |
| `ctc_l2_xlate_reduced` | 25,737 | 3271.5 | 1 | 25,015 of 25,015 | 0 | +237.8 / +1446.1 | +49.0 / +8.5 | pass | `d4c9ee9` | `pnr-piece PIECE=ctc_l2_xlate_reduced` |

`ctc_ctrl` routed with no change of floorplan or RTL, after earlier runs had stopped for memory and time in detailed routing. The macro derate adds hold buffers at the macro input pins, where the derated hold time of 80 ps meets a macro clock that arrives later than the clock of the flops that feed the pins. `ctc_mshr_fill_store` reached the flow's limit of 20% of its instances in hold buffers at clock tree synthesis, which stops the step, and now runs that repair in a hook of its own with a limit of 50%. `ctc_meta_cache` failed hold at BC by 5.8 ps on one write data pin of a data macro in its first run with the derate (`5986ac8`), and it now repairs hold after global routing to a margin of 45 ps. Its second run passes and keeps +28.2 ps of hold at BC. `ctc_desc_table`, `ctc_l2_xlate_reduced`, `ctc_l2_tag_pipeline` and `ctc_mshr_retry` keep +5.3 to +16.4 ps of hold at BC, less than the repair margin and not negative. `ctc_l1_tag_bank` routed at its first attempt, with the release RTL of the bank (`fb28e39`), and its worst setup path at WC (+411.1 ps) is combinational from the set input through the tag compare to the output `c_tag_equal`. The row of `ctc_ctrl` predates its current RTL, to which the translation registers, the invalidation handshake, the fault record and two counters per context have been added since. `ctc_mshr_service` has not been laid out at its current RTL. `ctc_l1_data_rob`, `ctc_xbar_fill_reduced`, `ctc_mshr_meta`, `ctc_mem_port`, `ctc_decomp`, `ctc_l1_data_out` and `ctc_mshr_targets` have not been laid out, for lack of time on this machine. Detailed routing took 5 to 11 GB on the pieces of 8,000 to 30,000 cells and 15.3 GB on the tag pipeline, so a piece of that size needs the machine nearly to itself.

The netlist checks ran on a reduced top of one L1 and one slice, synthesized by `make netlist-synth` from the RTL of `354f82d`, with address translation and its parked reads in a register file macro. Synthesis took 20 minutes at 1.7 GB on a loaded machine and gave 708,432 cells, against 646,295 at `a7007ec` before translation. A gate-level run of the full top does not fit the machine. `make netlist-test` passed. Its data test ran on the reduced RTL against the reference model at seed 1, with one context reading through two-level page tables beside contexts with translation off. The translated reads include misses that keep both walk slots of the context busy, hits on held translations, a level-2 fault and an `XLATE_INVAL` write with reads in flight. The record of every port in every clock (5,785 clocks) was replayed on the netlist in Icarus with every output bit equal in every clock. `make netlist-x` passed: started from X in Icarus, every control output was known in every clock for 2,600 clocks after reset, and a register read, a register write and a quad offered in the first clock after reset completed.

## Known issues

A test that fails stays in the suite and is listed in `dv/known_failures.txt`, where it does not fail CI. The list is empty. This table holds the weaknesses found, the timing not yet met and the checks not yet run.

| Issue | Reason |
|---|---|
| Slice placement with translation | The slice with the translation unit misses 320 MHz after placement (`make synth-place UNIT=ctc_l2_slice` at `caceed5`): -1363.4 ps after `repair_design` and -1309.0 ps after detailed placement, with a total of -1,270.9 ns on 3,031 endpoints. `repair_timing` had not finished its first pass when the run was stopped. The worst family runs from a context queue's `ready_reg` in `ctc_mem_port` through the ready gate of `ctc_l2_xlate` into the read pick of `ctc_mshr_reads`, and from the picked address through the pass-through multiplexer of `ctc_l2_xlate` to `stage_entry_reg` of `ctc_mem_port`, crossing three units twice in one clock over long wires. Before translation the same path, without the translation unit between, was repaired to +7.5 ps (`51d060c`, before clock tree synthesis and routing, with placement that is not timing-driven). The path needs a register stage for the reads that the translation unit passes on, or a read pick that does not wait for the same clock's queue ready. This is the first placement of the slice with the unit. |
| Place and route | Of the 29 layout pieces, 20 pass (`make pnr-piece`, table in Synthesis and layout). `ctc_meta_cache` passes only with clock tree arguments of its own and a hold margin of 45 ps for its repair after global routing. `ctc_mshr_fill_store` passes only with its repair at clock tree synthesis run in a hook of its own with a buffer limit of 50% of its instances. The data macros of both pieces see the clock later than the flops that feed them, so their hold paths rest on hold buffers. `ctc_l2_tag_data` was stopped in the overflow iterations of global routing. The row of `ctc_ctrl` predates its current RTL. `ctc_mshr_service`, `ctc_l1_data_rob`, `ctc_xbar_fill_reduced`, `ctc_mshr_meta`, `ctc_mem_port`, `ctc_decomp`, `ctc_l1_data_out` and `ctc_mshr_targets` have not been laid out. `make pnr` as a whole has not been run. The fill network is laid out with two of its eight outputs, and the parameters of the fill FIFO piece (`WIDTH 521`) are written in `syn/config.mk` and not taken from the RTL. Placement of the full top and the routed timing of the paths between pieces have not been run. |
| Macro timing views | The platform has one typical Liberty view of each fakeram and fakeregfile macro, and no view at the slow or fast corner. The constraints scale it to the corners by the spread of the platform's flop clock-to-output time (late delays and setup and hold times by 1.6, early delays by 0.67), which bounds a macro whose timing scales like those flops, and a characterized SS and FF view of the real memories must replace the factors. One set of derates serves both corners, so macro setup at BC and macro hold at both corners are timed pessimistically, and many of the hold buffers on macro input pins follow from that. The synthesis and placement figures of the slice and of the full top were timed before the derate, with the macros at their typical view. |
| Port delay reference | The port delays of a piece refer to the clock pin of one of its own flops, the first by name among those next to a port. The skew between that flop and the others stays in the port paths, and the wires between pieces are left out. The minimum port delays are fast-corner figures of the flop and are used at both corners, which is optimistic for output hold at WC by up to 34 ps. Earlier layouts timed the ports against one clock latency per piece, the mean of WC and BC, and `ctc_desc_table` then failed hold at BC by 30.7 ps on 354 registered outputs. |
| Gate-level checks | Both netlist checks run on a reduced top of one L1 and one slice, and neither covers the full top. The data test starts the netlist and the RTL from zero, and only the X run starts from unknown state. Both use a project model of the one flop that synthesis maps to, with a 10 ps clock-to-output delay, because the library's flops switch at the clock edge and race the macro models. Only seed 1 is replayed. Its translated case has no compressed surface, no level-1 fault and no walk read error, and it does not check the bound on the B of an invalidation. |
| Memory port reserve pick | The issue decision of `ctc_mem_port` starts from flops, but the pick of a floored context's reserve still runs through the debt test and the bypass arbiter in the grant clock (50 levels in a generic Yosys map). After synthesis it is not among the slice's worst families. A read that finds its context queue empty reaches AR one clock later than before the head registers. |
| Reserve parts after a setting write | The memory port forms its reserve parts through one multiplier, so the parts of a new `FLOOR` or `BEAT_CAP` take force 10 clocks after the write reaches the port, or 19 when a walk is running (`doc/interface.rst`). Until then the old parts stay in force, and after a lowered cap the old reserve can leave the unfloored contexts less of the new cap for those clocks. |
| Formal proofs | The MSHR proofs run at a reduced size (8 entries, 3 contexts, and 4 entries for the release proof). The target proof (every target served exactly once) is a BMC of 11 clocks. The target pool itself (every node free, picked or in exactly one list or chain, acyclic lists, a slot freed only with its chains empty) is proved by induction, but only at 2 entries and 8 nodes; at 16 nodes it did not finish. Two attempts at an inductive form of the whole target proof did not close. The scrubber's hold bound is a BMC of 70 clocks. The data of the decompressor, the install drop after a decode error and the properties of `ctc_mshr_meta` itself, apart from the owner's read of a metadata place in flight, are checked in simulation only. |
| Protocol model size | The version model uses three version values, the fewest at which a held write meets an applied write with an older version still resident, so cases that need four distinct versions at once are left out (`doc/protocol_models.rst`). |
| Retry term of the crossbar bound | The term is checked in simulation only and has no formal job. `ctc_mshr_chk.retry_within_parks` bounds the retries taken in an interval by the stored requests at its start, the requests parked in it and 2, and `reparks_within_events` bounds the requests parked again by 8 per allocation or limit write and 8 more. The checker tells a retry by its fixed return time through the tag pipeline and sees a limit write only as a changed QUOTA or FLOOR field (`doc/formal.rst`, Concurrent forms). |
| Metadata lines in flight | A slice tracks eight metadata lines in flight. A request that finds all eight in use reads its own metadata line and that line is not installed, so a compressed stream with many misses outstanding leaves the metadata cache cold and costs one metadata beat per tile. |
| Constant tile behind a metadata miss | The 8-beat tile read that follows a metadata miss is made even when the code turns out to be constant, and an entry that waits on another entry's metadata read also reads its whole tile. This is the price of the fill-cost target and is stated in the specification. |
| Head-of-line blocking within a texture port | A port whose quads mix contexts can hold a request of another context behind a blocked context, as `doc/interface.rst` states (`top-head-of-line` shows the stated behaviour). |
| CI run time | `.ci/run` is inside the aim of 30 minutes on the idle 8-core machine, and it took 33.0 minutes with a regression beside it (`fc53312`). The current tests (with `top-xlate-meta-open`, the inductive translation proof and the new checker assertions) took 18.7 minutes on the idle 8-core machine (`f53fff5`) and 32.5 minutes while three layout runs shared it (`347992c`). The translation tests add about 1,900 s of processor time, the longest run being `top-xlate-isolation` (10 minutes). On two cores that no other job used (`bf7f5e0`, with translation) it took 86.6 minutes, inside the two hours the requirements allow but with a margin of only 28%, while the other six cores of the machine were busy and shared its memory bandwidth. A two-core machine with nothing else running has not been measured. The long translation runs start first in `make test`. |
| Tolerance of the reference model | A lane error of a quad accepted after its failing read has ended is accepted up to the first later read error of its port on the same L1 line, because the clock in which the L1 takes the error fill is not visible at the ports. The first such error of a port and line is therefore always accepted. A whole read of a constant tile whose code is resident is missed at the top when it follows a read of its metadata line on the same port before any read at the length of a known code of that line (`doc/verification.rst`, Gaps). |
| Code repetition | The testbenches share their harness, test list, failure record, packet layout and tile format (`dv/common`), but 250 pairs of six or more alike lines remain in `dv/`, most of them declaration lists and port assignments of the same shape. The two RAM testbench wrappers still share about 40 lines, `l2_slice_smoke` keeps its own slice driver, and the end of the clock step is repeated in the two L1 data smoke benches. |
| Seed regression | The seed regression (`make regress`, 2,000 runs, all passed) ran at `fb28e39`, with the exact commit point and the registered install choice. It predates the tag pipeline module and the one broadcast bus, whose test logs were shown byte-identical before and after, and address translation. Its list of runs now holds the random tests of the translation unit and six top-level translation tests, whose 260 runs passed when run on their own at `056474f`, but the whole target has not been run with them. |
| Toggle coverage of `ctc_top` | The top-level build carries line, expression and cover counters but no toggle counters, because toggle counters made its runs two and a half times slower. Toggles are counted in the unit builds only, so the signals of `ctc_top` itself and any toggle that only the top-level runs reach are not counted. |
| Translation layout and size | The translation unit is laid out in two pieces, the whole unit with 32 of its 64 read IDs and 2 of its 8 micro-TLB entries per context (`ctc_l2_xlate_reduced`), and its micro-TLBs at full size (`ctc_l2_xlate_tlb`). The unit at full size (about 49,000 cells in the netlist of `make netlist-synth`) has not been laid out. The parked tile reads now lie in a register file macro (`fakeregfile_64x64`), in place of the flop array of 13,458 cells. The full top has not been synthesized with the unit. |
| Translation under repeated invalidations | An invalidation discards every walk in flight of its contexts, and their tile reads walk again. When invalidations of a context follow each other faster than a walk takes, its walks can be discarded again and again, so no progress bound holds for that context while the writes continue. Other contexts are not affected. |
| Translation port sharing | The translation unit picks its own reads (walk reads and released tile reads) a clock ahead from flops and holds `s_rd_ready` low for every context in the clock it sends one. When the memory port queue of the chosen context is not ready in that clock, the pick is repeated. The memory port's queue ready falls only after a read enters that queue, so the repeat is short in the block, but a unit testbench probe whose queue ready alternates clock by clock held another context's reads for 300 clocks. |
| Translation checks | The formal job proves walk merging, the release of every read waiting on a walk (released or failed, exactly once), the routing of walk beats, the ID hold and the translated page by k-induction at 2 contexts, 8 IDs and 8 micro-TLB ways per context. The page is checked against the page table entries in force since the last invalidation of the context. That a wait ends is a liveness property and is not proved. The MSHR proofs drive the fault and hold inputs within the translation unit's contract. At 4 entries they prove by induction that a faulted tile read installs nothing, that a held ID is never allocated, and that an entry waiting on the metadata line of a faulted entry always has that line's read still to come. The target BMC of 11 clocks shows that the waiting targets of a faulted read are served with an error. That the line then arrives and its waiting entries take their codes is not proved. At the top, the reference model accepts a lane error behind any failed walk read of the same 32-byte beat, accepts translations from any table state since the start of the last invalidation write before acceptance, and checks the walk and fault counters against bounds, not exact counts. |
| Untranslated reads at a translation enable | The B of a write that turns translation on waits only for translated reads, so tile reads issued before it with physical addresses may still be in flight at B (`doc/interface.rst`, Invalidation). |
