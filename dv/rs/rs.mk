# RS decoder unit tests

TESTS += rs_decoder

RS_BUILD := $(BUILD)/rs_decoder

test-rs_decoder: venv
	mkdir -p $(RS_BUILD)
	$(PYTHON) dv/rs/rs_model.py --seed 11 --carriers 6 --codewords 40 \
	  --stimulus $(RS_BUILD)/stimulus.txt --expected $(RS_BUILD)/expected.txt
	$(call sim_build,rs,svk_rs_tb,-f rtl/common/svk_common.f -f rtl/rs/svk_rs_decoder.f \
	  rtl/checkers/svk_common_checker_input_buffer.sv -f rtl/checkers/svk_rs_checkers.f dv/rs/svk_rs_tb.sv)
	cd $(RS_BUILD) && $(abspath $(BUILD))/tb/rs/svk_rs_tb $(SIM_RUN_ARGS)
