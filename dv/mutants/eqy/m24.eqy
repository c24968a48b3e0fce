# ============================================================================
# m24.eqy : mutant 24, output idle loop bound
# ============================================================================
# The gate file list is written by run.sh before eqy starts.

[gold]
read_slang -f rtl/common/svk_common.f -f rtl/output/svk_output.f --top svk_output -G NUM_CARRIERS=4
prep -top svk_output
memory -nomap

[gate]
read_slang -f rtl/common/svk_common.f -f build/eqy/m24/gate.f --top svk_output -G NUM_CARRIERS=4
prep -top svk_output
memory -nomap

# The sat strategy found no trace with rst_n low, so a reset value fault
# passed it. Every partition is proved with sby instead.
[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
