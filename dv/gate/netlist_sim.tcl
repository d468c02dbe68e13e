# Netlist for Verilator

yosys -import

# Read the cells as their Liberty functions and the macros as black boxes.
# A cell without a function is left out, so the hierarchy check below stops
# on any instance of one.
puts "netlist: reading the standard cells from [file tail $::env(TKN_STDCELL_LIB)]"
read_liberty -ignore_miss_func $::env(TKN_STDCELL_LIB)
foreach lib [lsort [glob $::env(TKN_SRAM_LIB_DIR)/RM_IHPSG13_*_typ_1p20V_25C.lib]] {
  read_liberty -lib $lib
}

puts "netlist: reading $::env(TKN_NETLIST)"
read_verilog $::env(TKN_NETLIST)
hierarchy -check -top tkn_top

# Flatten down to the cell functions and the macros. Verilator takes far
# longer to inline the cell instances of the hierarchical netlist itself.
puts "netlist: flattening"
setattr -mod -unset keep_hierarchy
setattr -unset keep_hierarchy
flatten -noscopeinfo
opt_clean -purge
select -assert-none t:* {t:$_*} %d t:RM_IHPSG13_* %d

# Write it under its own name, so that a wrapper can take the name of the top
yosys rename tkn_top tkn_gate_netlist
hierarchy -top tkn_gate_netlist
puts "netlist: writing $::env(TKN_OUT)"
write_verilog -noattr $::env(TKN_OUT)
