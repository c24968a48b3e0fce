# ============================================================================
# harden_views.tcl : timing models of a synthesized hard macro
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set views $::env(SVK_HARD_VIEWS)
set cell $::env(SVK_HARD_CELL)
file mkdir $views

# One model per corner, taken before placement like the timing of its parent
foreach corner $::env(CORNERS) {
  write_timing_model -scene $corner -library_name ${cell}_$corner -cell_name $cell \
    $views/${cell}_$corner.lib
}
