# ============================================================================
# output.sby : output slot ownership, packet bookkeeping and byte order
# ============================================================================

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -f rtl/common/svk_common.f -f rtl/output/svk_output.f svk_formal_output.sv --top svk_formal_output
prep -top svk_formal_output

[files]
rtl
dv/formal/svk_formal_output.sv
