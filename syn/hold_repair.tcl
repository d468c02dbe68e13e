# Hold repair of the synthesized netlist

set reports $::env(TKN_REPORTS)

# Keep the hierarchy, by which the timing reports sum cells into units
set link_options -hier

proc leaf_cells {} {
  return [get_cells -hierarchical -filter "is_hierarchical == 0" *]
}

proc worst_slack {kind scene} {
  set worst ""
  foreach path_end [find_timing_paths -path_delay $kind -scenes $scene -group_path_count 1] {
    set slack [get_property $path_end slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    error "no $kind path at the $scene corner"
  }
  return [format "%.3f" $worst]
}

# Read the cell and macro abstracts, which the resizer needs to add cells
read_lef $::env(TKN_TECH_LEF)
read_lef $::env(TKN_STDCELL_LEF)
foreach lef [lsort [glob $::env(TKN_SRAM_LEF_DIR)/*.lef]] {
  read_lef $lef
}

# Read the libraries, the netlist and the constraints
source [file join [file dirname [info script]] read_design.tcl]
set_false_path -from $reset_sources

# Note the cells and slacks before repair
puts "TKN_PROGRESS slacks before repair"
set cells_before [dict create]
foreach cell [leaf_cells] {
  dict set cells_before [get_full_name $cell] 1
}
set hold_before [worst_slack min fast]
set setup_before [worst_slack max slow]

# Repair hold at both corners on cell delays alone. Nothing is placed, so
# there are no wire parasitics to estimate and the resizer times the pin
# loads, as the timing reports do. It adds no buffer that would take a setup
# path below zero.
puts "TKN_PROGRESS hold repair, [dict size $cells_before] cells"
suppress_message EST 27
repair_timing -hold -verbose

# List the inserted cells by type
set buffers [dict create]
set buffer_area [dict create]
foreach cell [leaf_cells] {
  if {![dict exists $cells_before [get_full_name $cell]]} {
    set ref [get_property $cell ref_name]
    dict incr buffers $ref
    dict set buffer_area $ref [get_property [get_lib_cells -of_objects $cell] area]
  }
}

# Write the repaired netlist and the summary
puts "TKN_PROGRESS writing the repaired netlist"
write_verilog $::env(TKN_OUT)
set summary [open $reports/hold_repair.txt w]
puts $summary "TKN_HOLD_SLACK before $hold_before $setup_before"
puts $summary "TKN_HOLD_SLACK after [worst_slack min fast] [worst_slack max slow]"
foreach ref [lsort [dict keys $buffers]] {
  set count [dict get $buffers $ref]
  puts $summary [format "TKN_HOLD_BUFFER %s %d %.3f" $ref $count \
    [expr {$count * [dict get $buffer_area $ref]}]]
}
puts $summary "TKN_HOLD_DONE"
close $summary
puts "TKN_PROGRESS done"
