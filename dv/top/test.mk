TOP_BUILD := $(BUILD_DIR)/top
KNOWN_FAILURES := dv/known_failures.txt

# checkers of the units inside ctc_top and of the common cells
TOP_CHECKERS := dv/checkers/ctc_fifo_chk.sv dv/checkers/ctc_skid_chk.sv dv/checkers/ctc_rr_arb_chk.sv \
  dv/checkers/ctc_dwrr_arb_chk.sv dv/checkers/ctc_init_walk_chk.sv dv/checkers/ctc_desc_table_chk.sv \
  dv/checkers/ctc_ctrl_chk.sv dv/checkers/ctc_scrubber_chk.sv dv/checkers/ctc_l1_tag_chk.sv \
  dv/checkers/ctc_l1_data_chk.sv dv/checkers/ctc_xbar_chk.sv dv/checkers/ctc_l2_tag_chk.sv \
  dv/checkers/ctc_l2_sweep_chk.sv dv/checkers/ctc_mshr_chk.sv dv/checkers/ctc_meta_cache_chk.sv \
  dv/checkers/ctc_decomp_chk.sv dv/checkers/ctc_mem_port_chk.sv dv/checkers/ctc_latency_chk.sv \
  dv/checkers/ctc_l2_xlate_chk.sv

TOP_MODEL := dv/model/mem_image.cpp dv/model/lossless.cpp dv/model/surface.cpp dv/model/axi_mem.cpp \
  dv/model/registers.cpp dv/model/reference.cpp dv/model/page_table.cpp
TOP_HARNESS := dv/top/top_env.cpp dv/top/upscaler.cpp dv/top/qos_board.cpp dv/top/qos_tests.cpp dv/top/top_test.cpp \
  dv/top/comp_tests.cpp dv/top/version_tests.cpp dv/top/contention_tests.cpp dv/top/hold_tests.cpp \
  dv/top/model_case_tests.cpp dv/top/commit_tests.cpp dv/top/address_space.cpp dv/top/xlate_tests.cpp
TOP_HEADERS := $(wildcard dv/model/*.h dv/top/*.h dv/common/*.h)
TOP_DEPS := rtl/ctc_top.f $(shell cat rtl/ctc_top.f 2> /dev/null) $(INCLUDE_DIR)/ctc_defs.vh $(TOP_CHECKERS) \
  $(TOP_MODEL) $(TOP_HARNESS) $(TOP_HEADERS)
TOP_CFLAGS := -std=c++17 -I$(abspath dv/model) -I$(abspath dv/common) -I$(abspath dv/top)

$(TOP_BUILD)/Vdut: $(TOP_DEPS)
	$(call verilate,$(TOP_BUILD),ctc_top,-f rtl/ctc_top.f $(TOP_CHECKERS),$(TOP_MODEL) $(TOP_HARNESS),$(TOP_CFLAGS))

# reference model unit tests, plain C++
$(TOP_BUILD)/model_test: $(TOP_MODEL) dv/model/model_test.cpp $(wildcard dv/model/*.h)
	@mkdir -p $(TOP_BUILD)
	@$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model $(TOP_MODEL) dv/model/model_test.cpp -o $@

model-unit: $(TOP_BUILD)/model_test
	$(call run_test,model-unit,$(TOP_BUILD)/model_test --known $(KNOWN_FAILURES))

# result name, test, seed, further arguments
define top_run
top-$(1): $(TOP_BUILD)/Vdut
	$$(call run_test,top-$(1),$(TOP_BUILD)/Vdut --test $(2) --seed $(3) --name top-$(1) --known $(KNOWN_FAILURES) $(4))

.PHONY: top-$(1)
TOP_RUNS += top-$(1)
endef

TOP_RUNS :=
$(eval $(call top_run,smoke,smoke,1))
$(eval $(call top_run,registers,registers,2))
$(eval $(call top_run,random-11,random,11))
$(eval $(call top_run,random-12,random,12))
$(eval $(call top_run,random-13,random,13))
$(eval $(call top_run,errors,errors,21))
$(eval $(call top_run,reset,reset,31))
$(eval $(call top_run,versions,versions,41))
$(eval $(call top_run,wrap,wrap,42))
$(eval $(call top_run,upscaler,upscaler,51))
$(eval $(call top_run,compression,compression,61))
$(eval $(call top_run,compression-errors,compression-errors,62))
$(eval $(call top_run,fill-cost,fill-cost,63))
$(eval $(call top_run,random-compressed-14,random-compressed,14))
$(eval $(call top_run,random-compressed-15,random-compressed,15))
$(eval $(call top_run,random-compressed-16,random-compressed,16))
$(eval $(call top_run,upscaler-compressed,upscaler-compressed,52))
$(eval $(call top_run,throughput,throughput,71))
$(eval $(call top_run,stats,stats,81))
$(eval $(call top_run,fairness-1to1,fairness,91,--weight 1))
$(eval $(call top_run,fairness-3to1,fairness,92,--weight 3))
$(eval $(call top_run,isolation,isolation,93))
$(eval $(call top_run,isolation-2,isolation,97))
$(eval $(call top_run,isolation-3,isolation,98))
$(eval $(call top_run,quota,quota,94))
$(eval $(call top_run,progress-xbar,progress-xbar,95))
$(eval $(call top_run,progress-memory,progress-memory,96))
$(eval $(call top_run,fairness-3to1-floor,fairness,111,--weight 3))
$(eval $(call top_run,isolation-floored-streamer,isolation,112))
$(eval $(call top_run,progress-xbar-slices,progress-xbar,113))

# versions, the scrubber and partition rewrites
$(eval $(call top_run,partition-rewrite,partition-rewrite,101))
$(eval $(call top_run,wrap-traffic,wrap-traffic,43))
$(eval $(call top_run,version-race,version-race,44))
$(eval $(call top_run,wrap-outstanding,wrap-outstanding,45))
$(eval $(call top_run,wrap-blocked-port,wrap-blocked-port,46))
$(eval $(call top_run,scrub-reset,scrub-reset,47))
$(eval $(call top_run,held-channel,held-channel,48))
$(eval $(call top_run,scrub-rate,scrub-rate,49))
$(eval $(call top_run,throughput-scrub,throughput-scrub,72,--quads 98304))
$(eval $(call top_run,held-isolation,held-isolation,125))

# cases found by the version protocol model and the review of the commit point
$(eval $(call top_run,commit-refill,commit-refill,137))
$(eval $(call top_run,commit-walk,commit-walk,138))

# blocked contexts, exact statistics and settings rewritten under load
$(eval $(call top_run,head-of-line,head-of-line,121))
$(eval $(call top_run,stats-exact,stats-exact,82))
$(eval $(call top_run,qos-rewrite,qos-rewrite,122))
$(eval $(call top_run,quota-rewrite,quota-rewrite,123))
$(eval $(call top_run,partition-burst,partition-burst,102))
$(eval $(call top_run,xbar-rewrite,xbar-rewrite,124))

# quads that meet a commit of their slot
$(eval $(call top_run,commit-desc-miss,commit-desc-miss,131))
$(eval $(call top_run,commit-back-to-back,commit-back-to-back,132))
$(eval $(call top_run,commit-every-base,commit-every-base,133))
$(eval $(call top_run,commit-held-input,commit-held-input,134))
$(eval $(call top_run,commit-at-b,commit-at-b,135))
$(eval $(call top_run,commit-wrap-held,commit-wrap-held,136))

# address translation
$(eval $(call top_run,xlate-mixed-141,xlate-mixed,141))
$(eval $(call top_run,xlate-mixed-142,xlate-mixed,142))
$(eval $(call top_run,xlate-mixed-143,xlate-mixed,143))
$(eval $(call top_run,xlate-pages,xlate-pages,144))
$(eval $(call top_run,xlate-faults,xlate-faults,145))
$(eval $(call top_run,xlate-walk-error,xlate-walk-error,146))
$(eval $(call top_run,xlate-invalidate,xlate-invalidate,147))
$(eval $(call top_run,xlate-settings,xlate-settings,148))
$(eval $(call top_run,xlate-reset,xlate-reset,149))
$(eval $(call top_run,xlate-meta-fault,xlate-meta-fault,150))
$(eval $(call top_run,xlate-meta-open,xlate-meta-open,157))
$(eval $(call top_run,xlate-id-hold,xlate-id-hold,151))
$(eval $(call top_run,xlate-fill-cost,xlate-fill-cost,152))
$(eval $(call top_run,xlate-isolation,xlate-isolation,153))
$(eval $(call top_run,xlate-fairness-1to1,xlate-fairness,154,--weight 1))
$(eval $(call top_run,xlate-fairness-3to1,xlate-fairness,155,--weight 3))
$(eval $(call top_run,xlate-throughput,xlate-throughput,156))

test-top: $(TOP_RUNS)
	@mkdir -p $(RESULTS_DIR)
	@touch $(RESULTS_DIR)/test-top.pass
	@echo "PASS test-top: $(words $(TOP_RUNS)) runs"

.PHONY: model-unit test-top
TEST_TARGETS += model-unit test-top
