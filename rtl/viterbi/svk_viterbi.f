rtl/viterbi/svk_viterbi.sv
