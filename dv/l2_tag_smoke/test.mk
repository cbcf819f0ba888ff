L2_TAG_SMOKE_BUILD := $(BUILD_DIR)/l2_tag/smoke
L2_TAG_SMOKE_DEPS := rtl/ctc_l2_tag.f $(shell cat rtl/ctc_l2_tag.f) rtl/include/ctc_defs.vh \
  dv/checkers/ctc_l2_tag_chk.sv dv/checkers/ctc_fifo_chk.sv dv/checkers/ctc_init_walk_chk.sv dv/l2_tag_smoke/l2_tag_smoke.cpp dv/common/harness.h \
  dv/common/packets.h dv/model/results.h

$(L2_TAG_SMOKE_BUILD)/Vdut: $(L2_TAG_SMOKE_DEPS)
	$(call verilate,$(L2_TAG_SMOKE_BUILD),ctc_l2_tag,-f rtl/ctc_l2_tag.f dv/checkers/ctc_l2_tag_chk.sv dv/checkers/ctc_fifo_chk.sv dv/checkers/ctc_init_walk_chk.sv,dv/l2_tag_smoke/l2_tag_smoke.cpp,)

l2-tag-smoke: $(L2_TAG_SMOKE_BUILD)/Vdut
	$(call run_test,l2-tag-smoke,$(L2_TAG_SMOKE_BUILD)/Vdut)

.PHONY: l2-tag-smoke
TEST_TARGETS += l2-tag-smoke

$(L2_TAG_SMOKE_BUILD)-asap7/Vdut: $(L2_TAG_SMOKE_DEPS) rtl/ctc_asap7_models.f
	$(call verilate,$(L2_TAG_SMOKE_BUILD)-asap7,ctc_l2_tag,+define+CTC_ASAP7 -f rtl/ctc_asap7_models.f -f rtl/ctc_l2_tag.f dv/checkers/ctc_l2_tag_chk.sv dv/checkers/ctc_fifo_chk.sv dv/checkers/ctc_init_walk_chk.sv,dv/l2_tag_smoke/l2_tag_smoke.cpp,)

l2-tag-smoke-asap7: $(L2_TAG_SMOKE_BUILD)-asap7/Vdut
	$(call run_test,l2-tag-smoke-asap7,$(L2_TAG_SMOKE_BUILD)-asap7/Vdut)

.PHONY: l2-tag-smoke-asap7
TEST_TARGETS += l2-tag-smoke-asap7

L2_SLICE_SMOKE_BUILD := $(BUILD_DIR)/l2_tag/slice_smoke
L2_SLICE_SMOKE_CHECKERS := dv/checkers/ctc_l2_tag_chk.sv dv/checkers/ctc_l2_sweep_chk.sv dv/checkers/ctc_mshr_chk.sv \
  dv/checkers/ctc_mem_port_chk.sv dv/checkers/ctc_fifo_chk.sv dv/checkers/ctc_skid_chk.sv dv/checkers/ctc_rr_arb_chk.sv \
  dv/checkers/ctc_meta_cache_chk.sv dv/checkers/ctc_decomp_chk.sv dv/checkers/ctc_dwrr_arb_chk.sv \
  dv/checkers/ctc_init_walk_chk.sv dv/checkers/ctc_l2_xlate_chk.sv
L2_SLICE_SMOKE_DEPS := rtl/ctc_l2_slice.f $(shell cat rtl/ctc_l2_slice.f) rtl/include/ctc_defs.vh \
  $(L2_SLICE_SMOKE_CHECKERS) dv/l2_tag_smoke/l2_slice_smoke.cpp dv/common/harness.h dv/common/packets.h dv/model/lossless.cpp \
  dv/model/lossless.h dv/model/results.h

$(L2_SLICE_SMOKE_BUILD)/Vdut: $(L2_SLICE_SMOKE_DEPS)
	$(call verilate,$(L2_SLICE_SMOKE_BUILD),ctc_l2_slice,-f rtl/ctc_l2_slice.f $(L2_SLICE_SMOKE_CHECKERS),dv/l2_tag_smoke/l2_slice_smoke.cpp dv/model/lossless.cpp,)

l2-slice-smoke: $(L2_SLICE_SMOKE_BUILD)/Vdut
	$(call run_test,l2-slice-smoke,$(L2_SLICE_SMOKE_BUILD)/Vdut)

.PHONY: l2-slice-smoke
TEST_TARGETS += l2-slice-smoke

l2-slice-errors: $(L2_SLICE_SMOKE_BUILD)/Vdut
	$(call run_test,l2-slice-errors,$(L2_SLICE_SMOKE_BUILD)/Vdut --errors --known dv/known_failures.txt)

.PHONY: l2-slice-errors
TEST_TARGETS += l2-slice-errors

l2-slice-compressed: $(L2_SLICE_SMOKE_BUILD)/Vdut
	$(call run_test,l2-slice-compressed,$(L2_SLICE_SMOKE_BUILD)/Vdut --compressed --known dv/known_failures.txt)

.PHONY: l2-slice-compressed
TEST_TARGETS += l2-slice-compressed
