Copan-TC verification
=====================

The block is verified against the interface specification by a C++ Verilator testbench of ``ctc_top`` and by unit testbenches of the hardest units. Expected values come from a transaction-level reference model written from the specification alone, never from the design. Every test runs with the bound checkers of ``dv/checkers`` compiled in (``--assert``), from a random initial state (``+verilator+rand+reset+2`` seeded by the test seed), and with backpressure on every port it drives.

Top-level testbench
-------------------

The testbench (``dv/top``) drives every port of ``ctc_top`` once per clock. Inputs are applied with the clock low, outputs are sampled after the design has settled, and every handshake is decided from the values in force before the rising edge.

================== ==============================================================================
Component          Behaviour
================== ==============================================================================
Texture clients    Eight, one per port. Each offers queued quads at a random rate and holds a quad until it is taken. Response ready is random per clock. Payload inputs carry random values while valid is low.
Upscaler client    Replays the two-pass upscaler pattern on one or two ports (see Tests).
AXI4-Lite driver   One write and one read in flight. AW and W are offered after independent random delays of 0 to 3 clocks, and BREADY and RREADY are random. Bits that the register map ignores are written with random values.
Memory models      Four, one per slice (``dv/model/axi_mem.h``). Each read returns after 100 to 300 clocks, reads return out of order, beats of different IDs interleave, ARREADY is random, and SLVERR or DECERR is injected by address or at a given rate. A failing beat carries random data.
Scoreboard         One queue of accepted quads per port. Every response is matched against the oldest queued quad of its port, so a lost, duplicated or reordered response fails.
Watchdog           A test fails when nothing is accepted, answered or returned for 20,000 clocks while work is outstanding.
================== ==============================================================================

The testbench also checks the port rules that the scoreboard does not see:

* every valid and ready output and ``irq`` is low from the first edge of a reset, and no output is valid during the init walk,
* no ready output follows the valid input of its channel within a clock, and no valid output follows the ready input, which is probed every 97 clocks by flipping each input alone and settling the design again,
* some ready output rises at most 2,048 clocks after ``rst_n`` rises, and ``m_axi_rready`` stays high afterwards,
* a texture response or an AR request holds its payload until it is taken,
* a B or R response never arrives without a complete write or read,
* every memory read is a 32-byte INCR burst of 1 to 8 beats with ARCACHE 4'b0011 and ARPROT 0 that does not cross 4 KiB,
* a tile read starts at a tile address and is issued by the slice that the address hash selects, and a raw tile is read as 8 beats,
* no read names a surface that was made before the last reset,
* an ID is reused while a read under it is outstanding only when that read is a single metadata beat,
* the beats outstanding on a port never exceed BEAT_CAP. A read is judged against the cap in force when it was first offered, because its address cannot be withdrawn, and a new cap is trusted 9 clocks after its B response.

Reference model
---------------

The model (``dv/model``) holds the memory image, the register state and the descriptor history of every slot.

============== ===================================================================================
Part           Contents
============== ===================================================================================
Memory image   Sparse 40-bit byte image. Bytes never written read as a hash of their address. The testbench writes surfaces, metadata and the upscaler's intermediate surface into it, and the memory models read it when a read address is accepted.
Registers      Every register of the map with its reset value, range rules, staging buffer and commit. It predicts BRESP, RRESP and read data, and the descriptor that each VERSION write commits. A read that overlaps a write may return the value from before or after that write.
History        Every commit of a slot with the first clock of its B response. A reset records a cleared descriptor for every slot.
Codec          Encoder and decoder of the lossless format. The encoder chooses the constant code when every texel equals the clear value, raw above 224 bytes, and otherwise the smallest code that holds the payload, with each channel based at its minimum.
============== ===================================================================================

A response is correct when its ``lane_valid`` equals the request's and one descriptor explains every valid lane. The candidate descriptors are the one current at acceptance and every later commit whose B response came no later than the response. Under a candidate, a lane must return an error when the slot is disabled, when the slot is compressed with a texel size other than 4 bytes, or when the tile's code is reserved or its payload does not fit the code. Otherwise the lane must return the sector at its address, read raw or decoded from the memory image as it stands when the response is taken. The testbench changes the memory of a surface only when no quad of its slot is outstanding, so the image cannot differ from what the design fetched.

A lane may return an error in place of data when a failing read of its tile, or of its metadata line, was issued before the response and either is still outstanding or finished after the last clock at which every quad had been answered. The second condition allows for an error fill that is still on its way to an L1 while a later lookup waits on the same sector. Data that differs from the expected sector is never excused.

Tests
-----

``make test-top`` builds one Verilated binary and runs the tests below, each as a separate run with a fixed seed (``--test``, ``--seed``). Every run prints its seed, one result line and a final count. ``make model-unit`` runs the unit tests of the reference model, which need no RTL.

================== ==== ==========================================================================
Test               Seed Coverage
================== ==== ==========================================================================
smoke              1    A quad held on every port and an AXI4-Lite write and read held from reset, so they meet the first clock after the init walk. A dozen quads on one port after a commit.
registers          2    Reset values of every register and counter, range rules, SLVERR on unmapped addresses with zero read data, ERR_STATUS write-one-to-clear and ``irq``, staging conflicts, a commit of the version alone, byte strobes, and 400 random accesses against the register model.
random             11   Six surfaces with texel sizes of 1, 2, 4 and 8 bytes on all eight ports, 1,500 quads per port of bilinear footprints, scattered lanes, repeated lanes, partial and empty lane masks and disabled slots. Descriptor commits that swap a slot between two bases, and legal writes of partition mode, way masks (empty ones too), weights, quotas, floors, token buckets and BEAT_CAP, all under traffic. One surface grows to 512 by 256 texels, far beyond an L1.
random             12   As above with surfaces of at most 176 by 104 texels.
random             13   As seed 12, with response ready at 30%, ARREADY at 30%, a beat in only half of the clocks and AXI4-Lite responses taken at 30%.
errors             21   Disabled slots and compressed slots with 1-, 2- and 8-byte texels, answered with errors and without memory reads. SLVERR and DECERR on beats 0, 3, 6 and 7 of a tile read merged from four ports, where every sector at or after the failing beat must fail. ERR_STATUS.READ and ``irq``. The failed tiles read again cleanly. Random traffic with 5% of reads failing, then a clean sweep.
reset              31   Three resets in mid-traffic with reads, responses and a commit in flight, registers back at reset values afterwards, a reset inside the init walk, and accesses held into the first clock after each walk.
versions           41   24 bumps between passes over one surface, two of every three with new contents. 30 commits that swap a slot between two bases while four ports issue a quad per clock, with the count of quads accepted within 4 clocks of a B response. A tile rewritten and bumped right after its first quad is answered, while the rest of the old fill is still returning. A sibling line resident, or in flight, under another version.
wrap               42   A surface read under version 7, 255 bumps without new contents, then new contents committed as version 7 again. The write must be held (STATUS.COMMIT_HELD), answered within 8,192 clocks plus slack, and the surface must then read back new.
upscaler           51   Three frames of the two-pass upscaler (see below) on ports 6 and 7 while ports 0 to 3 carry random traffic.
compression        61   A compressed surface with constant, near-constant, coded, raw and boundary tiles (widths 8, 8, 8, 3 coded as 7, and 8, 8, 8, 4 raw), read twice, then new codes under a new version. No read of a constant tile, and every tile read is as long as its code or 8 beats.
compression-errors 62   Reserved codes 9 to 15, a width of 9 in each channel, payloads longer than their codes, then SLVERR on a metadata read, followed by a clean sweep.
throughput         71   The throughput target (see Targets).
stats              81   Statistics against counts that the testbench derives (see Targets), twice, then STATS_CTRL.
================== ==== ==========================================================================

The upscaler client follows the access pattern of the two-pass edge-directed interpolation in *An iterative enhanced super-resolution system with edge-dominated interpolation and adaptive enhancements* (section 3, "Two-pass edge-dominated interpolation"). The testbench generates a 24 by 16 source frame of 32-bit pixels. Pass one reads, for every diagonal target, the 2 by 2 known pixels and the eight pixels around them, with mirrored borders, as three quads. The testbench then writes the 48 by 32 intermediate surface (known pixels, diagonal pixels and zeros) into the memory image and commits a new version of its slot. Pass two reads, for every remaining target, its four direct neighbours and eight pixels at a knight's move, again as three quads. Nothing is flushed between the passes, and every sector of both passes is checked.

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
Bump with new contents while old lines are resident    versions
Old fill still returning when its slot is committed    versions
Sibling line resident or in flight under another       versions
version
Version wrap onto resident lines, held write           wrap
Staging conflict, version-only commit, strobes         registers
Failing first, middle and last beat of a merged read   errors
Configuration writes under load, empty way mask        random
Constant, coded (codes 1 to 7) and raw tiles           compression
Reserved code, width above 8, payload too long         compression-errors
Metadata read error                                    compression-errors
Intermediate surface read back after its bump          upscaler
====================================================== ===================

Targets
-------

Throughput is measured on an all-hit bilinear trace. Every L1 is first warmed with every footprint of a 32 by 32 surface of 32-bit texels. Each port then receives 65,536 bilinear footprints in raster order from a random start, with valid and response ready always high. A quad of four lanes counts as four lookups, so the figure for a port is four times its accepted quads divided by the clocks from its first to its last acceptance. The run prints the figure for every L1 and the minimum, and fails when the minimum is below 3.80 (95% of four) or when the trace caused a memory read.

The statistics check runs a directed mix on two contexts, plus disabled-slot quads of one of them, drains, and compares the counters of every context with the testbench's counts. FILL_BYTES must equal 32 times the beats that the memory models returned for that context's surfaces. L1_HITS plus L1_MISSES must equal the distinct sectors of every quad without a descriptor error, L2_HITS plus L2_MISSES must equal L1_MISSES, and after the first pass L1_MISSES and L2_MISSES must be at least the sectors new to each L1 and the tiles fetched. The mix runs a second time on the deltas.

The isolation, fairness and fill-cost targets are not measured by the top-level tests yet.

=========== ================================ ========================================= ================
Target      Required                         Measured                                  Run
=========== ================================ ========================================= ================
Throughput  3.80 lookups per clock per L1    4.00 on every L1 (65,536 quads per port)  top-throughput
Isolation   within 2 points and 10% of solo  not measured                              none
Fairness    within 5% of the weighted share  not measured                              none
Fill cost   at most 4 clocks more            not measured                              none
=========== ================================ ========================================= ================

Known failures
--------------

``dv/known_failures.txt`` lists tests that are expected to fail, one per line with the test name first and the reason after it. A listed test that fails is reported as a known failure and not counted. A listed test that passes is reported as an unexpected pass and counted as failed, so the list stays true.
