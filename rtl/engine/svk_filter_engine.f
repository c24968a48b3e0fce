rtl/engine/svk_engine_pkg.sv
rtl/engine/svk_engine_adder_tree.sv
rtl/engine/svk_engine_multiplier.sv
rtl/engine/svk_engine_input.sv
rtl/engine/svk_engine_prefilter_datapath.sv
rtl/engine/svk_engine_prefilter_lane.sv
rtl/engine/svk_engine_matched_datapath.sv
rtl/engine/svk_engine_matched_lane.sv
rtl/engine/svk_engine_norm.sv
rtl/engine/svk_engine_idle.sv
rtl/engine/svk_filter_engine.sv
