MEM_PORT_SMOKE_BUILD := $(BUILD_DIR)/xbar/mem_port_smoke
MEM_PORT_SMOKE_CHECKERS := dv/checkers/ctc_fifo_chk.sv dv/checkers/ctc_skid_chk.sv dv/checkers/ctc_dwrr_arb_chk.sv \
  dv/checkers/ctc_mem_port_chk.sv
MEM_PORT_SMOKE_DEPS := rtl/ctc_mem_port.f $(shell cat rtl/ctc_mem_port.f) $(MEM_PORT_SMOKE_CHECKERS) \
  dv/common/harness.h dv/model/results.h dv/common/report.h dv/mem_port_smoke/mem_port_smoke.cpp

$(MEM_PORT_SMOKE_BUILD)/Vdut: $(MEM_PORT_SMOKE_DEPS)
	$(call verilate,$(MEM_PORT_SMOKE_BUILD),ctc_mem_port,-f rtl/ctc_mem_port.f $(MEM_PORT_SMOKE_CHECKERS),dv/mem_port_smoke/mem_port_smoke.cpp,-I$(abspath dv/common))

mem-port-smoke: $(MEM_PORT_SMOKE_BUILD)/Vdut
	$(call run_test,mem-port-smoke,$(MEM_PORT_SMOKE_BUILD)/Vdut)

.PHONY: mem-port-smoke
TEST_TARGETS += mem-port-smoke
