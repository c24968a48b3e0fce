# ============================================================================
# rs_syndromes.sby : RS syndrome context of one carrier against its shadow
# ============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -f rtl/common/svk_common.f -f rtl/rs/svk_rs_decoder.f svk_formal_rs_syndromes.sv --top svk_formal_rs_syndromes
prep -top svk_formal_rs_syndromes

[files]
rtl
dv/formal/svk_formal_rs_syndromes.sv
