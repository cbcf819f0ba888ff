DECOMP_BUILD := $(BUILD_DIR)/decomp
DECOMP_DESIGN := rtl/l2/ctc_decomp.v
DECOMP_LIST := $(wildcard rtl/ctc_decomp.f)
DECOMP_RTL := $(if $(DECOMP_LIST),$(shell cat $(DECOMP_LIST)),$(shell cat rtl/ctc_common.f) $(wildcard rtl/l2/ctc_decomp*.v))
DECOMP_CHECKERS := $(wildcard dv/checkers/ctc_decomp_chk.sv)
DECOMP_SOURCES := dv/decomp/decomp_test.cpp dv/model/lossless.cpp
DECOMP_DEPS := $(DECOMP_RTL) $(DECOMP_LIST) rtl/include/ctc_defs.vh dv/decomp/ctc_decomp_tb.v $(DECOMP_CHECKERS) \
  $(DECOMP_SOURCES) dv/model/lossless.h dv/model/results.h $(wildcard dv/common/*.h)

# a missing decompressor fails the target, it is never skipped
decomp-design:
	@test -f $(DECOMP_DESIGN) || { echo "FAIL test-decomp: $(DECOMP_DESIGN) is missing, the fill decompressor cannot be tested"; exit 1; }

$(DECOMP_BUILD)/Vdut: $(DECOMP_DEPS) | decomp-design
	$(call verilate,$(DECOMP_BUILD),ctc_decomp_tb,$(DECOMP_RTL) dv/decomp/ctc_decomp_tb.v $(DECOMP_CHECKERS),$(DECOMP_SOURCES),-O2 -I$(abspath dv/common) -I$(abspath dv/model))

test-decomp: decomp-design $(DECOMP_BUILD)/Vdut
	$(call run_test,test-decomp,$(DECOMP_BUILD)/Vdut --known dv/known_failures.txt)

.PHONY: decomp-design test-decomp
TEST_TARGETS += test-decomp
