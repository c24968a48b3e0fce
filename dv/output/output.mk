# Output stage unit tests

TESTS += output_stage

OUTPUT_BUILD := $(BUILD)/output_stage

test-output_stage:
	mkdir -p $(OUTPUT_BUILD)
	$(call sim_build,output,svk_output_tb,-f rtl/common/svk_common.f -f rtl/output/svk_output.f \
	  -f rtl/checkers/svk_output_checkers.f dv/output/svk_output_tb.sv)
	cd $(OUTPUT_BUILD) && $(abspath $(BUILD))/tb/output/svk_output_tb $(SIM_RUN_ARGS)
