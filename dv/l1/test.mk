L1_BUILD := $(BUILD_DIR)/l1
L1_CHECKERS := dv/checkers/ctc_l1_tag_chk.sv dv/checkers/ctc_l1_data_chk.sv \
  dv/checkers/ctc_fifo_chk.sv dv/checkers/ctc_skid_chk.sv
L1_SOURCES := dv/l1/l1_test.cpp dv/l1/l1_env.cpp
L1_DEPS := rtl/ctc_l1.f $(shell cat rtl/ctc_l1.f) $(INCLUDE_DIR)/ctc_defs.vh $(L1_CHECKERS) \
  $(L1_SOURCES) dv/l1/l1_env.h dv/common/harness.h

$(L1_BUILD)/Vdut: $(L1_DEPS)
	$(call verilate,$(L1_BUILD),ctc_l1,-f rtl/ctc_l1.f $(L1_CHECKERS),$(L1_SOURCES),-O2 -std=c++17)

test-l1: $(L1_BUILD)/Vdut
	$(call run_test,test-l1,$(L1_BUILD)/Vdut --seed 1 --known-failures dv/known_failures.txt)

.PHONY: test-l1
TEST_TARGETS += test-l1
