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
                              ctc_decomp <-+- fill storage <-- ctc_mem_port <--> m_axi p      p = 0..3
```

## Features

- Eight L1s of 32 KiB: four tag banks chosen by Morton-tiled address bits, 16 sets by 4 ways per bank, 128-byte lines of two sectors, a 16-entry descriptor cache, hit under miss with 32 outstanding sector misses, and a 64-quad reorder queue that returns quads in request order. The L1 number is a strapped input, so the eight L1s are one module.
- An 8x4 crossbar with hashed slice selection, per-context queues and deficit-weighted round robin, and a 4x8 fill network.
- Four L2 slices of 256 KiB, 16 ways, with a version check on every hit, stale lines evicted first, SRRIP within each context's allocation mask, and write forwarding over the whole tag pipeline.
- 64 MSHR entries per slice with merging across L1s and across the two lines of a tile, per-context quotas and reserved floors, per-context retry stores, and fill storage addressed by read ID so that interleaved AXI4 returns are accepted.
- Compression on fill: an 8 KiB metadata cache per slice (16 sets by 16 ways, allocated under the way masks and partition mode), metadata and tile reads under one ID on a metadata miss, and a decompressor that expands one 64-byte sector per clock in three clocks for constant, coded and raw tiles.
- An AXI4 read master per slice with 64 IDs, an outstanding-beat cap with a part reserved for contexts that have an MSHR floor, per-context DWRR charged in beats and token buckets. SLVERR and DECERR answer every waiting request with an error and install nothing.
- Descriptors staged and committed atomically by the version write, whose acknowledge is the ordering point. Outdated requests never hit, merge or install.
- A version scrubber that tracks the oldest resident version of every slot, sweeps every L1, L2 and metadata tag in the background, and holds a version write that would alias a resident line until the sweep has passed.
- Run-time partitioning (shared, way-partitioned, stereo), weights, quotas, floors and token buckets, per-context statistics and an error interrupt.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL by unit, `rtl/include/ctc_defs.vh`, and one `.f` file list per build (`rtl/ctc_top.f` is the shipped build) |
| `dv/` | Bound checkers (`dv/checkers`), unit and top-level testbenches, the C++ reference model (`dv/model`), the mutation table (`dv/mutants`), known failures (`dv/known_failures.txt`) |
| `doc/` | `interface.rst` (ports, registers, contract), `architecture.rst` with the unit manuals, `design_review.rst`, `verification.rst`, `protocol_models.rst`, `formal.rst`, `mutants.rst`, `synthesis.rst` |
| `sw/ctc_regs.h` | Register header |
| `model/` | Murphi protocol models |
| `formal/` | SymbiYosys jobs and their property wrappers |
| `syn/` | Elaboration script, ASAP7 flow configuration, constraints, timing report script and the layout report script |
| `scripts/mutants/` | Mutant draw and run scripts |

## Build and test

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test mutants coverage formal
```

| Target | What it does |
|---|---|
| `lint` | Verible format check, then Verilator `-Wall` and slang `-Wextra -Werror` on the shipped build and on each common cell |
| `elab` | Yosys reads the whole design with `read_slang` and fails on any latch, combinational loop, undriven or multiply driven net |
| `test` | Every unit and top-level testbench, with assertions on, fixed seeds, backpressure and resets under traffic |
| `mutants` | Plants each one-line fault of `dv/mutants/mutants.tsv` in a copy of the RTL and runs the test named for it |
| `coverage` | Reports lines, branches, toggled bits and expression terms per unit against 90%, and the checkers' cover properties, from the counts that every test build of `make test` writes; when the sources changed after the last `make test`, it runs `make test` first (`doc/verification.rst`). `coverage-report` judges the last data again |
| `formal` | Runs the SymbiYosys jobs of `formal/` that fit in CI (`doc/formal.rst`) |
| `ci` | Runs the six targets of the test command side by side under one job server, each into `build/ci/<target>.log`, and counts each once; this is what `.ci/run` runs |
| `model` | Runs the Murphi protocol models (needs the Debian package `rumur`); outside CI |
| `synth`, `synth-unit UNIT=<top>`, `synth-place UNIT=<top>` | ASAP7 synthesis, and placement for a unit, with a timing report at the slow corner through OpenROAD-flow-scripts (`syn/config.mk`, `syn/constraints.sdc`); outside CI, results in `doc/synthesis.rst` |
| `pnr`, `pnr-piece PIECE=<piece>`, `pnr-report` | Place and route of every layout piece to the end of routing, timed at both corners, one report row per piece; outside CI, results in `doc/synthesis.rst` |
| `netlist-synth`, `netlist-test`, `netlist-x` | Synthesizes a reduced top (one L1, one slice), runs a data test on its netlist and on its RTL against the reference model, and runs the netlist from X in Icarus; outside CI, results in `doc/synthesis.rst` |

The tools expected on the machine are Verilator 5.052 with `verilator_coverage`, slang, Yosys with `read_slang`, Verible, eqy, SymbiYosys with Bitwuzla, python3 and g++. `.ci/run` installs the Debian build packages it needs and fails when one of these tools is missing.

## Measured results

Each figure below is measured by the make target named beside it, on the design as committed.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| L1 lookups per clock, all-hit bilinear trace of 64K quads, all eight L1s | 3.80 (95% of 4) | 4.00 on every L1 | `top-throughput` |
| The same with scrubber passes running at the reset SCRUB_RATE | 3.80 | 4.00 on every L1 | `top-throughput-scrub` |
| Fill bandwidth share, weights 1:1 | 0.5 within 5% | 0.4999 | `top-fairness-1to1` |
| Fill bandwidth share, weights 3:1 | 0.25 within 5% | 0.2504 | `top-fairness-3to1` |
| Fill bandwidth share, weights 3:1, weight-1 context with a floor | 0.25 within 5% | 0.2510 | `top-fairness-3to1-floor` |
| Compositor L2 hit rate beside an 8 MiB stream | within 2 points of solo | equal to solo in every run | `top-isolation`, `-2`, `-3` |
| Compositor 99th-percentile miss latency beside an 8 MiB stream, three seeds | within 10% of solo | +4.2%, +0.5%, +7.2% | `top-isolation`, `top-isolation-2`, `top-isolation-3` |
| The same beside a streamer that has a floor | within 10% of solo | +4.7% | `top-isolation-floored-streamer` |
| Compressed miss cost over an uncompressed one, metadata resident or missing | at most 4 clocks | at most +3 clocks | `top-fill-cost` |
| Slice memory bandwidth, all misses, 128-clock latency | 1 beat per clock | 1.000 beat per clock | `test-l2` (l2-bandwidth) |
| Memory port progress of a weight-1 context (weights 15, 7, 3) | at most 221 beats of other reads | 200 beats | `top-progress-memory` |
| Crossbar progress of a weight-1 context, heavy traffic in slice 0 | at most 39 clocks | 25 clocks | `top-progress-xbar` |
| Crossbar progress of a weight-1 context, heavy traffic in every slice | at most 108 clocks | 27 clocks | `top-progress-xbar-slices` |
| Longest hold of an aliasing version write under traffic on all eight ports | 8,192 clocks plus the return of its misses | 6,144 clocks (bound 8,364) | `top-wrap-traffic` |
| Mutants killed or proved equivalent | 30 drawn, at most 2 waived | 30 rows: 27 killed, 1 proved equivalent (M22), 2 waived (M14, M35) | `mutants` |
| Crossbar progress of a weight-1 context while other weights are rewritten | at most the bound of the weights in force (47 clocks) | 34 clocks | `top-xbar-rewrite` |
| Line and branch coverage of the RTL, every unit | 90% | lines 2,776 of 2,777, branches 1,135 of 1,136; every unit at least 99.0% (line coverage build, before toggle and expression counters were added) | `coverage` |
| Toggle and expression coverage of the RTL, every unit | 90% | partial run (`test-scrub` and 19 of the 45 top-level runs): toggle bits 68,192 of 69,343 (98.3%), every unit at least 94.3%; expression terms 2,680 of 2,787 (96.2%), every unit at least 95.2%; not yet measured over the whole suite | `coverage` |
| Cover points of the test plan | all hit | 34 written, all hit; 5 of the MSHR file not yet written | `coverage` |
| CI run time (`.ci/run`), 8 cores | 30 minutes | 40 minutes and 247 processor minutes in the last full run before the coverage counters moved into the test builds; not measured since | `ci` |
| CI run time (`.ci/run`), 2 cores | well inside 120 minutes | not measured; the last full run implies over 120 minutes before the change | `ci` |
| SymbiYosys jobs in CI | every job proved or bounded as stated | 8 of 8 passed, longest 402 s | `formal` |
| Protocol models | no error | 2,147,232 and 12,183,154 states, no error | `model` |
| Place and route of `ctc_scrubber` at 320 MHz, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | all 4,039 nets routed, 0 violations, setup +1680.9 / +1787.1 ps, hold +61.9 / +16.0 ps | `pnr-piece PIECE=ctc_scrubber` |

Coverage is counted per unit in four measures. Lines and branches count only statements inside `always` blocks and the arms of `if`, `case` and `?:`, so a unit written mostly in continuous assignments, such as `ctc_xbar` or `ctc_top`, has few of them. Toggle coverage counts the bits of every port, net and variable of at most 256 bits that have both risen and fallen, and expression coverage counts the rows of the truth table of each logical expression that were seen. Every exclusion is a row of `dv/coverage/exclusions.tsv` with its reason.
| Reduced top (one L1, one slice) netlist started from X in Icarus | every control output known from reset, an access in the first clock after reset completes | pass, 2,600 clocks after reset checked (run on 2026-12-21 at commit `a3552b1`, RTL of `5e4ff91`) | `netlist-x` |
| Data test of the reduced top against the reference model, netlist | pass | not run, the gate-level Verilator build did not finish; passes on the reduced RTL (same date and commit) | `netlist-test` |

The memory port holds at most `BEAT_CAP` beats (reset 128, the 32 lines of the requirements' sizing at 400 ns). With the requirements' memory latency of 100 to 300 clocks the port is limited by the cap, so a streaming context gets less than the port's 32 bytes per clock. The unit manual of the memory port gives the bandwidth with and without floors.

The full top synthesizes at 320 MHz at the ASAP7 slow corner (`make synth`): 3.81 million standard cells and 516 macros, worst setup slack +730.7 ps on data paths and +351.9 ps from the unbuffered `rst_n`, with the RTL before the memory port request stage, the L1 spare pass and the arbiter credit cut. Identical instance bodies are merged after elaboration, so the eight L1s and the four slices are each synthesized once. At the current RTL a slice synthesizes to 386,402 standard cells with +630.9 ps (`make synth-unit UNIT=ctc_l2_slice`), two thirds of them in the MSHR file. After placement (`make synth-place`) `ctc_l1`, `ctc_xbar`, `ctc_desc_table`, `ctc_ctrl`, `ctc_meta_cache`, `ctc_decomp` and `ctc_scrubber` meet 320 MHz with at least +513 ps, each at the RTL of its last run. The slice has not been placed at its current RTL (see Known issues). Details are in `doc/synthesis.rst`.

## Place and route

`make pnr` lays out the block in pieces from the one flow configuration and constraint file. `ctc_desc_table`, `ctc_ctrl` and `ctc_scrubber` are under 40,000 cells and are laid out whole. The three large units are laid out as submodules, and a repeated submodule (an L1 tag bank, a crossbar port) is laid out once.

| Unit | Pieces | Left out |
|---|---|---|
| `ctc_l1` | `ctc_l1_tag_split`, `ctc_l1_data_fill`, `ctc_l1_miss_table`, `ctc_l1_addr_gen`, `ctc_l1_desc_cache`, `ctc_l1_tag_bank`, `ctc_l1_data_rob`, `ctc_l1_data_out` | The commit stage logic outside the banks and miss table, the 16 data macros with their bank selection, the unit glue |
| `ctc_xbar` | `ctc_xbar_port`, `ctc_xbar_fill` | The 32 request queues and eight input skid stages of `ctc_xbar` itself |
| `ctc_l2_slice` | `ctc_l2_tag`, `ctc_meta_cache`, `ctc_mem_port`, `ctc_decomp`, `ctc_mshr_targets`, `ctc_mshr_service`, `ctc_mshr_meta`, `ctc_mshr_reads`, `ctc_mshr_cam`, `ctc_mshr_quota`, `ctc_mshr_fill_store`, `ctc_mshr_retry` | The MSHR entry table and window logic, the 64 x 48 header store, the slice glue and fill output skid |

Every piece is timed on its own ports with the block's port budgets, and the wires between pieces are left out.

Of the pieces, `ctc_scrubber` has been laid out (`make pnr-piece PIECE=ctc_scrubber`, RTL of `5e4ff91`): 4,366 cells after routing, every net routed, no DRC violation, worst setup slack +1680.9 ps at WC and +1787.1 ps at BC, worst hold slack +61.9 ps at WC and +16.0 ps at BC. `ctc_desc_table` stops at clock tree synthesis, because its inputs reach flops with a minimum delay of 0 ps while the flops see the insertion delay of the tree, and hold repair reaches its buffer limit with 484 endpoints failing by up to 250 ps. `ctc_meta_cache` meets the same failure, with 2,534 endpoints failing hold by up to 384 ps before repair and up to 185 ps when repair stops. `ctc_ctrl` met hold after clock tree synthesis with 3,531 hold buffers, and its run was stopped in global routing. The other pieces have not been run, which `doc/synthesis.rst` records.

## Known issues

A test that fails stays in the suite and is listed in `dv/known_failures.txt`, where it does not fail CI. At present it holds only the five cover points of the MSHR file named below. This list holds the weaknesses found, the timing not yet met and the checks not yet run.

| Issue | Reason |
|---|---|
| Slice timing after placement | `ctc_l2_slice` missed 320 MHz after detailed placement by 813 ps on the path from `enable` through the MSHR read pick into the memory port's request queues (RTL of `56602c6`). That path now ends at a request stage at the memory port input. After synthesis the slice has +630.9 ps (`make synth-place UNIT=ctc_l2_slice`, floorplan step, RTL of `b055bed`), and its worst family is the memory port's issue path from the queue state through the token buckets and the deficit round robin to the deficits (53 levels), which is likely to miss after placement. The placement of the current slice did not finish, and `repair_timing` has never run to its end on the slice. |
| Memory port issue path | The issue decision of `ctc_mem_port` (queue head, token check, deficit round robin, pop) is one clock of 44 to 53 levels. It needs a register stage after the token check or after the grant. |
| Sweep steps ahead of lookups while a write is held | At full scrub rate a slice takes a sweep step every clock, and steps go ahead of lookups, so lookups at every slice wait for up to two passes of 2,048 steps while an aliasing version write is held. The crossbar bound in the specification includes this wait. |
| Metadata lines in flight | A slice tracks eight metadata lines in flight. A request that finds all eight in use reads its own metadata line and that line is not installed, so a compressed stream with many misses outstanding leaves the metadata cache cold and costs one metadata beat per tile. |
| Constant tile behind a metadata miss | The 8-beat tile read that follows a metadata miss is made even when the code turns out to be constant, and an entry that waits on another entry's metadata read also reads its whole tile. This is the price of the fill-cost target and is stated in the specification. |
| Retries in the crossbar bound | The plain-clock crossbar progress bound has no term for retried requests, which the specification states. |
| Head-of-line blocking within a texture port | A port whose quads mix contexts can hold a request of another context behind a blocked context, as `doc/interface.rst` states (`top-head-of-line` shows the stated behaviour). |
| L1 testbench model after an errored fill | The model of `test-l1` counts a request for the other half of a line in the first clocks after that line's errored fill as a duplicate miss, which the specification allows. `test-l1` passes at its seed, and fails at seeds 13, 14, 21, 24, 25, 26 and 35, with the RTL before and after the spare pass. The specification does not yet name the clock from which a lookup counts as later than the errored fill. |
| Formal proofs | `make formal` runs in CI. The MSHR proofs run at a reduced size (8 entries, 3 contexts). The MSHR target proof and the scrubber's aliasing proofs are bounded (see `doc/formal.rst`). The merge, target and quota properties of the MSHR wrappers have no concurrent counterpart in `ctc_mshr_chk` yet. |
| Cover points of the MSHR file | Five cover points of the test plan (an error with several targets waiting, a full MSHR file, quota reached, floor reached, a sibling read in flight under another version) are not yet written in `ctc_mshr_chk`, and are listed in `dv/known_failures.txt`. |
| Toggle and expression coverage | Every test build carries the counters, but the whole suite has not yet run with them. A partial run puts every unit above 90% on both measures, so no tests or exclusions were added for them. `make coverage` fails for any unit that the whole run finds below 90%. |
| CI run time | The whole `.ci/run` has not been timed since the coverage counters moved into the test builds, on 8 cores or on 2. |
| Not yet run | Placement of the full top, clock tree, routing and hold, place and route (`make pnr`) and the gate-level run from X. |
| Input hold after clock tree synthesis | `make pnr-piece PIECE=ctc_desc_table` and `PIECE=ctc_meta_cache` fail at clock tree synthesis. Every input has a minimum delay of 0 ps from the ideal clock edge, so an input that reaches a flop through little logic fails hold by about the insertion delay of the piece's tree, and hold repair stops at its buffer limit. The constraints do not yet model the clock latency of the neighbouring unit. |
| Not yet run | Place and route (`make pnr`) of every piece except `ctc_scrubber`, placement of the full top, and the gate-level run from X. |
| Not yet run | Placement of the full top, clock tree, routing and hold, and place and route (`make pnr`). The data test on the synthesized netlist (`netlist-test`) has run only on the reduced RTL, because the Verilator build of the 681,407-cell netlist did not finish in 40 minutes. Neither netlist check covers the full top, which is too large for a gate-level run here. |
