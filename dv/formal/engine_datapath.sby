# ============================================================================
# engine_datapath.sby : matched-filter accumulator with multipliers
# ============================================================================

# The datapath task assumes the product bound of every multiplier, and the
# other tasks prove that bound on svk_engine_multiplier, split by the signs of
# the operands. Pair taps see any 19-bit pre-added value, the centre tap an
# 18-bit sample.
[tasks]
datapath
pair_pp pair
pair_pn pair
pair_np pair
pair_nn pair
centre_pp centre
centre_pn centre
centre_np centre
centre_nn centre

# The multiplier harness holds no state, so one step checks every operand
# pair, and a single solver run replaces the base case and induction pair.
[options]
datapath: mode prove
datapath: depth 6
pair: mode bmc
pair: depth 1
centre: mode bmc
centre: depth 1

[engines]
smtbmc bitwuzla

[script]
datapath: read_slang -f rtl/common/svk_common.f -f rtl/engine/svk_filter_engine.f svk_formal_engine_datapath.sv --top svk_formal_engine_datapath -GNUM_CARRIERS=2 -GSLOTS=3
datapath: prep -top svk_formal_engine_datapath
pair_pp: read_slang -f rtl/common/svk_common.f -f rtl/engine/svk_filter_engine.f svk_formal_engine_multiplier.sv --top svk_formal_engine_multiplier -GRANGE_SHIFT=18 -GMULTIPLICAND_NEGATIVE=0 -GMULTIPLIER_NEGATIVE=0
pair_pn: read_slang -f rtl/common/svk_common.f -f rtl/engine/svk_filter_engine.f svk_formal_engine_multiplier.sv --top svk_formal_engine_multiplier -GRANGE_SHIFT=18 -GMULTIPLICAND_NEGATIVE=0 -GMULTIPLIER_NEGATIVE=1
pair_np: read_slang -f rtl/common/svk_common.f -f rtl/engine/svk_filter_engine.f svk_formal_engine_multiplier.sv --top svk_formal_engine_multiplier -GRANGE_SHIFT=18 -GMULTIPLICAND_NEGATIVE=1 -GMULTIPLIER_NEGATIVE=0
pair_nn: read_slang -f rtl/common/svk_common.f -f rtl/engine/svk_filter_engine.f svk_formal_engine_multiplier.sv --top svk_formal_engine_multiplier -GRANGE_SHIFT=18 -GMULTIPLICAND_NEGATIVE=1 -GMULTIPLIER_NEGATIVE=1
centre_pp: read_slang -f rtl/common/svk_common.f -f rtl/engine/svk_filter_engine.f svk_formal_engine_multiplier.sv --top svk_formal_engine_multiplier -GRANGE_SHIFT=17 -GMULTIPLICAND_NEGATIVE=0 -GMULTIPLIER_NEGATIVE=0
centre_pn: read_slang -f rtl/common/svk_common.f -f rtl/engine/svk_filter_engine.f svk_formal_engine_multiplier.sv --top svk_formal_engine_multiplier -GRANGE_SHIFT=17 -GMULTIPLICAND_NEGATIVE=0 -GMULTIPLIER_NEGATIVE=1
centre_np: read_slang -f rtl/common/svk_common.f -f rtl/engine/svk_filter_engine.f svk_formal_engine_multiplier.sv --top svk_formal_engine_multiplier -GRANGE_SHIFT=17 -GMULTIPLICAND_NEGATIVE=1 -GMULTIPLIER_NEGATIVE=0
centre_nn: read_slang -f rtl/common/svk_common.f -f rtl/engine/svk_filter_engine.f svk_formal_engine_multiplier.sv --top svk_formal_engine_multiplier -GRANGE_SHIFT=17 -GMULTIPLICAND_NEGATIVE=1 -GMULTIPLIER_NEGATIVE=1
pair: prep -top svk_formal_engine_multiplier
centre: prep -top svk_formal_engine_multiplier

[files]
rtl
datapath: dv/formal/svk_formal_engine_datapath.sv
pair: dv/formal/svk_formal_engine_multiplier.sv
centre: dv/formal/svk_formal_engine_multiplier.sv
