XLATE_BUILD := $(BUILD_DIR)/xlate
XLATE_LIST := rtl/ctc_l2_xlate.f
XLATE_CHECKERS := dv/checkers/ctc_l2_xlate_chk.sv dv/checkers/ctc_rr_arb_chk.sv
XLATE_SOURCES := dv/xlate/xlate_env.cpp dv/xlate/xlate_test.cpp
XLATE_DEPS := $(XLATE_LIST) $(shell cat $(XLATE_LIST) 2> /dev/null) $(INCLUDE_DIR)/ctc_defs.vh $(XLATE_CHECKERS) \
  $(XLATE_SOURCES) $(wildcard dv/xlate/*.h) $(wildcard dv/common/*.h) dv/model/results.h

$(XLATE_BUILD)/Vdut: $(XLATE_DEPS)
	$(call verilate,$(XLATE_BUILD),ctc_l2_xlate,-f $(XLATE_LIST) $(XLATE_CHECKERS),$(XLATE_SOURCES),-O2 -std=c++17 \
	  -I$(abspath dv/common) -I$(abspath dv/xlate))

# one result per test, each run on the one build
define xlate_run
$(1): $(XLATE_BUILD)/Vdut
	$$(call run_test,$(1),$(XLATE_BUILD)/Vdut $(1) --known dv/known_failures.txt)

.PHONY: $(1)
TEST_TARGETS += $(1)
endef

XLATE_TESTS := xlate-pass-hit xlate-merge xlate-slots xlate-slot-queue xlate-slot-race xlate-slot-order xlate-slot-flood \
  xlate-fault-level1 xlate-fault-level2 xlate-walk-error xlate-inval-walk xlate-inval-queued xlate-inval-answer xlate-inval-stage \
  xlate-id-hold xlate-cross-context xlate-ready-toggle xlate-reset xlate-tlb xlate-answer-race xlate-random-plain \
  xlate-random-errors xlate-random-inval xlate-random-reset xlate-random-hits xlate-random-thrash xlate-random-stalls

$(foreach test,$(XLATE_TESTS),$(eval $(call xlate_run,$(test))))
