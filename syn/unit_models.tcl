# ============================================================================
# unit_models.tcl : unit black boxes without parameters
# ============================================================================

# The unit models are fixed at one carrier count and take no parameters
setparam -unset NUM_CARRIERS -unset INPUT_WIDTH -unset SOFT_WIDTH t:svk_*
