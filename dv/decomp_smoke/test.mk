DECOMP_SMOKE_BUILD := $(BUILD_DIR)/decomp_smoke
DECOMP_SMOKE_CHECKERS := dv/checkers/ctc_skid_chk.sv dv/checkers/ctc_decomp_chk.sv
DECOMP_SMOKE_SOURCES := -f rtl/ctc_decomp.f $(DECOMP_SMOKE_CHECKERS) dv/decomp/ctc_decomp_tb.v
DECOMP_SMOKE_CPP := dv/decomp_smoke/decomp_smoke.cpp dv/model/lossless.cpp
DECOMP_SMOKE_DEPS := rtl/ctc_decomp.f $(shell cat rtl/ctc_decomp.f) rtl/include/ctc_defs.vh $(DECOMP_SMOKE_CHECKERS) \
  dv/decomp/ctc_decomp_tb.v dv/decomp/locator.h $(DECOMP_SMOKE_CPP) dv/model/lossless.h dv/common/harness.h dv/model/results.h \
  dv/common/tile_format.h

$(DECOMP_SMOKE_BUILD)/Vdut: $(DECOMP_SMOKE_DEPS)
	$(call verilate,$(DECOMP_SMOKE_BUILD),ctc_decomp_tb,$(DECOMP_SMOKE_SOURCES),$(DECOMP_SMOKE_CPP),-std=c++17 -I$(abspath dv/common) -I$(abspath dv/decomp) -I$(abspath dv/model))

decomp-smoke: $(DECOMP_SMOKE_BUILD)/Vdut
	$(call run_test,decomp-smoke,$(DECOMP_SMOKE_BUILD)/Vdut)

.PHONY: decomp-smoke
TEST_TARGETS += decomp-smoke
