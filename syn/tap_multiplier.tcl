# ============================================================================
# tap_multiplier.tcl : tap multipliers onto the hardened macro
# ============================================================================

# Every tap multiplier instance has a module of its own after elaboration.
# The gain multipliers (u_gain_i, u_gain_q) are narrower and keep their logic.
set cell $::env(SVK_HARD_CELL)
set taps [tee -q -s result.string select -list-mod {svk_engine_multiplier$*.u_multiplier_[iq]}]

foreach module [split [string trim $taps] "\n"] {
  if {$module ne ""} {
    chtype -map $module $cell
  }
}

hierarchy -top $::env(DESIGN_NAME)
log "tap_multiplier: [llength [split [string trim $taps] \"\n\"]] modules mapped onto $cell"
