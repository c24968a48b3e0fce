# ============================================================================
# synth_timing.tcl : worst setup slack on data pins after synthesis
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Reset pins are left out because the reset net is buffered only at placement
set path_limit 20000
set output [open $::env(REPORTS_DIR)/synth_timing.txt w]
set worst_found 0
set failing 0
set unit_worst [dict create]

foreach path_end [find_timing_paths -path_delay max -group_path_count $path_limit \
                    -endpoint_path_count 1 -sort_by_slack] {
  if {[string match "*recovery*" [$path_end check_role]]} {
    continue
  }
  set slack [get_property $path_end slack]
  set endpoint [get_full_name [get_property $path_end endpoint]]
  if {!$worst_found} {
    puts $output "worst_slack_ps [format %.1f $slack]"
    puts $output "worst_start [get_full_name [get_property $path_end startpoint]]"
    puts $output "worst_end $endpoint"
    set worst_found 1
  }
  if {$slack < 0} {
    incr failing
    set unit [lindex [split $endpoint /] 0]
    if {![dict exists $unit_worst $unit]} {
      dict set unit_worst $unit [list $slack [get_full_name [get_property $path_end startpoint]] \
                                   $endpoint]
    }
  }
}

puts $output "failing_endpoints $failing"
puts $output "path_limit $path_limit"
dict for {unit record} $unit_worst {
  lassign $record slack start end
  puts $output "unit_worst $unit [format %.1f $slack] $start $end"
}
close $output

if {!$worst_found} {
  error "synth_timing: no timed path"
}
