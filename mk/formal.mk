SBY ?= sby
FORMAL_DIR := $(BUILD_DIR)/formal

# sby file and task of every job that CI runs, longest first so that a small -j packs well
FORMAL_JOBS := \
  ctc_l1_data \
  ctc_mshr:targets \
  ctc_l2_xlate:safety \
  ctc_scrubber:bound \
  ctc_l2_xlate:reach \
  ctc_l2_tag \
  ctc_mshr:pool \
  ctc_mshr:merge \
  ctc_mshr:visible \
  ctc_scrubber:safety \
  ctc_mshr:release \
  ctc_l2_xlate:merge \
  ctc_mshr_quota

formal_name = $(subst :,-,$(1))
formal_file = $(word 1,$(subst :, ,$(1))).sby
formal_task = $(word 2,$(subst :, ,$(1)))

# Each job leaves its status and wall-clock seconds in one line. The recipe is marked
# recursive so that sby takes a job slot from make for every solver it starts, and -j
# bounds the solvers of all jobs together.
define formal_rule
formal-$(call formal_name,$(1)):
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/$(call formal_name,$(1)).result
	+@start=$$$$(date +%s); \
	if (cd formal && TMPDIR=/tmp $(SBY) -f -d ../$(FORMAL_DIR)/$(call formal_name,$(1)) \
	    $(call formal_file,$(1)) $(call formal_task,$(1))) > $(FORMAL_DIR)/$(call formal_name,$(1)).log 2>&1; \
	then status=PASS; else status=FAIL; fi; \
	echo "$(call formal_name,$(1)) $$$$status $$$$(($$$$(date +%s) - start))" | tee $(FORMAL_DIR)/$(call formal_name,$(1)).result
.PHONY: formal-$(call formal_name,$(1))
endef

$(foreach job,$(FORMAL_JOBS),$(eval $(call formal_rule,$(job))))

FORMAL_RUNS := $(foreach job,$(FORMAL_JOBS),formal-$(call formal_name,$(job)))

# every job runs, then a job without a PASS line fails the target
define formal_summary
	@$(MAKE) --no-print-directory -k $(1) || true
	@passed=0; failed=0; for job in $(1); do \
	  name=$${job#formal-}; \
	  if grep -qs " PASS " $(FORMAL_DIR)/$$name.result; then passed=$$((passed + 1)); \
	  else echo "failed: $$name"; failed=$$((failed + 1)); fi; \
	done; \
	echo "$(2): $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
endef

formal:
	$(call formal_summary,$(FORMAL_RUNS),formal)

.PHONY: formal
