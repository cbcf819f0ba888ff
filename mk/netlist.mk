NETLIST_DIR := $(BUILD_DIR)/netlist
NETLIST_WORK := $(abspath $(NETLIST_DIR)/flow)
NETLIST_PARAMS := NUM_L1 1 NUM_SLICE 1
NETLIST_CORES ?= 2
NETLIST ?= $(NETLIST_WORK)/results/asap7/ctc_top/base/1_2_yosys.v
NETLIST_TIMEOUT ?= 3600

# platform cell models, read in place
CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_LOGIC = $(addprefix $(CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
MACRO_MODELS := $(shell cat rtl/ctc_asap7_models.f 2> /dev/null)

NETLIST_MODEL := dv/model/mem_image.cpp dv/model/lossless.cpp dv/model/surface.cpp dv/model/axi_mem.cpp \
  dv/model/registers.cpp dv/model/reference.cpp
NETLIST_HARNESS := dv/netlist/netlist_test.cpp
NETLIST_CFLAGS := -std=c++17 -I$(abspath dv/model) -I$(abspath dv/common)
NETLIST_CXX_DEPS := $(NETLIST_MODEL) $(NETLIST_HARNESS) $(wildcard dv/model/*.h dv/common/*.h)

check_netlist = @test -f $(NETLIST) || { echo "no netlist at $(NETLIST), run make netlist-synth"; exit 1; }

# reduced top, one L1 and one slice, from the flow configuration of make synth
netlist_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYNTH_CONFIG) \
  WORK_HOME=$(NETLIST_WORK) CTC_TOP=ctc_top NUM_CORES=$(NETLIST_CORES) \
  VERILOG_TOP_PARAMS="$(NETLIST_PARAMS)" $(1)

.PHONY: netlist-synth netlist-test netlist-x

netlist-synth:
	$(check_flow)
	$(call netlist_flow,$(NETLIST))

# the same test on the reduced RTL, so that a failure on the netlist is the netlist's own
$(NETLIST_DIR)/rtl/Vdut: rtl/ctc_top.f $(shell cat rtl/ctc_top.f 2> /dev/null) dv/xbar_smoke/one_slice.vlt \
  $(NETLIST_CXX_DEPS)
	$(call verilate,$(NETLIST_DIR)/rtl,ctc_top,-GNUM_L1=1 -GNUM_SLICE=1 dv/xbar_smoke/one_slice.vlt \
	  -f rtl/ctc_top.f,$(NETLIST_MODEL) $(NETLIST_HARNESS),$(NETLIST_CFLAGS))

# Gate-level warnings of the cell models are not the design's, so they are not fatal here.
$(NETLIST_DIR)/gate/Vdut: $(NETLIST) $(MACRO_MODELS) dv/netlist/asap7_flops.v $(NETLIST_CXX_DEPS)
	$(check_flow)
	$(check_netlist)
	@mkdir -p $(NETLIST_DIR)/gate
	@echo "verilate $(NETLIST_DIR)/gate"
	@$(VERILATOR) --cc --exe --build --build-jobs $(VERILATOR_BUILD_JOBS) -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	  --x-assign unique --x-initial unique --prefix Vdut --Mdir $(NETLIST_DIR)/gate --top-module ctc_top \
	  -CFLAGS "-O1 $(NETLIST_CFLAGS)" $(NETLIST) $(CELL_LOGIC) dv/netlist/asap7_flops.v $(MACRO_MODELS) \
	  $(abspath $(NETLIST_MODEL) $(NETLIST_HARNESS)) > $(NETLIST_DIR)/gate/verilate.log 2>&1 \
	  || (tail -n 40 $(NETLIST_DIR)/gate/verilate.log; exit 1)

netlist-test: $(NETLIST_DIR)/rtl/Vdut $(NETLIST_DIR)/gate/Vdut
	$(call run_test,netlist-rtl,timeout $(NETLIST_TIMEOUT) $(NETLIST_DIR)/rtl/Vdut --seed 1)
	$(call run_test,netlist-gate,timeout $(NETLIST_TIMEOUT) $(NETLIST_DIR)/gate/Vdut --seed 1)

# Icarus with the library's own flops, so every flop and macro output starts unknown
$(NETLIST_DIR)/x/netlist_x.vvp: $(NETLIST) $(MACRO_MODELS) dv/netlist/netlist_x_tb.v
	$(check_flow)
	$(check_netlist)
	@mkdir -p $(NETLIST_DIR)/x
	iverilog -g2012 -I$(INCLUDE_DIR) -s netlist_x_tb -o $@ dv/netlist/netlist_x_tb.v $(NETLIST) \
	  $(CELL_LOGIC) $(CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v $(MACRO_MODELS) \
	  > $(NETLIST_DIR)/x/iverilog.log 2>&1 || (grep -v sorry $(NETLIST_DIR)/x/iverilog.log; exit 1)

# the log must end on the testbench's own pass line
netlist-x: $(NETLIST_DIR)/x/netlist_x.vvp
	@mkdir -p $(RESULTS_DIR)
	@rm -f $(RESULTS_DIR)/netlist-x.pass
	@timeout $(NETLIST_TIMEOUT) vvp -n $< > $(RESULTS_DIR)/netlist-x.log 2>&1; \
	  tail -n 14 $(RESULTS_DIR)/netlist-x.log; \
	  grep -q '^PASS netlist-x$$' $(RESULTS_DIR)/netlist-x.log || { echo "FAIL netlist-x: see $(RESULTS_DIR)/netlist-x.log"; exit 1; }
	@touch $(RESULTS_DIR)/netlist-x.pass
