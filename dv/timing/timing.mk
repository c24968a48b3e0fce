# ============================================================================
# timing.mk : svk_timing unit tests
# ============================================================================

TIMING_SOURCES := -f rtl/common/svk_common.f -f rtl/timing/svk_timing.f \
                  -f rtl/checkers/svk_common_checkers.f -f rtl/checkers/svk_timing_checkers.f \
                  dv/timing/svk_timing_tb.sv

# Passes, as vector case and run arguments:
#   mixed: five carriers interleaved (one disabled), restart and reset in mid-traffic,
#          random gaps and back-pressure
#   rate:  one carrier at one sample per three clocks without a stall, then back to back
#   hold:  the mixed case with the output stalled across every restart
TIMING_PASSES := mixed:+gap=1:+stall=30 rate:+gap=3:+nostall rate:+gap=0:+stall=10 \
                 mixed:+gap=1:+stall=30:+hold=16

TESTS += timing_recovery
.PHONY: test-timing_recovery
test-timing_recovery: venv
	@set -eo pipefail; dir=$(BUILD)/timing_recovery; mkdir -p $$dir/mixed $$dir/rate; \
	$(PYTHON) -B dv/timing/timing_vectors.py mixed $$dir/mixed; \
	$(PYTHON) -B dv/timing/timing_vectors.py rate $$dir/rate; \
	$(call sim_build,timing,svk_timing_tb,$(TIMING_SOURCES)); \
	number=0; for pass in $(TIMING_PASSES); do \
	  number=$$((number + 1)); \
	  set -- $${pass//:/ }; case_name=$$1; shift; \
	  $(BUILD)/tb/timing/svk_timing_tb $(SIM_RUN_ARGS) +dir=$$dir/$$case_name "$$@" >$$dir/pass$$number.log 2>&1 || true; \
	  sed -n "/^TEST/!p" $$dir/pass$$number.log | grep -v "^- " | sed "s/^/pass $$number ($$pass): /"; \
	  if ! grep -q "^TEST PASSED" $$dir/pass$$number.log; then \
	    echo "TEST FAILED pass $$number: $$(grep -m1 "^TEST FAILED\|Assertion" $$dir/pass$$number.log)"; \
	    exit 1; \
	  fi; \
	done; echo "TEST PASSED"

# Burst passes, as run arguments on each vector case (scripted and random
# scripts of four burst carriers beside two continuous ones, and the scripted
# ones with every hand-off and abandon beside a sample held at a full input):
# gaps and back-pressure, back to back, and the output stalled across every
# restart
TIMING_BURST_CASES  := scripted random stalled
TIMING_BURST_PASSES := +gap=1:+stall=30 +gap=0:+stall=10 +gap=1:+stall=30:+hold=16

TESTS += timing_burst
.PHONY: test-timing_burst
test-timing_burst: venv
	@set -eo pipefail; dir=$(BUILD)/timing_burst; \
	for case_name in $(TIMING_BURST_CASES); do \
	  mkdir -p $$dir/$$case_name; \
	  $(PYTHON) -B dv/timing/timing_burst_vectors.py $$case_name $$dir/$$case_name; \
	done; \
	$(call sim_build,timing,svk_timing_tb,$(TIMING_SOURCES)); \
	number=0; for case_name in $(TIMING_BURST_CASES); do for pass in $(TIMING_BURST_PASSES); do \
	  number=$$((number + 1)); \
	  set -- $${pass//:/ }; \
	  $(BUILD)/tb/timing/svk_timing_tb $(SIM_RUN_ARGS) +dir=$$dir/$$case_name "$$@" >$$dir/pass$$number.log 2>&1 || true; \
	  sed -n "/^TEST/!p" $$dir/pass$$number.log | grep -v "^- " | sed "s/^/pass $$number ($$case_name:$$pass): /"; \
	  if ! grep -q "^TEST PASSED" $$dir/pass$$number.log; then \
	    echo "TEST FAILED pass $$number: $$(grep -m1 "^TEST FAILED\|Assertion" $$dir/pass$$number.log)"; \
	    exit 1; \
	  fi; \
	done; done; echo "TEST PASSED"
