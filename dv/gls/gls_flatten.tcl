# ============================================================================
# gls_flatten.tcl : one netlist flattened onto ASAP7 Liberty gates
# ============================================================================

yosys -import

# Cells, macros and netlist
read_liberty -ignore_miss_func {*}$::env(GLS_LIBERTY)
read_verilog -sv -lib {*}$::env(GLS_MACROS)
read_verilog {*}$::env(GLS_PIECE)
hierarchy -auto-top

# The units stay modules of their own, because the testbench binds into them
setattr -mod -unset keep_hierarchy
foreach unit $::env(GLS_UNITS) {
  setattr -mod -set keep_hierarchy 1 =$unit
}

# Plain gates and flops
flatten -noscopeinfo
opt_clean -purge
stat
write_verilog -noattr $::env(GLS_PIECE_FLAT)
