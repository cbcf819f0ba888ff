COVERAGE_BUILD := build/coverage
COVERAGE_DATA := $(COVERAGE_BUILD)/data
COVERAGE_RESULTS := $(COVERAGE_BUILD)/results

# the reference model test runs no RTL, so it is the one test left out
COVERAGE_TESTS = $(filter-out model-unit,$(TEST_TARGETS))

# Coverage builds bind a module into each top that writes the counts when the model ends.
# With branch counters on the ?: of the shift levels in ctc_decomp, Verilator no longer splits
# those arrays and reports them as UNOPTFLAT loops. Each level reads only the one before it,
# and make elab checks for real loops.
ifdef CTC_COVERAGE
verilate_setup = @echo 'bind $(2) coverage_dump coverage_dump ();' > $(1)/coverage_bind.sv
verilate_extra = --coverage-line --coverage-user -Wno-UNOPTFLAT dv/coverage/coverage_dump.sv \
  $(1)/coverage_bind.sv $(abspath dv/coverage/coverage_dump.cpp)
run_setup = CTC_COVERAGE_FILE=$(abspath $(COVERAGE_DATA))/$(1)
endif

.PHONY: coverage

coverage:
	@rm -rf $(COVERAGE_DATA) $(COVERAGE_RESULTS)
	@mkdir -p $(COVERAGE_DATA) $(COVERAGE_RESULTS)
	@$(MAKE) --no-print-directory -k BUILD_DIR=$(COVERAGE_BUILD) CTC_COVERAGE=1 $(COVERAGE_TESTS) || true
	@passed=0; failed=0; \
	for target in $(COVERAGE_TESTS); do \
	  if [ -f $(COVERAGE_RESULTS)/$$target.pass ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "failed: $$target"; fi; \
	done; \
	echo "coverage tests: $$passed passed, $$failed failed"; \
	status=0; [ $$failed -eq 0 ] && [ $$passed -gt 0 ] || status=1; \
	python3 scripts/coverage/report.py --data $(COVERAGE_DATA) --results $(COVERAGE_RESULTS) \
	  --known dv/known_failures.txt --out $(COVERAGE_BUILD) --expect $(COVER_POINTS) || status=1; \
	exit $$status
