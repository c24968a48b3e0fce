# ============================================================================
# m56.eqy : mutant 56, moment level carry bit
# ============================================================================
# run.sh puts the gate file list in place of @GATE_LIST@. The mutated bit
# lands at bit 17 of the shifted sum, above the 17-bit level, so the collector
# alone is compared and its equivalence carries over to svk_acq.

[gold]
read_slang -f rtl/common/svk_common.f -f rtl/acq/svk_acq.f --top svk_acq_collect
prep -top svk_acq_collect
memory -nomap

[gate]
read_slang -f rtl/common/svk_common.f -f @GATE_LIST@ --top svk_acq_collect
prep -top svk_acq_collect
memory -nomap

# The sat strategy also passed a gate with the shift changed to 14, so every
# partition is proved with sby, which fails that gate on level_2_q.
[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
