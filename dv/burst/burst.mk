# ============================================================================
# burst.mk : svk_burst model check and unit tests
# ============================================================================

BURST_SOURCES := -f rtl/common/svk_common.f -f rtl/carrier/svk_carrier.f -f rtl/burst/svk_burst.f \
                 -f rtl/checkers/svk_common_checkers.f \
                 $(addprefix -f ,$(wildcard rtl/checkers/svk_burst_checkers.f rtl/checkers/svk_burst_estimator_checkers.f)) \
                 dv/burst/svk_burst_tb.sv

# Scenario of each test, with the options of burst_vectors.py
BURST_SCENARIO_burst_estimators         := estimators
BURST_SCENARIO_burst_detect_sweep       := sweep --bursts 10000 --seed 3
BURST_SCENARIO_burst_false              := false --symbols 2000000 --seed 4
BURST_SCENARIO_burst_latency            := latency --bursts 24 --seed 5
BURST_SCENARIO_burst_corners            := corners --seed 6
BURST_SCENARIO_burst_queue              := queue --bursts 20 --seed 7
BURST_SCENARIO_burst_edge               := edge --bursts 20 --seed 8
BURST_SCENARIO_burst_reset              := reset --bursts 24 --seed 9

BURST_TESTS := burst_estimators burst_detect_sweep burst_false burst_latency burst_corners burst_queue burst_edge burst_reset

TESTS += model_burst_fixed $(BURST_TESTS)

.PHONY: test-model_burst_fixed $(addprefix test-,$(BURST_TESTS))

test-model_burst_fixed: venv
	mkdir -p $(BUILD)/model_burst_fixed
	cd dv/model && $(abspath $(PYTHON)) -B svk_burst_fixed.py

# ----------------------------------------------------------------------------
# Vectors, simulation and verdict, all in $(BUILD)/<name>
# ----------------------------------------------------------------------------
# The verdict reads the record that the testbench writes, so a simulation
# that stops early fails on its missing end line.
$(addprefix test-,$(BURST_TESTS)): test-%: venv
	@set -eo pipefail; dir=$(BUILD)/$*; rm -rf $$dir; mkdir -p $$dir; \
	start=$$(date +%s); \
	$(PYTHON) -B dv/burst/burst_vectors.py $(BURST_SCENARIO_$*) $$dir; \
	$(call sim_build,burst,svk_burst_tb,$(BURST_SOURCES)); \
	clocks=$$($(PYTHON) -c "import json; print(json.load(open('$$dir/expected.json'))['clocks'])"); \
	simulation=$$(date +%s); \
	$(BUILD)/tb/burst/svk_burst_tb $(SIM_RUN_ARGS) +dir=$$dir +clocks=$$clocks > $$dir/sim.log 2>&1 || true; \
	grep -v "^- " $$dir/sim.log | tail -n 5; \
	echo "simulation $$(( $$(date +%s) - simulation )) s, test $$(( $$(date +%s) - start )) s"; \
	if grep -q "TEST FAILED\|Assertion\|%Error" $$dir/sim.log; then echo "TEST FAILED $* in simulation"; exit 1; fi; \
	$(PYTHON) -B dv/burst/burst_verdict.py $$dir $*
