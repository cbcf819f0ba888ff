L1_DATA_SMOKE_BUILD := $(BUILD_DIR)/l1_data/smoke
L1_DATA_SMOKE_DEPS := rtl/ctc_l1_data.f $(shell cat rtl/ctc_l1_data.f) rtl/include/ctc_defs.vh \
  dv/checkers/ctc_l1_data_chk.sv dv/l1_data_smoke/l1_data_smoke.cpp dv/common/harness.h dv/model/results.h dv/common/report.h

$(L1_DATA_SMOKE_BUILD)/Vdut: $(L1_DATA_SMOKE_DEPS)
	$(call verilate,$(L1_DATA_SMOKE_BUILD),ctc_l1_data,-f rtl/ctc_l1_data.f dv/checkers/ctc_l1_data_chk.sv,dv/l1_data_smoke/l1_data_smoke.cpp,)

l1-data-smoke: $(L1_DATA_SMOKE_BUILD)/Vdut
	$(call run_test,l1-data-smoke,$(L1_DATA_SMOKE_BUILD)/Vdut)

.PHONY: l1-data-smoke
TEST_TARGETS += l1-data-smoke

# the same test on the ASAP7 macro models, whose outputs must hold through fill writes
L1_DATA_ASAP7_BUILD := $(BUILD_DIR)/l1_data/smoke_asap7

$(L1_DATA_ASAP7_BUILD)/Vdut: $(L1_DATA_SMOKE_DEPS) rtl/ctc_asap7_models.f
	$(call verilate,$(L1_DATA_ASAP7_BUILD),ctc_l1_data,+define+CTC_ASAP7 -f rtl/ctc_asap7_models.f -f rtl/ctc_l1_data.f dv/checkers/ctc_l1_data_chk.sv,dv/l1_data_smoke/l1_data_smoke.cpp,)

l1-data-smoke-asap7: $(L1_DATA_ASAP7_BUILD)/Vdut
	$(call run_test,l1-data-smoke-asap7,$(L1_DATA_ASAP7_BUILD)/Vdut)

.PHONY: l1-data-smoke-asap7
TEST_TARGETS += l1-data-smoke-asap7

# the whole L1 with stand-ins for the descriptor table and the crossbar
L1_WRAPPER_SMOKE_BUILD := $(BUILD_DIR)/l1_data/wrapper_smoke
L1_WRAPPER_CHECKERS := dv/checkers/ctc_l1_data_chk.sv dv/checkers/ctc_l1_tag_chk.sv dv/checkers/ctc_fifo_chk.sv \
  dv/checkers/ctc_skid_chk.sv
L1_WRAPPER_SMOKE_DEPS := rtl/ctc_l1.f $(shell cat rtl/ctc_l1.f) rtl/include/ctc_defs.vh \
  $(L1_WRAPPER_CHECKERS) dv/l1_data_smoke/l1_smoke.cpp dv/common/harness.h dv/model/results.h dv/common/report.h

$(L1_WRAPPER_SMOKE_BUILD)/Vdut: $(L1_WRAPPER_SMOKE_DEPS)
	$(call verilate,$(L1_WRAPPER_SMOKE_BUILD),ctc_l1,-f rtl/ctc_l1.f $(L1_WRAPPER_CHECKERS),dv/l1_data_smoke/l1_smoke.cpp,)

l1-wrapper-smoke: $(L1_WRAPPER_SMOKE_BUILD)/Vdut
	$(call run_test,l1-wrapper-smoke,$(L1_WRAPPER_SMOKE_BUILD)/Vdut)

.PHONY: l1-wrapper-smoke
TEST_TARGETS += l1-wrapper-smoke
