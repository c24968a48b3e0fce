# ============================================================================
# m28.eqy : mutant 28, norm pick default
# ============================================================================
# run.sh puts the gate file list in place of @GATE_LIST@. The mutated line
# is in the sequencer, so the sequencer alone is compared, and its equivalence
# carries over to svk_regs.

[gold]
read_slang -f rtl/common/svk_common.f -f rtl/regs/svk_regs.f --top svk_regs_sequencer -G NUM_CARRIERS=2
prep -top svk_regs_sequencer
memory -nomap

[gate]
read_slang -f rtl/common/svk_common.f -f @GATE_LIST@ --top svk_regs_sequencer -G NUM_CARRIERS=2
prep -top svk_regs_sequencer
memory -nomap

# Differing nets stay inside the partitions that read them
[match *]
gold-nomatch norm_pick
gate-nomatch norm_pick
gold-nomatch norm_issue
gate-nomatch norm_issue

# Wide vectors
[collect *]
group active_q
group active
group shadow

# The sat strategy found no trace with rst_n low, so a reset value fault
# passed it. Every partition is proved with sby instead.
[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
