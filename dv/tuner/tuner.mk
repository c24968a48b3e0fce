# ============================================================================
# tuner.mk : svk_tuner unit tests
# ============================================================================

TUNER_SCENARIOS := exact restart gain sfdr
TUNER_SOURCES   := -f rtl/common/svk_common.f -f rtl/tuner/svk_tuner.f \
                   -f rtl/checkers/svk_tuner_checkers.f dv/tuner/tb_svk_tuner.sv

TESTS += $(addprefix tuner_,$(TUNER_SCENARIOS))

# Build, generate stimulus, simulate every run the scenario lists, compare
define TUNER_TEST
.PHONY: test-tuner_$(1)
test-tuner_$(1): venv
	@set -eo pipefail; dir=$(BUILD)/tuner_$(1); rm -rf $$$$dir; mkdir -p $$$$dir; \
	$(call sim_build,tuner,tb_svk_tuner,$(TUNER_SOURCES)); \
	$(PYTHON) dv/tuner/tuner_test.py generate $(1) $$$$dir; \
	while read -r run_args; do \
	  $(BUILD)/tb/tuner/tb_svk_tuner $(SIM_RUN_ARGS) +verilator+seed+11 $$$$run_args \
	    || { echo "TEST FAILED simulation"; exit 1; }; \
	done < $$$$dir/sim_args; \
	$(PYTHON) dv/tuner/tuner_test.py check $(1) $$$$dir
endef

$(foreach scenario,$(TUNER_SCENARIOS),$(eval $(call TUNER_TEST,$(scenario))))

# Bit-exact run with one carrier and 16-bit input
TESTS += tuner_corners

.PHONY: test-tuner_corners
test-tuner_corners: venv
	@set -eo pipefail; for corner in 1_16; do \
	  carriers=$${corner%_*}; width=$${corner#*_}; dir=$(BUILD)/tuner_corners/$$corner; \
	  rm -rf $$dir; mkdir -p $$dir; \
	  $(call sim_build,tuner_$$corner,tb_svk_tuner,-GNUM_CARRIERS=$$carriers -GINPUT_WIDTH=$$width $(TUNER_SOURCES)); \
	  $(PYTHON) dv/tuner/tuner_test.py generate exact $$dir --carriers $$carriers --input-width $$width; \
	  $(BUILD)/tb/tuner_$$corner/tb_svk_tuner $(SIM_RUN_ARGS) +verilator+seed+13 $$(cat $$dir/sim_args) \
	    || { echo "TEST FAILED simulation"; exit 1; }; \
	  $(PYTHON) dv/tuner/tuner_test.py check exact $$dir --carriers $$carriers --input-width $$width \
	    | sed "s/^TEST PASSED.*/corner $$corner passed/"; \
	  grep -q . $$dir/exact_output.txt; \
	done; echo "TEST PASSED tuner_corners"
