rtl/common/svk_pkg.sv
rtl/common/svk_ram_pkg.sv
rtl/common/svk_reset_sync.sv
rtl/common/svk_fifo.sv
rtl/common/svk_input_buffer.sv
rtl/common/svk_ram_1r1w.sv
rtl/common/svk_ram_1r1w_mask.sv
rtl/common/svk_ram_1rw.sv
rtl/common/svk_context_store.sv
