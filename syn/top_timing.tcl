# ============================================================================
# top_timing.tcl : full build timed from unit timing models
# ============================================================================

foreach lib $::env(SVK_TIMING_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SVK_NETLIST)
link_design svk_demod_top
read_sdc $::env(SVK_SDC)

# top_report.py reads every section below and fails on a missing one
proc section {name} {
  puts "=== section $name"
}

# Unit instances and their models
section instances
set units 0
foreach instance [get_cells *] {
  set reference [get_property $instance ref_name]
  if {![string match svk_* $reference]} {
    continue
  }
  if {[llength [get_lib_cells -quiet */$reference]] == 0} {
    error "top_timing: instance [get_full_name $instance] of $reference has no timing model"
  }
  puts "instance [get_full_name $instance] $reference"
  incr units
}
puts "unit_count $units"

section check_setup
with_output_to_variable setup_text {
  check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops
}
puts -nonewline $setup_text

# Driver of each unconstrained endpoint, and the arcs into that driver
section unconstrained
foreach line [split $setup_text "\n"] {
  set name [string trim $line]
  if {[llength [get_pins -quiet $name]] != 0} {
    set net [get_nets -of_objects [get_pins $name]]
  } elseif {[llength [get_ports -quiet $name]] != 0} {
    set net [get_nets $name]
  } else {
    continue
  }
  set drivers [get_pins -quiet -of_objects $net -filter "direction == output"]
  if {[llength $drivers] == 0} {
    puts "unconstrained $name driver none arcs 0"
    continue
  }
  set driver [lindex $drivers 0]
  set arcs [llength [get_timing_edges -to $driver]]
  puts "unconstrained $name driver [get_full_name $driver] arcs $arcs"
}

# Worst setup paths
section worst_slack
report_worst_slack -max -digits 1
report_tns -digits 1
set failing [find_timing_paths -path_delay max -group_path_count 100000 \
               -endpoint_path_count 1 -slack_max 0]
puts "failing_endpoints [llength $failing]"

section endpoints
report_checks -path_delay max -group_path_count 10 -format end -digits 1

section worst_path
report_checks -path_delay max -fields {fanout input_pin} -digits 1

section end
