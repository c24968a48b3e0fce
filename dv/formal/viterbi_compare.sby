# ============================================================================
# viterbi_compare.sby : modular path-metric comparison
# ============================================================================

[tasks]
s3
s4
s5

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
s3: read_slang -G SOFT_WIDTH=3 -f rtl/common/svk_common.f -f rtl/viterbi/svk_viterbi.f svk_formal_acs.sv --top svk_formal_acs
s4: read_slang -G SOFT_WIDTH=4 -f rtl/common/svk_common.f -f rtl/viterbi/svk_viterbi.f svk_formal_acs.sv --top svk_formal_acs
s5: read_slang -G SOFT_WIDTH=5 -f rtl/common/svk_common.f -f rtl/viterbi/svk_viterbi.f svk_formal_acs.sv --top svk_formal_acs
prep -top svk_formal_acs

[files]
rtl
dv/formal/svk_formal_acs.sv
