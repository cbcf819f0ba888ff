VERILATOR_WARNINGS ?= -Wall

VERILATOR_SIM_FLAGS := --cc --exe --build-jobs $(VERILATOR_BUILD_JOBS) --output-groups $(VERILATOR_BUILD_JOBS) \
  --assert $(VERILATOR_WARNINGS) --x-assign unique --x-initial unique --prefix Vdut \
  -I$(INCLUDE_DIR)

# An optimization level given with -CFLAGS would also reach the files that Verilator marks
# slow (constructors, initial blocks and the registration of every coverage point), which
# grow threefold with the coverage counters. The level of a build therefore goes to OPT_FAST
# only, and the slow files are compiled without optimization, as Verilator intends.
verilate_opt = OPT_FAST=$(or $(lastword $(filter -O%,$(1))),-O1) OPT_SLOW=-O0

# The Verilator runtime library takes about half of the processor time of a small build and
# is the same in every build, so it is compiled once per setting of VM_COVERAGE and copied
# into each build directory between verilation and the C++ build, where make finds it newer
# than the generated makefile. Mutant copies find the library of the tree that started them
# through the environment.
VERILATOR_INCLUDE := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2> /dev/null)/include
VERILATED_LIB ?= $(abspath $(BUILD_DIR))/verilated
export VERILATED_LIB
VERILATED_UNITS := verilated verilated_cov verilated_dpi verilated_threads verilated_covergroup
VERILATED_FLAGS = -Os -I$(VERILATOR_INCLUDE) -I$(VERILATOR_INCLUDE)/vltstd -DVERILATOR=1 \
  -DVM_COVERAGE=$(if $(filter 1,$(CTC_COVERAGE)),1,0) -DVM_SC=0 -DVM_TIMING=0 -DVM_TRACE=0 -DVM_TRACE_FST=0 \
  -DVM_TRACE_VCD=0 -DVM_TRACE_SAIF=0 -DVM_VPI=0 -faligned-new -fcf-protection=none
verilated_dir = $(VERILATED_LIB)/coverage-$(if $(filter 1,$(CTC_COVERAGE)),1,0)

$(VERILATED_LIB)/coverage-%/done: $(addprefix $(VERILATOR_INCLUDE)/,$(addsuffix .cpp,$(VERILATED_UNITS)))
	@mkdir -p $(@D)
	@for unit in $(VERILATED_UNITS); do \
	  $(CXX) $(VERILATED_FLAGS) -c -o $(@D)/$$unit.o.$$$$ $(VERILATOR_INCLUDE)/$$unit.cpp && \
	  mv $(@D)/$$unit.o.$$$$ $(@D)/$$unit.o || exit 1; \
	done
	@touch $@

# processor seconds of the children of the recipe shell, read from the second line of times
cpu_seconds = awk 'NR == 2 { split($$1, user, /[ms]/); split($$2, kernel, /[ms]/); \
  printf "%d\n", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] }'

# Under a parallel make the C++ build of a model takes its compile jobs from the job server,
# so that make -jN never runs more than N compilers. A build of one job stays at -j1. The
# recipe is not marked recursive, so that make -n does not run Verilator. GNU make 4.4 hands
# its job server to every child, and an older make leaves such a build at one compile job.
verilate_jobs = $(if $(and $(filter-out 1,$(VERILATOR_BUILD_JOBS)),$(findstring --jobserver-auth,$(MAKEFLAGS))),,-j$(VERILATOR_BUILD_JOBS))

# further settings for the generated makefile of every build, for example
# VM_PARALLEL_BUILDS=0 to compile the model as one file
VERILATOR_MAKE_FLAGS ?=

# build directory, top module, sources and options, C++ sources, C++ defines
# each build leaves its wall-clock and processor seconds in build.seconds
define verilate
	@mkdir -p $(1)
	@echo "verilate $(1)"
	$(call verilate_setup,$(1),$(2))
	@flock $(VERILATED_LIB).lock $(MAKE) --no-print-directory $(verilated_dir)/done
	@start=$$(date +%s); \
	{ $(VERILATOR) $(VERILATOR_SIM_FLAGS) $(call verilate_extra,$(1),$(2)) --Mdir $(1) --top-module $(2) \
	    $(if $(filter-out -O%,$(5)),-CFLAGS "$(filter-out -O%,$(5))") $(3) $(abspath $(4)) && \
	  cp $(verilated_dir)/*.o $(1)/ && \
	  $(MAKE) -C $(1) -f Vdut.mk $(verilate_jobs) $(call verilate_opt,$(5)) $(VERILATOR_MAKE_FLAGS); } > $(1)/verilate.log 2>&1 || { cat $(1)/verilate.log; exit 1; }; \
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
