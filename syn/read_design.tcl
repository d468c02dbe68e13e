# Design setup at both corners

set top $::env(TKN_TOP)
set netlist $::env(TKN_NETLIST)
set sdc_file $::env(TKN_SDC)
set stdcell_dir $::env(TKN_STDCELL_LIB_DIR)
set sram_dir $::env(TKN_SRAM_LIB_DIR)

# Read the slow and fast libraries
define_corners slow fast
read_liberty -corner slow $stdcell_dir/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $stdcell_dir/sg13g2_stdcell_fast_1p32V_m40C.lib
foreach lib [lsort [glob $sram_dir/*_slow_1p08V_125C.lib]] {
  read_liberty -corner slow $lib
}
foreach lib [lsort [glob $sram_dir/*_fast_1p32V_m55C.lib]] {
  read_liberty -corner fast $lib
}

# Link the netlist and apply the constraints
read_verilog $netlist
link_design {*}$link_options $top
read_sdc $sdc_file

# Time data pins only. The reset net is not buffered before placement, so
# recovery and removal checks on it mean nothing yet.
set sta_recovery_removal_checks_enabled 0

# Find the reset tree sources, rst_n and the flops of the reset synchronizers.
# They drive thousands of unbuffered pins here, which gives them a slew of
# many nanoseconds that buffering at placement removes, so the caller sets
# their paths aside until layout.
set reset_sources [get_ports -quiet rst_n]
foreach cell [all_registers -cells] {
  if {[regexp {(^|/)u_rst_sync/} [get_full_name $cell]]
      && [regexp {^sg13g2_(s?dfr|sdfbb|dl[hl])} [get_property $cell ref_name]]} {
    lappend reset_sources $cell
  }
}
