# Output stage unit tests

TESTS += output_stage

OUTPUT_BUILD := $(BUILD)/output_stage

test-output_stage:
	mkdir -p $(OUTPUT_BUILD)
	$(VERILATOR) $(SIM_FLAGS) --top-module svk_output_tb -Mdir $(OUTPUT_BUILD)/obj \
	  -f rtl/common/svk_common.f -f rtl/output/svk_output.f \
	  -f rtl/checkers/svk_output_checkers.f dv/output/svk_output_tb.sv -o svk_output_tb
	cd $(OUTPUT_BUILD) && ./obj/svk_output_tb $(SIM_RUN_ARGS)
