# ============================================================================
# m64.eqy : mutant 64, scheduler request loop bound
# ============================================================================
# The extra iteration writes request_after[NUM_CARRIERS], outside the vector,
# and elaboration drops an out-of-range write. The mutated loop is in
# svk_viterbi itself, so its submodules, the same in gold and gate, are left
# as black boxes and only the logic of svk_viterbi is compared, at two
# carriers.

[gold]
read_slang --keep-hierarchy -f rtl/common/svk_common.f -f rtl/viterbi/svk_viterbi.f --top svk_viterbi -G NUM_CARRIERS=2
blackbox svk_input_buffer$* svk_viterbi_input$* svk_viterbi_acs$* svk_viterbi_traceback$*
prep -top svk_viterbi
opt_clean -purge
memory -nomap

[gate]
read_slang --keep-hierarchy -f rtl/common/svk_common.f -f build/eqy/m64/gate.f --top svk_viterbi -G NUM_CARRIERS=2
blackbox svk_input_buffer$* svk_viterbi_input$* svk_viterbi_acs$* svk_viterbi_traceback$*
prep -top svk_viterbi
opt_clean -purge
memory -nomap

[strategy sat]
use sat
depth 5
