XBAR_SMOKE_BUILD := $(BUILD_DIR)/xbar/xbar_smoke
XBAR_SMOKE_CHECKERS := dv/checkers/ctc_fifo_chk.sv dv/checkers/ctc_skid_chk.sv dv/checkers/ctc_rr_arb_chk.sv \
  dv/checkers/ctc_dwrr_arb_chk.sv dv/checkers/ctc_xbar_chk.sv
XBAR_SMOKE_DEPS := rtl/ctc_xbar.f $(shell cat rtl/ctc_xbar.f) $(XBAR_SMOKE_CHECKERS) dv/common/harness.h \
  dv/xbar_smoke/xbar_smoke.cpp

$(XBAR_SMOKE_BUILD)/Vdut: $(XBAR_SMOKE_DEPS)
	$(call verilate,$(XBAR_SMOKE_BUILD),ctc_xbar,-f rtl/ctc_xbar.f $(XBAR_SMOKE_CHECKERS),dv/xbar_smoke/xbar_smoke.cpp,-I$(abspath dv/common))

xbar-smoke: $(XBAR_SMOKE_BUILD)/Vdut
	$(call run_test,xbar-smoke,$(XBAR_SMOKE_BUILD)/Vdut)

.PHONY: xbar-smoke
TEST_TARGETS += xbar-smoke
