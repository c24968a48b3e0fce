# ============================================================================
# viterbi_separation.sby : path metrics of one carrier in two ACS copies
# ============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -f rtl/common/svk_common.f -f rtl/viterbi/svk_viterbi.f svk_formal_acs_pair.sv --top svk_formal_acs_pair
prep -top svk_formal_acs_pair

[files]
rtl
dv/formal/svk_formal_acs_pair.sv
