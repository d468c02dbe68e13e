# Synthesis timing and area at both corners

set reports $::env(TKN_REPORTS)
set link_options {}
set path_count 10

proc value_or_zero {values key} {
  if {[dict exists $values $key]} {
    return [dict get $values $key]
  }
  return 0
}

# Read the libraries, the netlist and the constraints
source [file join [file dirname [info script]] read_design.tcl]

# Modules that count as units of their own. A nested unit (tkn_cnu inside
# tkn_lsd) is counted apart from its parent.
set unit_modules {tkn_reg tkn_rrs tkn_rlt tkn_ing tkn_cbm tkn_bfd tkn_cnu tkn_lsd tkn_sfb
  tkn_out tkn_enc}

# Find the hierarchical instances and the units among them
puts "TKN_PROGRESS collecting cells"
set instance_module [dict create]
set ram_lines {}
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 1" *] {
  set name [get_full_name $cell]
  set ref [get_property $cell ref_name]
  set module [lindex [split $ref \$] 0]
  dict set instance_module $name $module
  if {[regexp {^tkn_ram_(1r1w|1p)\$} $ref]} {
    lappend ram_lines "TKN_RAM $name $ref"
  }
}

# Name the unit that owns one hierarchical instance, by its nearest unit
# ancestor, or (top) outside every unit
set parent_unit [dict create "" "(top)"]
proc unit_of_parent {parent} {
  global parent_unit instance_module unit_modules
  if {[dict exists $parent_unit $parent]} {
    return [dict get $parent_unit $parent]
  }
  if {[dict exists $instance_module $parent]
      && [lsearch -exact $unit_modules [dict get $instance_module $parent]] >= 0} {
    set unit $parent
  } else {
    set split_at [string last / $parent]
    set unit [unit_of_parent [expr {$split_at < 0 ? "" : [string range $parent 0 [expr {$split_at - 1}]]}]]
  }
  dict set parent_unit $parent $unit
  return $unit
}

# Sum the leaf cells of every unit
set stdcell_area [dict create]
set cell_count [dict create]
set flop_count [dict create]
set macro_count [dict create]
set macro_area [dict create]
set unit_endpoints [dict create]
set syndrome_regs {}
set macro_lines {}
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 0" *] {
  set name [get_full_name $cell]
  set ref [get_property $cell ref_name]
  set split_at [string last / $name]
  set unit [unit_of_parent [expr {$split_at < 0 ? "" : [string range $name 0 [expr {$split_at - 1}]]}]]
  set area [get_property [get_lib_cells -of_objects $cell] area]
  if {[string match RM_IHPSG13_* $ref]} {
    dict incr macro_count $unit
    dict lappend unit_endpoints $unit $cell
    dict set macro_area $unit [expr {[value_or_zero $macro_area $unit] + $area}]
    lappend macro_lines "TKN_MACRO $name $ref"
    continue
  }
  dict set stdcell_area $unit [expr {[value_or_zero $stdcell_area $unit] + $area}]
  dict incr cell_count $unit
  if {[regexp {^sg13g2_(s?dfr|sdfbb|dl[hl])} $ref]} {
    dict incr flop_count $unit
    dict lappend unit_endpoints $unit $cell
    if {[regexp {[./]u_row/bfd_row_q} $name]} {
      lappend syndrome_regs $cell
    }
  }
}
dict set instance_module "(top)" $top
puts "TKN_PROGRESS [dict size $stdcell_area] units"

# Report the reset tree, then set it aside until layout
puts "TKN_PROGRESS reset tree paths, [llength $reset_sources] sources"
report_checks -path_delay max -scenes slow -from $reset_sources -digits 3 -fields {fanout} \
  > $reports/reset_slow.rpt
set_false_path -from $reset_sources

# Report the worst paths
puts "TKN_PROGRESS setup paths at the slow corner"
report_checks -path_delay max -scenes slow -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack -digits 3 -fields {fanout} > $reports/setup_slow.rpt
puts "TKN_PROGRESS hold paths at the fast corner"
report_checks -path_delay min -scenes fast -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack -digits 3 -fields {fanout} > $reports/hold_fast.rpt

# Find the worst setup and hold paths that end in each unit
dict set unit_endpoints "(ports)" [all_outputs]
proc write_unit_worst {kind scene file_name} {
  global unit_endpoints
  puts "TKN_PROGRESS worst $kind path per unit at the $scene corner"
  set unit_worst [dict create]
  foreach end_unit [lsort [dict keys $unit_endpoints]] {
    # Keep the first path of the worst group
    foreach path_end [find_timing_paths -path_delay $kind -scenes $scene \
        -to [dict get $unit_endpoints $end_unit] -group_path_count 1 -sort_by_slack] {
      if {[dict exists $unit_worst $end_unit]} {
        break
      }
      dict set unit_worst $end_unit [format "TKN_UNIT_SLACK %s %.3f %s %s" $end_unit \
        [get_property $path_end slack] [get_full_name [get_property $path_end startpoint]] \
        [get_full_name [get_property $path_end endpoint]]]
    }
  }
  set unit_file [open $file_name w]
  foreach end_unit [lsort [dict keys $unit_worst]] {
    puts $unit_file [dict get $unit_worst $end_unit]
  }
  close $unit_file
}
write_unit_worst max slow $reports/unit_slack.txt
write_unit_worst min fast $reports/unit_hold.txt

# Group every failing endpoint by the units at its two ends
proc unit_of_pin {pin_name} {
  set split_at [string last / $pin_name]
  if {$split_at < 0} {
    return "(ports)"
  }
  set instance [string range $pin_name 0 [expr {$split_at - 1}]]
  set split_at [string last / $instance]
  return [unit_of_parent [expr {$split_at < 0 ? "" : [string range $instance 0 [expr {$split_at - 1}]]}]]
}
proc write_failing {kind scene file_name} {
  puts "TKN_PROGRESS failing $kind endpoints at the $scene corner"
  set pair_count [dict create]
  set pair_total [dict create]
  set pair_worst [dict create]
  foreach path_end [find_timing_paths -path_delay $kind -scenes $scene -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack] {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    set slack [get_property $path_end slack]
    set pair "[unit_of_pin $start] [unit_of_pin $end]"
    dict incr pair_count $pair
    dict set pair_total $pair [expr {[value_or_zero $pair_total $pair] + $slack}]
    if {![dict exists $pair_worst $pair]} {
      dict set pair_worst $pair [format "%.3f %s %s" $slack $start $end]
    }
  }
  set fail_file [open $file_name w]
  foreach pair [dict keys $pair_count] {
    puts $fail_file [format "TKN_FAIL %s %d %.3f %s" $pair [dict get $pair_count $pair] \
      [dict get $pair_total $pair] [dict get $pair_worst $pair]]
  }
  puts $fail_file "TKN_FAIL_DONE"
  close $fail_file
}
write_failing max slow $reports/setup_failing.txt
write_failing min fast $reports/hold_failing.txt

# Write the area per unit and the macro instances
set area_file [open $reports/area.txt w]
foreach unit [lsort [dict keys $stdcell_area]] {
  puts $area_file [format "TKN_AREA %s %s %.3f %d %d %d %.3f" $unit \
    [dict get $instance_module $unit] [dict get $stdcell_area $unit] [dict get $cell_count $unit] \
    [value_or_zero $flop_count $unit] [value_or_zero $macro_count $unit] \
    [value_or_zero $macro_area $unit]]
}
foreach unit [lsort [dict keys $macro_count]] {
  if {![dict exists $stdcell_area $unit]} {
    puts $area_file [format "TKN_AREA %s %s 0.000 0 0 %d %.3f" $unit \
      [dict get $instance_module $unit] [dict get $macro_count $unit] [dict get $macro_area $unit]]
  }
}
foreach line $ram_lines {
  puts $area_file $line
}
foreach line $macro_lines {
  puts $area_file $line
}
close $area_file

# Report the syndrome loop of the bit-flipping decoder, row register to row register
puts "TKN_PROGRESS syndrome loop, [llength $syndrome_regs] registers"
set loop_file $reports/bfd_loop.rpt
if {[llength $syndrome_regs] > 0} {
  report_checks -path_delay max -scenes slow -from $syndrome_regs -to $syndrome_regs \
    -digits 3 -fields {fanout} > $loop_file
  report_checks -path_delay min -scenes fast -from $syndrome_regs -to $syndrome_regs \
    -digits 3 -fields {fanout} >> $loop_file

  # Count the logic levels between the two registers
  set depth_file [open $reports/bfd_loop_depth.txt w]
  foreach path_end [find_timing_paths -path_delay max -scenes slow -from $syndrome_regs \
      -to $syndrome_regs] {
    set levels 0
    foreach point [get_property $path_end points] {
      set pin [get_property $point pin]
      if {[get_property $pin direction] == "output"} {
        incr levels
      }
    }
    puts $depth_file "TKN_LOOP_DEPTH [expr {$levels - 1}]"
  }
  close $depth_file
} else {
  set empty [open $loop_file w]
  close $empty
}

# Look for input ports that reach an output port through logic alone. Every
# flop and macro is cut and the reset exceptions are lifted first, so any path
# that is left passes through combinational cells and latches only.
puts "TKN_PROGRESS input to output paths through logic alone"
unset_path_exceptions -from $reset_sources
set cut_cells [all_registers -edge_triggered -cells]
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 0" *] {
  if {[string match RM_IHPSG13_* [get_property $cell ref_name]]} {
    lappend cut_cells $cell
  }
}
set_disable_timing $cut_cells
set through_file [open $reports/input_output.txt w]
foreach path_end [find_timing_paths -path_delay max -scenes slow -unconstrained \
    -from [all_inputs -no_clocks] -to [all_outputs] -group_path_count 1000000 \
    -endpoint_path_count 1 -sort_by_slack] {
  set delay [get_property [lindex [get_property $path_end points] end] arrival]
  puts $through_file [format "TKN_THROUGH %s %s %.3f" \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]] $delay]
}
puts $through_file "TKN_THROUGH_DONE [llength $cut_cells] cells cut"
close $through_file
puts "TKN_PROGRESS done"
