Copan-TC synthesis and timing
=============================

The design is synthesized with the OpenROAD flow scripts on the ASAP7 platform. One flow configuration (``syn/config.mk``) and one constraint file (``syn/constraints.sdc``) serve the whole top and every unit, and the variable ``CTC_TOP`` chooses the top module and its file list (``rtl/<top>.f``). Yosys reads the RTL through slang with ``CTC_ASAP7`` defined, so ``ctc_ram_sp`` and ``ctc_ram_1r1w`` instantiate the platform's fakeram and fakeregfile macros, which the flow keeps as black boxes with their LEF and Liberty views. Timing is checked at the slow corner (``WC``: SS cells, 0.63 V, 100 C) at 320 MHz, and after routing also at the fast corner (``BC``: FF cells).

slang elaborates every instance into a module of its own, named after the instance path, even where the bodies are the same. ``syn/share_modules.tcl`` runs in the flow right after elaboration (``SYNTH_CANONICALIZE_TCL``). It numbers the private names of each module, compares the bodies leaves first, and points every instance at one module per distinct body, so the eight L1s, the four slices and every repeated FIFO and arbiter are synthesized once. A module left with one body takes its plain name (``ctc_l1_tag_bank``), and one with several keeps the instance path of its first instance (``ctc_fifo$ctc_top.u_ctrl.u_aw_queue``).

The flow is not part of the repository. ``FLOW_HOME`` must point to an OpenROAD-flow-scripts tree with the ``asap7`` platform, and ``openroad`` and ``yosys`` with ``read_slang`` must be installed where that tree expects them.

Running
-------

================================== ====================================================================================================================================================================================
Target                             Action
================================== ====================================================================================================================================================================================
``make synth``                     Synthesizes ``ctc_top`` at full size and reports its timing
``make synth-unit UNIT=<top>``     Synthesizes one unit and reports its timing
``make synth-place UNIT=<top>``    Synthesizes one unit if needed, then runs floorplan, global placement with ``repair_design``, detailed placement and ``repair_timing``, and reports timing with placement parasitics
``make pnr``                       Lays out every piece of Place and route to the end of routing and prints the table of pieces
``make pnr-piece PIECE=<piece>``   Lays out one piece and prints its row
``make pnr-report``                Prints the rows of the pieces laid out so far
================================== ====================================================================================================================================================================================

``UNIT`` is one of ``ctc_l1``, ``ctc_xbar``, ``ctc_l2_slice``, ``ctc_desc_table``, ``ctc_ctrl``, ``ctc_meta_cache``, ``ctc_decomp`` and ``ctc_scrubber``. The three synthesis targets fail when the worst setup slack at ``WC`` is negative. Their work area is ``build/synth``. The timing report is written to ``build/synth/logs/asap7/<top>/base/ctc_timing_synth.log`` (or ``ctc_timing_place.log``), and the flow's own logs and reports lie beside it.

======================== ============================= ==========================================================
Variable                 Default                       Meaning
======================== ============================= ==========================================================
``SYNTH_CORES``          2                             Threads given to each flow step
``SYNTH_PATHS``          20                            Path families listed in the timing report
``SYNTH_HEAVY_FANOUT``   32                            Loads from which a net counts as heavy in the report
``SYNTH_PLACE_STEP``     ``3_6_place_repair_timing``   Last flow step of ``make synth-place`` (``3_4_place_resized`` stops after ``repair_design``)
======================== ============================= ==========================================================

Later steps of the flow take the same configuration directly, for example ``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk WORK_HOME=$PWD/build/synth CTC_TOP=ctc_xbar route``.

Constraints
-----------

Every port is taken to meet a flop of a neighbouring unit. All units are clocked from one balanced tree, so that flop sees the clock edge at about the time the flops of the piece itself see it, at every corner. The port delays therefore refer to the clock pin of one flop of the piece (``-reference_pin``), and the timer follows that pin through the ideal clock before the tree is built and through the built tree after it, at ``WC`` and at ``BC`` alike. The flop is one that drives an output, or one loaded from an input when no flop drives an output, and the first by name, so that every run of a piece takes the same one. The maximum delays leave 20% of the period to the neighbour for its clock-to-output time or its setup time and wiring. A path from an input to a flop therefore has 2500 ps, and a combinational path from an input to an output has 1875 ps. When both sides of a unit boundary are combinational, only the top-level run checks the sum.

========================== ================================================= ===================================================
Constraint                 Value                                             Applies to
========================== ================================================= ===================================================
Clock ``clk``              3125 ps period                                    Port ``clk``
Port delay reference       Clock pin of the first port flop by name          Every input and output delay
Input delay, maximum       625 ps                                            Every input except ``clk``, ``rst_n`` included
Input delay, minimum       46 ps                                             Every input except ``clk``, ``rst_n`` included
Output delay, maximum      625 ps                                            Every output
Output delay, minimum      -34 ps                                            Every output
Driving cell               ``BUFx2_ASAP7_75t_R``                             Every input except ``clk``
Load                       4 fF                                              Every output
Macro derate, late delays  1.6                                               Every fakeram and fakeregfile instance
Macro derate, early delays 0.67                                              Every fakeram and fakeregfile instance
Macro derate, checks       1.6 on setup and hold times                       Every fakeram and fakeregfile instance
========================== ================================================= ===================================================

The minimum delays model the neighbour's flop alone. Synthesis maps every flop to ``DFFHQx4_ASAP7_75t_R``. Its smallest clock-to-output time in the platform's FF sequential library (``asap7sc7p5t_SEQ_RVT_FF_nldm_220123``) is 46.2 ps, at 5 ps of clock slew and 1.44 fF, which gives the minimum input delay. Its largest hold time in the same library is 33.8 ps, which gives the minimum output delay of -34 ps. The same values apply at both corners. At ``WC`` the flop is slower, so the minimum input delay is pessimistic there (92.6 ps in the SS library), while the hold time of the SS library reaches 67.6 ps at slow data slew, so the minimum output delay can be optimistic there by up to 34 ps.

Before the tree is built every flop sees the ideal clock, so the reference adds nothing and the pre-tree timing (synthesis, placement, ``make synth-place``) is that of the plain clock. After clock tree synthesis the reference pin carries the insertion delay of the built tree at each corner, which is about 30% shorter at ``BC``. The skew between the reference flop and the other flops of the piece stays in the port paths, as it would between two neighbours on one tree. The wires between pieces are not modelled.

The fakeram and fakeregfile macros have one typical Liberty view (0.7 V, 25 C), and the flow loads it at both corners. Left alone, a macro would keep its clock-to-output time of 218 ps and its setup and hold times of 50 ps at ``WC`` and at ``BC`` while the standard cells change. The constraints therefore derate every macro instance by the spread that the platform's flops show between corners. The clock-to-output time of ``DFFHQNx1_ASAP7_75t_R`` is 1.41 to 1.58 times its TT value in the SS library and 0.67 to 0.73 times it in the FF library, and that of ``DFFHQx4_ASAP7_75t_R`` 1.42 to 1.58 and 0.68 to 0.74 times. The setup and hold tables of the flops cross zero, so their ratios between corners give no usable factor, and the macro checks take the delay factor. The flow reads one constraint file for both corners, and OpenSTA keeps one set of derates for all of them, so the set must bound the macro at each corner. Late delays are scaled by 1.6 and early delays by 0.67 at both corners, and setup and hold times by 1.6, because a hold time grows at the slow corner. A macro thus has a clock-to-output time of 349 ps on setup paths and 146 ps on hold paths, and setup and hold times of 80 ps, at ``WC`` and at ``BC``. This is pessimistic for setup at ``BC``, for the launch of hold paths at ``WC`` and for the hold time at ``BC``. Timing reports written before the derate timed the macros at their typical view at both corners. Every routed piece with macros in Layout results was laid out with the derate.

There are no false paths, multicycle paths or other timing exceptions. No clock uncertainty is applied.

Flow settings
-------------

=========================== ================================= =====================================================================
Setting                     Value                             Reason
=========================== ================================= =====================================================================
``SYNTH_HDL_FRONTEND``      ``slang``                         Reads the design as the lint run does
``VERILOG_DEFINES``         ``-D CTC_ASAP7``                  Maps RAMs over 4,096 bits to macros
``SYNTH_ARGS``              ``-noabc``                        Keeps the Kogge-Stone adder map instead of ripple chains
``ADDER_MAP_FILE``          empty                             The map targets ``FAx1`` and ``HAxp5``, which are slow and partly on the dont-use list
``SYNTH_HIERARCHICAL``      1                                 Modules above 1,000 gates are mapped one at a time, so reports keep module names and the large units map faster
``SYNTH_CANONICALIZE_TCL``  ``syn/share_modules.tcl``         Merges identical instance bodies, so a repeated unit is synthesized once
``CORNER``                  ``WC``                            Synthesis and placement optimize for the slow corner
``CORNERS``                 ``WC BC``                         Both corners are loaded for the later steps
``MACRO_PLACE_HALO``        2 2 (um), 10 10 on the slice      Macro keep-out, wider on the slice so that its macro channels hold rows (see Slice floorplan)
``GDS_ALLOW_EMPTY``         ``fake.*``                        The macros have no layout
``CORE_UTILIZATION``        40%, 30% on the slice             Default, lower on the slice to pay for its halos (see Slice floorplan)
``PLACE_DENSITY``           0.60                              Platform default
``GPL_TIMING_DRIVEN``       1, 0 on the slice                 Timing-driven global placement, too slow on the slice (see Slice floorplan)
``HOLD_SLACK_MARGIN``       25 (ps)                           Hold repair runs at clock tree synthesis and global routing only, and routed wires took up to 20 ps from repaired outputs
``CTS_ARGS``                flow default, own on one piece    ``ctc_meta_cache`` pairs macro clock pins only within 20 um (see Layout results)
``PRE_GLOBAL_ROUTE_TCL``    ``syn/grt_hold_margin.tcl``       ``ctc_meta_cache`` repairs hold after global routing to 45 ps (see Layout results)
``SKIP_CTS_REPAIR_TIMING``  1 on one piece                    ``ctc_mshr_fill_store`` repairs after clock tree synthesis in its own hook instead
``POST_CTS_TCL``            ``syn/cts_repair.tcl``            That repair with a buffer limit of 50% of the instances, against 20% in the flow (see Layout results)
=========================== ================================= =====================================================================

The per-unit values are set in ``syn/config.mk`` (``CTC_HALO_<top>``, ``CTC_UTILIZATION_<top>``, ``CTC_GPL_TIMING_<top>``, ``CTC_CTS_ARGS_<top>``, ``CTC_GRT_HOLD_MARGIN_<top>``, ``CTC_CTS_BUFFER_PERCENT_<top>``). ``make synth-place`` also turns off routability-driven global placement, because its figure is for timing only and the routability loop did not converge on ``ctc_l1`` (see Flow issues).

The fakeram Liberty views have a single typical corner (0.7 V, 25 C). The same view is loaded at both corners and derated to each by the constraints (see Constraints).

Macros
------

==================== ========================== ===== ==========================================================================================
Top                  Macro                      Count Use
==================== ========================== ===== ==========================================================================================
``ctc_l1``           ``fakeram7_64x256``        16    Data banks (``ctc_l1_data``)
``ctc_l2_slice``     ``fakeram7_256x256``       32    Data array (``ctc_l2_tag_data``)
``ctc_l2_slice``     ``fakeregfile_128x64``     45    Tags (11), way state (1), version shadow copies (3), MSHR window store (16), retry store (3), metadata data (8), metadata shadow copies (3)
``ctc_l2_slice``     ``fakeregfile_32x46``      18    Metadata tags (``ctc_meta_cache``)
``ctc_l2_slice``     ``fakeregfile_64x64``      4     Fill window header store, MSHR clear values, metadata line table, parked tile reads of the translation unit
``ctc_meta_cache``   ``fakeregfile_128x64``     11    Metadata data (8) and shadow copies (3)
``ctc_meta_cache``   ``fakeregfile_32x46``      18    Metadata tags
``ctc_desc_table``   ``fakeram_256x128``        4     Committed descriptors
``ctc_scrubber``     ``fakeregfile_128x64``     8     Slot records
``ctc_top``          ``fakeram7_64x256``        128   Eight L1s
``ctc_top``          ``fakeram7_256x256``       128   Four slices
``ctc_top``          ``fakeregfile_128x64``     188   Four slices and the scrubber
``ctc_top``          ``fakeregfile_32x46``      72    Four slices
``ctc_top``          ``fakeregfile_64x64``      16    Four slices
``ctc_top``          ``fakeram_256x128``        4     Descriptor table
==================== ========================== ===== ==========================================================================================

``ctc_xbar``, ``ctc_ctrl`` and ``ctc_decomp`` have no macros. The reduced translation unit of the layout piece ``ctc_l2_xlate_reduced`` has 32 read IDs, so its parked tile reads map to one ``fakeregfile_32x46``. ``syn/config.mk`` lists the macros of each top (``CTC_MACROS_<top>``) and passes exactly those in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``. A new RAM geometry or a new top needs a line there.

Slice floorplan
---------------

Before the storage reductions of Slice size the slice held 95 macros in the RTL, 32 data macros of 33.25 by 84 um and 63 register files, and synthesis kept 94 of them. The reductions added three register files, so 98 are now in the RTL and 97 are kept. With the shared halo of 2 um the macro placer set the data macros 4 um apart. The tap cell step ends the rows 2 um short of every macro (the platform's ``MACRO_ROWS_HALO_X`` and ``MACRO_ROWS_HALO_Y``), so those channels had no rows at all, yet global placement and ``repair_design`` put buffers into them on the long wires between the data macros. Detailed placement then failed (DPL-0036). The slice is therefore placed with the settings below, and every other unit keeps the defaults.

===================== ========= ========= ==========================================================================================================
Setting               Slice     Default   Reason
===================== ========= ========= ==========================================================================================================
``MACRO_PLACE_HALO``  10 10 um  2 2 um    Every macro channel is at least 20 um wide and keeps 16 um of rows for the buffers between the macros
``CORE_UTILIZATION``  30%       40%       The macros with their halos take 262,106 um2 of the 503,169 um2 core, and the standard cells fill 23% of the rest
``GPL_TIMING_DRIVEN`` 0         1         Each timing iteration of global placement rebuffers every pin of the slice, at a rate of about 50 minutes an iteration
===================== ========= ========= ==========================================================================================================

Without timing-driven placement the slice is placed for wire length only, and ``repair_design`` and ``repair_timing`` fix its paths afterwards. The other units were placed timing-driven, so their figures are not exactly comparable with the slice.

Timing report
-------------

The report gives the cell and macro counts and areas, the worst and total negative setup slack at ``WC``, the number of failing endpoints, the worst path families, the worst path of each pair of top-level instances, the nets with at least ``SYNTH_HEAVY_FANOUT`` loads, and the worst path in full. Bit and array indices are folded in the path lists, so one line stands for the worst path of a group of parallel paths.

The families are drawn from the ``100 x SYNTH_PATHS`` worst endpoints, and the instance pairs from 50 times as many. A pair is named by the first level of hierarchy at the start and at the end of a path, with ``port`` for a port and ``top`` for a cell of the top module itself, so a pair of two different instances is a path that crosses a unit boundary.

Only the libraries of ``WC`` are read for the report. The cell counts come from ``report_cell_usage``, and the heavy nets from the fanout check of the timer, with a limit of one less than ``SYNTH_HEAVY_FANOUT``. Both walk the netlist inside the tool, because a Tcl loop over the nets and their pins creates a command for every object and did not fit in memory on ``ctc_top``. The heavy-net list names each net by its driver pin, gives the 30 with the most loads, and leaves out constant nets (tie cells into macro pins) and the clock.

=========== ==========================================================================================
Column      Meaning
=========== ==========================================================================================
slack       Setup slack of the worst path of the family at ``WC`` (ps)
levels      Cell outputs along the path after the launch point
fanout      Largest number of loads on a net of the path
heavy       Delay spent driving nets with at least ``SYNTH_HEAVY_FANOUT`` loads, wire included (ps)
paths       Members of the family among the ``100 x SYNTH_PATHS`` worst endpoints
=========== ==========================================================================================

Before placement ``rst_n`` reaches every flop of the design on one unbuffered net. The report then gives the worst slack from ``rst_n`` on a line of its own and leaves those paths out of everything else, including the pass or fail decision. After placement the reset tree is buffered and its paths are timed with the rest.

Before placement, other high-fanout nets that abc did not buffer (ports, nets into macro pins) have no repair, and wires have no delay. A path whose slack is mostly heavy delay is then a buffering question. After ``make synth-place`` the nets are buffered and the wires carry placement parasitics, which is the figure to fix RTL against. Hold is not reported before clock tree synthesis.

Place and route
---------------

``make pnr`` lays out the block piece by piece with the stock flow, from the same ``syn/config.mk`` and ``syn/constraints.sdc``. Each piece runs through synthesis, floorplan, placement, clock tree synthesis with its setup and hold repair, global routing with its repair, and detailed routing (the flow's ``route`` target). The routed database is then timed at both corners with parasitics extracted by OpenRCX from the platform's rules, and ``syn/pnr_report.py`` prints one row per piece. The work area is ``build/pnr``.

A piece passes only when all of these hold:

* every signal and clock net with two or more pins has a wire,
* the violation report of the detailed router (``5_route_drc.rpt``) lists no violation,
* the worst setup slack and the worst hold slack are at least 0 ps at ``WC`` and at ``BC``, with the propagated clock,
* no endpoint fails setup or hold,
* every macro carries its late and early derates of delay and of checks in the constraints of the routed database (``5_route.sdc``), which the timing step reads.

The report script fails on a missing timing log, router log, violation report, routed constraint file or commit record, on a required line missing from a log, on any line of the violation report that it cannot parse, and when the violation report and the last count of the router log disagree. ``make pnr`` runs every piece even after a failure, then fails if any row fails.

The timing step is ``syn/timing.tcl`` run on ``5_route.odb``. For a routed database it loads both corners, propagates the clock, extracts the parasitics and reads them back (``ctc_route.spef``), and adds the worst setup and hold slack of each corner, the failing setup and hold endpoints and the routed net count to the report of Timing report. Its log is ``build/pnr/logs/asap7/<piece>/base/ctc_timing_route.log``. The commit of the RTL, and any uncommitted change below ``rtl`` or ``syn``, is recorded beside it in ``ctc_commit.txt``.

The flow evaluates ``syn/constraints.sdc`` once, at synthesis, and every later step reads the constraints written then, with the reference pin named by its instance. A change to the constraint file therefore takes a clean run of the piece (``make -f $FLOW_HOME/Makefile ... clean_all``).

Pieces
~~~~~~

A unit under 40,000 cells is laid out whole. ``ctc_l1``, ``ctc_xbar`` and ``ctc_l2_slice`` are laid out as their submodules. Every piece has the constraints of Constraints on its own ports, and its parameters keep their defaults, which are the values of its instance. About 30,000 cells route in an hour and 60,000 cells take about 18 GB, so at that rate the pieces of up to 50,000 cells finish within two hours on a machine of 24 GB. ``ctc_l2_tag`` and ``ctc_xbar_fill`` have about 70,000 cells each and would need about 21 GB, so each is laid out through smaller pieces. The fill FIFO of ``ctc_l2_tag`` (``ctc_l2_tag_fill_fifo``, a ``ctc_fifo`` of its width and depth), its data array (``ctc_l2_tag_data``) and its tag pipeline (``ctc_l2_tag_pipeline``, the module ``ctc_l2_tag_pipe``) are pieces of their own. The fill network is laid out with two L1 outputs in place of eight (``ctc_xbar_fill_reduced``, ``NUM_L1`` of 2), which keeps the logic of one output and the shared input side. Its synthesis gives 32,222 cells at two outputs, 38,268 at three, 45,812 at four and 72,905 at eight (``make synth-piece PIECE=ctc_xbar_fill_reduced`` with ``CTC_PARAMS_ctc_xbar_fill_reduced`` changed), so each further output adds about 6,800 cells of the same logic.

The cells of the whole units are those of Units. The others come from the synthesis of ``ctc_l1``, ``ctc_xbar`` and ``ctc_l2_slice`` with this configuration at ``5e4ff91``, except the fill FIFO, the data array and the reduced fill network, which come from ``make synth-piece`` at ``d3877a8``, and the tag pipeline, which comes from ``make synth-piece`` at ``52187f1``. ``ctc_l1_miss_table`` has no count of its own, because synthesis flattened it into the commit stage.

.. table:: Layout pieces (cells after synthesis)

   ========================= ================== ====== ====== ======================================
   Piece                     Unit               Cells  Macros Laid out
   ========================= ================== ====== ====== ======================================
   ``ctc_scrubber``          ``ctc_scrubber``   1,975  8      Whole
   ``ctc_desc_table``        ``ctc_desc_table`` 4,822  4      Whole
   ``ctc_ctrl``              ``ctc_ctrl``       23,153 0      Whole
   ``ctc_l1_tag_split``      ``ctc_l1``         3,504  0      Submodule
   ``ctc_l1_data_fill``      ``ctc_l1``         7,760  0      Submodule
   ``ctc_l1_miss_table``     ``ctc_l1``                0      Submodule
   ``ctc_l1_addr_gen``       ``ctc_l1``         13,842 0      Submodule
   ``ctc_l1_desc_cache``     ``ctc_l1``         23,428 0      Submodule
   ``ctc_l1_tag_bank``       ``ctc_l1``         29,754 0      Submodule, one of four identical banks
   ``ctc_l1_data_rob``       ``ctc_l1``         30,537 0      Submodule
   ``ctc_l1_data_out``       ``ctc_l1``         43,245 0      Submodule
   ``ctc_xbar_port``         ``ctc_xbar``       29,731 0      Submodule, one of four identical ports
   ``ctc_xbar_fill_reduced`` ``ctc_xbar``       32,222 0      Submodule at two of eight outputs
   ``ctc_mshr_retry``        ``ctc_l2_slice``   2,711  3      Submodule
   ``ctc_mshr_quota``        ``ctc_l2_slice``   4,066  0      Submodule
   ``ctc_mshr_fill_store``   ``ctc_l2_slice``   4,294  16     Submodule
   ``ctc_mshr_cam``          ``ctc_l2_slice``   5,295  0      Submodule
   ``ctc_mshr_reads``        ``ctc_l2_slice``   7,833  0      Submodule
   ``ctc_meta_cache``        ``ctc_l2_slice``   19,959 28     Submodule
   ``ctc_mshr_service``      ``ctc_l2_slice``   31,408 0      Submodule
   ``ctc_mshr_meta``         ``ctc_l2_slice``   34,328 0      Submodule
   ``ctc_mem_port``          ``ctc_l2_slice``   37,642 0      Submodule
   ``ctc_decomp``            ``ctc_l2_slice``   43,117 0      Submodule
   ``ctc_mshr_targets``      ``ctc_l2_slice``   49,612 0      Submodule
   ``ctc_l2_tag_fill_fifo``  ``ctc_l2_slice``   18,280 0      Submodule of ``ctc_l2_tag``
   ``ctc_l2_tag_data``       ``ctc_l2_slice``   18,807 32     Submodule of ``ctc_l2_tag``
   ``ctc_l2_tag_pipeline``   ``ctc_l2_slice``   32,368 15     Submodule of ``ctc_l2_tag`` (``ctc_l2_tag_pipe``)
   ``ctc_l2_xlate_tlb``      ``ctc_l2_slice``   17,079 0      Submodule of ``ctc_l2_xlate``
   ``ctc_l2_xlate_reduced``  ``ctc_l2_slice``   25,691 1      ``ctc_l2_xlate`` with 32 of its 64 read IDs and 2 of its 8 micro-TLB entries per context
   ========================= ================== ====== ====== ======================================

.. table:: Logic of the large units in no piece

   ================ ======= ==============================================================================================================================================================================================================
   Unit             Cells   Left out of every piece
   ================ ======= ==============================================================================================================================================================================================================
   ``ctc_l1``       253,657 The logic of the commit stage outside the tag banks and the miss table (10,694 cells with the miss table), the 16 data macros of ``ctc_l1_data`` with their bank selection, and the glue of ``ctc_l1`` (1,631)
   ``ctc_xbar``     238,681 The 32 request queues and the eight input skid stages in ``ctc_xbar`` itself (50,095), and six of the eight outputs of the fill network
   ``ctc_l2_slice`` 386,402 The entry table and window logic of ``ctc_mshr`` (54,800), the header store of the fill window (16,142), and the slice glue with its fill output skid (5,779)
   ================ ======= ==============================================================================================================================================================================================================

A piece leaves out the logic of its parent that lies in no piece, and the wires between pieces. Paths between pieces are timed only in the synthesized top (``make synth``), without wire delay.

``syn/config.mk`` reads a piece without a file list of its own from the list of its parent (``CTC_LIST_<piece>``) and gives it the macros it holds (``CTC_MACROS_<piece>``). A piece named other than its module names the module (``CTC_MODULE_<piece>``) and any parameters it is laid out with (``CTC_PARAMS_<piece>``), which the flow takes as ``DESIGN_NAME`` and ``VERILOG_TOP_PARAMS``. ``make synth-piece PIECE=<piece>`` synthesizes one piece with the report of ``make synth-unit``.

The tag pipeline of ``ctc_l2_tag`` (32,422 cells, 6,013 flops and 15 macros in the slice, the tag, way state and shadow arrays) is the module ``ctc_l2_tag_pipe``, laid out as ``ctc_l2_tag_pipeline`` at its default parameters. It holds every stage from issue to the data access and the hit stage of the output queue. The data access and the hits leave it on ports towards ``ctc_l2_tag_data`` and the fill FIFO, and the FIFO's entry count comes back on a port for the hit credit. Its read and write enables and its way leave the Decide logic without a flop, because the access register of ``ctc_l2_tag_data`` takes them, so in the piece these paths end at output ports under the port budget. The piece synthesizes to 32,368 standard cells, 6,013 of them flops, and 15 macros, with a worst setup slack of +1376.2 ps at ``WC`` on the path from ``d_forward_reg`` through ``ctc_l2_tag_decide`` to the ``data_way`` output (``make synth-piece PIECE=ctc_l2_tag_pipeline`` at ``52187f1``).

The translation unit ``ctc_l2_xlate`` has about 49,000 cells and one macro in a slice (``make netlist-synth`` at ``354f82d``), so it is laid out twice in part. ``ctc_l2_xlate_reduced`` is the whole unit with 32 read IDs (``ENTRIES`` 32, ``ENTRY_W`` 5) and two micro-TLB entries per context (``TLB_WAYS`` 2), which keeps every stage and all eight contexts with their walk slots, and maps its parked reads to one ``fakeregfile_32x46``. ``ctc_l2_xlate_tlb`` is the micro-TLB module at its full size of eight entries for each of the eight contexts. The context count cannot be reduced, because the walk slots are indexed by the context field of the shared widths. The synthesis figures come from ``make synth-piece`` at ``f639ef7``: 25,691 cells and +690.0 ps for the reduced unit, 17,079 cells and +1294.6 ps for the micro-TLBs, and 12,110 cells and +807.8 ps for the walk slots at full size, which have no piece of their own because the reduced unit holds them with 11,435 cells.

Before ``ctc_l2_tag_pipe`` existed, the piece was ``ctc_l2_tag`` with a parameter ``PIPELINE_ONLY`` set to 1 (0 in the block). It replaced the 32 banks of ``ctc_l2_tag_data`` by one 512-bit register that took the XOR of the two sectors of the install data and the access fields, and it cut the fill FIFO to two entries with the hit credit sized to match. That form synthesized to 38,003 cells, and it is the one routed at ``56946d7`` (Layout results). The parameter has since been removed.

Layout results
~~~~~~~~~~~~~~

Every piece below was laid out with the constraints of Constraints. The commit of each row is that of its run. The seven pieces with macros were laid out with the macro derate, at ``5986ac8`` or later. Those commits have the same RTL and constraints and differ only in the flow hooks of ``ctc_meta_cache`` and ``ctc_mshr_fill_store`` and in the report script. The pieces without macros carry no derate, so their timing does not depend on it, and their rows keep the commits of their earlier runs. Up to ``57eaaf7`` the RTL of every piece is that of the release (``8c9d5f7``). ``ctc_l1_addr_gen`` was laid out again at ``bc14fc4``, with the L1 broadcast of the exact commit point and the input that marks a quad outdated when it enters with an old descriptor. Each row is the one that ``make pnr-piece PIECE=<piece>`` printed, and ``make pnr-report`` prints them again from the work area.

.. table:: Routed pieces (``make pnr-piece PIECE=<piece>``, timing in ps, area in um2)

   ======================== ====== ========== ====== ======= ====== ======= ====== === ================ =========== ======
   Piece                    Cells  Area (um2) Macros WNS WC  WHS WC WNS BC  WHS BC DRC Routed nets      Commit      Result
   ======================== ====== ========== ====== ======= ====== ======= ====== === ================ =========== ======
   ``ctc_scrubber``         4,044  359.9      8      +1760.5 +68.9  +1822.0 +29.3  0   3,718 of 3,718   ``5986ac8`` pass
   ``ctc_desc_table``       7,821  854.3      4      +1760.6 +68.9  +1821.3 +5.3   0   7,010 of 7,010   ``d4c9ee9`` pass
   ``ctc_l1_tag_split``     4,367  484.9      0      +1568.5 +76.0  +1755.0 +31.1  0   4,441 of 4,441   ``e5c70f0`` pass
   ``ctc_l1_miss_table``    568    64.5       0      +2044.1 +104.4 +2294.1 +54.2  0   482 of 482       ``6c7bec3`` pass
   ``ctc_l1_data_fill``     10,226 1401.9     0      +1788.7 +67.5  +2160.7 +24.9  0   10,073 of 10,073 ``986b430`` pass
   ``ctc_l1_addr_gen``      14,600 1953.8     0      +1536.9 +83.9  +2083.1 +27.4  0   14,021 of 14,021 ``bc14fc4`` pass
   ``ctc_mshr_retry``       4,070  473.1      3      +1324.8 +62.5  +1923.5 +16.4  0   3,923 of 3,923   ``5986ac8`` pass
   ``ctc_mshr_quota``       4,058  472.8      0      +1462.1 +60.9  +2164.6 +30.5  0   3,859 of 3,859   ``e5c70f0`` pass
   ``ctc_mshr_fill_store``  9,622  728.3      16     +1365.3 +171.6 +1958.8 +42.2  0   9,847 of 9,847   ``723019a`` pass
   ``ctc_mshr_cam``         10,446 1145.1     0      +1904.7 +38.1  +2210.6 +24.8  0   12,685 of 12,685 ``46b263a`` pass
   ``ctc_mshr_reads``       8,283  912.9      0      +509.3  +69.5  +1250.5 +51.7  0   7,834 of 7,834   ``6c7bec3`` pass
   ``ctc_l2_tag_fill_fifo`` 19,683 2824.7     0      +1513.4 +83.4  +1976.9 +36.8  0   18,962 of 18,962 ``6c7bec3`` pass
   ``ctc_ctrl``             23,980 3405.8     0      +1395.6 +40.5  +1783.0 +29.6  0   22,893 of 22,893 ``57eaaf7`` pass
   ``ctc_meta_cache``       29,090 3258.5     28     +538.9  +37.9  +1498.4 +28.2  0   29,108 of 29,108 ``723019a`` pass
   ``ctc_l1_tag_bank``      28,878 3790.9     0      +411.1  +85.5  +1131.6 +51.6  0   27,618 of 27,618 ``fb28e39`` pass
   ``ctc_l2_tag_pipeline``  39,405 5184.5     15     +1090.4 +27.4  +1577.9 +13.6  0   39,616 of 39,616 ``7f1a8d4`` pass
   ``ctc_l1_desc_cache``    24,194 3108.4     0      +948.4  +88.3  +1428.7 +26.7  0   23,319 of 23,319 ``876632d`` pass
   ``ctc_xbar_port``        30,378 3643.2     0      +922.0  +98.8  +1563.5 +28.6  0   30,178 of 30,178 ``876632d`` pass
   ``ctc_l2_xlate_tlb``     17,149 2426.8     0      +611.3  +103.9 +1213.5 +51.5  0   16,100 of 16,100 ``caceed5`` pass
   ``ctc_l2_xlate_reduced`` 25,737 3271.5     1      +237.8  +49.0  +1446.1 +8.5   0   25,015 of 25,015 ``d4c9ee9`` pass
   ======================== ====== ========== ====== ======= ====== ======= ====== === ================ =========== ======

The port reference made hold repair much lighter than the latency model did. With the same hold margin of 25 ps and before the macro derate, at clock tree synthesis ``ctc_desc_table`` had 216 hold endpoints and took 151 buffers, where under the latency model its repair stopped at the buffer limit after 1,376, and ``ctc_scrubber`` had 32 endpoints and took 56 buffers, against 99 and 394.

The macro derate adds hold endpoints at the macro input pins, where the derated hold time of 80 ps meets a macro clock that arrives later than the clock of the flops that feed the pins. At clock tree synthesis ``ctc_scrubber`` had 110 hold endpoints and took 158 buffers, ``ctc_mshr_retry`` 143 and 343, ``ctc_desc_table`` 494 and 513, ``ctc_l2_xlate_reduced`` 180 and 180, and ``ctc_l2_tag_pipeline`` 505 and 2,167. In ``ctc_mshr_fill_store`` the repair found 651 endpoints (worst -82.6 ps at ``BC``, on the write data pins of its macros) and stopped the step at the flow's limit of 20% of the instances in buffers, after 1,558 (RSZ-0060, at ``5986ac8``). That piece now skips the flow's repair at clock tree synthesis and runs the same repair in the hook after the step (``syn/cts_repair.tcl``) with a limit of 50%, where it took 1,694 buffers and met the margin. Four pieces keep less hold at ``BC`` after routing than the repair margin of 25 ps, none of them below zero: ``ctc_desc_table`` (+5.3 ps), ``ctc_l2_xlate_reduced`` (+8.5 ps), ``ctc_l2_tag_pipeline`` (+13.6 ps) and ``ctc_mshr_retry`` (+16.4 ps).

``ctc_meta_cache`` took 4,526 buffers on 1,312 endpoints at clock tree synthesis, close to the buffer limit there, and 371 on 180 endpoints at global routing. Its first run with the derate (``5986ac8``) routed every net with no violation and met setup (+543.2 / +1511.1 ps), but one endpoint failed hold at ``BC`` by 5.8 ps (28,326 cells, hold +33.5 / -5.8 ps). It is a write data pin (``wdata_in[10]``) of a metadata data macro whose clock arrived at 205.3 ps, against 157.8 ps at the launching flop ``w_data_reg``, behind four hold buffers that global routing had brought to the margin and that the routed wires then lost 31 ps. A higher margin at clock tree synthesis would meet the buffer limit there, so the piece raises the margin of the repair after global routing alone to 45 ps, through the flow's hook before global routing (``syn/grt_hold_margin.tcl``). Its second run was resumed from its clock tree, whose settings are unchanged, and global routing then repaired 696 endpoints with 1,135 buffers. The first pass of the detailed router left 8,411 violations and the later passes 1,377, 1,044, 29, 1, 1 and 0, in 23 minutes at a peak of 11.9 GB with six threads, and the piece passes (row above) with +28.2 ps of hold at ``BC``. Its worst setup paths at ``WC`` (+538.9 ps, 25 levels) run from the partition mode input ``cfg_stereo_a`` through the allocation mask to the write data of the tag macros.

``ctc_l2_xlate_reduced`` and ``ctc_desc_table`` were stopped in the first pass of their detailed routing to leave memory to ``ctc_meta_cache`` and resumed from their global routing, and ``ctc_l2_tag_pipeline`` was taken to global routing with the flow's ``grt`` target and routed once the memory was free. Detailed routing took 16 minutes at a peak of 4.9 GB for ``ctc_desc_table``, 26 minutes at 5.3 GB for ``ctc_mshr_fill_store``, 32 minutes at 8.5 GB with three threads for ``ctc_l2_xlate_reduced`` and 34 minutes at 15.3 GB with five threads for ``ctc_l2_tag_pipeline``, whose first pass left 9,608 violations and the later passes 1,262, 828, 5, 1, 1 and 0. ``ctc_l2_tag_pipeline`` is now laid out as the module ``ctc_l2_tag_pipe`` at its current RTL, on a die with its 15 macros, and its worst setup path at ``WC`` (+1090.4 ps, 19 levels) runs from the forwarding flag ``d_forward_reg`` to the output ``data_way``. The worst setup paths of ``ctc_l2_xlate_reduced`` at ``WC`` (+237.8 ps, 36 levels) still run from input ``s_beat_id`` through the match of a beat against the walk reads outstanding to the walk slot state.

``ctc_mshr_cam`` has 3,639 ports and 5,295 cells. At the default utilization of 40% its die has a perimeter of 195 um, and the pin placer needs about 350 um, so the piece is laid out at a utilization of 10% (``CTC_UTILIZATION_ctc_mshr_cam``).

Before the macro derate, ``ctc_meta_cache`` passed at its third run. The first run (``753b8f3``) failed hold at ``BC`` by 16.6 ps on four write data pins (``wdata_in``) of one metadata data macro. Its tree reached the ``wclk`` pin of that macro through a leaf buffer that drove 115 fF over long wires, with a slew of 349 ps at the pin, so the macro saw the edge at 247 ps and the launching flop (``w_data_reg``) at 158 ps. Global routing had repaired those paths to +19.7 ps, short of the margin of 25 ps (RSZ-0064), and the routed wires took another 36 ps. A second run with a hold margin of 60 ps for the piece found 2,374 hold endpoints at clock tree synthesis and stopped at the buffer limit after 4,690 buffers (RSZ-0060), so that setting was taken back.

The clock tree step splits the clock into a tree for the macro clock pins (``clk``, 56 pins in this piece) and one for the registers (``clk_regs``, 2,730 flops). By default it hangs up to four macro clock pins within 50 um on one leaf buffer (``-macro_clustering_size`` 4, ``-macro_clustering_max_diameter`` 50 in ``report_cts_config``), and a register file clock pin is 25 fF, so a full cluster comes close to the 115 fF of the first run's leaf. The piece now runs ``clock_tree_synthesis`` with arguments of its own (``CTC_CTS_ARGS_ctc_meta_cache``, passed to the flow as ``CTS_ARGS``), which pair macro clock pins only within 20 um and keep the flow's two flags. A cluster size of 1 was tried first at ``a3c6347``. The clustering of the tool then finds no solution, and the step crashed (SIGSEGV in ``writeClockNetsToDb``). The run at ``4180dc9`` was resumed from the placement of that attempt, whose steps up to placement have the same settings. Its macro tree has 27 leaf buffers and a depth of 2 to 3, against 159 leaf buffers and a depth of 4 to 5 in the register tree, and the tool inserted no delay buffers to balance them. At clock tree synthesis 877 endpoints failed the hold margin (worst -33.2 ps, on a write data pin of a tag macro) and took 1,841 buffers, and global routing repaired 151 endpoints with 250 buffers, both up to the margin of 25 ps. The first pass of the detailed router left 7,299 violations and the later passes 1,150, 766, 19, 1, 1 and 0, in 37 minutes at a peak of 10.7 GB with four threads. That run, before the macro derate, kept +20.5 ps of hold at ``BC``.

The macro clock of this piece still arrives later than the register clock, because the leaf wires of the macro tree are long (232.3 um of wire per sink on average, against 94.1 um in the register tree, in the log of the clock tree step). The hold of the macro data pins therefore rests on hold buffers and not on a balanced tree. Other settings of the clock tree step (a buffer distance of 10 or 15 um, obstruction-aware buffering turned off, ``-apply_ndr full``, ``-balance_levels``) were tried on a copy of the placed database with the clock tree step alone. None of them brought the macro clock level with the register clock before hold repair, and none was laid out. A tree that delays the register clock to match the macro pins is still missing.

``ctc_ctrl`` is laid out with the default floorplan (40%, a die of 94.9 um square). Its steps up to global routing were run through the flow's own ``grt`` target at ``753b8f3``, beside uncommitted changes to ``ctc_l2_tag`` and ``syn/config.mk`` that it does not use, and the rest by ``make pnr-piece PIECE=ctc_ctrl SYNTH_CORES=3`` at ``57eaaf7``. Global routing found no overflow on any layer and used 14.0% of the routing resources (32.3% on M2, 27.3% on M3). The first pass of the detailed router left 6,635 violations, the same count as the earlier runs. Nearly all of them lie on M2 and M3 between standard cell pins (on M2, 2,832 end-of-line keep-out, 1,252 to recheck, 516 end-of-line and 447 shorts), and only 133 lie on M4 and 28 on M5, the layers of the ports. The port placer puts 467 ports along 60 um of the bottom edge and 311 along the left edge, most of them at its minimum pitch of two tracks, but those pins did not cause the violations. The later passes left 810, 501, 12 and 0. The first pass of ``ctc_meta_cache`` left 7,318 violations of the same kinds, so the count of ``ctc_ctrl`` is ordinary for these pieces. The router needed 36 minutes and a peak of 8.3 GB with three threads, so the earlier runs were stopped by memory and time and not by the floorplan, and no setting was changed. A piece of this size should be routed with at least 9 GB free.

``ctc_l1_tag_bank`` was laid out at ``fb28e39``, whose RTL of the bank is that of the release, by ``make pnr-piece PIECE=ctc_l1_tag_bank SYNTH_CORES=4`` and with no setting of its own. It was placed at 40% and met hold at clock tree synthesis without a buffer. The first pass of the detailed router left 9,020 violations, and the later passes left 1,183, 887, 12 and 0. Detailed routing took 85 minutes at a peak of 9.8 GB with four threads, on a machine at a load of about 17 from other builds, global routing took 15 minutes, and the whole run took 1 hour 55 minutes. Its worst setup path at ``WC`` (+411.1 ps, 18 levels) is combinational from input ``m_set`` through the tag compare to output ``c_tag_equal``, so it spends both port budgets.

``ctc_mshr_service`` is left for a run at its next RTL, and ``ctc_l1_desc_cache`` is routed (row above). ``ctc_l1_data_rob``, ``ctc_xbar_fill_reduced``, ``ctc_mshr_meta``, ``ctc_mem_port``, ``ctc_decomp``, ``ctc_l1_data_out`` and ``ctc_mshr_targets`` have not been laid out at the release RTL, for lack of time on this machine. ``ctc_xbar_port`` was stopped twice before, at the start of its detailed routing to leave memory to ``ctc_ctrl`` and in its first pass for lack of time, and routed at its third start (row above). ``ctc_l2_tag_data`` has not been laid out. Its global placement among 32 macros did not converge at 40% utilization without a halo. With the slice's halo of 10 um and 30% (a die of 555.7 um square) it was placed, met hold at clock tree synthesis with 2,471 buffers on 659 endpoints, and was then stopped twice in the extra iterations that global routing runs to remove overflow, the second time at iteration 4 of 30 to leave memory to the detailed routing of ``ctc_l2_tag_pipeline`` (run at ``41da7e5``).

Before the module ``ctc_l2_tag_pipe`` and the macro derate, the first detailed routing of ``ctc_l2_tag_pipeline`` was stopped by the kernel for lack of memory in the second pass, at 15.6 GB with three threads, while two other layout runs shared the machine (``make pnr-piece PIECE=ctc_l2_tag_pipeline SYNTH_CORES=3`` at ``57eaaf7``). Up to that point it had been placed at 40% on a die of 160.4 um square with its 15 macros, had taken 1,135 hold buffers on 391 endpoints at clock tree synthesis, and had left global routing with no overflow (15.5% of the resources used), no hold violation and a worst setup slack of +1223.8 ps at ``WC`` on global routing parasitics. The first pass of the detailed router took 19 minutes and left 9,265 violations of the same kinds as ``ctc_ctrl`` (3,777 end-of-line keep-out on M2), and the second pass was down to 7,090 at 30% of its work. The detailed routing was then resumed from the global routing result with the machine to itself (``make pnr-piece PIECE=ctc_l2_tag_pipeline SYNTH_CORES=6`` at ``56946d7``, whose pipeline stages are those of ``ctc_l2_tag_pipe``). It left 9,265 violations after its first pass, as before, reached 0 in 27 minutes at a peak of 16.9 GB, and the piece passed. A piece of this size needs 15 to 17 GB free for its detailed routing.

Before the macro derate, ``ctc_l2_xlate_reduced`` was laid out at ``c7ef1b5`` by ``make pnr-piece PIECE=ctc_l2_xlate_reduced SYNTH_CORES=4``, with no setting of its own, on a die of 95.0 um square. Clock tree synthesis took 140 hold buffers. The first pass of the detailed router left 7,053 violations and the later passes 975, 672, 11, 2, 2 and 0, in 46 minutes at a peak of 8.5 GB, and the whole run took 58 minutes. Its worst setup paths at ``WC`` (+162.5 ps, 31 levels) ran from input ``s_beat_id`` through the match of a beat against the walk reads outstanding to the walk slot addresses and the micro-TLB entries, so they spend the input budget of the port. A first run at ``f639ef7``, before a read in the lookup stage during an invalidation of its context was made to look up again, also passed: 25,865 cells, setup +254.7 / +1426.9 ps, hold +26.0 / +11.8 ps, 25,136 nets routed with no violation, in 1 hour 47 minutes at 8.4 GB on a machine at a load of about 17.

``ctc_l1_desc_cache`` was laid out at ``876632d`` by ``make pnr-piece PIECE=ctc_l1_desc_cache SYNTH_CORES=4``, with no setting of its own, on a die of 93.7 um square, beside ``ctc_xbar_port``, and it needed no hold buffer. The first pass of the detailed router left 7,085 violations and the later passes 1,157, 1,020, 23 and 0, in 32 minutes at a peak of 9.0 GB, and the whole run took 40 minutes. Its worst setup path at ``WC`` (+948.4 ps, 12 levels) is combinational from input ``lookup_slot`` through the tag match to output ``lookup_desc``.

``ctc_xbar_port`` was laid out at ``876632d`` beside ``ctc_l1_desc_cache``, with no setting of its own, on a die of 98.5 um square, and needed no hold buffer. The first pass of the detailed router left 10,983 violations and the later passes 1,930, 1,707, 80, 7, 4, 4 and 0, in 38 minutes at a peak of 10.5 GB, and the whole run took 49 minutes. Its worst setup path at ``WC`` (+922.0 ps, 23 levels) runs from input ``ctx_blocked`` through the deficit round robin to the request data of its output register.

``ctc_l2_xlate_tlb`` was laid out at ``caceed5`` by ``make pnr-piece PIECE=ctc_l2_xlate_tlb SYNTH_CORES=3`` on a die of 81.2 um square and needed no hold buffer. The first pass of the detailed router left 4,052 violations and the later passes 408, 237, 6, 3, 3 and 0, in 30 minutes at a peak of 6.6 GB, and the whole run took 43 minutes. Its worst setup path at ``WC`` (+611.3 ps, 16 levels) is combinational from input ``look_ctx`` through the context's entries and the hit multiplexer to output ``look_page``, so it spends both port budgets.

Before the port reference, the port delays referred to a virtual clock whose source latency was one value per piece, the mean of the sink latencies of the piece's tree at ``WC`` and at ``BC`` (taken by a target that built the tree without repair). The tree is about 30% faster at ``BC``, so the modelled neighbour captured late at ``BC`` and early at ``WC``. With it ``ctc_scrubber`` passed with a hold slack of +7.8 ps at ``BC``, and ``ctc_desc_table`` routed with 0 DRC and met setup, but 354 registered outputs failed hold at ``BC`` by up to 30.7 ps with a hold margin of 10 ps, because at 25 ps its hold repair reached the buffer limit of ``repair_timing`` (RSZ-0060). Those runs were made at the RTL of ``d9a7b88`` for these units.

Results
-------

All figures are at ``WC`` with the constraints above. Runs before ``5986ac8`` timed the macros at their typical view, without the macro derate.

Full top
~~~~~~~~

``make synth SYNTH_CORES=2`` synthesized ``ctc_top`` at full size (eight L1s, four slices) with the RTL of the exact commit point and the registered install choice. The run was made on a merge of those changes (its ``rtl/`` equal to that of ``bc14fc4``). Elaboration and synthesis took 17.5 minutes at most 1.7 GB. The step from netlist to database was stopped twice by the kernel for lack of memory while layouts ran beside it, at 12.3 and 12.6 GB, and it passed on the third start, which with the timing report took 7.2 minutes at most 12.8 GB resident.

.. table:: ``ctc_top`` after synthesis

   ================================== ========================== ==========================
   Figure                             Current RTL                Release RTL (``8c9d5f7``)
   ================================== ========================== ==========================
   Standard cells                     3,702,685                  3,672,394
   Cell area                          476,309.2 um2              475,880.5 um2
   Macros                             528                        528
   Macro area                         624,150.9 um2              624,150.9 um2
   Worst setup slack                  +466.5 ps (from ``rst_n``) +457.9 ps (from ``rst_n``)
   Worst setup slack of a data path   +1202.1 ps                 +1224.2 ps
   Total negative setup slack         0 ps                       0 ps
   Failing setup endpoints            0                          0
   ================================== ========================== ==========================

The 30,291 added cells come with the held descriptors of the L1 accept stages and the old descriptor of the L1 broadcast (384 flops in each L1) and with the registered install choice of each slice (721 cells in the slice's own synthesis, see Units). The share of each was not counted. The worst data path now starts at the pointer of the line slot arbiter of ``ctc_mshr_service`` and ends at the slot heads (``head_reg``, 39 levels, +1202.1 ps), the family that was second at the release RTL. The metadata cache family is next (+1265.5 ps to ``last_way_reg``). The worst path from the L1s to anywhere is within an L1 (+1722.2 ps), so the accept stage adds no path near the limit.

The figures below are those of the release RTL.

The earlier run at ``a193a74``, before the memory port's request stage and queue heads, the L1 spare pass, the shared sweep slots and walk cell and the slice's storage reductions, had 3,812,207 cells, 516 macros and +730.7 ps, with every one of its 2,000 worst endpoints in ``ctc_mem_port``. The twelve new macros are the header store, the clear value table and the metadata line table of each slice (see Slice size). The memory port is no longer among the worst families. Its worst path inside the slices now starts at the beat cap of ``ctc_ctrl_regs`` and ends at a token level of ``ctc_mem_port_bucket`` (+1560.6 ps).

.. table:: Worst path families of ``ctc_top`` after synthesis

   ======= ====== ====== ========= =========================================================================================================
   Slack   Levels Fanout Heavy     Path
   ======= ====== ====== ========= =========================================================================================================
   +1224.2 24     38     379.8     ``tag_waddr`` of ``ctc_meta_cache`` to ``last_way_reg`` (and to the data macro write address, +1251.6, and the way state, +1360.5)
   +1226.2 38     15     0         Line slot arbiter pointer of ``ctc_mshr_service`` to the slot heads (``head_reg``, 256 endpoints)
   +1249.5 38     15     0         Same start to the slot flags (``present``, ``failed``, ``loaded``, ``busy``, ``inst``) and the slot entries and lines
   +1256.3 39     15     0         Same start to the install state of ``ctc_mshr`` (``inst_busy_reg``, 492 endpoints, and ``inst_need_reg``, +1317.2)
   +1333.9 35     15     0         Same start to the fill window (``b_valid_reg``) and the read enable of the clear value macro (+1347.1)
   +1338.5 26     18     0         ``o_entry_reg`` of ``ctc_mshr_meta`` to the read enable of the metadata tag macro
   ======= ====== ====== ========= =========================================================================================================

The start of the worst family drives 38 loads without a buffer, so most of its delay is heavy fanout that placement repairs (see Timing report). After placement the slice at ``689e0ac`` missed 320 MHz by 10.0 ps on another family of ``ctc_mshr_service``, from ``oldest_reg`` through the install choice into the tag pipeline (see the third slice row of Units), so the order after synthesis is no guide to the order after placement. With the install choice registered (``51d060c``) the slice meets 320 MHz after placement with +7.5 ps.

.. table:: Worst path per pair of top-level instances of ``ctc_top``

   ======= ========= ==================================================================================================
   Slack   Endpoints Path
   ======= ========= ==================================================================================================
   +1224.2 28,020    Within a slice, the metadata cache family above
   +1469.0 50        Slice to scrubber, ``o_entry_reg`` of ``ctc_mshr_meta`` to the sweep index (``index_reg``)
   +1560.6 2,252     ``ctc_ctrl`` to the slices, the beat cap to the token levels of the memory port
   +1653.4 68,747    Within an L1, ``m_look_set_reg`` of ``ctc_l1_tag_commit`` to its miss counter
   +1823.7 928       Slice to crossbar, ``oldest_reg`` of ``ctc_mshr_service`` to the output skid stage of ``ctc_xbar_port``
   +1861.8 3         Top to ``ctc_ctrl``, to the read data register
   +2056.8 2         ``ctc_desc_table`` to the port ``s_axil_awready``
   +2147.8 13        ``enable_reg`` of the top to ``s_tex_req_ready``
   +2177.7 16,456    L1 to the response data ports
   +2358.6 180       Slice to the AR ports
   +2388.5 37        ``ctc_ctrl`` to ``s_axil_bvalid``
   ======= ========= ==================================================================================================

The pairs are taken among the 116,688 worst endpoints, down to +2392.4 ps. The report found 117 nets with 32 loads or more. ``rst_n`` leads with 658 loads, followed by bits of the slice sweep index of the scrubber (259, 163, 99 and 67), ``enable_reg`` (84), the arbitration weights, stereo contexts and token depths of ``ctc_ctrl_regs`` (39 to 59 each), ``m_bcast_valid`` of ``ctc_desc_table`` (56), and ``tag_waddr`` of each metadata cache (39).

.. table:: ``make synth`` run on ``ctc_top``

   =========================================== =========== ============
   Step                                        Time        Peak memory
   =========================================== =========== ============
   Elaboration and module sharing              47 s        1.3 GB
   Synthesis                                   37 min 26 s 1.7 GB
   Netlist to database (``1_synth.odb``)       4 min 57 s  8.7 GB
   Timing report                               10 min 33 s 11.3 GB
   =========================================== =========== ============

The peak of the timing report was sampled once, near its end. The machine was shared with three layout runs and Verilator builds during this run.

Units
~~~~~

The RTL was that of commit ``d5a9fe6``, except for ``ctc_l2_slice``, which was run at ``f5005ad`` after a change to the MSHR file, and for ``ctc_meta_cache``, ``ctc_decomp`` and ``ctc_scrubber``, which were run at ``a193a74``. Standard cells after placement include tap cells and the buffers added by repair.

.. table:: After synthesis (``make synth-unit UNIT=<unit>``)

   ================== ============== ================== ======================= ================== ==================
   Unit               Standard cells Cell area (um2)    Macros                  Macro area (um2)   Worst slack (ps)
   ================== ============== ================== ======================= ================== ==================
   ``ctc_l1``         220,404        29,547             16                      24,898             +1391
   ``ctc_l2_slice``   213,182        28,091             65                      98,646             +504
   ``ctc_xbar``       239,037        31,612             0                       0                  +1694
   ``ctc_desc_table`` 4,822          641                4                       5,618              +1825
   ``ctc_ctrl``       23,153         3,303              0                       0                  +1615
   ``ctc_meta_cache`` 20,563         2,664              28                      4,648              +1198
   ``ctc_decomp``     42,614         4,648              0                       0                  +1828
   ``ctc_scrubber``   1,975          255                8                       2,247              +1823
   ================== ============== ================== ======================= ================== ==================

Later runs of ``make synth-unit`` on changed units gave these figures. The cells of the ``b055bed`` row were counted at the floorplan step and are not those of its netlist (see Slice size).

================ ================================================================================== ============== ================
Unit             RTL                                                                                Standard cells Worst slack (ps)
================ ================================================================================== ============== ================
``ctc_l1``       sweep ports and the shortened completion term (``3f81b89``)                        235,614        +1490
``ctc_l2_slice`` sweep ports and the registered data access, no metadata cache yet                  220,547        +1135
``ctc_l2_slice`` metadata cache and decompressor (``56602c6``), at the floorplan step               367,383        +636
``ctc_l1``       before the spare pass (``a193a74``)                                                245,750        +1392
``ctc_l1``       spare pass and reorder queue head copies (``96d5447``)                             253,657        +1587
``ctc_l2_slice`` memory port request stage (``4a1e349``), at the floorplan step                     385,829        +589
``ctc_l2_slice`` registered bucket flag and arbiter credit cut (``b055bed``), at the floorplan step 454,009        +631
``ctc_l2_slice`` current RTL (``5e4ff91``), after synthesis                                         386,402        +631
``ctc_l2_slice`` memory port queue heads and token check a clock ahead (``585ea84``)                387,297        +981
``ctc_l2_slice`` before the storage reductions (``d6f6ef7``)                                        385,976        +939
``ctc_l2_slice`` storage reductions (``36e15a7``)                                                   340,654        +1003
``ctc_ctrl``     translation counters in an array of their own (``f639ef7``)                        29,843         +1619
``ctc_ctrl``     all eight counter kinds in one array (``354f82d``)                                 29,807         +1620
================ ================================================================================== ============== ================

The translation counters of ``ctc_ctrl_stats`` now share the counter array and the sum stage of the other six kinds. The sum width stays at 8 bits, the width of a FILL_BYTES sum, so every counter still takes one 48-bit add in its clock and the flop area of the block is unchanged. The worst path inside the block runs from one counter to itself in both runs (+1970.1 ps before, +1978.2 ps after), and the worst path of ``ctc_ctrl`` runs from input ``commit_held`` into the register file in both.

The spare pass takes the L1 stall chain out of the worst families. Before it, the worst L1 path ran from ``m_look_set_reg`` of the commit stage to ``spare_quad_reg`` and ``out_quad_reg`` of the address stage (40 levels). After it, the worst path runs from ``m_look_set_reg`` through the miss choice to the tag bank state (35 levels), and the reorder queue is in neither list. The request stage takes the ``enable`` to request queue path of the slice out of its 20 worst families. The slice's worst family at ``4a1e349`` starts at input ``cfg_tb_rate`` and runs through the token bucket check, the deficit round robin of ``ctc_mem_port``, issue and the queue pop to ``ctx_beats_reg``, the bucket levels, the deficits and the queue storage (44 levels). The next commit registers each bucket's full-rate flag, which takes the input off that path, but the issue decision itself stays in one clock. At ``b055bed`` the input is off the path, and the worst family runs from the memory port's queue read state through the token buckets and the deficit round robin to ``deficit_reg`` (53 levels, +630.9 ps at the floorplan step). Placement of this RTL was started and had reached global placement when the work stopped.

At ``585ea84`` each request queue of the memory port keeps its head in a register and each token bucket forms its check a clock ahead, so the issue decision starts from flops. The family from the queue read state to the deficits is gone from the slice's worst families. The worst slice path now runs from input ``cfg_stereo_a`` through the stereo way mask of ``ctc_meta_cache`` to ``last_way_reg`` (22 levels, +980.9 ps), and the worst path into the memory port starts at input ``cfg_beat_cap`` and ends at the bucket levels and the queue storage (34 levels, +1029.4 ps). Its worst path that starts and ends inside the port runs from ``part_reg`` to ``held_sum_reg`` (+1534.4 ps). This RTL precedes the shared initialization walk cell and the metadata sweep change that were merged after it, and it was not placed.

.. table:: After placement (``make synth-place UNIT=<unit>``)

   ================== ============================== ============== ================== ==================
   Unit               Last step                      Standard cells Cell area (um2)    Worst slack (ps)
   ================== ============================== ============== ================== ==================
   ``ctc_l1``         ``3_6_place_repair_timing``    228,754        30,167             +513
   ``ctc_l2_slice``   ``3_5_place_dp``               467,342        57,131             -813
   ``ctc_l2_slice``   ``3_6_place_repair_timing``    488,395        60,314             -10.3
   ``ctc_l2_slice``   ``3_6_place_repair_timing``    441,359        53,298             -10.0
   ``ctc_l2_slice``   ``3_6_place_repair_timing``    447,944        54,461             +7.5
   ``ctc_xbar``       ``3_6_place_repair_timing``    240,542        31,583             +856
   ``ctc_desc_table`` ``3_6_place_repair_timing``    6,632          710                +1735
   ``ctc_ctrl``       ``3_6_place_repair_timing``    23,708         3,294              +1240
   ``ctc_meta_cache`` ``3_6_place_repair_timing``    23,282         2,736              +779
   ``ctc_decomp``     ``3_6_place_repair_timing``    42,041         4,564              +1556
   ``ctc_scrubber``   ``3_6_place_repair_timing``    3,804          334                +1753
   ================== ============================== ============== ================== ==================

Apart from the first three slice rows, no unit has a failing setup endpoint at either step, so their total negative slack is 0.

``ctc_meta_cache`` instantiates 29 macros and keeps 28. Its sweep port of the version shadow is tied off, because the sweep reads the shadow through the lookup port, so synthesis removes the sweep copy (one ``fakeregfile_128x64``).

The slice row is the slice with the metadata cache and the decompressor (merge commit ``56602c6``), placed with the settings of Slice floorplan. Its 367,383 cells after synthesis had +636 ps at the floorplan step. Detailed placement legalized every cell, so the floorplan fault is fixed. ``repair_timing`` then started from a worst slack of -813 ps, a total of -1,588 ns and 2,780 failing endpoints, and it was stopped after 5 minutes without a finished pass, so the figure is that of ``3_5_place_dp``. The earlier slice at ``f5005ad`` without the new units had +216 ps after ``repair_design``.

The second slice row is the slice at ``d6f6ef7``, with the memory port's request stage and queue head registers but before the storage reductions of Slice size, placed with the same settings. Its 385,976 cells after synthesis had +939.4 ps. ``repair_timing`` ran to its end: it started from -253.7 ps with 167 failing endpoints and ended at -6.9 ps on its own estimate with one failing endpoint, after resizing 59 cells and removing 12 buffers. The timing report of ``make synth-place`` then gives -10.3 ps, a total of -56.0 ps and 8 failing endpoints at ``WC``, in two families of ``ctc_mshr_service``:

* From ``oldest_reg`` through the install choice (the oldest slot with an install, found from ``oldest_reg``), the install port and the tag pipeline of ``ctc_l2_tag`` to the read address of a tag macro (54 levels, -10.3 ps, 77 paths).
* From the pointer of the line slot arbiter through the line pick, the list lookup of ``ctc_mshr_targets`` and the slot allocation to the search for the oldest slot, ending at ``oldest_reg`` (46 levels, -7.9 ps).

At ``689e0ac`` the oldest slot is searched among the slots that stay busy, because a newly allocated slot is always the youngest in ring order, so the second family no longer passes the line pick. ``ctc_mshr_chk`` asserts the ring order (``busy_in_ring``, ``oldest_busy``). The first family is unchanged in the RTL.

The third slice row is the slice at ``689e0ac``, with the storage reductions of Slice size and the oldest-slot change, Its 340,654 cells after synthesis (at ``36e15a7``, the same RTL without the oldest-slot change) had +1003.1 ps. ``repair_timing`` ran to its end: it started from -359.9 ps with 80 failing endpoints and ended at +2.8 ps on its own estimate, after inserting 13 buffers, removing 3, resizing 16 cells and swapping the pins of 7. The timing report of ``make synth-place`` then gives -10.0 ps, a total of -22.3 ps and 3 failing endpoints at ``WC``, all in the first family above: from ``oldest_reg`` through the install choice and the install port of ``ctc_mshr_service`` and the tag pipeline to the read address of the way state macro of ``ctc_l2_tag`` (47 levels, 7 paths). The family from the line slot arbiter to ``oldest_reg`` is gone, and the next path from the arbiter ends at the read enable of the clear value table with +2.6 ps. The run took 4 minutes for the floorplan, 14 for global placement, 16 for ``repair_design``, 17 for detailed placement and 13 for ``repair_timing``, with at most 4.7 GB resident.

The slice therefore missed 320 MHz by 10 ps after two placements with ``repair_timing`` run to its end, and the remaining family needed the install choice of the line slots formed a clock ahead.

The fourth slice row is the slice at ``51d060c``, which registers that choice (MSHR unit manual, Service). The choice is formed from the next state of the slots, and the newly allocated slot, which is the youngest, is taken only when no slot that stays busy has an install, so ``m_inst`` leaves ``ctc_mshr_service`` from flops. The install order and its clocks are unchanged. Synthesis gives 341,375 standard cells and 43,972 flops, 721 cells and 11 flops more than ``36e15a7``, all of them in ``ctc_mshr_service``. ``repair_timing`` ran to its end: it started from -219.2 ps with 286 failing endpoints and ended at +18.6 ps on its own estimate, after removing 5 buffers and resizing 7 cells. The timing report of ``make synth-place UNIT=ctc_l2_slice`` then gives +7.5 ps, a total negative slack of 0 and no failing endpoint at ``WC``, so the slice meets 320 MHz after placement. The install family is gone, and the worst path from ``ctc_mshr`` into ``ctc_l2_tag`` now starts at the registered install entry and ends at the read address of a tag macro with +860.2 ps. The worst families that remain are these:

=========== ====== ================================================================================================================
Slack (ps)  Levels Path
=========== ====== ================================================================================================================
+7.5        41     ``o_entry_reg`` of ``ctc_mshr_meta`` through the metadata lookup of ``ctc_meta_cache`` to the read address of a metadata tag macro (72 paths)
+20.9       40     ``ready_reg`` of a context queue of ``ctc_mem_port`` to ``head_line_reg`` of ``ctc_mshr_meta`` (280 paths)
+85.9       39     The same start to ``stage_entry_reg`` of ``ctc_mem_port``
+93.2       42     The line slot arbiter pointer of ``ctc_mshr_service`` through the line pick to the read enable of the clear value table
+139.6      41     The same start to the slot heads (``head_reg``) of ``ctc_mshr_service``
=========== ====== ================================================================================================================

The arbiter paths into the new install registers have +257.2 ps (``m_inst_valid``) and +257.6 ps (``inst_drop_valid``). No net has 32 loads or more after placement. The run took 25 minutes for synthesis, 6 minutes for the floorplan steps, 20 minutes for global placement, 11 minutes for ``repair_design``, 10 minutes for detailed placement and 7 minutes for ``repair_timing``, with at most 4.7 GB resident, on a machine at a load of about 14.

With the translation unit between the MSHR file and the memory port (``bde190f``), ``make synth-unit UNIT=ctc_l2_slice`` gives 404,441 standard cells and 97 macros, with a worst setup slack of +962.7 ps, a total negative slack of 0 and no failing endpoint at ``WC``. The run took 13 minutes. The translation unit adds about 61,000 cells: 17,034 in the micro-TLBs (``ctc_l2_xlate_tlb``), 12,037 in the walk slots (``ctc_l2_xlate_walk``), 4,308 in the beat tracking and drain (``ctc_l2_xlate_track``), 14,293 in the unit's own logic and 13,458 in the flop array of its parked tile reads. The worst family starts at input ``cfg_beat_cap`` and ends at the deficits of ``ctc_mem_port`` (+962.7 ps, 37 levels). The worst path into the unit runs from the beat ID of the memory port to the walk slots (+1120.0 ps, 48 levels), and the worst path from it into ``ctc_mshr`` from a walk slot's ID to the quota counters (+1384.3 ps).

With the parked tile reads in a register file macro (``caceed5``), synthesis gives 390,811 standard cells and 98 macros (48,756 cells in ``ctc_l2_xlate``, by ``syn/cell_count.py``) and the same worst slack of +962.7 ps. ``make synth-place UNIT=ctc_l2_slice SYNTH_CORES=3`` then placed the slice with the settings of Slice floorplan. It misses 320 MHz by far. After ``repair_design`` the worst slack at ``WC`` is -1363.4 ps, and after detailed placement -1309.0 ps with a total of -1,270.9 ns on 3,031 endpoints, against -359.9 ps on 80 endpoints before translation at the same step. The worst family runs from a context's ``ready_reg`` in ``ctc_mem_port`` through the ready gate of ``ctc_l2_xlate`` to the read pick of ``ctc_mshr_reads``, and from the picked read's address back through the pass-through multiplexer of ``ctc_l2_xlate`` to ``stage_entry_reg`` of ``ctc_mem_port``. The path crosses the three units twice in one clock, and the wires to and from the translation unit carry chains of up to seven buffers (about 400 ps on one net). Before translation the same path ran from the memory port to the MSHR file and back and was repaired to +7.5 ps. ``repair_timing`` started from -1309.0 ps and had not finished its first pass when the run was stopped, so no figure after it is given. The fix needs the RTL: a register stage for the reads that the translation unit passes on, or a read pick in ``ctc_mshr`` that does not wait for the same clock's queue ready. The floorplan steps took 16 minutes, global placement 17 minutes, ``repair_design`` 13 minutes and detailed placement 16 minutes, with at most 5.2 GB resident, on a machine at a load of about 17. Synthesis took 46 minutes on that machine.

With the macro derate (``723019a``, whose RTL is that of ``84817ed``), ``make synth-unit UNIT=ctc_l2_slice SYNTH_CORES=2`` gives 390,661 standard cells and 98 macros and again a worst setup slack of +962.7 ps at ``WC`` with no failing endpoint, on the same path from the beat cap setting into the deficit counters of the memory port. The worst path into a macro (+1156.0 ps) runs from the partition mode input to a write address pin of a metadata data macro. Synthesis and the report took 10.5 minutes at 1.8 GB beside a layout run. The slice has not been placed with the derate.

The placement of the slice at ``d6f6ef7`` (second slice row) took 9 minutes for the floorplan steps, 51 minutes for global placement, 19 minutes for ``repair_design``, 21 minutes for detailed placement and 29 minutes for ``repair_timing`` and its reports, with at most 5.1 GB resident, on a machine at a load of about 30. A first attempt at detailed placement was killed when the machine ran out of memory, and the flow resumed from ``3_4_place_resized``.

The 2,000 worst endpoints of the slice at ``56602c6`` formed one family: input ``enable`` through three wire buffers (330 ps) to the read issue logic of ``ctc_mshr_reads`` (14 levels), then ``ctc_mshr`` (20 levels) and ``ctc_mem_port`` (8 levels), to the storage of the per-context request queues of the memory port (46 levels). The path is combinational from the port to the queue write, so it needs a register stage in the RTL, at the output of ``ctc_mshr`` toward ``ctc_mem_port`` or after ``enable``.

Slice size
~~~~~~~~~~

``make synth-unit UNIT=ctc_l2_slice`` at ``5e4ff91`` gives 386,402 standard cells (49,990 um2), 94 macros and a worst setup slack of +630.9 ps. The table gives each submodule with its own submodules included. The flops and their arrays are counted from the register names in the synthesized netlist (``1_2_yosys.v``).

.. table:: ``ctc_l2_slice`` by submodule after synthesis (``5e4ff91``)

   ======================================= ====== ====== ====== ==============================================================================================
   Submodule                               Cells  Flops  Macros Largest flop arrays (bits)
   ======================================= ====== ====== ====== ==============================================================================================
   ``ctc_l2_tag``                          69,416 10,717 47     Install payload in three stages (3 x 1,024), fill FIFO (3,647), tags in three stages (3 x 704)
   ``ctc_l2_tag_data`` (in ``ctc_l2_tag``) 18,806 1,042  32     ``access_data_reg`` (1,024)
   ``ctc_meta_cache``                      19,959 2,730  28     Way state (1,024), tags of the write stage (784)
   ``ctc_mem_port``                        37,642 4,251  0      Per-context read queues (8 x 8 x 44)
   ``ctc_mshr``, own logic                 54,800 7,719  0      ``entry_clear_reg`` (64 x 32), ``entry_tile_reg`` (64 x 32), ``entry_slot_reg`` (64 x 10)
   ``ctc_mshr_targets``                    49,612 8,492  0      ``pool_reg`` (256 x 16), ``head_reg`` (256 x 8), recycle FIFO (256 x 8)
   ``ctc_decomp``                          43,117 2,476  0      Output skid (2 x 517), ``stage1_window_reg`` (752), ``stage2_groups_reg`` (512)
   ``ctc_mshr_meta``                       34,328 6,333  0      ``line_reg`` (64 x 35), ``slot_line_reg`` (8 x 256)
   ``ctc_mshr_service``                    31,408 4,390  0      ``buffer_reg`` (8 x 512)
   Header store (``u_window.u_headers``)   16,142 3,120  0      ``ctc_ram_1r1w`` of 64 x 48 in flops
   ``ctc_mshr_reads``                      7,833  492    0      ``next_reg`` (64 x 6)
   ``ctc_mshr_cam``                        5,295  344    0
   ``ctc_mshr_fill_store``                 4,294  2      16
   ``ctc_mshr_quota``                      4,066  239    0
   ``ctc_mshr_retry``                      2,711  486    3
   Slice glue and fill output skid         5,779  1,045  0      ``u_fill_out`` (2 x 521)
   ======================================= ====== ====== ====== ==============================================================================================

The rows other than ``ctc_l2_tag_data`` add up to the slice. The MSHR file with its submodules holds 253,606 cells, two thirds of the slice, and 52,841 of the slice's cells are flops.

The slice had 220,547 cells after synthesis before the metadata cache, and 367,383 with the metadata cache and the decompressor (``56602c6``). The compression path accounts for most of the growth. ``ctc_decomp``, ``ctc_mshr_meta``, ``ctc_meta_cache``, the header store and the fill store hold 117,840 cells at ``5e4ff91``. The figure of 454,009 cells at ``b055bed`` was counted at the floorplan step, and the 68,000 cells it adds are not in the netlist. The RTL of ``5e4ff91`` differs from ``b055bed`` in one line of ``ctc_meta_cache``, and its netlist has 386,402 cells and the same worst slack of +630.9 ps as the ``b055bed`` figure. A floorplan database also holds cells that synthesis does not make: a tie cell for each constant pin after ``repair_tie_fanout``, and after the tap cell step the tap and end cap cells of every row of the 503,169 um2 slice core, with two end caps wherever a row meets a macro. The figure was not counted again at the floorplan step. Cell counts are compared after synthesis from here on.

Most of the slice was flop storage with its write enables and read multiplexers, some of it read and written like a RAM. Four reductions move that storage behind the RAM wrappers or remove it, and each keeps its unit's function, read timing, throughput, checkers and proofs:

* The header store of the fill window (``u_window.u_headers``, 64 x 48) sets ``FLOP_LIMIT`` of ``ctc_ram_1r1w`` to 2,048 bits, so the wrapper maps it to one ``fakeregfile_64x64`` with the upper 16 bits unused. The read stays the wrapper's one-clock registered read.
* ``ctc_mshr_targets`` keeps its free nodes in a 256-bit free vector with a registered pick in place of the recycle FIFO (256 x 8) and the fresh counter. The lowest free node is found by a binary tree of 8 levels over the registered vector, and a node freed while the vector is empty goes straight to the pick. The pool (256 x 16) and the list heads (256 x 8) stay in flops, because a walk follows a node's successor in the clock it reads the node and the heads are read at three addresses in one clock.
* The clear value table of ``ctc_mshr`` (64 x 32) and the metadata line table of ``ctc_mshr_meta`` (64 x 35) are ``ctc_ram_1r1w`` instances with ``FLOP_LIMIT`` 0, each one ``fakeregfile_64x64``. The clear value is read with the sector request, a clock before the window uses it. The line table is read when an entry moves up to the head of its read queue, and each context keeps the line of its head in ``head_line_reg`` (8 x 35).
* ``ctc_mem_port`` forms the parts of its beat reserve through one multiplier. A change of ``cfg_floor`` or ``cfg_beat_cap`` starts a walk that forms one part per clock, and the new parts, reserve and floored flags replace the old ones together 10 clocks after the change, or at most 19 clocks when a walk is already running. The eight multipliers of 21 by 7 bits are gone. The fairness, bandwidth and progress figures do not move, because the parts in force between writes are the same as before.

The table compares ``make synth-unit UNIT=ctc_l2_slice`` at ``d6f6ef7``, before the reductions, with the same target at ``36e15a7``, which has all four. The cells, flops and macros of each instance include everything below it, and are counted from ``1_2_yosys.v`` with ``syn/cell_count.py``, which fails on any statement of the netlist that it cannot parse. Standard cells exclude the macros, as in the timing report. Each reduction was also synthesized on its own against ``d6f6ef7``, and its own rows moved by the same amounts within 260 cells.

.. table:: ``ctc_l2_slice`` before and after the storage reductions (``make synth-unit UNIT=ctc_l2_slice``)

   ========================================= ============ =========== ============ =========== ============= ============
   Instance                                  Cells before Cells after Flops before Flops after Macros before Macros after
   ========================================= ============ =========== ============ =========== ============= ============
   ``ctc_l2_slice``                          385,976      340,654     52,889       43,961      94            97
   ``ctc_mshr`` with its submodules          251,479      208,947     34,093       25,142      19            22
   Header store (``u_window.u_headers``)     16,142       2           3,120        0           0             1
   Fill window (``u_window``)                66,747       50,516      6,231        3,111       16            17
   ``ctc_mshr_targets``                      48,604       39,845      8,492        6,665       0             0
   ``ctc_mshr_service`` with the pool        80,035       71,313      12,882       11,055      0             0
   ``ctc_mshr_meta`` with its line table     33,898       26,776      6,333        4,377       0             1
   ``ctc_mshr_reads``                        7,863        8,684       492          492         0             0
   ``ctc_mem_port``                          39,222       36,365      4,299        4,322       0             0
   ========================================= ============ =========== ============ =========== ============= ============

The clear value table leaves ``ctc_mshr``'s own logic, which fell from 50,094 to 38,872 cells and from 7,075 to 5,027 flops in the run of that change alone. ``ctc_mshr_reads`` grows by 821 cells for the entry behind the granted head, which addresses the line table, and the memory port has 23 more flops for the copy of the settings and the part being formed. The standard cell area of the slice fell from 49,988 um2 to 43,389 um2 and its macro area rose from 103,574 um2 to 104,276 um2. The worst setup slack after synthesis is +1003.1 ps at ``36e15a7`` against +939.4 ps at ``d6f6ef7``, with no failing endpoint in either run. Modules whose RTL did not change differ by up to 800 cells from run to run, which is the spread of the mapping.

Worst paths
~~~~~~~~~~~

The slack and levels are those after placement. The slice rows from +216 ps down are those of ``f5005ad``, before the metadata cache and the decompressor.

.. table:: Worst path families

   ================== ======= ====== ================================================================================================
   Unit               Slack   Levels Path
   ================== ======= ====== ================================================================================================
   ``ctc_l1``         +513    33     ``ctc_l1_tag_commit`` ``m_look_set_reg`` through the tag bank compare, ``complete`` and ``p_ready``, then ``ctc_l1_tag_split`` ``s_ready`` and ``ctc_l1_addr_gen`` ``m_ready``, to the load enables of ``spare_quad_reg`` and ``out_quad_reg``
   ``ctc_l1``         +672    32     Same start, through the split, to ``ctc_l1_tag_split`` ``r_meta_addr_reg``
   ``ctc_l2_slice``   -813    46     Input ``enable`` through ``ctc_mshr_reads``, ``ctc_mshr`` and ``ctc_mem_port`` to the per-context request queues (slice at ``56602c6``, after detailed placement)
   ``ctc_l2_slice``   +216    35     ``ctc_mshr_service`` round-robin pointer over 128 lines, ``grant_idx``, the target-list detach in ``ctc_mshr_targets``, ``slot_alloc``, to ``read_valid`` and ``read_row`` at the fill store macros (``ren_in``, ``raddr_in``)
   ``ctc_l2_slice``   +302    34     ``ctc_l2_tag`` ``d_forward_reg`` through the forwarded tags, ``ctc_l2_tag_decide`` (hit way, victim), and the way multiplexer, whose bits drive ``ce_in`` and ``addr_in`` of all 32 data macros
   ``ctc_l2_slice``   +429    27     ``ctc_l2_tag_data`` ``read_bank_reg`` through the 16-to-1 sector multiplexer to the fill FIFO storage
   ``ctc_xbar``       +856    24     Input ``s_ctx_blocked`` through the per-slice deficit round robin (``ctc_dwrr_arb``) to the request data of the output register of ``ctc_xbar_port``
   ``ctc_xbar``       +1390   12     Input ``s_fill_valid`` to the skid register of the fill input stage
   ``ctc_desc_table`` +1735   11     Input ``s_dwr_slot`` through the staging slot compare to ``stage_data_reg``
   ``ctc_desc_table`` +1763   4      Input ``commit_hold`` to output ``commit_held``, a combinational path through the unit
   ``ctc_ctrl``       +1240   23     A write-channel flop of ``ctc_ctrl`` (its name is lost in synthesis) through the write decode of ``ctc_ctrl_regs`` and the floor check (``new_reserve_sum``, ``floor_ok``) to ``cfg_floor``
   ``ctc_meta_cache`` +779    23     Input ``cfg_stereo_b`` through the stereo way mask (``w_mask``) and the victim choice of ``ctc_l2_tag_decide`` to the tag write data (``wdata_in`` of the 18 tag macros)
   ``ctc_meta_cache`` +847    23     Same start, through ``state_next`` of ``ctc_l2_tag_decide``, to the way state flops (``state_reg``)
   ``ctc_decomp``     +1556   13     Input ``s_header`` through the header decode to the first-stage field registers (``stage1_mask_reg``, ``stage1_offsets_reg``, ``stage1_base_reg``)
   ``ctc_decomp``     +1560   19     ``stage2_offsets_reg`` through the channel field shift, the mask and the base add to the output skid stage (``u_output``)
   ``ctc_scrubber``   +1753   4      Input ``pending_valid`` to output ``commit_hold``, a combinational path through the unit
   ``ctc_scrubber``   +1812   12     Input ``enable`` to the sweep index (``index_reg``)
   ================== ======= ====== ================================================================================================

The heavy delay (nets of 32 loads or more) of every path above is below 40% of its arrival time after placement, so each is set by its logic depth and not by one unbuffered net. The second row of ``ctc_decomp`` is the exception: 774 ps of its 1555 ps pass through a chain of five buffers that carries each bit of ``stage2_offsets_reg`` to the channel shifters of all 16 texels. With +1560 ps of slack it needs no change. Before placement the tag-to-data path of the slice is the exception: 1623 ps of its 2571 ps arrive on the two nets that drive 32 macro pins and 49 loads.

Flow issues
~~~~~~~~~~~

Detailed placement of ``ctc_l2_slice`` failed at ``3_5_place_dp`` (DPL-0036) with the shared 2 um halo, on eleven buffers between the data macros. With the slice settings it passes (see Slice floorplan).

On ``ctc_l1`` at 40% utilization the routability-driven placer reverted its snapshot 20 times in half an hour, with a weighted routing congestion of 1.22 to 1.76, and did not converge. The L1 layout will need a lower utilization or a lower placement density.

The slice run at ``56602c6`` took 16 minutes for synthesis, 12 minutes for the floorplan, 14 minutes for global placement without timing, 8 minutes for ``repair_design`` and 8 minutes for detailed placement, with at most 3.6 GB resident, on a machine with a load of about 20. A first attempt with timing-driven global placement was stopped at its first timing iteration after 27 minutes, when the rebuffering had covered 68,400 of 342,080 pins.

Synthesis took about 10 minutes for ``ctc_l1`` and 5 to 6 minutes for ``ctc_l2_slice`` and ``ctc_xbar`` with two threads on a shared machine. Placement took 47 minutes for ``ctc_l1`` and 70 minutes for ``ctc_xbar``.

``make synth-place`` took 5 minutes for ``ctc_scrubber``, 15 minutes for ``ctc_meta_cache`` (macro placement 5 minutes of it) and 21 minutes for ``ctc_decomp`` (global placement 8 minutes of it), with two threads and at most 0.8 GB resident.

Flat synthesis (``SYNTH_HIERARCHICAL=0``) was compared on ``ctc_ctrl`` only. It gave 21,788 cells and +1672 ps against 23,153 cells and +1615 ps. The large units were run hierarchically only.

Gate-level netlist
------------------

The full top does not fit a gate-level simulation on these machines, so the netlist is checked on a reduced top with one L1 and one slice. ``make netlist-synth`` synthesizes ``ctc_top`` from the same RTL, file list and flow configuration as ``make synth``, with ``NUM_L1`` and ``NUM_SLICE`` set to 1 through the flow variable ``VERILOG_TOP_PARAMS``. Its work area is ``build/netlist/flow``, and the checks read the netlist that Yosys writes there (``results/asap7/ctc_top/base/1_2_yosys.v``). The ASAP7 logic cell models are read in place from ``$FLOW_HOME/platforms/asap7/verilog/stdcell``, and the macro models are those of ``rtl/common/asap7``.

=================================== ====================================================================
Target                              Action
=================================== ====================================================================
``make netlist-synth``              Synthesizes the reduced top
``make netlist-test``               Runs ``netlist-rtl`` and then ``netlist-replay``, without coverage counters, with logs in ``build/netlist/results``
``make netlist-rtl``                Runs the data test on the reduced RTL at seed ``NETLIST_SEED`` (1) and records its vectors
``make netlist-replay``             Replays the recorded vectors on the netlist in Icarus
``make netlist-replay-rtl``         Replays the recorded vectors on the reduced RTL in Icarus
``make netlist-x``                  Runs the netlist from X in Icarus
=================================== ====================================================================

Data test
~~~~~~~~~

The data test (``dv/netlist/netlist_test.cpp``) drives the reduced RTL in Verilator with the reference model, the register model, the page tables and one AXI4 memory model of ``dv/model``, with random response ready and memory latencies of 100 to 300 clocks. A quad to a disabled slot and an ID read are offered from the first clock after reset. A raw surface of 64 by 32 texels is then read twice, so the first pass misses to memory and the second hits, and a compressed surface of constant, coded and raw tiles is read once its metadata line is resident. Translation is off for these cases. Every response is compared with the reference model, and at the end ERR_STATUS must show SLOT_DISABLED and XLATE alone.

The last case turns translation on for context 1, while context 0 reads new versions of the raw surface with translation off beside it. The memory image holds a root table and two level-2 tables. A near and a far raw surface of 48 by 32 texels (pitch 1.5 KiB) have their virtual bases under two level-1 entries, each 4 KiB before the end of a page, so tile row 2 crosses into the next page at tile 4. One quad on each surface reads the texels on both sides of that boundary. The near surface lies on two mapped pages, and the far surface on one mapped page and one whose level-2 entry is invalid. The physical pages are not in virtual order. Response checks use the translation settings from the B response of their write, and allow entries walked from the clock at which each invalidating write was started, as in the top-level tests. The case runs in three phases.

1. Misses. The first quad of each surface has a lane on each of its pages, so the two walk slots of the context are busy together and the pages of the other surface wait for one. The following quads place one lane in each tile, so that many tile reads wait for the same walk. Two tiles of the unmapped page are read, and each of them faults.
2. Hits. New versions of the near surface and of four tiles of the far surface are read, so every tile read misses the L2 on a page whose translation is held.
3. Invalidation. A new version of the near surface is read. Once at least three translated tile reads are outstanding, its second page is mapped to a copy of the same contents and XLATE_INVAL is written for contexts 0 and 1. Two tiles of the unmapped page are requested at the same time and walk again.

The counts of the phases come from XLATE_WALKS and XLATE_FAULTS of context 1 and from the reads seen at the memory port.

======================= ===========================================================================================
Phase                   Check
======================= ===========================================================================================
Every phase             No more than two walk reads per walk and no more faults than walks. Every walk read is one beat, and every translated tile read is 8 beats at a tile address
Misses                  At least four walks and one fault, at least one walk read per walk, exactly two walk reads in flight at the peak, and at least two tile reads issued within 16 clocks of the return of one level-2 walk read
Hits                    No walk and no walk read, and at least one translated tile read
Invalidation            At the B response, no read of the old page and no translated tile read issued before the write was started is outstanding. No read of the old page is issued from B on. At least one walk and one fault follow the write
End                     XLATE_FAULT holds the first fault (context 1, the unmapped page, kind 1), and XLATE_WALKS of context 0 is zero
======================= ===========================================================================================

The RTL is built as it was synthesized. ``CTC_ASAP7`` is defined, so the RAM wrappers instantiate the macro models, and Verilator's ``--x-initial 0`` and ``--x-assign 0`` start every variable, RAM contents included, at zero instead of at the random values of ``make test``. The netlist starts from the same state, so the two runs can be compared bit for bit from the first clock.

In every clock, after the inputs are applied and before the rising edge, the test writes one line to ``build/netlist/vectors/seed<N>.txt``. The line holds every input of ``ctc_top`` except ``clk`` and then every output, each group in the order of the port list, as lower-case hex with exactly as many digits as the port needs, separated by single spaces. The file begins with the line ``ctc_top vectors`` and ends with ``end <clocks>``, which is written only when every check of the RTL run passed. The inputs include the AXI4 read data of the memory model and the random ready patterns, so the replay needs no model.

Replay
~~~~~~

The netlist is simulated in Icarus only, because a Verilator build of it was stopped after 40 minutes, still in Verilator's own passes at 5.6 GB. The replay testbench (``dv/netlist/netlist_replay_tb.v``) reads the netlist with the library's logic cells, the macro models and a model of ``DFFHQx4``, the one flop that synthesis maps to (``dv/netlist/asap7_flops.v``). The library's flop has no initial value, so the model is a UDP of the same function whose state starts at zero. Its output changes 10 ps after the rising edge. The macro models sample their pins in an ``always`` block at the edge, and with a zero-delay flop a pin that a flop drives directly can change before the macro reads it, so the macro takes the next clock's enable, address or data. At time zero the VPI function ``$ctc_zero_state`` (``dv/netlist/zero_state.c``) sets every word and read register of every macro to zero. The netlist must contain no other sequential cell, or the compile fails on a missing module.

The testbench applies the inputs of one line while the clock is low, compares all 2,168 output bits with the recorded ones 1 ns later with a case inequality, and then raises the clock (3.125 ns period). An X or Z on any compared bit is a mismatch. No output bit and no clock is excluded, which includes the data fields whose valid is low and which the interface leaves free. The first 10 mismatching clocks are listed port by port, and the run stops after 100.

The replay fails on any mismatch, on a missing vector file or header, on a line that does not parse (a field with the wrong number of digits, a character that is not lower-case hex, a value wider than its port, a wrong separator or a missing newline), on a file that ends before its closing line, on a closing line whose count differs from the clocks replayed, and on any line after it. The recipe fails unless the log ends on ``PASS netlist-replay``, or when the run takes longer than ``NETLIST_TIMEOUT`` (3,600 s). ``make netlist-replay-rtl`` compiles the reduced RTL with ``CTC_ASAP7`` in Icarus in place of the netlist and runs the same testbench on it. It checks the vectors and the testbench without the netlist, in about a minute. ``$ctc_zero_state`` leaves the scopes of automatic functions alone, because Icarus crashed on a write to their variables in the RTL replay of the walk unit.

X run
~~~~~

The X run (``dv/netlist/netlist_x_tb.v``) reads the flop model of the replay compiled with ``CTC_NETLIST_X``, whose state then has no initial value, so every flop and every macro output is X at time zero. The library's own flops would start unknown as well, but they change their outputs at the clock edge with no delay and race the macro models as described under Replay. The testbench holds ``rst_n`` low for 8 clocks with every input known. From the first rising edge of reset it checks in every clock that every valid and ready output of the texture, AXI4-Lite and AXI4 ports and ``irq`` is neither X nor Z, and low while in reset, for 2,600 clocks after reset. That covers the init walk, which ends at most 2,048 clocks after reset. A quad to a disabled slot, a write of ERR_IRQ_EN and a read of STATUS are offered from the first clock after reset. The quad must return four lane errors, the write must be answered OKAY, and the read must return INIT_DONE alone, which is the done flag of the walk as software sees it.

The data test on the netlist starts from zero, and only the X run covers a start from unknown state. None of these targets runs in CI.

Results
~~~~~~~

The checks were last run at the RTL of ``354f82d``, which adds to that of ``f639ef7`` a second lookup of a read that meets an invalidation of its context, and the translation counters in the one counter array. The data test then had its translated case, and ``$ctc_zero_state`` its change for automatic functions. The three targets were run one after another with two flow threads, on a machine at a load of 15 to 19 that was shared with other synthesis, simulation and layout jobs.

.. table:: Reduced top (``NUM_L1`` = 1, ``NUM_SLICE`` = 1) at ``354f82d``

   ================================================ =====================================================================================================================================================================================================================================================================================================
   Item                                             Result
   ================================================ =====================================================================================================================================================================================================================================================================================================
   Cells after synthesis (``synth_stat.txt``)       708,432, standard cells and macros together, of which 126 are macros
   Standard cells and flops (``syn/cell_count.py``) 708,306 and 92,611. The translation unit (``u_xlate``) has 49,126 and 6,319, and one ``fakeregfile_64x64``
   ``make netlist-synth``                           19 min 56 s, 1.7 GB peak
   Data test on the RTL (``netlist-rtl``)           Pass at seed 1, 6 cases. 5,785 clocks, 2,855 of them in the translated case, and 333 quads answered
   Replay on the netlist (``netlist-replay``)       Pass. 5,785 clocks, every output bit equal in every clock. 62 s to compile, 611 s of simulation
   Replay on the RTL (``netlist-replay-rtl``)       Pass. 5,785 clocks, every output bit equal in every clock, in 45 s
   ``make netlist-test``                            11 min 19 s, of which 5 s for the data test on the RTL after an incremental build of its model (the first build and run took 1 min 56 s), 6.6 GB peak
   ``make netlist-x``                               Pass. Every control output and done flag known from the first edge of reset to 2,600 clocks after it. First ready in clock 1,025 after reset. The STATUS read and the ERR_IRQ_EN write were answered in clock 1,027, the quad in clock 1,044. 4 min 31 s, about 1 minute of it to compile, 6.6 GB peak
   ================================================ =====================================================================================================================================================================================================================================================================================================

The translated case ran tile reads through the micro-TLBs, both walk slots of context 1, the parked-read macro and the invalidation drain of the netlist. Its figures at seed 1 are those of the RTL run, which the netlist matched in every output bit.

.. table:: Translated case of the data test at seed 1 (``make netlist-test``)

   ============ ====== ===== ========== ====== =====================
   Phase        Clocks Walks Walk reads Faults Translated tile reads
   ============ ====== ===== ========== ====== =====================
   Misses       1,167  5     8          2      40
   Hits         518    0     0          0      16
   Invalidation 1,005  3     6          1      16
   ============ ====== ===== ========== ====== =====================

In the miss phase at most two walk reads were in flight, and one level-2 walk read released 7 tile reads within 16 clocks of its return. XLATE_INVAL was written with 3 translated tile reads outstanding, and its B response came 229 clocks after the write was started. The data test on the RTL also passed without a record at seeds 2 to 8, in 5,892 to 6,229 clocks.

The runs at ``a7007ec``, ``bc14fc4``, ``5946665`` and ``f639ef7`` passed ``make netlist-test`` and ``make netlist-x``. Their data test had no translated case and ran 2,930 clocks. The cells are those of ``synth_stat.txt``.

.. table:: Earlier runs of the reduced top

   =========== ========================================================================= =========== ====================== ===================================================================================================================================================
   RTL         Contents                                                                  Cells       ``make netlist-synth`` Other figures
   =========== ========================================================================= =========== ====================== ===================================================================================================================================================
   ``a7007ec`` One broadcast bus of the descriptor table, before the tag pipeline module 646,295     37 min, 1.5 GB
   ``bc14fc4`` Exact commit point and registered install choice                          not counted 13 min 34 s, 1.5 GB
   ``5946665`` Slice storage reductions and the line slot change of ``689e0ac``          640,057     23 min 15 s, 1.5 GB    Replay 367 s of simulation. X run about 1.5 minutes to compile and 4.5 minutes to simulate
   ``d9a7b88`` Before the storage reductions                                             687,651     31 min 59 s            Data test on the RTL also passed at seeds 2 to 5. ``netlist-replay-rtl`` matched in every clock in 80 s. Replay compile 1.5 to 3 minutes and 6.2 GB
   ``f639ef7`` Translation unit, parked reads in a ``fakeregfile_64x64``                 709,658     16 min 5 s, 1.7 GB     Replay 81 s to compile and 334 s of simulation. X run 5 min 7 s
   =========== ========================================================================= =========== ====================== ===================================================================================================================================================

Only the vectors of seed 1 were replayed on a netlist.

With a flop model of no delay, the replay on the netlist differed in 16 clocks, all in ``m_tex_rsp_data`` of valid responses. Internal ports printed in the netlist and in the RTL in Icarus traced the zero data of two L1 fills back through the crossbar and the slice's fill output to ``read_data`` of the L2 data array (``ctc_l2_tag_data``), whose inputs agreed and whose output was zero in the first read of the run (clock 1,792). The macro contents showed that no write of that array had taken effect. Its banks take enable, write enable and address from flops of the same module, and at the edge the write enable already held the next clock's value when the macro model sampled it. The same netlist module, driven alone in Icarus with its inputs changed away from the clock edge, read back every bank correctly. With the delayed flop model all 16 clocks agree, those in the compressed surface included, which were not traced separately. The netlist of the reduced top returns correct texels on this test at seed 1.

Not run
-------

* ``make pnr`` as a whole. The pieces were run one by one with ``make pnr-piece``, up to six at a time.
* Every piece that is not in the table of Layout results.
* Place and route of ``ctc_top`` and of the logic of the large units that lies in no piece (see Pieces).
* ``make synth-place`` on ``ctc_l1`` at its current RTL.
* Routability-driven placement, which ``make synth-place`` turns off.
* Any gate-level run of the full top, and the data test on the netlist of the reduced top at seeds other than 1 (see Gate-level netlist).
* Placement of ``ctc_top``. Paths that cross a unit boundary were timed only without wire delay and reset buffering, in the synthesized top.
