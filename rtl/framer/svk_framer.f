rtl/framer/svk_framer_pkg.sv
rtl/framer/svk_framer_queue.sv
rtl/framer/svk_framer_hunt_queue.sv
rtl/framer/svk_framer_sync.sv
rtl/framer/svk_framer_deinterleave.sv
rtl/framer/svk_framer.sv
