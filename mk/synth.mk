SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_CONFIG := $(abspath syn/config.mk)
SYNTH_CORES ?= 2
SYNTH_UNITS := ctc_l1 ctc_xbar ctc_l2_slice ctc_desc_table ctc_ctrl ctc_meta_cache ctc_decomp ctc_scrubber
SYNTH_PATHS ?= 20
SYNTH_HEAVY_FANOUT ?= 32
SYNTH_PLACE_STEP ?= 3_6_place_repair_timing

# flow call for one top
synth_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYNTH_CONFIG) \
  WORK_HOME=$(abspath $(SYNTH_DIR)) CTC_TOP=$(1) NUM_CORES=$(SYNTH_CORES) $(2)

# timing report, which fails on negative setup slack
synth_timing = CTC_TIMING_DB=$(2) CTC_TIMING_SDC=$(3) CTC_TIMING_PATHS=$(SYNTH_PATHS) \
  CTC_TIMING_FANOUT=$(SYNTH_HEAVY_FANOUT) \
  $(call synth_flow,$(1),run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=$(4))

check_flow = @test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
check_unit = @case " $(SYNTH_UNITS) " in *" $(UNIT) "*) ;; \
  *) echo "UNIT must be one of: $(SYNTH_UNITS)"; exit 1;; esac

.PHONY: synth synth-unit synth-place

synth:
	$(check_flow)
	$(call synth_flow,ctc_top,synth)
	$(call synth_timing,ctc_top,1_synth.odb,1_synth.sdc,ctc_timing_synth)

synth-unit:
	$(check_unit)
	$(check_flow)
	$(call synth_flow,$(UNIT),synth)
	$(call synth_timing,$(UNIT),1_synth.odb,1_synth.sdc,ctc_timing_synth)

# placement up to SYNTH_PLACE_STEP
# Routability-driven placement is turned off here because the figure is for
# timing only, and on ctc_l1 it keeps reverting for over half an hour.
synth-place:
	$(check_unit)
	$(check_flow)
	$(call synth_flow,$(UNIT),$(abspath $(SYNTH_DIR))/results/asap7/$(UNIT)/base/$(SYNTH_PLACE_STEP).odb \
	  GPL_ROUTABILITY_DRIVEN=0)
	$(call synth_timing,$(UNIT),$(SYNTH_PLACE_STEP).odb,2_floorplan.sdc,ctc_timing_place)

# layout pieces, the whole units first, then smallest first
PNR_DIR := $(BUILD_DIR)/pnr
PNR_PIECES ?= ctc_scrubber ctc_desc_table ctc_meta_cache ctc_ctrl \
  ctc_mshr_retry ctc_l1_tag_split ctc_mshr_quota ctc_mshr_fill_store ctc_mshr_cam \
  ctc_l1_data_fill ctc_mshr_reads ctc_l1_miss_table ctc_l1_addr_gen ctc_l2_tag_fill_fifo \
  ctc_l2_tag_data ctc_l1_desc_cache ctc_l1_tag_bank ctc_xbar_port ctc_l1_data_rob \
  ctc_mshr_service ctc_xbar_fill_reduced ctc_mshr_meta ctc_mem_port ctc_decomp \
  ctc_l1_data_out ctc_mshr_targets ctc_l2_tag_pipeline ctc_l2_xlate_tlb \
  ctc_l2_xlate_reduced
PNR_REPORT := python3 syn/pnr_report.py $(abspath $(PNR_DIR))

pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYNTH_CONFIG) \
  WORK_HOME=$(abspath $(PNR_DIR)) CTC_TOP=$(1) NUM_CORES=$(SYNTH_CORES) $(2)

check_piece = @case " $(PNR_PIECES) " in *" $(PIECE) "*) ;; \
  *) echo "PIECE must be one of: $(PNR_PIECES)"; exit 1;; esac

.PHONY: pnr pnr-piece pnr-report synth-piece

pnr:
	$(check_flow)
	-@for piece in $(PNR_PIECES); do \
	  $(MAKE) --no-print-directory pnr-piece PIECE=$$piece; \
	done
	$(PNR_REPORT) $(PNR_PIECES)

# stock flow to the end of routing, then timing at both corners with
# extracted parasitics
pnr-piece:
	$(check_piece)
	$(check_flow)
	@mkdir -p $(PNR_DIR)/logs/asap7/$(PIECE)/base
	rm -f $(PNR_DIR)/logs/asap7/$(PIECE)/base/ctc_timing_route.log
	git rev-parse --short HEAD > $(PNR_DIR)/logs/asap7/$(PIECE)/base/ctc_commit.txt
	git status --porcelain -- rtl syn >> $(PNR_DIR)/logs/asap7/$(PIECE)/base/ctc_commit.txt
	$(call pnr_flow,$(PIECE),route)
	CTC_TIMING_DB=5_route.odb CTC_TIMING_SDC=5_route.sdc CTC_TIMING_PATHS=$(SYNTH_PATHS) \
	  CTC_TIMING_FANOUT=$(SYNTH_HEAVY_FANOUT) \
	  $(call pnr_flow,$(PIECE),run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=ctc_timing_route)
	$(PNR_REPORT) $(PIECE)

pnr-report:
	$(PNR_REPORT) $(PNR_PIECES)

# synthesis of one piece at its layout parameters, with the report of synth-unit
synth-piece:
	$(check_piece)
	$(check_flow)
	$(call synth_flow,$(PIECE),synth)
	$(call synth_timing,$(PIECE),1_synth.odb,1_synth.sdc,ctc_timing_synth)
