# ============================================================================
# gls_flatten.tcl : one netlist flattened onto ASAP7 Liberty gates
# ============================================================================

yosys -import

# Cells, macros and netlist
read_liberty -ignore_miss_func {*}$::env(GLS_LIBERTY)
read_verilog -sv -lib {*}$::env(GLS_MACROS)
read_verilog {*}$::env(GLS_PIECE)
hierarchy -auto-top

# The units stay modules, because the testbench binds into them, and so does
# the hardened multiplier, which the engine holds 94 times
setattr -mod -unset keep_hierarchy
foreach module $::env(GLS_KEEP) {
  setattr -mod -set keep_hierarchy 1 =$module
}

# Plain gates and flops
flatten -noscopeinfo
opt_clean -purge
stat
write_verilog -noattr $::env(GLS_PIECE_FLAT)
