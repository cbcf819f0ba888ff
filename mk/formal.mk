SBY ?= sby
FORMAL_DIR := $(BUILD_DIR)/formal

# sby file and task of every job
FORMAL_JOBS := \
  ctc_mshr_quota:base \
  $(foreach case,0 1 2 3 4 5 6 7,ctc_mshr_quota:step_$(case)) \
  ctc_mshr:visible \
  ctc_mshr:merge \
  ctc_mshr:release \
  ctc_mshr:targets \
  ctc_l2_tag \
  ctc_l1_data \
  ctc_scrubber:safety \
  ctc_scrubber:bound

formal_name = $(subst :,-,$(1))
formal_file = $(word 1,$(subst :, ,$(1))).sby
formal_task = $(word 2,$(subst :, ,$(1)))

# each job leaves its status and wall-clock seconds in one line
define formal_rule
formal-$(call formal_name,$(1)):
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/$(call formal_name,$(1)).result
	@start=$$$$(date +%s); \
	if (cd formal && TMPDIR=/tmp $(SBY) -f -d ../$(FORMAL_DIR)/$(call formal_name,$(1)) \
	    $(call formal_file,$(1)) $(call formal_task,$(1))) > $(FORMAL_DIR)/$(call formal_name,$(1)).log 2>&1; \
	then status=PASS; else status=FAIL; fi; \
	echo "$(call formal_name,$(1)) $$$$status $$$$(($$$$(date +%s) - start))" | tee $(FORMAL_DIR)/$(call formal_name,$(1)).result
.PHONY: formal-$(call formal_name,$(1))
FORMAL_RUNS += formal-$(call formal_name,$(1))
endef

$(foreach job,$(FORMAL_JOBS),$(eval $(call formal_rule,$(job))))

# every job runs, then a job without a PASS line fails the target
formal:
	@$(MAKE) --no-print-directory -k $(FORMAL_RUNS) || true
	@passed=0; failed=0; for job in $(FORMAL_RUNS); do \
	  name=$${job#formal-}; \
	  if grep -qs " PASS " $(FORMAL_DIR)/$$name.result; then passed=$$((passed + 1)); \
	  else echo "failed: $$name"; failed=$$((failed + 1)); fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

.PHONY: formal
