# ============================================================================
# context_store.sby : context store ownership at two carriers
# ============================================================================

[tasks]
latency1
latency2

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
latency1: read_slang -f rtl/common/svk_common.f svk_formal_context_store.sv --top svk_formal_context_store -G READ_LATENCY=1
latency2: read_slang -f rtl/common/svk_common.f svk_formal_context_store.sv --top svk_formal_context_store -G READ_LATENCY=2
prep -top svk_formal_context_store

[files]
rtl
dv/formal/svk_formal_context_store.sv
