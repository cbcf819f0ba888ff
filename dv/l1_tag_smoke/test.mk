L1_TAG_SMOKE_BUILD := $(BUILD_DIR)/l1_tag/smoke
L1_TAG_SMOKE_CHECKERS := dv/checkers/ctc_l1_tag_chk.sv dv/checkers/ctc_fifo_chk.sv \
  dv/checkers/ctc_skid_chk.sv
L1_TAG_SMOKE_DEPS := rtl/ctc_l1_tag.f $(shell cat rtl/ctc_l1_tag.f) rtl/include/ctc_defs.vh \
  $(L1_TAG_SMOKE_CHECKERS) dv/l1_tag_smoke/l1_tag_smoke.cpp dv/common/harness.h

$(L1_TAG_SMOKE_BUILD)/Vdut: $(L1_TAG_SMOKE_DEPS)
	$(call verilate,$(L1_TAG_SMOKE_BUILD),ctc_l1_tag,-f rtl/ctc_l1_tag.f $(L1_TAG_SMOKE_CHECKERS),dv/l1_tag_smoke/l1_tag_smoke.cpp,)

l1-tag-smoke: $(L1_TAG_SMOKE_BUILD)/Vdut
	$(call run_test,l1-tag-smoke,$(L1_TAG_SMOKE_BUILD)/Vdut)

.PHONY: l1-tag-smoke
TEST_TARGETS += l1-tag-smoke
