rtl/viterbi/svk_viterbi_pkg.sv
rtl/viterbi/svk_viterbi_input.sv
rtl/viterbi/svk_viterbi_acs.sv
rtl/viterbi/svk_viterbi_traceback.sv
rtl/viterbi/svk_viterbi.sv
