# Layout checks of a finished block

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
set reports $::env(TKN_REPORTS)

# Time with the extracted parasitics
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  puts "TKN_PARASITICS extracted"
} else {
  puts "TKN_PARASITICS missing"
}

# Report setup and hold at both corners
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 1 -sort_by_slack \
    -digits 3 > $reports/setup_$corner.rpt
  report_checks -path_delay min -scenes $corner -group_path_count 1 -sort_by_slack \
    -digits 3 > $reports/hold_$corner.rpt
}

# Count the signal nets left without wires
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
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
puts "TKN_INSTANCES [llength [[ord::get_db_block] getInsts]]"
puts "TKN_DONE"
