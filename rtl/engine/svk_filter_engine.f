rtl/engine/svk_filter_engine.sv
