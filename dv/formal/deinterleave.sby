# ============================================================================
# deinterleave.sby : deinterleaver ownership and branch delay
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -f rtl/common/svk_common.f -f rtl/framer/svk_framer.f svk_formal_deinterleave.sv --top svk_formal_deinterleave
prep -top svk_formal_deinterleave

[files]
rtl
dv/formal/svk_formal_deinterleave.sv
