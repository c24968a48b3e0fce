# ============================================================================
# m62.eqy : mutant 62, scheduler default pick
# ============================================================================
# The mutant changes the carrier index that the scan gives when no carrier
# requests. The pick is then not made, so the index is never used. Only the
# logic of svk_viterbi is compared, at two carriers, with its submodules as
# black boxes. The scan result, its found flag and the pick are left
# unmatched, so that they are proved through the registers that read them.
# With the pick cut as a free input, sby found a pick with no request.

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

# Differing nets stay inside the partitions that read them
[match *]
gold-nomatch request_first
gate-nomatch request_first
gold-nomatch pick_carrier
gate-nomatch pick_carrier
gold-nomatch request_found
gate-nomatch request_found
gold-nomatch pick
gate-nomatch pick

# The sat strategy passed a gate with a reset value changed, so every
# partition is proved with sby instead.
[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
