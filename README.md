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
| `syn/` | Elaboration script, ASAP7 synthesis configuration, constraints and timing report script |
| `scripts/mutants/` | Mutant draw and run scripts |

## Build and test

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test mutants
```

| Target | What it does |
|---|---|
| `lint` | Verible format check, then Verilator `-Wall` and slang `-Wextra -Werror` on the shipped build and on each common cell |
| `elab` | Yosys reads the whole design with `read_slang` and fails on any latch, combinational loop, undriven or multiply driven net |
| `test` | Every unit and top-level testbench, with assertions on, fixed seeds, backpressure and resets under traffic |
| `mutants` | Plants each one-line fault of `dv/mutants/mutants.tsv` in a copy of the RTL and runs the test named for it |
| `model` | Runs the Murphi protocol models (needs the Debian package `rumur`); outside CI |
| `formal` | Runs the SymbiYosys jobs of `formal/` (`doc/formal.rst`); outside CI |
| `synth`, `synth-unit UNIT=<top>`, `synth-place UNIT=<top>` | ASAP7 synthesis, and placement for a unit, with a timing report at the slow corner through OpenROAD-flow-scripts (`syn/config.mk`, `syn/constraints.sdc`); outside CI, results in `doc/synthesis.rst` |

The tools expected on the machine are Verilator 5.052, slang, Yosys with `read_slang`, Verible, eqy and g++. `.ci/run` installs the Debian build packages it needs and fails when one of these tools is missing.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| L1 lookups per clock, all-hit bilinear trace of 64K quads, all eight L1s | 3.80 (95% of 4) | 4.00 on every L1 | `top-throughput` |
| Fill bandwidth share, weights 1:1 | 0.5 within 5% | 0.4999 and 0.5001 | `top-fairness-1to1` |
| Fill bandwidth share, weights 3:1 | 0.25 and 0.75 within 5% | 0.2501 and 0.7499 | `top-fairness-3to1` |
| Compositor L2 hit rate beside an 8 MiB stream | within 2 points of solo | 87.50% in both runs | `top-isolation` |
| Compositor 99th-percentile miss latency beside an 8 MiB stream | within 10% of solo | 536 against 348 clocks (+54.0%), missed | `top-isolation` |
| Compressed miss cost over an uncompressed one | at most 4 clocks | not measured, decompressor not built | none |
| Slice memory bandwidth, all misses, 128-clock latency | 1 beat per clock | 1.000 beat per clock | `test-l2` (l2-bandwidth) |
| Memory port progress of a weight-1 context (weights 15, 7, 3) | at most 221 beats of other reads | 200 beats | `top-progress-memory` |
| Crossbar progress of a weight-1 context (weights 15, 7) | at most 23 clocks | 25 clocks, missed | `top-progress-xbar` |
| Mutants killed or proved equivalent | 30 drawn, at most 2 waived | 24 drawn, 21 killed, 1 proved equivalent, 2 waived | `mutants` |
| Protocol models | no error | 2,147,232 and 12,178,174 states, no error | `model` |

Every unit meets setup at 320 MHz at the ASAP7 slow corner after synthesis and after placement (`make synth-place UNIT=<unit>`): worst slack +513 ps for `ctc_l1`, +216 ps for `ctc_l2_slice` (placement stopped after `repair_design`), +856 ps for `ctc_xbar`, +1735 ps for `ctc_desc_table` and +1240 ps for `ctc_ctrl`. The full top has not been synthesized, and nothing past placement has run. Details are in `doc/synthesis.rst`.

## Known issues

A test that fails stays in the suite and is listed in `dv/known_failures.txt`, where it does not fail CI. This list holds those tests, the targets not met and the parts not yet built.

| Issue | Reason |
|---|---|
| Metadata cache and fill decompressor are not built | Every lane of a compressed descriptor completes with an error and sets ERR_STATUS.DECODE. Known failures: `top-compression`, `top-compression-errors`, `l2-comp-raw`, `l2-comp-coded`, `l2-comp-constant`, `l2-comp-decode-error`, `l2-comp-meta-error`. The fill-cost target is not measured. |
| Version scrubber is not built | A version write that reuses a version still resident is never held, so reusing a version number (for example after 256 bumps) can return old data. STATUS.COMMIT_HELD stays 0 and SCRUB_RATE has no effect. The L1 and slice have no sweep port yet. Known failure: `top-wrap`. A release needs the scrubber. |
| Isolation latency target missed | With the reset BEAT_CAP of 256 the compositor's 99th-percentile latency rises 54% beside the stream (`top-isolation`, known failure). A run with BEAT_CAP 128, the bandwidth-delay product at 400 ns, measured +9.9%, which is not a make target. |
| Crossbar progress bound missed | A weight-1 context among weights 15 and 7 sends one request every 25 clocks against the stated 23 (`top-progress-xbar`, known failure). |
| Head-of-line blocking within a texture port | A port whose quads mix contexts can hold a request of another context behind a blocked context, as `doc/interface.rst` states. Not covered by a test. |
| Mutation table incomplete | 24 of the 30 rows are drawn; 6 rows are left for the metadata cache, decompressor and scrubber. |
| Not yet run | Line and branch coverage, formal proofs in CI (`make formal` runs outside CI: 15 jobs pass at the shipped size, two MSHR jobs bounded at depth 11, see `doc/formal.rst`), full-top synthesis (it exceeded 16 GB), detailed placement of `ctc_l2_slice` (buffers between the data macros cannot be legalized), clock tree, routing and hold, place and route (`make pnr`), and the gate-level run from X. |
| Deep paths | Single-stage paths with the least margin, named by synthesis and by reading the RTL: the MSHR line pick feeding the fill-store read address, the MSHR decision stage, the L1 tag stall chain from the commit stage to the address stages, and the reorder queue head's sector-state muxes. |
| Shared code | Port lists and testbench helpers are repeated in places (for example `dv/l2/slice_env.h` and `dv/top/top_env.h`, `dv/common/harness.h` and `dv/desc/desc_bench.h`). |
