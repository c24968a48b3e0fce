-f rtl/checkers/svk_common_checkers.f
-f rtl/checkers/svk_regs_checkers.f
-f rtl/checkers/svk_tuner_checkers.f
-f rtl/checkers/svk_engine_checkers.f
-f rtl/checkers/svk_timing_checkers.f
-f rtl/checkers/svk_acq_checkers.f
-f rtl/checkers/svk_carrier_checkers.f
-f rtl/checkers/svk_burst_checkers.f
-f rtl/checkers/svk_burst_estimator_checkers.f
-f rtl/checkers/svk_resolver_checkers.f
-f rtl/checkers/svk_viterbi_checkers.f
-f rtl/checkers/svk_framer_checkers.f
-f rtl/checkers/svk_rs_checkers.f
-f rtl/checkers/svk_output_checkers.f
