# ============================================================================
# burst_detector.mk : svk_burst detector test against the fixed-point model
# ============================================================================

# The estimator takes the reciprocal and rotator of carrier recovery
BURST_DETECTOR_SOURCES := -f rtl/common/svk_common.f -f rtl/carrier/svk_carrier.f -f rtl/burst/svk_burst.f \
                          -f rtl/checkers/svk_common_checkers.f -f rtl/checkers/svk_burst_checkers.f \
                          -f rtl/checkers/svk_burst_estimator_checkers.f dv/burst/svk_burst_detector_tb.sv

# Passes, as load, seed and rounds of bursts a carrier:
#   nominal: six carriers below 0.48 items a clock
#   dense:   the same carriers near one item a clock
BURST_DETECTOR_PASSES := nominal:1:6 dense:2:6 nominal:3:10 dense:5:10

TESTS += burst_detector
.PHONY: test-burst_detector
test-burst_detector: venv
	@set -eo pipefail; dir=$(BUILD)/burst_detector; mkdir -p $$dir; \
	$(call sim_build,burst_detector,svk_burst_detector_tb,$(BURST_DETECTOR_SOURCES)); \
	number=0; for pass in $(BURST_DETECTOR_PASSES); do \
	  number=$$((number + 1)); \
	  set -- $${pass//:/ }; \
	  $(PYTHON) -B dv/burst/detector_model.py $$dir/pass$$number --load $$1 --seed $$2 --rounds $$3 \
	    | sed "s/^/pass $$number ($$pass): /"; \
	  $(BUILD)/tb/burst_detector/svk_burst_detector_tb $(SIM_RUN_ARGS) +dir=$$dir/pass$$number \
	    >$$dir/pass$$number.log 2>&1 || true; \
	  sed -n "/^TEST/!p" $$dir/pass$$number.log | grep -v "^- V\|^- Verilator" | sed "s/^/pass $$number ($$pass): /"; \
	  if ! grep -q "^TEST PASSED" $$dir/pass$$number.log; then \
	    echo "TEST FAILED pass $$number: $$(grep -m1 "^TEST FAILED\|Assertion" $$dir/pass$$number.log)"; \
	    exit 1; \
	  fi; \
	done; echo "TEST PASSED"
