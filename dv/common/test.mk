COMMON_BUILD := $(BUILD_DIR)/common
COMMON_RTL := $(shell cat rtl/ctc_common.f) $(wildcard rtl/common/asap7/*.v)
COMMON_CHECKERS := dv/checkers/ctc_fifo_chk.sv dv/checkers/ctc_skid_chk.sv dv/checkers/ctc_rr_arb_chk.sv
COMMON_DEPS := rtl/ctc_common.f $(COMMON_RTL) $(COMMON_CHECKERS) $(wildcard dv/common/*.h) dv/model/results.h

# name, top, sources and options, C++ source, C++ defines
define common_test
$(COMMON_BUILD)/$(1)/Vdut: $(COMMON_DEPS) $(wildcard dv/common/*_tb.v) dv/common/$(4)
	$$(call verilate,$(COMMON_BUILD)/$(1),$(2),-f rtl/ctc_common.f $(COMMON_CHECKERS) $(3),dv/common/$(4),$(5))

common-$(1): $(COMMON_BUILD)/$(1)/Vdut
	$$(call run_test,common-$(1),$(COMMON_BUILD)/$(1)/Vdut)

.PHONY: common-$(1)
TEST_TARGETS += common-$(1)
endef

$(eval $(call common_test,fifo-d2,ctc_fifo,-GWIDTH=16 -GDEPTH=2 -GCOUNT_W=2,stream_test.cpp,-DDATA_WIDTH=16 -DFIFO_DEPTH=2))
$(eval $(call common_test,fifo-d5,ctc_fifo,-GWIDTH=33 -GDEPTH=5 -GCOUNT_W=3,stream_test.cpp,-DDATA_WIDTH=33 -DFIFO_DEPTH=5))
$(eval $(call common_test,fifo-d8,ctc_fifo,-GWIDTH=64 -GDEPTH=8 -GCOUNT_W=4,stream_test.cpp,-DDATA_WIDTH=64 -DFIFO_DEPTH=8))
$(eval $(call common_test,skid,ctc_skid,-GWIDTH=40,stream_test.cpp,-DDATA_WIDTH=40))
$(eval $(call common_test,rr-arb-n4,ctc_rr_arb,-GN=4 -GIDX_W=2,arb_test.cpp,-DARB_N=4))
$(eval $(call common_test,rr-arb-n5,ctc_rr_arb,-GN=5 -GIDX_W=3,arb_test.cpp,-DARB_N=5))
$(eval $(call common_test,ram-sp,ctc_ram_sp_tb,dv/common/ctc_ram_sp_tb.v,ram_test.cpp,))
$(eval $(call common_test,ram-sp-asap7,ctc_ram_sp_tb,+define+CTC_ASAP7 -f rtl/ctc_asap7_models.f dv/common/ctc_ram_sp_tb.v,ram_test.cpp,))
$(eval $(call common_test,ram-1r1w,ctc_ram_1r1w_tb,dv/common/ctc_ram_1r1w_tb.v,ram_test.cpp,-DRAM_1R1W))
$(eval $(call common_test,ram-1r1w-asap7,ctc_ram_1r1w_tb,+define+CTC_ASAP7 -f rtl/ctc_asap7_models.f dv/common/ctc_ram_1r1w_tb.v,ram_test.cpp,-DRAM_1R1W))
