SCRUB_SMOKE_BUILD := $(BUILD_DIR)/scrub_smoke
SCRUB_SMOKE_CHECKERS := dv/checkers/ctc_scrubber_chk.sv dv/checkers/ctc_init_walk_chk.sv dv/checkers/ctc_latency_chk.sv
SCRUB_SMOKE_DEPS := rtl/ctc_scrubber.f $(shell cat rtl/ctc_scrubber.f) rtl/include/ctc_defs.vh \
  $(SCRUB_SMOKE_CHECKERS) dv/scrub_smoke/scrub_smoke.cpp dv/common/harness.h

$(SCRUB_SMOKE_BUILD)/Vdut: $(SCRUB_SMOKE_DEPS)
	$(call verilate,$(SCRUB_SMOKE_BUILD),ctc_scrubber,-f rtl/ctc_scrubber.f $(SCRUB_SMOKE_CHECKERS),dv/scrub_smoke/scrub_smoke.cpp,-std=c++17)

scrub-smoke: $(SCRUB_SMOKE_BUILD)/Vdut
	$(call run_test,scrub-smoke,$(SCRUB_SMOKE_BUILD)/Vdut)

.PHONY: scrub-smoke
TEST_TARGETS += scrub-smoke
