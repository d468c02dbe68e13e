# Power grid with SRAM macros

# Build the platform's standard-cell grid
source $::env(PLATFORM_DIR)/pdn.tcl

# Find the SRAM macros of this block
set sram_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && [lsearch -exact $sram_masters [$master getName]] < 0} {
    lappend sram_masters [$master getName]
  }
}

# Join the macro rails to the core nets
if {[llength $sram_masters] > 0} {
  add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
  add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
  add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
  global_connect

  # Strap the Metal4 macro rails with Metal5 up to the TopMetal1 stripes
  define_pdn_grid -macro -name {sram} -voltage_domains {CORE} -cells $sram_masters
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.2} -pitch {15.12} -offset {5.0}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
