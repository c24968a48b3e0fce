# ============================================================================
# carrier.mk : svk_carrier unit tests
# ============================================================================

# Four carriers: pull-in, cycle slip, lock loss and re-acquisition, OQPSK, restart
CARRIER_SOURCES := -f rtl/common/svk_common.f -f rtl/carrier/svk_carrier.f \
                   -f rtl/checkers/svk_common_checkers.f -f rtl/checkers/svk_carrier_checkers.f \
                   dv/carrier/svk_carrier_tb.sv

# Built at the two ends of the soft-width range; the chain test covers the default width
TESTS += carrier_loops
.PHONY: test-carrier_loops
test-carrier_loops: venv
	@set -eo pipefail; for width in 3 5; do \
	  dir=$(BUILD)/carrier_loops/width$$width; \
	  mkdir -p $$dir; \
	  $(PYTHON) -B dv/carrier/carrier_vectors.py $$dir --soft-width $$width | sed "s/^/width $$width: /"; \
	  $(call sim_build,carrier_$$width,svk_carrier_tb,-GSOFT_WIDTH=$$width $(CARRIER_SOURCES)); \
	  number=0; for pass in +stall=30 +spacing=7:+stall=0; do \
	    number=$$((number + 1)); \
	    $(BUILD)/tb/carrier_$$width/svk_carrier_tb $(SIM_RUN_ARGS) +dir=$$dir $${pass//:/ } >$$dir/pass$$number.log 2>&1 || true; \
	    sed -n "/^TEST/!p" $$dir/pass$$number.log | grep -v "^- " | sed "s/^/width $$width pass $$number: /"; \
	    if ! grep -q "^TEST PASSED" $$dir/pass$$number.log; then \
	      echo "TEST FAILED width $$width pass $$number: $$(grep -m1 "^TEST FAILED\|Assertion" $$dir/pass$$number.log)"; \
	      exit 1; \
	    fi; \
	  done; \
	done; echo "TEST PASSED"

CHAIN_SOURCES := -f rtl/common/svk_common.f -f rtl/timing/svk_timing.f -f rtl/carrier/svk_carrier.f \
                 -f rtl/checkers/svk_common_checkers.f -f rtl/checkers/svk_timing_checkers.f \
                 -f rtl/checkers/svk_carrier_checkers.f dv/carrier/svk_chain_tb.sv

TESTS += carrier_chain
.PHONY: test-carrier_chain
test-carrier_chain: venv
	mkdir -p $(BUILD)/carrier_chain
	$(PYTHON) -B dv/carrier/chain_vectors.py $(BUILD)/carrier_chain
	$(call sim_build,chain,svk_chain_tb,$(CHAIN_SOURCES))
	$(BUILD)/tb/chain/svk_chain_tb $(SIM_RUN_ARGS) +dir=$(BUILD)/carrier_chain +stall=20 \
	  | tee $(BUILD)/carrier_chain/sim.log
	grep -q "^TEST PASSED" $(BUILD)/carrier_chain/sim.log

# Burst carriers beside continuous ones, on the wider soft build of carrier_loops
TESTS += carrier_burst
.PHONY: test-carrier_burst
test-carrier_burst: venv
	@set -eo pipefail; dir=$(BUILD)/carrier_burst; mkdir -p $$dir; \
	$(PYTHON) -B dv/carrier/carrier_vectors.py $$dir --burst --soft-width 5; \
	$(call sim_build,carrier_5,svk_carrier_tb,-GSOFT_WIDTH=5 $(CARRIER_SOURCES)); \
	number=0; for pass in +stall=30 +spacing=7:+stall=0; do \
	  number=$$((number + 1)); \
	  $(BUILD)/tb/carrier_5/svk_carrier_tb $(SIM_RUN_ARGS) +dir=$$dir $${pass//:/ } >$$dir/pass$$number.log 2>&1 || true; \
	  sed -n "/^TEST/!p" $$dir/pass$$number.log | grep -v "^- " | sed "s/^/pass $$number: /"; \
	  if ! grep -q "^TEST PASSED" $$dir/pass$$number.log; then \
	    echo "TEST FAILED pass $$number: $$(grep -m1 "^TEST FAILED\|Assertion" $$dir/pass$$number.log)"; \
	    exit 1; \
	  fi; \
	done; echo "TEST PASSED"

# Preloads that arrive while the next item of their carrier waits at a full
# input, on four carriers of every modulation beside a filler carrier
TESTS += carrier_held_preload
.PHONY: test-carrier_held_preload
test-carrier_held_preload: venv
	@set -eo pipefail; dir=$(BUILD)/carrier_held_preload; mkdir -p $$dir; \
	$(PYTHON) -B dv/carrier/carrier_vectors.py $$dir --held --soft-width 5; \
	$(call sim_build,carrier_5,svk_carrier_tb,-GSOFT_WIDTH=5 $(CARRIER_SOURCES)); \
	number=0; for pass in +stall=30 +stall=0; do \
	  number=$$((number + 1)); \
	  $(BUILD)/tb/carrier_5/svk_carrier_tb $(SIM_RUN_ARGS) +dir=$$dir $${pass//:/ } >$$dir/pass$$number.log 2>&1 || true; \
	  sed -n "/^TEST/!p" $$dir/pass$$number.log | grep -v "^- " | sed "s/^/pass $$number: /"; \
	  if ! grep -q "^TEST PASSED" $$dir/pass$$number.log; then \
	    echo "TEST FAILED pass $$number: $$(grep -m1 "^TEST FAILED\|Assertion" $$dir/pass$$number.log)"; \
	    exit 1; \
	  fi; \
	done; echo "TEST PASSED"

# The same vectors with items of one carrier at least seven clocks apart,
# where no item may be held once the output is ready again
TESTS += carrier_held_spacing
.PHONY: test-carrier_held_spacing
test-carrier_held_spacing: venv
	@set -eo pipefail; dir=$(BUILD)/carrier_held_spacing; mkdir -p $$dir; \
	$(PYTHON) -B dv/carrier/carrier_vectors.py $$dir --held --soft-width 5; \
	$(call sim_build,carrier_5,svk_carrier_tb,-GSOFT_WIDTH=5 $(CARRIER_SOURCES)); \
	$(BUILD)/tb/carrier_5/svk_carrier_tb $(SIM_RUN_ARGS) +dir=$$dir +spacing=7 +stall=0 >$$dir/sim.log 2>&1 || true; \
	sed -n "/^TEST/!p" $$dir/sim.log | grep -v "^- "; \
	grep -q "^TEST PASSED" $$dir/sim.log || { echo "TEST FAILED spacing pass: $$(grep -m1 "^TEST FAILED\|Assertion" $$dir/sim.log)"; exit 1; }; \
	echo "TEST PASSED"

# Decision points at the corners of the rails for every modulation, with the
# AGC gain of every decision checked
TESTS += carrier_corners
.PHONY: test-carrier_corners
test-carrier_corners: venv
	@set -eo pipefail; dir=$(BUILD)/carrier_corners; mkdir -p $$dir; \
	$(PYTHON) -B dv/carrier/carrier_vectors.py $$dir --corners --soft-width 5; \
	$(call sim_build,carrier_5,svk_carrier_tb,-GSOFT_WIDTH=5 $(CARRIER_SOURCES)); \
	number=0; for pass in +stall=30 +spacing=7:+stall=0; do \
	  number=$$((number + 1)); \
	  $(BUILD)/tb/carrier_5/svk_carrier_tb $(SIM_RUN_ARGS) +dir=$$dir $${pass//:/ } >$$dir/pass$$number.log 2>&1 || true; \
	  sed -n "/^TEST/!p" $$dir/pass$$number.log | grep -v "^- " | sed "s/^/pass $$number: /"; \
	  if ! grep -q "^TEST PASSED" $$dir/pass$$number.log; then \
	    echo "TEST FAILED pass $$number: $$(grep -m1 "^TEST FAILED\|Assertion" $$dir/pass$$number.log)"; \
	    exit 1; \
	  fi; \
	done; echo "TEST PASSED"

# Fifteen slow 8PSK carriers, with shared and then spread symbol instants,
# beside one fast 8PSK or QPSK carrier, each symbol offered in the clock that
# timing recovery would hand it over, with the output always ready
TESTS += carrier_load
.PHONY: test-carrier_load
test-carrier_load: venv
	@set -eo pipefail; \
	$(call sim_build,carrier_5,svk_carrier_tb,-GSOFT_WIDTH=5 $(CARRIER_SOURCES)); \
	for fast in 8psk qpsk; do \
	  dir=$(BUILD)/carrier_load/$$fast; mkdir -p $$dir; \
	  $(PYTHON) -B dv/carrier/carrier_vectors.py $$dir --load $$fast --soft-width 5 | sed "s/^/$$fast: /"; \
	  $(BUILD)/tb/carrier_5/svk_carrier_tb $(SIM_RUN_ARGS) +dir=$$dir +schedule +stall=0 >$$dir/sim.log 2>&1 || true; \
	  sed -n "/^TEST/!p" $$dir/sim.log | grep -v "^- " | sed "s/^/$$fast: /"; \
	  if ! grep -q "^TEST PASSED" $$dir/sim.log; then \
	    echo "TEST FAILED $$fast: $$(grep -m1 "^TEST FAILED\|Assertion" $$dir/sim.log)"; \
	    exit 1; \
	  fi; \
	done; echo "TEST PASSED"
