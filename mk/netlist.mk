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
  dv/model/registers.cpp dv/model/reference.cpp dv/model/page_table.cpp
NETLIST_HARNESS := dv/netlist/netlist_test.cpp
NETLIST_CFLAGS := -std=c++17 -I$(abspath dv/model) -I$(abspath dv/common)
NETLIST_CXX_DEPS := $(NETLIST_MODEL) $(NETLIST_HARNESS) $(wildcard dv/model/*.h dv/common/*.h)

check_netlist = @test -f $(NETLIST) || { echo "no netlist at $(NETLIST), run make netlist-synth"; exit 1; }

# reduced top, one L1 and one slice, from the flow configuration of make synth
netlist_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYNTH_CONFIG) \
  WORK_HOME=$(NETLIST_WORK) CTC_TOP=ctc_top NUM_CORES=$(NETLIST_CORES) \
  VERILOG_TOP_PARAMS="$(NETLIST_PARAMS)" $(1)

NETLIST_SEED ?= 1
NETLIST_VECTORS := $(NETLIST_DIR)/vectors/seed$(NETLIST_SEED).txt
NETLIST_FLOPS := dv/netlist/asap7_flops.v

.PHONY: netlist-synth netlist-test netlist-rtl netlist-replay netlist-replay-rtl netlist-x

netlist-synth:
	$(check_flow)
	$(call netlist_flow,$(NETLIST))

# The RTL is built as it was synthesized, with the macro models behind the RAM wrappers, and
# every variable starts at zero so that the netlist can start from the same state.
$(NETLIST_DIR)/rtl/Vdut: rtl/ctc_top.f $(shell cat rtl/ctc_top.f 2> /dev/null) $(MACRO_MODELS) \
  dv/xbar_smoke/one_slice.vlt $(NETLIST_CXX_DEPS)
	$(call verilate,$(NETLIST_DIR)/rtl,ctc_top,--x-assign 0 --x-initial 0 -DCTC_ASAP7 -GNUM_L1=1 -GNUM_SLICE=1 \
	  dv/xbar_smoke/one_slice.vlt -f rtl/ctc_top.f $(MACRO_MODELS), \
	  $(NETLIST_MODEL) $(NETLIST_HARNESS),$(NETLIST_CFLAGS))

# data test on the RTL, recording every port in every clock
netlist-rtl: $(NETLIST_DIR)/rtl/Vdut
	@mkdir -p $(dir $(NETLIST_VECTORS))
	@rm -f $(NETLIST_VECTORS)
	$(call run_test,netlist-rtl,timeout $(NETLIST_TIMEOUT) $(NETLIST_DIR)/rtl/Vdut --seed $(NETLIST_SEED) \
	  --record $(NETLIST_VECTORS))

$(NETLIST_DIR)/replay/zero_state.vpi: dv/netlist/zero_state.c
	@mkdir -p $(@D)
	cd $(@D) && iverilog-vpi --name=zero_state $(abspath $<) > iverilog-vpi.log 2>&1 \
	  || { cat iverilog-vpi.log; exit 1; }

$(NETLIST_DIR)/replay/netlist_replay.vvp: $(NETLIST) $(MACRO_MODELS) $(NETLIST_FLOPS) dv/netlist/netlist_replay_tb.v
	$(check_flow)
	$(check_netlist)
	@mkdir -p $(@D)
	iverilog -g2012 -I$(INCLUDE_DIR) -s netlist_replay_tb -o $@ dv/netlist/netlist_replay_tb.v $(NETLIST) \
	  $(CELL_LOGIC) $(NETLIST_FLOPS) $(MACRO_MODELS) > $(@D)/iverilog.log 2>&1 \
	  || (grep -v sorry $(@D)/iverilog.log; exit 1)

# result name, compiled testbench; the log must end on the testbench's own pass line
define replay_run
	@mkdir -p $(RESULTS_DIR)
	@rm -f $(RESULTS_DIR)/$(1).pass
	@test -f $(NETLIST_VECTORS) || { echo "FAIL $(1): no vectors at $(NETLIST_VECTORS), run make netlist-rtl"; exit 1; }
	@start=$$(date +%s); \
	timeout $(NETLIST_TIMEOUT) vvp -n -M $(NETLIST_DIR)/replay -m zero_state $(2) +vectors=$(NETLIST_VECTORS) \
	  > $(RESULTS_DIR)/$(1).log 2>&1; \
	echo "$$(( $$(date +%s) - start ))" > $(RESULTS_DIR)/$(1).seconds; \
	tail -n 14 $(RESULTS_DIR)/$(1).log; \
	tail -n 1 $(RESULTS_DIR)/$(1).log | grep -qx 'PASS netlist-replay' \
	  || { echo "FAIL $(1): see $(RESULTS_DIR)/$(1).log"; exit 1; }
	@touch $(RESULTS_DIR)/$(1).pass
endef

# the recorded inputs replayed on the netlist, every output compared in every clock
netlist-replay: $(NETLIST_DIR)/replay/netlist_replay.vvp $(NETLIST_DIR)/replay/zero_state.vpi
	$(call replay_run,netlist-replay,$<)

# The same replay on the RTL in Icarus checks the testbench and the vectors without the netlist.
$(NETLIST_DIR)/replay-rtl/netlist_replay.vvp: rtl/ctc_top.f $(shell cat rtl/ctc_top.f 2> /dev/null) $(MACRO_MODELS) \
  dv/netlist/netlist_replay_tb.v
	@mkdir -p $(@D)
	iverilog -g2012 -DCTC_ASAP7 -DCTC_REPLAY_RTL -I$(INCLUDE_DIR) -s netlist_replay_tb -o $@ \
	  dv/netlist/netlist_replay_tb.v $(shell cat rtl/ctc_top.f) $(MACRO_MODELS) > $(@D)/iverilog.log 2>&1 \
	  || (grep -v sorry $(@D)/iverilog.log; exit 1)

netlist-replay-rtl: $(NETLIST_DIR)/replay-rtl/netlist_replay.vvp $(NETLIST_DIR)/replay/zero_state.vpi
	$(call replay_run,netlist-replay-rtl,$<)

# The replay needs the vectors of the RTL run, so the two run in turn. They leave their logs
# apart from those of make test and carry no coverage counters, so that make coverage never
# counts the RTL as built for the netlist.
NETLIST_RESULTS := $(NETLIST_DIR)/results

netlist-test:
	@$(MAKE) --no-print-directory CTC_COVERAGE=0 RESULTS_DIR=$(NETLIST_RESULTS) netlist-rtl
	@$(MAKE) --no-print-directory CTC_COVERAGE=0 RESULTS_DIR=$(NETLIST_RESULTS) netlist-replay

# Icarus with the flop model of the replay started unknown, so every flop and macro output
# starts unknown. The library's own flops change their outputs at the edge without delay,
# which races the macro models as described for the replay.
$(NETLIST_DIR)/x/netlist_x.vvp: $(NETLIST) $(MACRO_MODELS) $(NETLIST_FLOPS) dv/netlist/netlist_x_tb.v
	$(check_flow)
	$(check_netlist)
	@mkdir -p $(NETLIST_DIR)/x
	iverilog -g2012 -I$(INCLUDE_DIR) -DCTC_NETLIST_X -s netlist_x_tb -o $@ dv/netlist/netlist_x_tb.v $(NETLIST) \
	  $(CELL_LOGIC) $(NETLIST_FLOPS) $(MACRO_MODELS) \
	  > $(NETLIST_DIR)/x/iverilog.log 2>&1 || (grep -v sorry $(NETLIST_DIR)/x/iverilog.log; exit 1)

# the log must end on the testbench's own pass line
netlist-x: $(NETLIST_DIR)/x/netlist_x.vvp
	@mkdir -p $(RESULTS_DIR)
	@rm -f $(RESULTS_DIR)/netlist-x.pass
	@timeout $(NETLIST_TIMEOUT) vvp -n $< > $(RESULTS_DIR)/netlist-x.log 2>&1; \
	  tail -n 14 $(RESULTS_DIR)/netlist-x.log; \
	  grep -q '^PASS netlist-x$$' $(RESULTS_DIR)/netlist-x.log || { echo "FAIL netlist-x: see $(RESULTS_DIR)/netlist-x.log"; exit 1; }
	@touch $(RESULTS_DIR)/netlist-x.pass
