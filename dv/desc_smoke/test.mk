DESC_SMOKE_BUILD := $(BUILD_DIR)/desc/smoke

$(DESC_SMOKE_BUILD)/Vdut: $(DESC_DEPS) dv/desc_smoke/smoke_test.cpp
	$(call verilate,$(DESC_SMOKE_BUILD),ctc_desc_harness,$(DESC_SOURCES),dv/desc_smoke/smoke_test.cpp,-I$(abspath dv/desc))

desc-smoke: $(DESC_SMOKE_BUILD)/Vdut
	$(call run_test,desc-smoke,$(DESC_SMOKE_BUILD)/Vdut)

.PHONY: desc-smoke
TEST_TARGETS += desc-smoke
