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
	@set -eo pipefail; \
	$(call sim_build,burst_estimator,svk_burst_estimator_tb,$(BURST_ESTIMATOR_SOURCES)); \
	for pass in "11 12 200" "29 20 1000"; do \
	  set -- $$pass; \
	  dir=$(BUILD)/burst_estimator/seed$$1; \
	  mkdir -p $$dir; \
	  $(PYTHON) -B dv/burst/estimator_model.py $$dir --seed $$1 --bursts $$2 --random $$3 | sed "s/^/seed $$1: /"; \
	  $(BUILD)/tb/burst_estimator/svk_burst_estimator_tb $(SIM_RUN_ARGS) +dir=$$dir >$$dir/sim.log 2>&1 || true; \
	  grep -v "^- " $$dir/sim.log | sed "s/^/seed $$1: /"; \
	  if ! grep -q "^TEST PASSED" $$dir/sim.log; then \
	    echo "TEST FAILED seed $$1: $$(grep -m1 "^TEST FAILED\|Assertion" $$dir/sim.log)"; \
	    exit 1; \
	  fi; \
	done; echo "TEST PASSED"
