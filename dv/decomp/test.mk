DECOMP_BUILD := $(BUILD_DIR)/decomp
DECOMP_LIST := rtl/ctc_decomp.f
DECOMP_RTL := $(shell cat $(DECOMP_LIST))
DECOMP_CHECKERS := dv/checkers/ctc_skid_chk.sv dv/checkers/ctc_decomp_chk.sv
DECOMP_SOURCES := dv/decomp/decomp_test.cpp dv/model/lossless.cpp
DECOMP_DEPS := $(DECOMP_RTL) $(DECOMP_LIST) rtl/include/ctc_defs.vh dv/decomp/ctc_decomp_tb.v $(DECOMP_CHECKERS) \
  $(DECOMP_SOURCES) dv/decomp/locator.h dv/model/lossless.h dv/model/results.h $(wildcard dv/common/*.h)

$(DECOMP_BUILD)/Vdut: $(DECOMP_DEPS)
	$(call verilate,$(DECOMP_BUILD),ctc_decomp_tb,-f $(DECOMP_LIST) dv/decomp/ctc_decomp_tb.v $(DECOMP_CHECKERS),$(DECOMP_SOURCES),-O2 -I$(abspath dv/common) -I$(abspath dv/decomp) -I$(abspath dv/model))

test-decomp: $(DECOMP_BUILD)/Vdut
	$(call run_test,test-decomp,$(DECOMP_BUILD)/Vdut --known dv/known_failures.txt)

.PHONY: test-decomp
TEST_TARGETS += test-decomp
