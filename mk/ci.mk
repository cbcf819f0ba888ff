CI_DIR := $(BUILD_DIR)/ci

# The targets of the test command run side by side under one job server, each into its own
# log. The test runs start first, because the top-level model is the longest pole, and
# coverage waits for them so that it reports on their counts.
CI_TARGETS := test mutants formal lint elab coverage

define ci_rule
ci-$(1):
	@mkdir -p $(CI_DIR)
	@rm -f $(CI_DIR)/$(1).status
	+@start=$$$$(date +%s); \
	$(MAKE) --no-print-directory $(1) > $(CI_DIR)/$(1).log 2>&1; status=$$$$?; \
	echo "$$$$status $$$$(($$$$(date +%s) - start))" > $(CI_DIR)/$(1).status; \
	echo "make $(1): exit $$$$status after $$$$(($$$$(date +%s) - start)) s"
.PHONY: ci-$(1)
endef

$(foreach target,$(CI_TARGETS),$(eval $(call ci_rule,$(target))))

ci-coverage: ci-test

# every log is shown in the order of the test command, then each target counts once
ci: $(addprefix ci-,$(CI_TARGETS))
	@passed=0; failed=0; \
	for target in lint elab test mutants coverage formal; do \
	  echo "==> make $$target"; cat $(CI_DIR)/$$target.log; \
	  if [ "$$(cut -d' ' -f1 $(CI_DIR)/$$target.status 2> /dev/null)" = 0 ]; then passed=$$((passed + 1)); \
	  else echo "make $$target failed" >&2; failed=$$((failed + 1)); fi; \
	done; \
	echo "longest builds and runs (wall-clock s, processor s):"; \
	find $(BUILD_DIR) \( -name build.seconds -o -path '*/results/*.seconds' \) -exec sh -c 'echo "$$(cat "$$1") $$1"' sh {} \; \
	  | sort -k2,2nr | head -n 20; \
	for target in lint elab test mutants coverage formal; do \
	  echo "make $$target: $$(cut -d' ' -f2 $(CI_DIR)/$$target.status 2> /dev/null) s"; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

.PHONY: ci
