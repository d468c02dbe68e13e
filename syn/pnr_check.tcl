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
