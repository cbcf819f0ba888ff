# design selection
CTC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
CTC_TOP ?= ctc_top

# a layout piece without a file list of its own is read from its parent's
CTC_LIST_ctc_l1_addr_gen = ctc_l1_tag
CTC_LIST_ctc_l1_desc_cache = ctc_l1_tag
CTC_LIST_ctc_l1_tag_split = ctc_l1_tag
CTC_LIST_ctc_l1_tag_bank = ctc_l1_tag
CTC_LIST_ctc_l1_miss_table = ctc_l1_tag
CTC_LIST_ctc_l1_data_fill = ctc_l1_data
CTC_LIST_ctc_l1_data_rob = ctc_l1_data
CTC_LIST_ctc_l1_data_out = ctc_l1_data
CTC_LIST_ctc_mshr_cam = ctc_mshr
CTC_LIST_ctc_mshr_quota = ctc_mshr
CTC_LIST_ctc_mshr_retry = ctc_mshr
CTC_LIST_ctc_mshr_reads = ctc_mshr
CTC_LIST_ctc_mshr_fill_store = ctc_mshr
CTC_LIST_ctc_mshr_targets = ctc_mshr
CTC_LIST_ctc_mshr_service = ctc_mshr
CTC_LIST_ctc_mshr_meta = ctc_mshr
CTC_LIST_ctc_xbar_port = ctc_xbar
CTC_LIST_ctc_xbar_fill = ctc_xbar
CTC_LIST_ctc_l2_tag_data = ctc_l2_tag

# pieces under a name of their own
# Such a piece names its module (CTC_MODULE_<piece>) and the parameters it is
# laid out with (CTC_PARAMS_<piece>, pairs of name and value), which the flow
# applies to the top through VERILOG_TOP_PARAMS. The fill FIFO takes the values
# of its instance in ctc_l2_tag (521 bits is CTC_FILL_W). The fill crossbar
# keeps its four slice inputs and two of its eight L1 outputs.
CTC_MODULE_ctc_l2_tag_fill_fifo = ctc_fifo
CTC_PARAMS_ctc_l2_tag_fill_fifo = WIDTH 521 DEPTH 7 COUNT_W 4
CTC_LIST_ctc_l2_tag_fill_fifo = ctc_l2_tag
CTC_MODULE_ctc_xbar_fill_reduced = ctc_xbar_fill
CTC_PARAMS_ctc_xbar_fill_reduced = NUM_L1 2
CTC_LIST_ctc_xbar_fill_reduced = ctc_xbar

# The translation unit is laid out whole with 32 of its 64 read IDs and two
# micro-TLB entries per context, and its micro-TLBs are laid out again at full
# size. The walk slots are indexed by the context field, so the context count
# cannot be reduced without changing the shared widths.
CTC_MODULE_ctc_l2_xlate_reduced = ctc_l2_xlate
CTC_PARAMS_ctc_l2_xlate_reduced = ENTRIES 32 ENTRY_W 5 TLB_WAYS 2 TLB_WAY_W 1
CTC_LIST_ctc_l2_xlate_reduced = ctc_l2_xlate
CTC_LIST_ctc_l2_xlate_tlb = ctc_l2_xlate

# the tag pipeline keeps the piece name under which it was routed
CTC_MODULE_ctc_l2_tag_pipeline = ctc_l2_tag_pipe
CTC_LIST_ctc_l2_tag_pipeline = ctc_l2_tag

CTC_FILE_LIST ?= $(CTC_ROOT)/rtl/$(or $(CTC_LIST_$(CTC_TOP)),$(CTC_TOP)).f

export PLATFORM = asap7
export DESIGN_NAME = $(or $(CTC_MODULE_$(CTC_TOP)),$(CTC_TOP))
export DESIGN_NICKNAME = $(CTC_TOP)
export VERILOG_TOP_PARAMS ?= $(CTC_PARAMS_$(CTC_TOP))

# sources
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(CTC_ROOT)/,$(filter %.v %.sv,$(shell cat $(CTC_FILE_LIST))))
export VERILOG_INCLUDE_DIRS = $(CTC_ROOT)/rtl/include
export VERILOG_DEFINES = -D CTC_ASAP7
export SDC_FILE = $(CTC_ROOT)/syn/constraints.sdc

# macros behind ctc_ram_sp and ctc_ram_1r1w
CTC_MACROS_ctc_l1 = fakeram7_64x256
CTC_MACROS_ctc_l1_data = fakeram7_64x256
CTC_MACROS_ctc_l2_slice = fakeram7_256x256 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
CTC_MACROS_ctc_l2_tag = fakeram7_256x256 fakeregfile_128x64
CTC_MACROS_ctc_l2_tag_data = fakeram7_256x256
CTC_MACROS_ctc_l2_tag_pipeline = fakeregfile_128x64
CTC_MACROS_ctc_mshr = fakeregfile_128x64 fakeregfile_64x64
CTC_MACROS_ctc_mshr_retry = fakeregfile_128x64
CTC_MACROS_ctc_mshr_fill_store = fakeregfile_128x64
CTC_MACROS_ctc_mshr_meta = fakeregfile_64x64
CTC_MACROS_ctc_l2_xlate_reduced = fakeregfile_32x46
CTC_MACROS_ctc_meta_cache = fakeregfile_128x64 fakeregfile_32x46
CTC_MACROS_ctc_desc_table = fakeram_256x128
CTC_MACROS_ctc_scrubber = fakeregfile_128x64
CTC_MACROS_ctc_top = fakeram7_64x256 fakeram7_256x256 fakeregfile_128x64 fakeregfile_32x46 \
  fakeregfile_64x64 fakeram_256x128
CTC_MACROS ?= $(CTC_MACROS_$(CTC_TOP))

export ADDITIONAL_LEFS = $(foreach macro,$(CTC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CTC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# corners
# The fakeram Liberty views have one typical corner and are loaded at both.
# The constraints derate the macro arcs to each corner.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# synthesis
# The generic abc pass is skipped so that adders keep their Kogge-Stone map
# instead of becoming ripple chains. The adder map is left empty because it
# targets FAx1 and HAxp5, which are slow and partly on the dont-use list.
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_CANONICALIZE_TCL = $(CTC_ROOT)/syn/share_modules.tcl

# floorplan and placement
# The slice packs 95 macros. At a halo of 2 um the placer abuts them 4 um
# apart, the tap cell rows stop 2 um short of every macro, and the channels
# are left without rows, so the buffers that repair_design puts on the wires
# between the data macros cannot be legalized. A 10 um halo leaves 16 um of
# rows in every channel, and the lower utilization pays for the halos.
CTC_HALO_ctc_l2_slice = 10 10
CTC_UTILIZATION_ctc_l2_slice = 30

# Timing-driven global placement rebuffers every pin of the slice at each of
# its timing iterations, at a rate of about 50 minutes an iteration on
# 370,000 cells. The slice is placed for wire length, and repair_design and
# repair_timing then fix its paths.
CTC_GPL_TIMING_ctc_l2_slice = 0

# The CAM's 3,639 ports need a die perimeter of about 350 um for the pin
# placer, and at 40% its cells give 195 um.
CTC_UTILIZATION_ctc_mshr_cam = 10

# Global placement of the L2 data array among its 32 macros at 40% and no
# halo stopped converging (overflow rising past 0.7 after 2,000 iterations),
# so it takes the slice's halo and utilization.
CTC_HALO_ctc_l2_tag_data = 10 10
CTC_UTILIZATION_ctc_l2_tag_data = 30

# The clock tree builds the macro clock pins as a tree of their own and by
# default drives up to four of them within 50 um from one leaf buffer. A
# register file clock pin is 25 fF, so in the metadata cache one leaf drove
# 115 fF over long wires, and the clock reached a data macro 89 ps after the
# flop that feeds its write data, which hold repair could not cover at BC.
# That piece pairs macro clock pins only within 20 um, and a pin left alone
# is driven straight from the tree. A cluster size of 1 makes no clusters
# and crashes the tool (SIGSEGV in writeClockNetsToDb). The macro clock still
# arrives after the register clock, so hold buffers carry those paths.
# CTS_ARGS replaces the flow's argument list, so the flow's two flags are
# repeated.
CTC_CTS_ARGS_ctc_meta_cache = -sink_clustering_enable -repair_clock_nets \
  -macro_clustering_size 2 -macro_clustering_max_diameter 20

ifneq ($(CTC_CTS_ARGS_$(CTC_TOP)),)
export CTS_ARGS = $(CTC_CTS_ARGS_$(CTC_TOP))
endif

export CORE_UTILIZATION ?= $(or $(CTC_UTILIZATION_$(CTC_TOP)),40)
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = $(or $(CTC_HALO_$(CTC_TOP)),2 2)
export TNS_END_PERCENT ?= 100

# Hold is repaired at clock tree synthesis and after global routing only, and
# the routed parasitics then moved registered outputs of ctc_scrubber by up to
# 20 ps at BC, so both repairs aim at a margin above zero.
export HOLD_SLACK_MARGIN ?= 25
export GPL_TIMING_DRIVEN ?= $(or $(CTC_GPL_TIMING_$(CTC_TOP)),1)

# In the metadata cache the routed wires took up to 31 ps of hold at BC from
# macro write data pins that the repair after global routing had brought to
# the margin, and a higher margin at clock tree synthesis runs into the buffer
# limit of the repair there. The piece repairs hold after global routing
# alone to a margin of 45 ps.
CTC_GRT_HOLD_MARGIN_ctc_meta_cache = 45

# The 16 macros of the fill store see the clock about 50 ps after the flops
# that feed their write pins, so with the derated hold time their paths need
# chains of hold buffers. The repair at clock tree synthesis then reaches the
# flow's limit of 20% of the instances in buffers and stops the step, so the
# piece runs that repair in its own hook with a limit of 50%.
CTC_CTS_BUFFER_PERCENT_ctc_mshr_fill_store = 50

ifneq ($(CTC_CTS_BUFFER_PERCENT_$(CTC_TOP)),)
export CTC_CTS_BUFFER_PERCENT = $(CTC_CTS_BUFFER_PERCENT_$(CTC_TOP))
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(CTC_ROOT)/syn/cts_repair.tcl
endif

ifneq ($(CTC_GRT_HOLD_MARGIN_$(CTC_TOP)),)
export CTC_GRT_HOLD_MARGIN = $(CTC_GRT_HOLD_MARGIN_$(CTC_TOP))
export PRE_GLOBAL_ROUTE_TCL = $(CTC_ROOT)/syn/grt_hold_margin.tcl
endif
