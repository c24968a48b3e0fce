# ============================================================================
# unit_models.tcl : units of the full build onto their timing models
# ============================================================================

# The unit models stay out of ADDITIONAL_LIBS. The flow would otherwise hand
# them to read_slang as black boxes, and slang gives every such instance the
# unit's parameters and localparams, which a Liberty cell cannot declare, so
# hierarchy -check stops. The top is elaborated whole instead, and each unit
# instance is then retyped to its model.
set top    $::env(DESIGN_NAME)
set models [lsort [glob -nocomplain $::env(SVK_UNIT_MODELS)/*_WC.lib]]
if {[llength $models] == 0} {
  error "unit_models: no unit model in $::env(SVK_UNIT_MODELS)"
}
read_liberty -overwrite -setattr liberty_cell -lib {*}$models

# Retype unit instances
set units [list]
foreach model $models {
  set unit [regsub {_WC\.lib$} [file tail $model] ""]
  lappend units $unit
  set modules [string trim [tee -q -s result.string select -list-mod "${unit}\$${top}.*"]]
  if {[llength $modules] != 1} {
    error "unit_models: [llength $modules] instances of $unit in $top, expected one"
  }
  chtype -map [lindex $modules 0] $unit
}

set hierarchy_log [tee -s result.string hierarchy -check -top $top]
if {[regexp -line {Resizing cell port .*} $hierarchy_log resized]} {
  error "unit_models: model and top disagree on a port width ($resized)"
}

# Every model pin connected
foreach unit $units {
  set cell_text [tee -q -s result.string dump $top/t:$unit]
  set connected [regexp -all -inline -line {^\s*connect \\(\S+) } $cell_text]
  set pins [list]
  foreach {match pin} $connected {
    lappend pins $pin
  }
  foreach port [split [string trim [tee -q -s result.string select -list =$unit/x:*]] "\n"] {
    set pin [lindex [split $port /] 1]
    if {$pin ne "" && [lsearch -exact $pins $pin] < 0} {
      error "unit_models: pin $pin of model $unit is not connected in $top"
    }
  }
}

log "unit_models: [llength $units] units retyped to their models, ports agree"
