# ============================================================================
# viterbi_spread.sby : path-metric spread from reset
# ============================================================================

[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -DSVK_FORMAL_SPREAD -f rtl/common/svk_common.f -f rtl/viterbi/svk_viterbi.f svk_formal_acs.sv --top svk_formal_acs
prep -top svk_formal_acs

[files]
rtl
dv/formal/svk_formal_acs.sv
