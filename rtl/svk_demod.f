-f rtl/common/svk_common.f
-f rtl/regs/svk_regs.f
-f rtl/tuner/svk_tuner.f
-f rtl/engine/svk_filter_engine.f
-f rtl/timing/svk_timing.f
-f rtl/acq/svk_acq.f
-f rtl/carrier/svk_carrier.f
-f rtl/burst/svk_burst.f
-f rtl/resolver/svk_resolver.f
-f rtl/viterbi/svk_viterbi.f
-f rtl/framer/svk_framer.f
-f rtl/rs/svk_rs_decoder.f
-f rtl/output/svk_output.f
rtl/top/svk_demod_top.sv
