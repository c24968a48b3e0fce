# ============================================================================
# regs.mk : svk_regs unit tests
# ============================================================================

TESTS += regs_header regs_unit regs_small regs_single regs_burst

REGS_TB_FILES := -f rtl/common/svk_common.f -f rtl/regs/svk_regs.f \
                 -f rtl/checkers/svk_regs_checkers.f dv/regs/tb_regs.sv
REGS_PY       := PYTHONPATH=dv/regs $(PYTHON)
REGS_COMMA    := ,

# $(1) test name, $(2) scenarios, $(3) NUM_CARRIERS, $(4) seed
define regs_sim_test
.PHONY: test-$(1)
test-$(1): venv
	rm -rf $(BUILD)/$(1) && mkdir -p $(BUILD)/$(1)
	$(REGS_PY) dv/regs/regs_test.py gen $(BUILD)/$(1) $(2) $(3) $(4)
	$(call sim_build,regs_$(3),tb_regs,-GNUM_CARRIERS=$(3) $(REGS_TB_FILES))
	$(BUILD)/tb/regs_$(3)/tb_regs $(SIM_RUN_ARGS) +verilator+seed+$(4) \
	  +ops=$(BUILD)/$(1)/ops.txt +log=$(BUILD)/$(1)/sim.log | tee $(BUILD)/$(1)/run.log
	grep -q "^SIMULATION DONE" $(BUILD)/$(1)/run.log || { echo "TEST FAILED simulation"; exit 1; }
	! grep -q "Assertion failed\|%Error" $(BUILD)/$(1)/run.log || { echo "TEST FAILED assertion"; exit 1; }
	$(REGS_PY) dv/regs/regs_test.py check $(BUILD)/$(1)
	@echo "TEST PASSED $(1)"
endef

$(eval $(call regs_sim_test,regs_unit,map$(REGS_COMMA)rules$(REGS_COMMA)table$(REGS_COMMA)equal$(REGS_COMMA)busy$(REGS_COMMA)events$(REGS_COMMA)reset$(REGS_COMMA)random$(REGS_COMMA)pairing$(REGS_COMMA)frames$(REGS_COMMA)timer$(REGS_COMMA)map_timeout$(REGS_COMMA)framer_hits$(REGS_COMMA)defaults,16,1))
$(eval $(call regs_sim_test,regs_small,map$(REGS_COMMA)busy$(REGS_COMMA)events$(REGS_COMMA)reset$(REGS_COMMA)random$(REGS_COMMA)pairing$(REGS_COMMA)frames$(REGS_COMMA)timer$(REGS_COMMA)map_timeout$(REGS_COMMA)framer_hits$(REGS_COMMA)defaults$(REGS_COMMA)burst_start$(REGS_COMMA)burst_length$(REGS_COMMA)burst_status$(REGS_COMMA)burst_events,3,7))
$(eval $(call regs_sim_test,regs_single,map$(REGS_COMMA)busy$(REGS_COMMA)events$(REGS_COMMA)reset$(REGS_COMMA)random$(REGS_COMMA)frames$(REGS_COMMA)timer$(REGS_COMMA)map_timeout$(REGS_COMMA)framer_hits$(REGS_COMMA)defaults$(REGS_COMMA)burst_start$(REGS_COMMA)burst_length$(REGS_COMMA)burst_status$(REGS_COMMA)burst_events,1,11))
$(eval $(call regs_sim_test,regs_burst,burst_map$(REGS_COMMA)burst_start$(REGS_COMMA)burst_length$(REGS_COMMA)burst_status$(REGS_COMMA)burst_events$(REGS_COMMA)burst_idle,16,5))

.PHONY: test-regs_header
test-regs_header: venv
	$(REGS_PY) dv/regs/regs_header_check.py
