# ============================================================================
# timing_model.tcl : timing models of a synthesized block
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set views $::env(SVK_MODEL_DIR)
set cell $::env(SVK_MODEL_CELL)
file mkdir $views

# One model per corner, taken before placement like the timing of its parent
foreach corner $::env(CORNERS) {
  write_timing_model -scene $corner -library_name ${cell}_$corner -cell_name $cell \
    $views/${cell}_$corner.lib
}
