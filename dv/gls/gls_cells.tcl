# ============================================================================
# gls_cells.tcl : Liberty cell functions against the ASAP7 Verilog models
# ============================================================================

yosys -import

# Combinational Verilog models, without their UDP tables and specify blocks
set source [open $::env(GLS_CELL_MODELS)]
set cells {}
foreach {line name} [regexp -all -inline -line {^module\s+(\S+)} [read $source]] {
  lappend cells $name
}
close $source
read_verilog $::env(GLS_CELL_MODELS)
design -stash verilog

read_liberty -ignore_miss_func {*}$::env(GLS_LIBERTY)
design -stash liberty

# One equivalence proof per cell
foreach cell $cells {
  design -reset
  design -copy-from verilog -as gold $cell
  design -copy-from liberty -as gate $cell
  miter -equiv -flatten -make_assert gold gate miter
  hierarchy -top miter
  sat -verify -prove-asserts miter
}
puts "gls_cells: [llength $cells] combinational cells equal to their Liberty functions"
