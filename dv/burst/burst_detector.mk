# ============================================================================
# burst_detector.mk : svk_burst detector tests against the fixed-point model
# ============================================================================

# The estimator takes the reciprocal and rotator of carrier recovery
BURST_DETECTOR_SOURCES := -f rtl/common/svk_common.f -f rtl/carrier/svk_carrier.f -f rtl/burst/svk_burst.f \
                          -f rtl/checkers/svk_common_checkers.f -f rtl/checkers/svk_burst_checkers.f \
                          -f rtl/checkers/svk_burst_estimator_checkers.f dv/burst/svk_burst_detector_tb.sv

# Passes of each test, as load, seed and rounds (bursts a carrier, or data
# symbols a carrier for the data load):
#   nominal: six carriers below 0.48 items a clock
#   dense:   the same carriers near one item a clock
#   close:   the same carriers in runs 1 and 2 clocks apart
#   data:    eight BPSK carriers on data, 1,000,000 symbols in all, then bursts
# Every pass but the data one also checks the statistic of every item. On the
# data pass the testbench rearms a carrier 400 clocks after each detection of
# the block, so every false detection is counted.
BURST_DETECTOR_PASSES_burst_detector       := nominal:1:6 dense:2:6 nominal:3:10 dense:5:10
BURST_DETECTOR_PASSES_burst_detector_close := close:7:6 close:8:10
BURST_DETECTOR_PASSES_burst_detector_data  := data:21:125000

BURST_DETECTOR_TESTS := burst_detector burst_detector_close burst_detector_data

TESTS += $(BURST_DETECTOR_TESTS)
.PHONY: $(addprefix test-,$(BURST_DETECTOR_TESTS))
$(addprefix test-,$(BURST_DETECTOR_TESTS)): test-%: venv
	@set -eo pipefail; dir=$(BUILD)/$*; mkdir -p $$dir; \
	$(call sim_build,burst_detector,svk_burst_detector_tb,$(BURST_DETECTOR_SOURCES)); \
	number=0; for pass in $(BURST_DETECTOR_PASSES_$*); do \
	  number=$$((number + 1)); \
	  set -- $${pass//:/ }; \
	  options=+statistics; if [ $$1 = data ]; then options=+rearm=400; fi; \
	  $(PYTHON) -B dv/burst/detector_model.py $$dir/pass$$number --load $$1 --seed $$2 --rounds $$3 \
	    | sed "s/^/pass $$number ($$pass): /"; \
	  $(BUILD)/tb/burst_detector/svk_burst_detector_tb $(SIM_RUN_ARGS) +dir=$$dir/pass$$number $$options \
	    >$$dir/pass$$number.log 2>&1 || true; \
	  sed -n "/^TEST/!p" $$dir/pass$$number.log | grep -v "^- V\|^- Verilator" | sed "s/^/pass $$number ($$pass): /"; \
	  if ! grep -q "^TEST PASSED" $$dir/pass$$number.log; then \
	    echo "TEST FAILED pass $$number: $$(grep -m1 "^TEST FAILED\|Assertion" $$dir/pass$$number.log)"; \
	    exit 1; \
	  fi; \
	done; echo "TEST PASSED"
