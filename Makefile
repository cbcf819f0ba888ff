VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
VERILATOR_BUILD_JOBS ?= 2

BUILD_DIR := build
RESULTS_DIR := $(BUILD_DIR)/results
INCLUDE_DIR := rtl/include

# shipped file lists, each checked with the module named after it as top
LINT_LISTS ?= rtl/ctc_common.f rtl/ctc_top.f
ELAB_LISTS ?= $(LINT_LISTS)

# lists without a top of their own name every module to check
ctc_common.tops := ctc_fifo ctc_skid ctc_rr_arb ctc_dwrr_arb ctc_ram_sp ctc_ram_1r1w ctc_init_walk

list_name = $(basename $(notdir $(1)))
list_tops = $(or $($(call list_name,$(1)).tops),$(call list_name,$(1)))

TEST_TARGETS :=

include $(wildcard mk/*.mk) $(wildcard dv/*/test.mk)

FORMAT_FILES := $(shell find rtl -name '*.v' | sort) $(wildcard dv/checkers/*.sv)
VERILATOR_WAIVERS := $(wildcard syn/verilator_waivers.vlt)

.PHONY: all lint elab test format format-check
.DEFAULT_GOAL := all

all: lint elab test

# lint
define lint_rule
lint-$(call list_name,$(1))-$(2):
	$$(VERILATOR) --lint-only -Wall -I$$(INCLUDE_DIR) $$(VERILATOR_WAIVERS) -f $(1) --top-module $(2)
	$$(SLANG) -q -Wextra -Werror -f $(1) --top $(2) -I$$(INCLUDE_DIR)
.PHONY: lint-$(call list_name,$(1))-$(2)
LINT_RUNS += lint-$(call list_name,$(1))-$(2)
endef

$(foreach list,$(LINT_LISTS),$(foreach top,$(call list_tops,$(list)),$(eval $(call lint_rule,$(list),$(top)))))

lint: format-check $(LINT_RUNS)

format-check:
	@status=0; for file in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || { echo "needs formatting: $$file"; status=1; }; \
	done; exit $$status

format:
	$(VERIBLE_FORMAT) --inplace $(FORMAT_FILES)

# elaboration, abc inside yosys hangs on a long TMPDIR
define elab_rule
elab-$(call list_name,$(1))-$(2):
	TMPDIR=/tmp ELAB_LIST=$(1) ELAB_TOP=$(2) ELAB_INCLUDE=$$(INCLUDE_DIR) $$(YOSYS) -q -c syn/elab.tcl
.PHONY: elab-$(call list_name,$(1))-$(2)
ELAB_RUNS += elab-$(call list_name,$(1))-$(2)
endef

$(foreach list,$(ELAB_LISTS),$(foreach top,$(call list_tops,$(list)),$(eval $(call elab_rule,$(list),$(top)))))

elab: $(ELAB_RUNS)

# Every test target runs even after a failure, then the results are counted. Targets with
# the longest builds and runs are named first, because make starts jobs in goal order. The
# runs of over a minute come before the rest, longest first, so that on two cores the last
# jobs are short ones.
TEST_LONG_RUNS := top-xlate-isolation top-isolation-floored-streamer top-isolation top-isolation-2 top-isolation-3 \
  top-fairness-3to1-floor top-partition-rewrite top-held-isolation top-fairness-3to1 top-fairness-1to1 \
  top-xlate-fairness-1to1 top-xlate-fairness-3to1 \
  test-l2 top-throughput top-throughput-scrub top-progress-memory top-qos-rewrite top-partition-burst \
  top-xlate-mixed-143 top-xlate-fill-cost top-xlate-id-hold top-xlate-mixed-141 top-xlate-mixed-142 top-xlate-throughput
TEST_FIRST := $(TEST_LONG_RUNS) test-top test-l1 test-scrub desc-unit
TEST_ORDER = $(foreach target,$(TEST_FIRST),$(filter $(target),$(TEST_TARGETS) $(TOP_RUNS))) \
  $(filter-out $(TEST_FIRST),$(TEST_TARGETS))

test:
	@rm -rf $(RESULTS_DIR)
	@mkdir -p $(RESULTS_DIR)
	@$(test_inputs) > $(BUILD_DIR)/inputs.cksum
	@$(MAKE) --no-print-directory -k $(TEST_ORDER) || true
	@mv $(BUILD_DIR)/inputs.cksum $(RESULTS_DIR)/inputs.cksum
	@passed=0; failed=0; \
	for target in $(TEST_TARGETS); do \
	  if [ -f $(RESULTS_DIR)/$$target.pass ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "failed: $$target"; fi; \
	done; \
	echo "test: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
