REGRESS_DIR := $(BUILD_DIR)/regress
REGRESS_SEEDS := 1001 1002 1003 1004 1005 1006 1007 1008 1009 1010 \
  1011 1012 1013 1014 1015 1016 1017 1018 1019 1020

# top-level runs whose stimulus is drawn from the seed
REGRESS_TOP_TESTS := random random-compressed upscaler upscaler-compressed errors reset versions \
  wrap-traffic version-race partition-rewrite partition-burst stats-exact compression-errors \
  xlate-mixed xlate-faults xlate-walk-error xlate-invalidate xlate-settings xlate-reset

# random tests of the translation unit, all run by one job per seed
REGRESS_XLATE_TESTS := xlate-random-plain xlate-random-errors xlate-random-inval xlate-random-reset \
  xlate-random-hits xlate-random-thrash xlate-random-stalls

# A failure at a regression seed is listed in dv/known_failures.txt as name@seed. Each run reads
# a list of its own seed with the suffix removed, so the names of the base runs never apply.
$(REGRESS_DIR)/known-%.txt: dv/known_failures.txt
	@mkdir -p $(REGRESS_DIR)
	@sed -n 's/^\([^ @]*\)@$*[[:space:]]/\1 /p' $< > $@

# Every job is stopped after REGRESS_TIMEOUT seconds of wall clock, behind the cycle watchdog of
# the testbenches, which does not see a model that stops advancing. The longest job, one seed
# of top-partition-rewrite, took 13 minutes on a loaded machine, so the limit is three times that.
REGRESS_TIMEOUT ?= 2400

# job name, binary, arguments before the seed, arguments after it
define regress_job
regress-$(1): $(2) $(REGRESS_DIR)/known-$(4).txt
	@mkdir -p $(REGRESS_DIR)
	@rm -f $(REGRESS_DIR)/$(1).pass $(REGRESS_DIR)/$(1).timeout
	@start=$$$$(date +%s); \
	timeout --kill-after=30 $(REGRESS_TIMEOUT) $(2) $(3) --seed $(4) $(5) > $(REGRESS_DIR)/$(1).log 2>&1; \
	status=$$$$?; seconds=$$$$(( $$$$(date +%s) - start )); echo $$$$seconds > $(REGRESS_DIR)/$(1).seconds; \
	if [ $$$$status -eq 0 ]; then \
	  touch $(REGRESS_DIR)/$(1).pass; echo "PASS regress-$(1)"; \
	elif [ $$$$status -eq 124 ] || { [ $$$$status -eq 137 ] && [ $$$$seconds -ge $(REGRESS_TIMEOUT) ]; }; then \
	  echo $$$$seconds > $(REGRESS_DIR)/$(1).timeout; \
	  echo "TIMEOUT regress-$(1): stopped after $$$$seconds s, see $(REGRESS_DIR)/$(1).log"; exit 1; \
	else echo "FAIL regress-$(1): see $(REGRESS_DIR)/$(1).log"; exit 1; fi

.PHONY: regress-$(1)
REGRESS_JOBS += regress-$(1)
endef

REGRESS_JOBS :=
$(foreach seed,$(REGRESS_SEEDS),\
  $(eval $(call regress_job,l1-$(seed),$(BUILD_DIR)/l1/Vdut,,$(seed),--known-failures $(REGRESS_DIR)/known-$(seed).txt))\
  $(eval $(call regress_job,l2-$(seed),$(BUILD_DIR)/l2/Vdut,,$(seed),--known $(REGRESS_DIR)/known-$(seed).txt))\
  $(eval $(call regress_job,decomp-$(seed),$(BUILD_DIR)/decomp/Vdut,,$(seed),--known $(REGRESS_DIR)/known-$(seed).txt))\
  $(eval $(call regress_job,xlate-$(seed),$(BUILD_DIR)/xlate/Vdut,$(REGRESS_XLATE_TESTS),$(seed),--known $(REGRESS_DIR)/known-$(seed).txt))\
  $(foreach size,small shipped,\
    $(eval $(call regress_job,scrub-$(size)-$(seed),$(BUILD_DIR)/scrub/$(size)/Vdut,,$(seed),--known $(REGRESS_DIR)/known-$(seed).txt)))\
  $(foreach test,$(REGRESS_TOP_TESTS),\
    $(eval $(call regress_job,top-$(test)-$(seed),$(BUILD_DIR)/top/Vdut,--test $(test),$(seed),--name top-$(test) --known $(REGRESS_DIR)/known-$(seed).txt))))

# Every job runs even after a failure. The count takes the result line of every test from the
# logs, and a job without its closing count line has not finished, so it fails.
regress:
	@rm -rf $(REGRESS_DIR)
	@$(MAKE) --no-print-directory -k $(REGRESS_JOBS) || true
	@$(MAKE) --no-print-directory regress-summary

# The count of a run made job by job. A job that was stopped at REGRESS_TIMEOUT is reported as
# timed out and a job without a log as not run, and both fail the count like an unfinished one.
regress_unfinished := ^(unfinished|not run|timed out)

regress-summary:
	@mkdir -p $(REGRESS_DIR); cd $(REGRESS_DIR) || exit 1; status=0; \
	for job in $(patsubst regress-%,%,$(REGRESS_JOBS)); do \
	  seed=$${job##*-}; \
	  if [ ! -f $$job.log ]; then echo "not run $$job"; status=1; continue; fi; \
	  if [ -f $$job.timeout ]; then echo "timed out $$job after $$(cat $$job.timeout) s"; status=1; continue; fi; \
	  if ! grep -Eq '^[0-9]+ passed, [0-9]+ failed$$' $$job.log; then \
	    echo "unfinished $$job"; status=1; continue; \
	  fi; \
	  sed -n -E "s/^(PASS|FAIL|KNOWN FAILURE|UNEXPECTED PASS) ([^ :]+).*/\1|\2@$$seed/p" $$job.log; \
	  [ -f $$job.pass ] || status=1; \
	done > outcomes.txt; \
	awk -F'|' '/$(regress_unfinished)/ { next } \
	  { split($$2, parts, "@"); name = parts[1]; runs[name]++; \
	    if ($$1 == "PASS") passed[name]++; \
	    else if ($$1 == "KNOWN FAILURE") known[name]++; \
	    else { failed[name]++; failures = failures " " $$2 } } \
	  END { printf "%-36s %5s %6s %5s %6s\n", "test", "runs", "passed", "known", "failed"; \
	    for (name in runs) printf "%-36s %5d %6d %5d %6d\n", name, runs[name], passed[name], known[name], failed[name] | "sort"; \
	    close("sort"); \
	    if (failures != "") print "failed:" failures }' outcomes.txt > summary.txt; \
	grep -E '$(regress_unfinished)' outcomes.txt >> summary.txt; \
	cat summary.txt; \
	tests=$$(awk -F'|' '!/$(regress_unfinished)/ { split($$2, parts, "@"); print parts[1] }' outcomes.txt | sort -u | wc -l); \
	runs=$$(grep -Evc '$(regress_unfinished)' outcomes.txt); \
	timeouts=$$(grep -c '^timed out' outcomes.txt); \
	missing=$$(grep -Ec '^(unfinished|not run)' outcomes.txt); \
	echo "regress: $$runs runs of $$tests tests at $(words $(REGRESS_SEEDS)) seeds, $$timeouts of $(words $(REGRESS_JOBS)) jobs timed out, $$missing not run or unfinished"; \
	exit $$status

.PHONY: regress regress-summary
