L2_BUILD := $(BUILD_DIR)/l2
L2_CHECKERS := dv/checkers/ctc_l2_tag_chk.sv dv/checkers/ctc_l2_sweep_chk.sv dv/checkers/ctc_mshr_chk.sv \
  dv/checkers/ctc_mem_port_chk.sv dv/checkers/ctc_dwrr_arb_chk.sv dv/checkers/ctc_fifo_chk.sv dv/checkers/ctc_skid_chk.sv \
  dv/checkers/ctc_rr_arb_chk.sv dv/checkers/ctc_meta_cache_chk.sv dv/checkers/ctc_decomp_chk.sv \
  dv/checkers/ctc_init_walk_chk.sv dv/checkers/ctc_l2_xlate_chk.sv
L2_SOURCES := dv/l2/slice_test.cpp dv/l2/slice_env.cpp dv/l2/tile_codec.cpp dv/model/axi_mem.cpp dv/model/mem_image.cpp
L2_DEPS := rtl/ctc_l2_slice.f $(shell cat rtl/ctc_l2_slice.f) rtl/include/ctc_defs.vh $(L2_CHECKERS) $(L2_SOURCES) \
  $(wildcard dv/l2/*.h) dv/model/axi_mem.h dv/model/mem_image.h dv/model/results.h $(wildcard dv/common/*.h)

$(L2_BUILD)/Vdut: $(L2_DEPS)
	$(call verilate,$(L2_BUILD),ctc_l2_slice,-f rtl/ctc_l2_slice.f $(L2_CHECKERS),$(L2_SOURCES),-O2 -I$(abspath dv/common) -I$(abspath dv/model))

test-l2: $(L2_BUILD)/Vdut
	$(call run_test,test-l2,$(L2_BUILD)/Vdut --known dv/known_failures.txt)

.PHONY: test-l2
TEST_TARGETS += test-l2
