# Power grid with SRAM macros and block abstracts

# Build the platform's standard-cell grid, or for a block that enters another
# one as an abstract, a grid without the ring whose top stripes are the
# block's power pins (TKN_PDN_TOP). The parent straps those stripes from the
# layer above: TopMetal2 over a TopMetal1 top, TopMetal1 over a Metal5 top.
if {![info exists ::env(TKN_PDN_TOP)]} {
  source $::env(PLATFORM_DIR)/pdn.tcl
} else {
  add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
  add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
  global_connect
  set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}
  define_pdn_grid -name {grid} -voltage_domains {CORE} -pins $::env(TKN_PDN_TOP)
  add_pdn_stripe -grid {grid} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} \
    -followpins
  switch $::env(TKN_PDN_TOP) {
    TopMetal1 {
      add_pdn_stripe -grid {grid} -layer {TopMetal1} -width {2.200} -pitch {75.6} -offset {13.600}
      add_pdn_connect -grid {grid} -layers {Metal1 TopMetal1}
    }
    Metal5 {
      # Metal1 and Metal5 both run horizontally, so vertical Metal4 stripes
      # join them
      add_pdn_stripe -grid {grid} -layer {Metal4} -width {2.200} -pitch {75.6} -offset {13.600}
      add_pdn_stripe -grid {grid} -layer {Metal5} -width {2.200} -pitch {75.6} -offset {13.600}
      add_pdn_connect -grid {grid} -layers {Metal1 Metal4}
      add_pdn_connect -grid {grid} -layers {Metal4 Metal5}
    }
    default {
      error "TKN_PDN_TOP must be TopMetal1 or Metal5, not $::env(TKN_PDN_TOP)"
    }
  }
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

# Return the top layer of a block abstract's power pins
proc power_pin_top {master_name} {
  set master [[ord::get_db] findMaster $master_name]
  if {$master eq "NULL"} {
    error "block abstract $master_name is not in the libraries"
  }
  set top ""
  set top_level 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "POWER" && [$mterm getSigType] ne "GROUND"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer ne "NULL" && [$layer getType] eq "ROUTING" && [$layer getRoutingLevel] > $top_level} {
          set top_level [$layer getRoutingLevel]
          set top [$layer getName]
        }
      }
    }
  }
  if {$top eq ""} {
    error "block abstract $master_name has no power pins"
  }
  return $top
}

# Strap the power pins of each block abstract from the layer above
if {[info exists ::env(TKN_BLOCK_MACROS)]} {
  foreach master_name $::env(TKN_BLOCK_MACROS) {
    set pin_layer [power_pin_top $master_name]
    puts "Block abstract $master_name has its power pins on $pin_layer"
    switch $pin_layer {
      TopMetal1 {
        define_pdn_grid -macro -name "block_$master_name" -voltage_domains {CORE} -cells $master_name
        add_pdn_stripe -grid "block_$master_name" -layer {TopMetal2} -width {2.2} -pitch {75.6} \
          -offset {13.6}
        add_pdn_connect -grid "block_$master_name" -layers {TopMetal1 TopMetal2}
      }
      Metal5 {
        # The TopMetal1 stripes of this block's own grid cross the abstract
        define_pdn_grid -macro -name "block_$master_name" -voltage_domains {CORE} -cells $master_name
        add_pdn_connect -grid "block_$master_name" -layers {Metal5 TopMetal1}
      }
      default {
        error "block abstract $master_name has its power pins on $pin_layer"
      }
    }
  }
}
