# Layout checks of a finished block

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
set reports $::env(TKN_REPORTS)
set block [ord::get_db_block]

# Time with the extracted parasitics
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  puts "TKN_PARASITICS extracted"
} else {
  puts "TKN_PARASITICS missing"
}

# Report the worst path and every failing endpoint at both corners
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 -sort_by_slack \
      -digits 3 > $reports/${kind}_$corner.rpt
    report_checks -path_delay $delay -scenes $corner -group_path_count 1000000 \
      -endpoint_path_count 1 -unique_paths_to_endpoint -slack_max 0 -format end \
      -digits 3 > $reports/${kind}_${corner}_failing.rpt
  }
}

# Measure the clock insertion delay at the register clock pins at both
# corners (the latest arrival is the slow corner's, the earliest the fast
# one's), and that of the reference flop the port delays refer to
proc insertion_line {tag pins} {
  foreach {kind property} {slow arrival_max_rise fast arrival_min_rise} {
    set values($kind) {}
    foreach pin $pins {
      set arrival [get_property $pin $property]
      if {$arrival ne "" && [string is double $arrival]} {
        lappend values($kind) $arrival
      }
    }
  }
  if {[llength $values(slow)] == 0 || [llength $values(fast)] == 0} {
    return "$tag none 0 [llength $pins]"
  }
  set line $tag
  foreach kind {slow fast} {
    set sorted [lsort -real $values($kind)]
    set sum 0.0
    foreach value $sorted {
      set sum [expr {$sum + $value}]
    }
    append line [format " %.3f %.3f %.3f" [lindex $sorted 0] [expr {$sum / [llength $sorted]}] \
      [lindex $sorted end]]
  }
  return "$line [llength $values(slow)] [llength $pins]"
}
report_clock_latency -clocks clk -scenes slow -digits 3 > $reports/clock_latency_slow.rpt
report_clock_latency -clocks clk -scenes fast -digits 3 > $reports/clock_latency_fast.rpt
puts [insertion_line TKN_INSERTION [all_registers -clock_pins]]
set sdc_file [open $::env(RESULTS_DIR)/6_final.sdc r]
set sdc_text [read $sdc_file]
close $sdc_file
if {[regexp -- {-reference_pin \[get_pins \{([^\}]+)\}\]} $sdc_text -> ref_name]} {
  puts "TKN_REFERENCE_PIN $ref_name"
  puts [insertion_line TKN_REFERENCE [get_pins $ref_name]]
} else {
  puts "TKN_REFERENCE_PIN none"
}

# List the paths from an input to an output through logic alone, with the
# worst setup slack at the slow corner and hold slack at the fast corner of
# each pair of ports. A path between two ports cannot pass through a flop.
proc port_name {pin} {
  regsub {\[[0-9]+\]$} [get_full_name $pin] {} name
  return $name
}
set input_ports [dict create]
foreach port [all_inputs -no_clocks] {
  dict lappend input_ports [port_name $port] $port
}
set pair_slack [dict create]
dict for {input from} $input_ports {
  foreach {kind delay scene} {setup max slow hold min fast} {
    foreach path_end [find_timing_paths -from $from -to [all_outputs] -path_delay $delay \
        -scenes $scene -group_path_count 1000000 -endpoint_path_count 1] {
      set key [list $input [port_name [get_property $path_end endpoint]] $kind]
      set slack [get_property $path_end slack]
      if {![dict exists $pair_slack $key] || $slack < [dict get $pair_slack $key]} {
        dict set pair_slack $key $slack
      }
    }
  }
}
set port_paths 0
set rpt [open $reports/port_paths.rpt w]
foreach key [lsort [dict keys $pair_slack]] {
  lassign $key input output kind
  if {$kind ne "setup"} continue
  set hold [expr {[dict exists $pair_slack [list $input $output hold]] ?
    [format %.3f [dict get $pair_slack [list $input $output hold]]] : "none"}]
  set line [format "TKN_PORT_PATH %s %s %.3f %s" $input $output [dict get $pair_slack $key] $hold]
  puts $line
  puts $rpt $line
  incr port_paths
}
close $rpt
puts "TKN_PORT_PATHS_DONE $port_paths"

# Count the signal nets left without wires
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts "TKN_NETS $nets $unrouted"

# Count cells and area, fill cells apart
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
set fill 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master isFiller] || [string match sg13g2_fill_* [$master getName]]} {
    incr fill
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
set die_area [expr {[ord::dbu_to_microns [$die dx]] * [ord::dbu_to_microns [$die dy]]}]
puts "TKN_INSTANCES $cells $fill $macros"
puts [format "TKN_AREA %.0f %.0f %.0f" $cell_area $macro_area $die_area]
puts "TKN_DONE"
