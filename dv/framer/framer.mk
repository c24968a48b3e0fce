# Framer unit tests

FRAMER_SOURCES := -f rtl/common/svk_common.f -f rtl/framer/svk_framer.f \
                  -f rtl/checkers/svk_framer_checkers.f dv/framer/svk_framer_tb.sv

TESTS += framer_sync

FRAMER_BUILD := $(BUILD)/framer_sync

test-framer_sync: venv
	mkdir -p $(FRAMER_BUILD)
	$(PYTHON) dv/framer/framer_model.py generate --seed 5 --codewords 72 \
	  --stimulus $(FRAMER_BUILD)/stimulus.txt --expected $(FRAMER_BUILD)/expected.txt
	$(call sim_build,framer,svk_framer_tb,$(FRAMER_SOURCES))
	cd $(FRAMER_BUILD) && $(abspath $(BUILD))/tb/framer/svk_framer_tb $(SIM_RUN_ARGS)
	$(PYTHON) dv/framer/framer_model.py check \
	  --expected $(FRAMER_BUILD)/expected.txt --results $(FRAMER_BUILD)/results.txt

TESTS += framer_reset

FRAMER_RESET_BUILD := $(BUILD)/framer_reset

test-framer_reset: venv
	mkdir -p $(FRAMER_RESET_BUILD)
	$(PYTHON) dv/framer/framer_model.py generate --scenario reset --seed 9 --codewords 90 \
	  --stimulus $(FRAMER_RESET_BUILD)/stimulus.txt --expected $(FRAMER_RESET_BUILD)/expected.txt
	$(call sim_build,framer,svk_framer_tb,$(FRAMER_SOURCES))
	cd $(FRAMER_RESET_BUILD) && $(abspath $(BUILD))/tb/framer/svk_framer_tb $(SIM_RUN_ARGS)
	$(PYTHON) dv/framer/framer_model.py check \
	  --expected $(FRAMER_RESET_BUILD)/expected.txt --results $(FRAMER_RESET_BUILD)/results.txt

TESTS += framer_bounds

FRAMER_BOUNDS_BUILD := $(BUILD)/framer_bounds

test-framer_bounds: venv
	mkdir -p $(FRAMER_BOUNDS_BUILD)
	$(PYTHON) dv/framer/framer_model.py generate --scenario bounds --seed 13 --codewords 48 \
	  --stimulus $(FRAMER_BOUNDS_BUILD)/stimulus.txt --expected $(FRAMER_BOUNDS_BUILD)/expected.txt
	$(call sim_build,framer,svk_framer_tb,$(FRAMER_SOURCES))
	cd $(FRAMER_BOUNDS_BUILD) && $(abspath $(BUILD))/tb/framer/svk_framer_tb $(SIM_RUN_ARGS)
	$(PYTHON) dv/framer/framer_model.py check \
	  --expected $(FRAMER_BOUNDS_BUILD)/expected.txt --results $(FRAMER_BOUNDS_BUILD)/results.txt

TESTS += framer_burst

FRAMER_BURST_BUILD := $(BUILD)/framer_burst

test-framer_burst: venv
	mkdir -p $(FRAMER_BURST_BUILD)
	$(PYTHON) dv/framer/framer_burst.py generate --seed 17 --codewords 30 \
	  --stimulus $(FRAMER_BURST_BUILD)/stimulus.txt --expected $(FRAMER_BURST_BUILD)/expected.txt
	$(call sim_build,framer,svk_framer_tb,$(FRAMER_SOURCES))
	cd $(FRAMER_BURST_BUILD) && $(abspath $(BUILD))/tb/framer/svk_framer_tb $(SIM_RUN_ARGS)
	$(PYTHON) dv/framer/framer_burst.py check \
	  --expected $(FRAMER_BURST_BUILD)/expected.txt --results $(FRAMER_BURST_BUILD)/results.txt

TESTS += framer_flip

FRAMER_FLIP_BUILD := $(BUILD)/framer_flip

test-framer_flip: venv
	mkdir -p $(FRAMER_FLIP_BUILD)
	$(PYTHON) dv/framer/framer_model.py generate --scenario flip --seed 21 --codewords 60 \
	  --stimulus $(FRAMER_FLIP_BUILD)/stimulus.txt --expected $(FRAMER_FLIP_BUILD)/expected.txt
	$(call sim_build,framer,svk_framer_tb,$(FRAMER_SOURCES))
	cd $(FRAMER_FLIP_BUILD) && $(abspath $(BUILD))/tb/framer/svk_framer_tb $(SIM_RUN_ARGS)
	$(PYTHON) dv/framer/framer_model.py check \
	  --expected $(FRAMER_FLIP_BUILD)/expected.txt --results $(FRAMER_FLIP_BUILD)/results.txt

# A carrier that locks from its hunt at a group start while the sink holds
# the byte queue full
TESTS += framer_stall

FRAMER_STALL_BUILD := $(BUILD)/framer_stall

test-framer_stall: venv
	mkdir -p $(FRAMER_STALL_BUILD)
	$(PYTHON) dv/framer/framer_model.py generate --scenario stall --seed 4 --codewords 60 \
	  --stimulus $(FRAMER_STALL_BUILD)/stimulus.txt --expected $(FRAMER_STALL_BUILD)/expected.txt
	$(call sim_build,framer,svk_framer_tb,$(FRAMER_SOURCES))
	cd $(FRAMER_STALL_BUILD) && $(abspath $(BUILD))/tb/framer/svk_framer_tb $(SIM_RUN_ARGS) +hunt_stall
	$(PYTHON) dv/framer/framer_model.py check \
	  --expected $(FRAMER_STALL_BUILD)/expected.txt --results $(FRAMER_STALL_BUILD)/results.txt

# False locks on the right map around the true sync bytes after a flip
# request, placed by chosen payload bytes
TESTS += framer_false_lock

FRAMER_FALSE_LOCK_BUILD := $(BUILD)/framer_false_lock

test-framer_false_lock: venv
	mkdir -p $(FRAMER_FALSE_LOCK_BUILD)
	$(PYTHON) dv/framer/framer_model.py generate --scenario false_lock --seed 29 --codewords 72 \
	  --stimulus $(FRAMER_FALSE_LOCK_BUILD)/stimulus.txt --expected $(FRAMER_FALSE_LOCK_BUILD)/expected.txt
	$(call sim_build,framer,svk_framer_tb,$(FRAMER_SOURCES))
	cd $(FRAMER_FALSE_LOCK_BUILD) && $(abspath $(BUILD))/tb/framer/svk_framer_tb $(SIM_RUN_ARGS)
	$(PYTHON) dv/framer/framer_model.py check \
	  --expected $(FRAMER_FALSE_LOCK_BUILD)/expected.txt --results $(FRAMER_FALSE_LOCK_BUILD)/results.txt
