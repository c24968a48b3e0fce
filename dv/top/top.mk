# ============================================================================
# top.mk : reference model self-check and top-level tests
# ============================================================================

TOP_MODEL_DIR := dv/model
TOP_CASE_DIR  := dv/tests/cases
TOP_TB_SRC    := dv/top/svk_top_scoreboard_pkg.sv \
                 dv/top/svk_top_apb_checker.sv \
                 dv/top/svk_top_axis_checker.sv \
                 dv/top/svk_top_tb.sv

# Every top-level test shares one testbench build
TOP_TESTS     := top_qpsk_basic top_reset top_mer top_identical top_oqpsk_45 top_reprogram

TESTS         += model_framing $(TOP_TESTS)

.PHONY: test-model_framing $(addprefix test-,$(TOP_TESTS))

test-model_framing: venv
	mkdir -p $(BUILD)/model_framing
	cd $(TOP_MODEL_DIR) && $(abspath $(PYTHON)) svk_inverse.py

# ----------------------------------------------------------------------------
# One top-level test: model, build, run, verdict, all in $(BUILD)/<name>
# ----------------------------------------------------------------------------
define TOP_TEST_RULE
test-$(1): venv
	rm -rf $(BUILD)/$(1)
	mkdir -p $(BUILD)/$(1)
	$(PYTHON) $(TOP_MODEL_DIR)/svk_top_gen.py $(TOP_CASE_DIR)/$(1).txt $(BUILD)/$(1)
	$(call sim_build,top,svk_top_tb,--timescale 1ns/1ps -f $(DESIGN_F) -f $(CHECKERS_F) $(TOP_TB_SRC))
	date +%s.%N > $(BUILD)/$(1)/sim.time
	$(BUILD)/tb/top/svk_top_tb $(SIM_RUN_ARGS) +test_dir=$(BUILD)/$(1) \
	  > $(BUILD)/$(1)/sim.log 2>&1; echo $$$$? > $(BUILD)/$(1)/sim.rc
	date +%s.%N >> $(BUILD)/$(1)/sim.time
	tail -n 25 $(BUILD)/$(1)/sim.log
	$(PYTHON) $(TOP_MODEL_DIR)/svk_top_verdict.py $(BUILD)/$(1)
endef

$(foreach name,$(TOP_TESTS),$(eval $(call TOP_TEST_RULE,$(name))))

