XBAR_SMOKE_BUILD := $(BUILD_DIR)/xbar/xbar_smoke
XBAR_SMOKE_CHECKERS := dv/checkers/ctc_fifo_chk.sv dv/checkers/ctc_skid_chk.sv dv/checkers/ctc_rr_arb_chk.sv \
  dv/checkers/ctc_dwrr_arb_chk.sv dv/checkers/ctc_xbar_chk.sv
XBAR_SMOKE_DEPS := rtl/ctc_xbar.f $(shell cat rtl/ctc_xbar.f) $(XBAR_SMOKE_CHECKERS) dv/common/harness.h dv/model/results.h \
  dv/common/packets.h dv/common/report.h dv/xbar_smoke/xbar_smoke.cpp

$(XBAR_SMOKE_BUILD)/Vdut: $(XBAR_SMOKE_DEPS)
	$(call verilate,$(XBAR_SMOKE_BUILD),ctc_xbar,-f rtl/ctc_xbar.f $(XBAR_SMOKE_CHECKERS),dv/xbar_smoke/xbar_smoke.cpp,-I$(abspath dv/common))

xbar-smoke: $(XBAR_SMOKE_BUILD)/Vdut
	$(call run_test,xbar-smoke,$(XBAR_SMOKE_BUILD)/Vdut)

.PHONY: xbar-smoke
TEST_TARGETS += xbar-smoke

# reduced build with one slice and two L1s
XBAR_SMALL_BUILD := $(BUILD_DIR)/xbar/xbar_smoke_one_slice

$(XBAR_SMALL_BUILD)/Vdut: $(XBAR_SMOKE_DEPS) dv/xbar_smoke/one_slice.vlt
	$(call verilate,$(XBAR_SMALL_BUILD),ctc_xbar,-GNUM_SLICE=1 -GNUM_L1=2 dv/xbar_smoke/one_slice.vlt -f rtl/ctc_xbar.f $(XBAR_SMOKE_CHECKERS),dv/xbar_smoke/xbar_smoke.cpp,-I$(abspath dv/common) -DXBAR_NUM_SLICE=1 -DXBAR_NUM_L1=2)

xbar-smoke-one-slice: $(XBAR_SMALL_BUILD)/Vdut
	$(call run_test,xbar-smoke-one-slice,$(XBAR_SMALL_BUILD)/Vdut)

.PHONY: xbar-smoke-one-slice
TEST_TARGETS += xbar-smoke-one-slice
