COVERAGE_BUILD := $(BUILD_DIR)/coverage
COVERAGE_DATA := $(RESULTS_DIR)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.tsv

# Every test build carries the coverage counters, so that make coverage reports on the data
# of the last make test instead of building and running every test a second time.
CTC_COVERAGE ?= 1

# the reference model test runs no RTL, so it leaves no counts
COVERAGE_TESTS = $(filter-out model-unit,$(TEST_TARGETS))

# cover properties of the test plan, as checker.label
COVER_POINTS := \
  ctc_ctrl_chk.access_after_walk ctc_ctrl_chk.reset_with_access_open ctc_ctrl_chk.write_waits_while_held \
  ctc_ctrl_chk.read_while_held \
  ctc_desc_table_chk.reset_in_walk ctc_desc_table_chk.staging_conflict ctc_desc_table_chk.version_only_commit \
  ctc_desc_table_chk.partial_strobes ctc_desc_table_chk.texel_1_byte ctc_desc_table_chk.texel_2_bytes \
  ctc_desc_table_chk.texel_4_bytes ctc_desc_table_chk.texel_8_bytes \
  ctc_scrubber_chk.write_held ctc_scrubber_chk.held_write_released ctc_scrubber_chk.l1_line_invalidated \
  ctc_scrubber_chk.reset_in_pass ctc_scrubber_chk.reset_while_held \
  ctc_xbar_chk.reset_under_traffic ctc_xbar_chk.request_input_full ctc_xbar_chk.fill_input_held \
  ctc_xbar_chk.context_blocked \
  ctc_l2_tag_chk.install_after_commit ctc_l2_tag_chk.other_version_resident ctc_l2_tag_chk.sibling_other_version \
  ctc_l2_tag_chk.way_mask_under_load ctc_l2_tag_chk.mode_under_load ctc_l2_tag_chk.stereo_pair_changed \
  ctc_l2_tag_chk.empty_allocation_mask ctc_l2_tag_chk.hit_queue_full \
  ctc_decomp_chk.constant_sector ctc_decomp_chk.coded_sector ctc_decomp_chk.raw_sector \
  ctc_decomp_chk.failed_sector ctc_decomp_chk.decode_error \
  ctc_mshr_chk.error_several_targets ctc_mshr_chk.file_full ctc_mshr_chk.quota_reached \
  ctc_mshr_chk.floor_reached ctc_mshr_chk.sibling_in_flight ctc_mshr_chk.retry_parked_again \
  ctc_mshr_chk.fault_with_metadata_open \
  ctc_l2_xlate_chk.cover_walk_merge ctc_l2_xlate_chk.cover_both_slots_busy ctc_l2_xlate_chk.cover_fault_level1 \
  ctc_l2_xlate_chk.cover_fault_level2 ctc_l2_xlate_chk.cover_walk_read_error ctc_l2_xlate_chk.cover_inval_during_walk

# Coverage builds bind a module into each top that writes the counts when the model ends.
# The top-level build leaves toggle counters out, because they made its runs two and a half
# times slower, and the top-level runs are most of the processor time of make test. Toggles
# are counted in the unit builds.
# With branch counters on the ?: of the shift levels in ctc_decomp, Verilator no longer splits
# those arrays and reports them as UNOPTFLAT loops. Each level reads only the one before it,
# and make elab checks for real loops.
ifeq ($(CTC_COVERAGE),1)
verilate_setup = @echo 'bind $(2) coverage_dump coverage_dump ();' > $(1)/coverage_bind.sv
verilate_extra = --coverage-line $(if $(filter ctc_top,$(2)),,--coverage-toggle) --coverage-expr --coverage-user -Wno-UNOPTFLAT \
  dv/coverage/coverage.vlt dv/coverage/coverage_dump.sv $(1)/coverage_bind.sv $(abspath dv/coverage/coverage_dump.cpp)
run_setup = mkdir -p $(abspath $(COVERAGE_DATA)) && CTC_COVERAGE_FILE=$(abspath $(COVERAGE_DATA))/$(1)
endif

# Fingerprint of everything a test run depends on. make test records it when its runs end,
# and make coverage runs make test first unless the recorded one still holds.
test_inputs = { echo "$(CTC_COVERAGE) $(TEST_TARGETS)"; \
  find Makefile mk rtl dv sw scripts -type f -print0 | sort -z | xargs -0 cat; } | cksum

.PHONY: coverage coverage-report

coverage-report:
	@python3 scripts/coverage/report.py --data $(COVERAGE_DATA) --results $(RESULTS_DIR) \
	  --known dv/known_failures.txt --exclusions $(COVERAGE_EXCLUSIONS) --out $(COVERAGE_BUILD) \
	  --skip model-unit --expect $(COVER_POINTS)

coverage:
	@if [ "$(CTC_COVERAGE)" != 1 ]; then echo "coverage: CTC_COVERAGE must be 1"; exit 1; fi
	@if [ -f $(RESULTS_DIR)/inputs.cksum ] && [ "$$(cat $(RESULTS_DIR)/inputs.cksum)" = "$$($(test_inputs))" ]; then \
	  echo "coverage: counts of the last make test, which ran on the same sources"; \
	else \
	  echo "coverage: no make test on the current sources, running it"; \
	  $(MAKE) --no-print-directory test || true; \
	fi
	@rm -rf $(COVERAGE_BUILD)
	@mkdir -p $(COVERAGE_BUILD)
	@passed=0; failed=0; \
	for target in $(COVERAGE_TESTS); do \
	  if [ -f $(RESULTS_DIR)/$$target.pass ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "failed: $$target"; fi; \
	done; \
	echo "coverage tests: $$passed passed, $$failed failed"; \
	status=0; [ $$failed -eq 0 ] && [ $$passed -gt 0 ] || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status
