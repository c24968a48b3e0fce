# ============================================================================
# m24.eqy : mutant 24, output idle loop bound
# ============================================================================
# The extra iteration reads and writes index NUM_CARRIERS. The language drops
# the write, and in the simulator's reading, in which the index wraps to
# carrier 0, it repeats the first iteration. run.sh proves both readings and
# puts the gate file list of each in place of @GATE_LIST@.

[gold]
read_slang -f rtl/common/svk_common.f -f rtl/output/svk_output.f --top svk_output -G NUM_CARRIERS=4
prep -top svk_output
memory -nomap

[gate]
read_slang -f rtl/common/svk_common.f -f @GATE_LIST@ --top svk_output -G NUM_CARRIERS=4
prep -top svk_output
memory -nomap

# The sat strategy found no trace with rst_n low, so a reset value fault
# passed it. Every partition is proved with sby instead.
[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
