# ============================================================================
# engine.mk : filter engine unit tests
# ============================================================================

ENGINE_SOURCES := -f rtl/common/svk_common.f -f rtl/engine/svk_filter_engine.f \
                  -f rtl/checkers/svk_common_checkers.f -f rtl/checkers/svk_engine_checkers.f \
                  dv/engine/tb_svk_filter_engine.sv
ENGINE_TESTS   := engine_filters engine_control engine_small engine_rate

# the small build has two carriers on lane 0 and one on lane 1
ENGINE_FLAGS_engine_small := -GNUM_CARRIERS=3
ENGINE_BUILD_engine_small := _3

# Generate the scenarios, build, run each scenario
define ENGINE_TEST
TESTS += $(1)
.PHONY: test-$(1)
test-$(1): venv
	rm -rf $(BUILD)/$(1)
	mkdir -p $(BUILD)/$(1)
	$(PYTHON) dv/engine/engine_gen.py $(or $(ENGINE_CASE_$(1)),dv/tests/cases/$(1).txt) $(BUILD)/$(1)/cases || \
	  { echo "TEST FAILED $(1): stimulus generation"; exit 1; }
	$(call sim_build,engine$(ENGINE_BUILD_$(1)),tb_svk_filter_engine,$(ENGINE_FLAGS_$(1)) $(ENGINE_SOURCES))
	@for scenario in $$$$(cat $(BUILD)/$(1)/cases/scenarios.txt); do \
	  $(BUILD)/tb/engine$(ENGINE_BUILD_$(1))/tb_svk_filter_engine $(SIM_RUN_ARGS) +dir=$(BUILD)/$(1)/cases/$$$$scenario || \
	    { echo "TEST FAILED $(1): scenario $$$$scenario"; exit 1; }; \
	done
	@echo "TEST PASSED $(1)"
endef

$(foreach test,$(ENGINE_TESTS),$(eval $(call ENGINE_TEST,$(test))))
