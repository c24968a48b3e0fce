# ============================================================================
# m49.eqy : mutant 49, delivered loop bound
# ============================================================================
# The extra iteration writes delivered[NUM_CARRIERS], outside the vector. The
# language drops the write, and in the simulator's reading, in which the index
# wraps to carrier 0, it repeats the write of the first iteration. run.sh
# proves both readings. The mutated loop is in svk_acq itself, so its two
# submodules, the same in gold and gate, are left as black boxes and only the
# logic of svk_acq is compared, at two carriers.

[gold]
read_slang --keep-hierarchy -f rtl/common/svk_common.f -f rtl/acq/svk_acq.f --top svk_acq -G NUM_CARRIERS=2
blackbox svk_acq_collect$* svk_acq_pass$*
prep -top svk_acq
opt_clean -purge
memory -nomap

[gate]
read_slang --keep-hierarchy -f rtl/common/svk_common.f -f @GATE_LIST@ --top svk_acq -G NUM_CARRIERS=2
blackbox svk_acq_collect$* svk_acq_pass$*
prep -top svk_acq
opt_clean -purge
memory -nomap

# The sat strategy passed a gate with a reset value changed, so every
# partition is proved with sby instead.
[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
