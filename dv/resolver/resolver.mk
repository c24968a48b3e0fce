# ============================================================================
# resolver.mk : resolver unit tests
# ============================================================================

RESOLVER_SOURCES := -f rtl/common/svk_common.f -f rtl/resolver/svk_resolver.f \
                    -f rtl/checkers/svk_resolver_checkers.f dv/resolver/tb_svk_resolver.sv

TESTS += resolver_checks
.PHONY: test-resolver_checks
test-resolver_checks: venv
	mkdir -p $(BUILD)/resolver_checks
	$(PYTHON) dv/resolver/check_equations.py --package rtl/resolver/svk_resolver_pkg.sv
	$(PYTHON) dv/resolver/tie_groups.py --package rtl/resolver/svk_resolver_pkg.sv

TESTS += resolver_hypotheses
.PHONY: test-resolver_hypotheses
test-resolver_hypotheses: venv
	mkdir -p $(BUILD)/resolver_hypotheses
	$(call sim_build,resolver_16_4,tb_svk_resolver,-GNUM_CARRIERS=16 -GSOFT_WIDTH=4 $(RESOLVER_SOURCES))
	$(PYTHON) dv/resolver/gen_resolver.py --carriers 16 --seed 7 \
	  --stimulus $(BUILD)/resolver_hypotheses/stimulus.txt --plan $(BUILD)/resolver_hypotheses/plan.json
	$(BUILD)/tb/resolver_16_4/tb_svk_resolver $(SIM_RUN_ARGS) +seed=7 +ready_percent=70 +valid_percent=80 \
	  +stimulus=$(BUILD)/resolver_hypotheses/stimulus.txt +log=$(BUILD)/resolver_hypotheses/events.log
	$(PYTHON) dv/resolver/check_resolver.py --plan $(BUILD)/resolver_hypotheses/plan.json \
	  --log $(BUILD)/resolver_hypotheses/events.log

TESTS += resolver_hypotheses_corner
.PHONY: test-resolver_hypotheses_corner
test-resolver_hypotheses_corner: venv
	mkdir -p $(BUILD)/resolver_hypotheses_corner
	$(call sim_build,resolver_1_3,tb_svk_resolver,-GNUM_CARRIERS=1 -GSOFT_WIDTH=3 $(RESOLVER_SOURCES))
	$(PYTHON) dv/resolver/gen_resolver.py --carriers 1 --seed 8 --soft-width 3 --window-log2 8 \
	  --stimulus $(BUILD)/resolver_hypotheses_corner/stimulus.txt --plan $(BUILD)/resolver_hypotheses_corner/plan.json
	$(BUILD)/tb/resolver_1_3/tb_svk_resolver $(SIM_RUN_ARGS) +seed=8 +ready_percent=50 +valid_percent=100 \
	  +stimulus=$(BUILD)/resolver_hypotheses_corner/stimulus.txt +log=$(BUILD)/resolver_hypotheses_corner/events.log
	$(PYTHON) dv/resolver/check_resolver.py --plan $(BUILD)/resolver_hypotheses_corner/plan.json \
	  --log $(BUILD)/resolver_hypotheses_corner/events.log

TESTS_EXTENDED += resolver_steps
.PHONY: test-resolver_steps
test-resolver_steps: venv
	mkdir -p $(BUILD)/resolver_steps
	$(call sim_build,resolver_16_4,tb_svk_resolver,-GNUM_CARRIERS=16 -GSOFT_WIDTH=4 $(RESOLVER_SOURCES))
	$(PYTHON) dv/resolver/gen_resolver.py --carriers 16 --seed 9 --steps \
	  --stimulus $(BUILD)/resolver_steps/stimulus.txt --plan $(BUILD)/resolver_steps/plan.json
	$(BUILD)/tb/resolver_16_4/tb_svk_resolver $(SIM_RUN_ARGS) +seed=9 +ready_percent=90 +valid_percent=100 \
	  +max_cycles=40000000 +stimulus=$(BUILD)/resolver_steps/stimulus.txt +log=$(BUILD)/resolver_steps/events.log
	$(PYTHON) dv/resolver/check_resolver.py --plan $(BUILD)/resolver_steps/plan.json \
	  --log $(BUILD)/resolver_steps/events.log

TESTS += resolver_8psk
.PHONY: test-resolver_8psk
test-resolver_8psk: venv
	mkdir -p $(BUILD)/resolver_8psk
	$(call sim_build,resolver_16_4,tb_svk_resolver,-GNUM_CARRIERS=16 -GSOFT_WIDTH=4 $(RESOLVER_SOURCES))
	$(PYTHON) dv/resolver/gen_resolver.py --carriers 16 --seed 11 --psk8 \
	  --stimulus $(BUILD)/resolver_8psk/stimulus.txt --plan $(BUILD)/resolver_8psk/plan.json
	$(BUILD)/tb/resolver_16_4/tb_svk_resolver $(SIM_RUN_ARGS) +seed=11 +ready_percent=90 +valid_percent=100 \
	  +max_cycles=20000000 +stimulus=$(BUILD)/resolver_8psk/stimulus.txt +log=$(BUILD)/resolver_8psk/events.log
	$(PYTHON) dv/resolver/check_resolver.py --plan $(BUILD)/resolver_8psk/plan.json \
	  --log $(BUILD)/resolver_8psk/events.log

TESTS_EXTENDED += resolver_8psk_corner
.PHONY: test-resolver_8psk_corner
test-resolver_8psk_corner: venv
	mkdir -p $(BUILD)/resolver_8psk_corner
	$(call sim_build,resolver_1_3,tb_svk_resolver,-GNUM_CARRIERS=1 -GSOFT_WIDTH=3 $(RESOLVER_SOURCES))
	$(PYTHON) dv/resolver/gen_resolver.py --carriers 1 --seed 12 --soft-width 3 --psk8 \
	  --stimulus $(BUILD)/resolver_8psk_corner/stimulus.txt --plan $(BUILD)/resolver_8psk_corner/plan.json
	$(BUILD)/tb/resolver_1_3/tb_svk_resolver $(SIM_RUN_ARGS) +seed=12 +ready_percent=50 +valid_percent=100 \
	  +max_cycles=40000000 +stimulus=$(BUILD)/resolver_8psk_corner/stimulus.txt \
	  +log=$(BUILD)/resolver_8psk_corner/events.log
	$(PYTHON) dv/resolver/check_resolver.py --plan $(BUILD)/resolver_8psk_corner/plan.json \
	  --log $(BUILD)/resolver_8psk_corner/events.log

TESTS += resolver_burst
.PHONY: test-resolver_burst
test-resolver_burst: venv
	mkdir -p $(BUILD)/resolver_burst
	$(call sim_build,resolver_16_4,tb_svk_resolver,-GNUM_CARRIERS=16 -GSOFT_WIDTH=4 $(RESOLVER_SOURCES))
	$(PYTHON) dv/resolver/resolver_burst.py generate --seed 21 \
	  --stimulus $(BUILD)/resolver_burst/stimulus.txt --plan $(BUILD)/resolver_burst/plan.json
	$(BUILD)/tb/resolver_16_4/tb_svk_resolver $(SIM_RUN_ARGS) +seed=21 +ready_percent=80 +valid_percent=90 \
	  +max_cycles=20000000 +stimulus=$(BUILD)/resolver_burst/stimulus.txt +log=$(BUILD)/resolver_burst/events.log
	$(PYTHON) dv/resolver/resolver_burst.py check --plan $(BUILD)/resolver_burst/plan.json \
	  --log $(BUILD)/resolver_burst/events.log

TESTS += resolver_flow
.PHONY: test-resolver_flow
test-resolver_flow: venv
	mkdir -p $(BUILD)/resolver_flow
	$(call sim_build,resolver_16_4,tb_svk_resolver,-GNUM_CARRIERS=16 -GSOFT_WIDTH=4 $(RESOLVER_SOURCES))
	$(PYTHON) dv/resolver/gen_resolver.py --carriers 16 --seed 31 --paced \
	  --stimulus $(BUILD)/resolver_flow/stimulus.txt --plan $(BUILD)/resolver_flow/plan.json \
	  --queue $(BUILD)/resolver_flow/queue.json
	$(BUILD)/tb/resolver_16_4/tb_svk_resolver $(SIM_RUN_ARGS) +seed=31 +ready_percent=100 +valid_percent=100 \
	  +stimulus=$(BUILD)/resolver_flow/stimulus.txt +log=$(BUILD)/resolver_flow/events.log
	$(PYTHON) dv/resolver/check_resolver.py --plan $(BUILD)/resolver_flow/plan.json \
	  --log $(BUILD)/resolver_flow/events.log
	$(PYTHON) dv/resolver/check_flow.py --plan $(BUILD)/resolver_flow/plan.json \
	  --queue $(BUILD)/resolver_flow/queue.json --log $(BUILD)/resolver_flow/events.log
