# ============================================================================
# top_timing.tcl : full build timed from unit timing models
# ============================================================================

foreach lib $::env(SVK_TIMING_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SVK_NETLIST)
link_design svk_demod_top
read_sdc $::env(SVK_SDC)

# Worst setup path between units and at the chip ports
set output [open $::env(SVK_REPORT) w]
set paths [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]
if {[llength $paths] == 0} {
  error "top_timing: no timed path"
}
set path_end [lindex $paths 0]
puts $output [format "worst_slack_ps %.1f" [get_property $path_end slack]]
puts $output "worst_start [get_full_name [get_property $path_end startpoint]]"
puts $output "worst_end [get_full_name [get_property $path_end endpoint]]"
close $output

report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max
