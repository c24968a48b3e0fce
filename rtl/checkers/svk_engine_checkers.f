# bound checkers of this area
rtl/checkers/svk_engine_checker_pkg.sv
rtl/checkers/svk_engine_input_checker.sv
rtl/checkers/svk_engine_prefilter_lane_checker.sv
rtl/checkers/svk_filter_engine_checker.sv
rtl/checkers/svk_engine_adder_tree_checker.sv
rtl/checkers/svk_engine_matched_datapath_checker.sv
