META_CACHE_SMOKE_BUILD := $(BUILD_DIR)/meta_cache/smoke
META_CACHE_SMOKE_DEPS := rtl/ctc_meta_cache.f $(shell cat rtl/ctc_meta_cache.f) rtl/include/ctc_defs.vh \
  dv/checkers/ctc_meta_cache_chk.sv dv/checkers/ctc_init_walk_chk.sv dv/meta_cache_smoke/meta_cache_smoke.cpp dv/common/harness.h dv/model/results.h \
  dv/common/packets.h dv/common/report.h

$(META_CACHE_SMOKE_BUILD)/Vdut: $(META_CACHE_SMOKE_DEPS)
	$(call verilate,$(META_CACHE_SMOKE_BUILD),ctc_meta_cache,-f rtl/ctc_meta_cache.f dv/checkers/ctc_meta_cache_chk.sv dv/checkers/ctc_init_walk_chk.sv,dv/meta_cache_smoke/meta_cache_smoke.cpp,)

meta-cache-smoke: $(META_CACHE_SMOKE_BUILD)/Vdut
	$(call run_test,meta-cache-smoke,$(META_CACHE_SMOKE_BUILD)/Vdut --known dv/known_failures.txt)

.PHONY: meta-cache-smoke
TEST_TARGETS += meta-cache-smoke

$(META_CACHE_SMOKE_BUILD)-asap7/Vdut: $(META_CACHE_SMOKE_DEPS) rtl/ctc_asap7_models.f
	$(call verilate,$(META_CACHE_SMOKE_BUILD)-asap7,ctc_meta_cache,+define+CTC_ASAP7 -f rtl/ctc_asap7_models.f -f rtl/ctc_meta_cache.f dv/checkers/ctc_meta_cache_chk.sv dv/checkers/ctc_init_walk_chk.sv,dv/meta_cache_smoke/meta_cache_smoke.cpp,)

meta-cache-smoke-asap7: $(META_CACHE_SMOKE_BUILD)-asap7/Vdut
	$(call run_test,meta-cache-smoke-asap7,$(META_CACHE_SMOKE_BUILD)-asap7/Vdut --known dv/known_failures.txt)

.PHONY: meta-cache-smoke-asap7
TEST_TARGETS += meta-cache-smoke-asap7
