# ============================================================================
# m62.eqy : mutant 62, scheduler default pick
# ============================================================================
# The mutant changes the carrier index that the scan gives when no carrier
# requests. The pick is then not made, so the index is never used. Only the
# logic of svk_viterbi is compared, at two carriers, with its submodules as
# black boxes, and the scan result is left unmatched so that it is proved
# through the registers that read it.

[gold]
read_slang --keep-hierarchy -f rtl/common/svk_common.f -f rtl/viterbi/svk_viterbi.f --top svk_viterbi -G NUM_CARRIERS=2
blackbox svk_input_buffer$* svk_viterbi_input$* svk_viterbi_acs$* svk_viterbi_traceback$*
prep -top svk_viterbi
opt_clean -purge
memory -nomap

[gate]
read_slang --keep-hierarchy -f rtl/common/svk_common.f -f build/eqy/m62/gate.f --top svk_viterbi -G NUM_CARRIERS=2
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

[strategy sat]
use sat
depth 5
