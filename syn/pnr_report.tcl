# ============================================================================
# pnr_report.tcl : routed layout slack per corner and route checks
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Parasitics extracted by the final stage, or estimated from placement
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -placement
}

set output [open $::env(REPORTS_DIR)/pnr_summary.txt w]

# Setup and hold per corner
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
                 -sort_by_slack]
    if {[llength $paths] == 0} {
      error "pnr_report: no $check path at corner $corner"
    }
    set path_end [lindex $paths 0]
    puts $output [format "%s_%s_slack_ps %.1f %s %s" $corner $check \
                    [get_property $path_end slack] \
                    [get_full_name [get_property $path_end startpoint]] \
                    [get_full_name [get_property $path_end endpoint]]]
  }
}

# Signal nets with pins on more than one instance and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] != "SIGNAL" || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $output "unrouted_nets $unrouted"

# Router violations left after detailed routing
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  error "pnr_report: missing 5_route_drc.rpt"
}
set handle [open $drc_file r]
set violations [regexp -all -line {^\s*violation type:} [read $handle]]
close $handle
puts $output "drc_violations $violations"
puts $output "instances [llength [[ord::get_db_block] getInsts]]"
close $output
