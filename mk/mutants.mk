MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_WAIVERS := dv/mutants/waivers.tsv
MUTANT_DIR := $(BUILD_DIR)/mutants

# a top-level build with one build job takes 10 to 20 minutes on a loaded machine
MUTANT_TIMEOUT ?= 2700

# units whose own tests pass, so that their rows run
MUTANT_UNITS ?= desc ctrl l1_tag l1_data xbar l2_tag mshr mem_port meta_cache decomp scrubber xlate

mutant_rows = awk -F'\t' -v units=" $(MUTANT_UNITS) " '$$1 ~ /^M[0-9]+$$/ && index(units, " " $$2 " ")' $(MUTANT_TABLE)

# One job per unmodified test and per row, so that the runs take their slots from the job
# server. Top-level runs come first, because their builds are the longest.
MUTANT_TESTS := $(shell $(mutant_rows) | cut -f9 | sort -u)
MUTANT_RUNS := $(shell { $(mutant_rows) | cut -f9 | sort -u | awk '{ print ($$1 ~ /^top-/) ? 0 : 1, "base-" $$1 }'; \
  $(mutant_rows) | awk -F'\t' '{ print ($$9 ~ /^top-/) ? 0 : 1, $$1 }'; } | sort -s -n -k1,1 | cut -d' ' -f2)

define mutant_run
mutant-$(1):
	@mkdir -p $(MUTANT_DIR)
	@MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) scripts/mutants/run.sh $(2) >> $(MUTANT_DIR)/runs.log 2>&1

.PHONY: mutant-$(1)
endef

$(foreach test,$(MUTANT_TESTS),$(eval $(call mutant_run,base-$(test),--base $(test))))
$(foreach run,$(filter-out base-%,$(MUTANT_RUNS)),$(eval $(call mutant_run,$(run),$(run))))

.PHONY: mutants

mutants:
	@rm -rf $(MUTANT_DIR)
	@mkdir -p $(MUTANT_DIR)
	@$(MAKE) --no-print-directory -k $(addprefix mutant-,$(MUTANT_RUNS)) || true
	@$(mutant_rows) | awk -F'\t' \
	  -v baseline=$(MUTANT_DIR)/baseline.tsv -v results=$(MUTANT_DIR)/results.tsv -v waivers=$(MUTANT_WAIVERS) ' \
	  BEGIN { \
	    while ((getline line < baseline) > 0) { split(line, f, "\t"); base[f[5]] = f[6] } \
	    while ((getline line < results) > 0) { split(line, f, "\t"); outcome[f[1]] = f[6]; seconds[f[1]] = f[7] } \
	    while ((getline line < waivers) > 0) { \
	      if (line !~ /^#/ && line !~ /^id\t/ && line != "") { split(line, f, "\t"); waived[f[1]] = f[2]; waiver_count++ } \
	    } \
	    printf "%-4s %-9s %-8s %-17s %-15s %-17s %s\n", "id", "unit", "class", "operator", "test", "outcome", "seconds"; \
	  } \
	  { \
	    id = $$1; test = $$9; result = (id in outcome) ? outcome[id] : "missing"; \
	    if (base[test] != "pass") { result = result " (test fails unmutated)"; verdict = "fail" } \
	    else if (result == "killed" || result == "equivalent") verdict = "pass"; \
	    else if ((result == "survived" || result == "timeout") && (id in waived)) { result = result " (waived)"; verdict = "pass" } \
	    else verdict = "fail"; \
	    if (verdict == "pass") passed++; else failed++; \
	    printf "%-4s %-9s %-8s %-17s %-15s %-17s %s\n", id, $$2, $$8, $$7, test, result, seconds[id]; \
	  } \
	  END { \
	    if (waiver_count > 2) { print "more than two waivers in " waivers; failed++ } \
	    printf "mutants: %d passed, %d failed\n", passed, failed; \
	    exit (failed > 0 || passed == 0) \
	  }'
