# ============================================================================
# viterbi_compare.sby : modular path-metric comparison
# ============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -f rtl/common/svk_common.f -f rtl/viterbi/svk_viterbi.f svk_formal_acs.sv --top svk_formal_acs
prep -top svk_formal_acs

[files]
rtl
dv/formal/svk_formal_acs.sv
