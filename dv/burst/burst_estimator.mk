# ============================================================================
# burst_estimator.mk : svk_burst_estimator unit test
# ============================================================================

BURST_ESTIMATOR_SOURCES := -f rtl/common/svk_common.f rtl/burst/svk_burst_pkg.sv \
                           rtl/carrier/svk_carrier_sine.sv rtl/carrier/svk_carrier_rotator.sv \
                           rtl/carrier/svk_carrier_reciprocal.sv -f rtl/burst/svk_burst_estimator.f \
                           -f rtl/checkers/svk_burst_estimator_checkers.f \
                           dv/burst/svk_burst_estimator_tb.sv

# Real bursts, edge vectors and random vectors on sixteen carriers, with gaps and restarts
TESTS += burst_estimator
.PHONY: test-burst_estimator
test-burst_estimator: venv
	mkdir -p $(BUILD)/burst_estimator
	$(PYTHON) -B dv/burst/estimator_model.py $(BUILD)/burst_estimator --bursts 12 --random 200
	$(call sim_build,burst_estimator,svk_burst_estimator_tb,$(BURST_ESTIMATOR_SOURCES))
	$(BUILD)/tb/burst_estimator/svk_burst_estimator_tb $(SIM_RUN_ARGS) +dir=$(BUILD)/burst_estimator \
	  | tee $(BUILD)/burst_estimator/sim.log
	grep -q "^TEST PASSED" $(BUILD)/burst_estimator/sim.log
