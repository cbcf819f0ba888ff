DESC_BUILD := $(BUILD_DIR)/desc
DESC_RTL := rtl/common/ctc_fifo.v rtl/common/ctc_rr_arb.v rtl/common/ctc_ram_sp.v rtl/common/ctc_init_walk.v \
  rtl/desc/ctc_desc_table.v rtl/ctrl/ctc_ctrl_regs.v rtl/ctrl/ctc_ctrl_stats.v rtl/ctrl/ctc_ctrl.v
DESC_CHECKERS := dv/checkers/ctc_fifo_chk.sv dv/checkers/ctc_rr_arb_chk.sv \
  dv/checkers/ctc_desc_table_chk.sv dv/checkers/ctc_ctrl_chk.sv dv/checkers/ctc_init_walk_chk.sv
DESC_SOURCES := $(DESC_RTL) dv/desc/ctc_desc_harness.v $(DESC_CHECKERS)
DESC_DEPS := $(DESC_SOURCES) $(INCLUDE_DIR)/ctc_defs.vh dv/desc/desc_bench.h dv/desc/desc_env.h

# the unit test presets statistics counters through public signals
$(DESC_BUILD)/unit/Vdut: $(DESC_DEPS) dv/desc/desc_test.cpp sw/ctc_regs.h
	$(call verilate,$(DESC_BUILD)/unit,ctc_desc_harness,--public-flat-rw $(DESC_SOURCES),dv/desc/desc_test.cpp,-I$(abspath dv/desc) -I$(abspath sw))

desc-unit: $(DESC_BUILD)/unit/Vdut
	$(call run_test,desc-unit,$(DESC_BUILD)/unit/Vdut)

# reduced build with four contexts
$(DESC_BUILD)/ctx4/Vdut: $(DESC_DEPS) dv/desc/desc_reduced_test.cpp
	$(call verilate,$(DESC_BUILD)/ctx4,ctc_desc_harness,-GNUM_CTX=4 $(DESC_SOURCES),dv/desc/desc_reduced_test.cpp,-I$(abspath dv/desc) -DDESC_NUM_CTX=4)

desc-unit-ctx4: $(DESC_BUILD)/ctx4/Vdut
	$(call run_test,desc-unit-ctx4,$(DESC_BUILD)/ctx4/Vdut)

.PHONY: desc-unit desc-unit-ctx4
TEST_TARGETS += desc-unit desc-unit-ctx4
