# ============================================================================
# m64.eqy : mutant 64, scheduler request loop bound
# ============================================================================
# The extra iteration writes request_after[NUM_CARRIERS]. The language drops a
# write outside the vector, but Verilator cuts the index to the vector's
# address bits and writes request_after[0] with request[0], which changes the
# round-robin order. run.sh proves both readings of the loop, and the second
# fails. The mutated loop is in svk_viterbi itself, so its submodules, the
# same in gold and gate, are left as black boxes and only the logic of
# svk_viterbi is compared, at two carriers.

[gold]
read_slang --keep-hierarchy -f rtl/common/svk_common.f -f rtl/viterbi/svk_viterbi.f --top svk_viterbi -G NUM_CARRIERS=2
blackbox svk_input_buffer$* svk_viterbi_input$* svk_viterbi_acs$* svk_viterbi_traceback$*
prep -top svk_viterbi
opt_clean -purge
memory -nomap

[gate]
read_slang --keep-hierarchy -f rtl/common/svk_common.f -f @GATE_LIST@ --top svk_viterbi -G NUM_CARRIERS=2
blackbox svk_input_buffer$* svk_viterbi_input$* svk_viterbi_acs$* svk_viterbi_traceback$*
prep -top svk_viterbi
opt_clean -purge
memory -nomap

# The sat strategy passed a gate with a reset value changed, so every
# partition is proved with sby instead.
[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
