# ============================================================================
# m5.eqy : mutant 5, busy hold counter reset value
# ============================================================================
# The gate file list is written by run.sh before eqy starts. The rule check,
# event and shadow blocks are unchanged, so they are read as black boxes with
# identical ports in gold and gate.

[gold]
read_slang -f rtl/common/svk_common.f -f rtl/regs/svk_regs.f --top svk_regs -G NUM_CARRIERS=2 --blackboxed-module svk_regs_rule_check --blackboxed-module svk_regs_events --blackboxed-module svk_regs_shadow
prep -top svk_regs
memory -nomap

[gate]
read_slang -f rtl/common/svk_common.f -f build/eqy/m5/gate.f --top svk_regs -G NUM_CARRIERS=2 --blackboxed-module svk_regs_rule_check --blackboxed-module svk_regs_events --blackboxed-module svk_regs_shadow
prep -top svk_regs
memory -nomap

# Differing nets stay inside the partitions that read them
[match *]
gold-nomatch busy_hold_q
gate-nomatch busy_hold_q

# Wide vectors
[collect *]
group regs_config
group counter_increment
group active_q
group shadow_step
group active_step
group status_word
group event_set
group regs_engine_coef_data
group shadow_ratio
group active_ratio
group regs_engine_coef_address

# The sat strategy found no trace with rst_n low, so a reset value fault
# passed it. Every partition is proved with sby instead.
[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
