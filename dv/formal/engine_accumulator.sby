# ============================================================================
# engine_accumulator.sby : lane accumulator bounds
# ============================================================================

[tasks]
prefilter
matched

[options]
mode prove
prefilter: depth 5
matched: depth 6

[engines]
smtbmc yices

[script]
prefilter: read_slang -f rtl/common/svk_common.f -f rtl/engine/svk_filter_engine.f svk_formal_engine_tree.sv --top svk_formal_engine_tree -GTERMS=8
matched: read_slang -f rtl/common/svk_common.f -f rtl/engine/svk_filter_engine.f svk_formal_engine_tree.sv --top svk_formal_engine_tree -GTERMS=9
prep -top svk_formal_engine_tree

[files]
rtl
dv/formal/svk_formal_engine_tree.sv
