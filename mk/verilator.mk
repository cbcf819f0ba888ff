VERILATOR_WARNINGS ?= -Wall

VERILATOR_SIM_FLAGS := --cc --exe --build --build-jobs $(VERILATOR_BUILD_JOBS) \
  --assert $(VERILATOR_WARNINGS) --x-assign unique --x-initial unique --prefix Vdut \
  -I$(INCLUDE_DIR)

# An optimization level given with -CFLAGS would also reach the files that Verilator marks
# slow (constructors, initial blocks and the registration of every coverage point), which
# grow threefold with the coverage counters. The level of a build therefore goes to OPT_FAST
# only, and the slow files are compiled without optimization, as Verilator intends.
verilate_opt = -MAKEFLAGS OPT_FAST=$(or $(lastword $(filter -O%,$(1))),-O1) -MAKEFLAGS OPT_SLOW=-O0

# processor seconds of the children of the recipe shell, read from the second line of times
cpu_seconds = awk 'NR == 2 { split($$1, user, /[ms]/); split($$2, kernel, /[ms]/); \
  printf "%d\n", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] }'

# build directory, top module, sources and options, C++ sources, C++ defines
# each build leaves its wall-clock and processor seconds in build.seconds
define verilate
	@mkdir -p $(1)
	@echo "verilate $(1)"
	$(call verilate_setup,$(1),$(2))
	@start=$$(date +%s); \
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(call verilate_extra,$(1),$(2)) --Mdir $(1) --top-module $(2) \
	  $(call verilate_opt,$(5)) $(if $(filter-out -O%,$(5)),-CFLAGS "$(filter-out -O%,$(5))") $(3) $(abspath $(4)) > $(1)/verilate.log 2>&1 || { cat $(1)/verilate.log; exit 1; }; \
	times > $(1)/build.times; \
	echo "$$(( $$(date +%s) - start )) $$($(cpu_seconds) $(1)/build.times)" > $(1)/build.seconds
endef

# result name, command; the last line of the log is the test's own count
# each run leaves its wall-clock and processor seconds in <name>.seconds
define run_test
	@mkdir -p $(RESULTS_DIR)
	@rm -f $(RESULTS_DIR)/$(1).pass
	@start=$$(date +%s); \
	if $(call run_setup,$(1)) $(2) > $(RESULTS_DIR)/$(1).log 2>&1; then status=0; else status=1; fi; \
	times > $(RESULTS_DIR)/$(1).times; \
	echo "$$(( $$(date +%s) - start )) $$($(cpu_seconds) $(RESULTS_DIR)/$(1).times)" > $(RESULTS_DIR)/$(1).seconds; \
	if [ $$status -eq 0 ]; then \
	  touch $(RESULTS_DIR)/$(1).pass; echo "PASS $(1): $$(tail -n 1 $(RESULTS_DIR)/$(1).log)"; \
	else \
	  tail -n 20 $(RESULTS_DIR)/$(1).log; echo "FAIL $(1): see $(RESULTS_DIR)/$(1).log"; exit 1; \
	fi
endef
