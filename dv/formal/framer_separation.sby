# ============================================================================
# framer_separation.sby : sync and hunt state of one carrier in two copies
# ============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -f rtl/common/svk_common.f -f rtl/framer/svk_framer.f svk_formal_framer_pair.sv --top svk_formal_framer_pair
prep -top svk_formal_framer_pair

[files]
rtl
dv/formal/svk_formal_framer_pair.sv
