MSHR_SMOKE_BUILD := $(BUILD_DIR)/mshr/smoke

# the testbench's tag pipeline returns a retry that misses 8 clocks after it is taken
MSHR_SMOKE_DEFINES := +define+CTC_MSHR_RETRY_LOOP=8
MSHR_SMOKE_CHECKERS := dv/checkers/ctc_mshr_chk.sv dv/checkers/ctc_decomp_chk.sv dv/checkers/ctc_fifo_chk.sv dv/checkers/ctc_rr_arb_chk.sv
MSHR_SMOKE_DEPS := rtl/ctc_mshr.f $(shell cat rtl/ctc_mshr.f) rtl/include/ctc_defs.vh \
  $(MSHR_SMOKE_CHECKERS) \
  dv/mshr_smoke/mshr_smoke.cpp dv/model/lossless.cpp dv/model/lossless.h dv/common/harness.h dv/model/results.h dv/common/packets.h dv/common/report.h \
  dv/common/tile_format.h

$(MSHR_SMOKE_BUILD)/Vdut: $(MSHR_SMOKE_DEPS)
	$(call verilate,$(MSHR_SMOKE_BUILD),ctc_mshr,$(MSHR_SMOKE_DEFINES) -f rtl/ctc_mshr.f $(MSHR_SMOKE_CHECKERS),dv/mshr_smoke/mshr_smoke.cpp dv/model/lossless.cpp,-std=c++17)

mshr-smoke: $(MSHR_SMOKE_BUILD)/Vdut
	$(call run_test,mshr-smoke,$(MSHR_SMOKE_BUILD)/Vdut)

.PHONY: mshr-smoke
TEST_TARGETS += mshr-smoke

# the same test on the ASAP7 macro models, with the header store in its register file macro
MSHR_SMOKE_ASAP7_BUILD := $(BUILD_DIR)/mshr/smoke_asap7

$(MSHR_SMOKE_ASAP7_BUILD)/Vdut: $(MSHR_SMOKE_DEPS) rtl/ctc_asap7_models.f
	$(call verilate,$(MSHR_SMOKE_ASAP7_BUILD),ctc_mshr,$(MSHR_SMOKE_DEFINES) +define+CTC_ASAP7 -f rtl/ctc_asap7_models.f -f rtl/ctc_mshr.f $(MSHR_SMOKE_CHECKERS),dv/mshr_smoke/mshr_smoke.cpp dv/model/lossless.cpp,-std=c++17)

mshr-smoke-asap7: $(MSHR_SMOKE_ASAP7_BUILD)/Vdut
	$(call run_test,mshr-smoke-asap7,$(MSHR_SMOKE_ASAP7_BUILD)/Vdut)

.PHONY: mshr-smoke-asap7
TEST_TARGETS += mshr-smoke-asap7
