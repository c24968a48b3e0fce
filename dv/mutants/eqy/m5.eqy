# ============================================================================
# m5.eqy : mutant 5, busy hold counter reset value
# ============================================================================
# run.sh puts the gate file list in place of @GATE_LIST@. The mutated line
# is in the sequencer, so the sequencer alone is compared, and its equivalence
# carries over to svk_regs. Internal aliases are purged after prep, because
# an alias of busy_q that stays a separate net is cut as a partition input
# and frees the flop's feedback.

[gold]
read_slang -f rtl/common/svk_common.f -f rtl/regs/svk_regs.f --top svk_regs_sequencer -G NUM_CARRIERS=2
prep -top svk_regs_sequencer
opt_clean -purge
memory -nomap

[gate]
read_slang -f rtl/common/svk_common.f -f @GATE_LIST@ --top svk_regs_sequencer -G NUM_CARRIERS=2
prep -top svk_regs_sequencer
opt_clean -purge
memory -nomap

# Differing nets stay inside the partitions that read them
[match *]
gold-nomatch busy_hold_q
gate-nomatch busy_hold_q

# Wide vectors
[collect *]
group active
group shadow

# The sat strategy found no trace with rst_n low, so a reset value fault
# passed it. Every partition is proved with sby instead.
[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
