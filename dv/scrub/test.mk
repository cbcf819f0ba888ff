SCRUB_BUILD := $(BUILD_DIR)/scrub
SCRUB_RTL := rtl/scrub/ctc_scrubber.v
SCRUB_CHECKERS := dv/checkers/ctc_scrubber_chk.sv dv/checkers/ctc_fifo_chk.sv dv/checkers/ctc_skid_chk.sv \
  dv/checkers/ctc_init_walk_chk.sv dv/checkers/ctc_latency_chk.sv
SCRUB_SOURCES := dv/scrub/scrub_env.cpp dv/scrub/scrub_test.cpp
SCRUB_DEPS := rtl/ctc_top.f $(shell cat rtl/ctc_top.f 2> /dev/null) $(INCLUDE_DIR)/ctc_defs.vh $(SCRUB_CHECKERS) \
  $(SCRUB_SOURCES) dv/scrub/scrub_env.h dv/common/harness.h dv/model/results.h
SCRUB_LISTED = grep -q '^test-scrub ' dv/known_failures.txt

# name, NUM_L1, NUM_SLICE, NUM_SLOT, VER_W, extra Verilator options
define scrub_build
$(SCRUB_BUILD)/$(1)/Vdut: $(SCRUB_DEPS)
	$$(call verilate,$(SCRUB_BUILD)/$(1),ctc_scrubber,-f rtl/ctc_top.f $(SCRUB_CHECKERS) \
	  -GNUM_L1=$(2) -GNUM_SLICE=$(3) -GNUM_SLOT=$(4) -GVER_W=$(5) $(6),$(SCRUB_SOURCES),-O2 -std=c++17 \
	  -I$(abspath dv/model) -I$(abspath dv/common) -DNUM_L1=$(2) -DNUM_SLICE=$(3) -DNUM_SLOT=$(4) -DVER_W=$(5) \
	  -DBUILD_NAME=\\\"scrub-$(1)\\\")

scrub-$(1): $(SCRUB_BUILD)/$(1)/Vdut
	$$(call run_test,scrub-$(1),$(SCRUB_BUILD)/$(1)/Vdut --seed 1 --known dv/known_failures.txt)

.PHONY: scrub-$(1)
endef

# With 16 slots the upper bits of the 10-bit slot ports are unused, which -Wall reports.
$(eval $(call scrub_build,small,2,2,16,4,-Wno-UNUSEDSIGNAL))
$(eval $(call scrub_build,shipped,8,4,1024,8))

# Until the scrubber is on the branch the target cannot build, and fails unless the list of
# known failures names it. A listed target that passes fails, so the list stays true.
ifeq ($(wildcard $(SCRUB_RTL)),)
test-scrub:
	@mkdir -p $(RESULTS_DIR)
	@rm -f $(RESULTS_DIR)/test-scrub.pass
	@echo "test-scrub: $(SCRUB_RTL) does not exist, so the scrubber unit testbench cannot be built"
	@if $(SCRUB_LISTED); then echo "KNOWN FAILURE test-scrub"; touch $(RESULTS_DIR)/test-scrub.pass; \
	else echo "FAIL test-scrub"; exit 1; fi
else
test-scrub:
	@mkdir -p $(RESULTS_DIR)
	@rm -f $(RESULTS_DIR)/test-scrub.pass
	@status=0; $(MAKE) --no-print-directory -k scrub-small scrub-shipped || status=1; \
	if [ $$status -eq 0 ] && ! $(SCRUB_LISTED); then echo "PASS test-scrub"; touch $(RESULTS_DIR)/test-scrub.pass; \
	elif [ $$status -ne 0 ] && $(SCRUB_LISTED); then echo "KNOWN FAILURE test-scrub"; touch $(RESULTS_DIR)/test-scrub.pass; \
	elif [ $$status -eq 0 ]; then echo "FAIL test-scrub: unexpected pass, the target is listed as a known failure"; exit 1; \
	else echo "FAIL test-scrub"; exit 1; fi
endif

.PHONY: test-scrub
TEST_TARGETS += test-scrub
