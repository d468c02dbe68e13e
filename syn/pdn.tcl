# Power grid with SRAM macros and block abstracts

# Build the platform's standard-cell grid, or for a block that enters another
# one as an abstract, the same grid without TopMetal2 and its ring, so that
# the parent can strap the block's TopMetal1 stripes from above
if {![info exists ::env(TKN_PDN_TOP)]} {
  source $::env(PLATFORM_DIR)/pdn.tcl
} else {
  add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
  add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
  global_connect
  set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}
  define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {TopMetal1}
  add_pdn_stripe -grid {grid} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} \
    -followpins
  add_pdn_stripe -grid {grid} -layer {TopMetal1} -width {2.200} -pitch {75.6} -offset {13.600}
  add_pdn_connect -grid {grid} -layers {Metal1 TopMetal1}
}

# Find the SRAM macros of this block
set sram_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && [string match RM_IHPSG13_* [$master getName]]
      && [lsearch -exact $sram_masters [$master getName]] < 0} {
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

# Strap the TopMetal1 stripes of a block abstract with TopMetal2
if {[info exists ::env(TKN_BLOCK_MACROS)]} {
  define_pdn_grid -macro -name {block} -voltage_domains {CORE} -cells $::env(TKN_BLOCK_MACROS)
  add_pdn_stripe -grid {block} -layer {TopMetal2} -width {2.2} -pitch {75.6} -offset {13.6}
  add_pdn_connect -grid {block} -layers {TopMetal1 TopMetal2}
}
