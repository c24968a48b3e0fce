# ============================================================================
# viterbi_spread.sby : path-metric spread from reset and from a burst start
# ============================================================================

[tasks]
zero
known_s3
known_s4
known_s5

[options]
mode bmc
depth 12

[engines]
zero: smtbmc yices
known_s3: abc bmc3
known_s4: abc bmc3
known_s5: abc bmc3

[script]
zero: read_slang -DSVK_FORMAL_SPREAD -f rtl/common/svk_common.f -f rtl/viterbi/svk_viterbi.f svk_formal_acs.sv --top svk_formal_acs
known_s3: read_slang -DSVK_FORMAL_SPREAD -DSVK_FORMAL_KNOWN -G SOFT_WIDTH=3 -f rtl/common/svk_common.f -f rtl/viterbi/svk_viterbi.f svk_formal_acs.sv --top svk_formal_acs
known_s4: read_slang -DSVK_FORMAL_SPREAD -DSVK_FORMAL_KNOWN -G SOFT_WIDTH=4 -f rtl/common/svk_common.f -f rtl/viterbi/svk_viterbi.f svk_formal_acs.sv --top svk_formal_acs
known_s5: read_slang -DSVK_FORMAL_SPREAD -DSVK_FORMAL_KNOWN -G SOFT_WIDTH=5 -f rtl/common/svk_common.f -f rtl/viterbi/svk_viterbi.f svk_formal_acs.sv --top svk_formal_acs
prep -top svk_formal_acs

[files]
rtl
dv/formal/svk_formal_acs.sv
