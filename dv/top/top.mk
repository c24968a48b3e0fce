# ============================================================================
# top.mk : reference model self-check and top-level tests
# ============================================================================

TOP_MODEL_DIR := dv/model
TOP_CASE_DIR  := dv/tests/cases
TOP_TB_SRC    := dv/top/svk_top_scoreboard_pkg.sv \
                 dv/top/svk_top_apb_checker.sv \
                 dv/top/svk_top_axis_checker.sv \
                 dv/top/svk_top_acq_monitor.sv \
                 dv/top/svk_top_hold_monitor.sv \
                 dv/top/svk_top_tb.sv

# Build configuration of each test, NUM_CARRIERS_INPUT_WIDTH_SOFT_WIDTH.
# Every test of one configuration shares one testbench build.
TOP_TESTS     := top_qpsk_basic top_reset top_mer top_identical top_oqpsk_45 top_reprogram \
                 top_slip top_restarts top_iq_swap top_fades \
                 top_carrier_timeout top_sixteen top_rate_extremes top_irq \
                 top_corner_1_12_3 top_corner_2_16_5 top_corner_5_12_5 \
                 top_rolloff_020 top_integer_sps top_fold top_oqpsk_phases \
                 top_slip_random top_slip_random_oqpsk top_determinism top_acq_single \
                 top_acq_stale top_lock_fsm top_oqpsk_turns top_oqpsk_low_esn0 \
                 top_8psk_mer top_8psk_rates top_8psk_fold top_8psk_steps \
                 top_8psk_tie_start top_8psk_reprogram top_8psk_sixteen top_8psk_minus90 \
                 top_corner_1_12_3_8psk top_corner_2_16_5_8psk top_sixteen_reprogram \
                 top_burst_basic top_burst_rates top_burst_back_to_back top_burst_levels \
                 top_burst_40m top_burst_offsets top_burst_wrong_tail top_burst_restart \
                 top_burst_first top_burst_switch top_burst_sixteen top_burst_handoff \
                 top_burst_bpsk_data top_burst_bpsk_data_1_12_3 top_burst_bpsk_data_2_16_5 \
                 top_burst_spacing top_burst_spacing_sixteen \
                 top_framer_low_hits top_framer_low_hits_1_12_3 top_framer_low_hits_2_16_5 \
                 top_8psk_map_timeout_1_12_3 top_8psk_map_timeout_2_16_5 \
                 top_8psk_load top_8psk_load_random top_burst_8psk_load \
                 top_8psk_false_lock_1_12_3
# top_burst_handoff_long holds the hand-off target's 1,000 bursts of 16 packets
# per carrier, about 219,000,000 samples, and top_burst_handoff runs a few of them
TOP_LONG      := top_rate_extremes_long top_burst_handoff_long
# Long cases that measure no target, and cases that add little coverage to the
# rest of make test, run outside make test so that CI fits two cores. Every
# case that measures a target of the requirements, or one of their special
# cases, stays in make test. make test-extended runs the others and the unit
# tests of TESTS_EXTENDED side by side with the known-failure list.
TOP_EXTENDED  := top_rate_extremes top_slip_random top_slip_random_oqpsk top_determinism \
                 top_oqpsk_low_esn0 top_8psk_steps top_8psk_sixteen top_oqpsk_turns \
                 top_lock_fsm top_fades top_oqpsk_phases top_acq_single top_restarts \
                 top_iq_swap top_8psk_tie_start top_irq
TOP_CI        := $(filter-out $(TOP_EXTENDED),$(TOP_TESTS))
TOP_PAIRED    := top_determinism
TOP_DEFAULT   := 16_14_4
top_corner_1_12_3_CONFIG           := 1_12_3
top_corner_2_16_5_CONFIG           := 2_16_5
top_corner_5_12_5_CONFIG           := 5_12_5
top_corner_1_12_3_8psk_CONFIG      := 1_12_3
top_corner_2_16_5_8psk_CONFIG      := 2_16_5
top_burst_bpsk_data_1_12_3_CONFIG  := 1_12_3
top_burst_bpsk_data_2_16_5_CONFIG  := 2_16_5
top_framer_low_hits_1_12_3_CONFIG  := 1_12_3
top_framer_low_hits_2_16_5_CONFIG  := 2_16_5
top_8psk_map_timeout_1_12_3_CONFIG := 1_12_3
top_8psk_map_timeout_2_16_5_CONFIG := 2_16_5
top_8psk_false_lock_1_12_3_CONFIG  := 1_12_3
top_rate_extremes_long_CONFIG      := 3_14_4

TESTS         += model_framing model_burst $(TOP_CI)

# Verilator -O3 inlines every module into the top-level builds. It takes
# about a tenth off each top-level simulation for an eighth more build time,
# and the unit testbenches and mutant copies keep the shorter build.
TOP_BUILD_FLAGS := -O3

.PHONY: test-model_framing test-model_burst test-model_burst_detection_long \
        test-model_burst_handoff_long test-extended \
        $(addprefix test-,$(TOP_TESTS) $(TOP_LONG))

test-model_framing: venv
	mkdir -p $(BUILD)/model_framing
	cd $(TOP_MODEL_DIR) && $(abspath $(PYTHON)) svk_inverse.py

test-model_burst: venv
	mkdir -p $(BUILD)/model_burst
	cd $(TOP_MODEL_DIR) && $(abspath $(PYTHON)) svk_burst_check.py

# Detection targets over their full counts, outside make test
test-model_burst_detection_long: venv
	mkdir -p $(BUILD)/model_burst_detection_long
	cd $(TOP_MODEL_DIR) && $(abspath $(PYTHON)) svk_burst_check.py --long

# Hand-off target in the model, 1,000 bursts of 16 packets per modulation,
# outside make test
test-model_burst_handoff_long: venv
	mkdir -p $(BUILD)/model_burst_handoff_long
	cd $(TOP_MODEL_DIR) && $(abspath $(PYTHON)) svk_burst_check.py --handoff 1000

# ----------------------------------------------------------------------------
# One top-level test: model, build, run, verdict, all in $(BUILD)/<name>
# ----------------------------------------------------------------------------
top_config = $(or $($(1)_CONFIG),$(TOP_DEFAULT))
top_words  = $(subst _, ,$(call top_config,$(1)))
top_params = -GNUM_CARRIERS=$(word 1,$(call top_words,$(1))) -GINPUT_WIDTH=$(word 2,$(call top_words,$(1))) \
             -GSOFT_WIDTH=$(word 3,$(call top_words,$(1)))

# Run order, longest first: the longest test of each configuration starts its
# build at once, and the others run after the unit tests
top_by_length = $(shell for name in $(1); do \
                   echo "$$(sed -n 's/^samples *= *//p' $(TOP_CASE_DIR)/$$name.txt) $$name"; \
                 done | sort -rn | cut -d' ' -f2)
TOP_BY_LENGTH := $(call top_by_length,$(TOP_CI))
TOP_CONFIGS   := $(sort $(foreach name,$(TOP_CI),$(call top_config,$(name))))
TOP_FIRST     := $(foreach config,$(TOP_CONFIGS),$(firstword \
                   $(foreach name,$(TOP_BY_LENGTH),$(if $(filter $(config),$(call top_config,$(name))),$(name)))))
TESTS_FIRST   += $(TOP_FIRST)
TESTS_LAST    += $(filter-out $(TOP_FIRST),$(TOP_BY_LENGTH))

test-extended: venv
	BUILD=$(BUILD) TESTS_FIRST="$(call top_by_length,$(TOP_EXTENDED))" \
	  scripts/run_tests.sh $(call top_by_length,$(TOP_EXTENDED)) $(TESTS_EXTENDED)

define TOP_TEST_RULE
test-$(1): venv
	rm -rf $(BUILD)/$(1)
	mkdir -p $(BUILD)/$(1)
	$(PYTHON) $(TOP_MODEL_DIR)/svk_top_gen.py $(TOP_CASE_DIR)/$(1).txt $(BUILD)/$(1)
	$(call sim_build,top_$(call top_config,$(1)),svk_top_tb,--timescale 1ns/1ps $(TOP_BUILD_FLAGS) $(call top_params,$(1)) -f $(DESIGN_F) -f $(CHECKERS_F) $(TOP_TB_SRC))
	date +%s.%N > $(BUILD)/$(1)/sim.time
	$(BUILD)/tb/top_$(call top_config,$(1))/svk_top_tb $(SIM_RUN_ARGS) +test_dir=$(BUILD)/$(1) \
	  > $(BUILD)/$(1)/sim.log 2>&1; echo $$$$? > $(BUILD)/$(1)/sim.rc
	date +%s.%N >> $(BUILD)/$(1)/sim.time
	tail -n 25 $(BUILD)/$(1)/sim.log
	$(PYTHON) $(TOP_MODEL_DIR)/svk_top_verdict.py $(BUILD)/$(1)
endef

# A test with two runs of one stimulus, each in its own folder and judged on
# its own, and then the two compared for the carriers that the scenario names
define TOP_PAIR_RULE
test-$(1): venv
	rm -rf $(BUILD)/$(1)
	mkdir -p $(BUILD)/$(1)
	$(PYTHON) $(TOP_MODEL_DIR)/svk_top_gen.py $(TOP_CASE_DIR)/$(1).txt $(BUILD)/$(1)
	$(call sim_build,top_$(call top_config,$(1)),svk_top_tb,--timescale 1ns/1ps $(TOP_BUILD_FLAGS) $(call top_params,$(1)) -f $(DESIGN_F) -f $(CHECKERS_F) $(TOP_TB_SRC))
	status=0; \
	for run in $(subst $(comma), ,$(call top_key,$(1),runs)); do \
	  date +%s.%N > $(BUILD)/$(1)/$$$$run/sim.time; \
	  $(BUILD)/tb/top_$(call top_config,$(1))/svk_top_tb $(SIM_RUN_ARGS) \
	    +test_dir=$(BUILD)/$(1)/$$$$run > $(BUILD)/$(1)/$$$$run/sim.log 2>&1; \
	  echo $$$$? > $(BUILD)/$(1)/$$$$run/sim.rc; \
	  date +%s.%N >> $(BUILD)/$(1)/$$$$run/sim.time; \
	  tail -n 5 $(BUILD)/$(1)/$$$$run/sim.log; \
	  echo "run $$$$run"; \
	  $(PYTHON) $(TOP_MODEL_DIR)/svk_top_verdict.py $(BUILD)/$(1)/$$$$run || status=1; \
	done; \
	$(PYTHON) $(TOP_MODEL_DIR)/svk_top_verdict.py compare \
	  $(addprefix $(BUILD)/$(1)/,$(subst $(comma), ,$(call top_key,$(1),runs))) \
	  $(call top_key,$(1),compare_carriers) || status=1; \
	if [ $$$$status -ne 0 ]; then echo "TEST FAILED $(1)"; exit 1; fi; \
	echo "TEST PASSED $(1)"
endef

comma   := ,
top_key  = $(shell sed -n 's/^$(2) *= *//p' $(TOP_CASE_DIR)/$(1).txt)

$(foreach name,$(filter-out $(TOP_PAIRED),$(TOP_TESTS) $(TOP_LONG)),$(eval $(call TOP_TEST_RULE,$(name))))
$(foreach name,$(TOP_PAIRED),$(eval $(call TOP_PAIR_RULE,$(name))))
