# Pin edges of the check lanes

# Put the ports that go to the layered decoder on the left edge and those of
# the row-data and sign memories, with the controls, reset and clock that
# tkn_cnu drives, on the right edge. The groups then stand in two columns in
# tkn_cnu, the right one mirrored, each facing its memories in one direction.
set decoder_ports {
  cnu_clear
  cnu_rd_pos_s1*
  cnu_rd_msg_s2*
  cnu_rd_valid_s3
  cnu_rd_first_s3
  cnu_rd_last_s3
  cnu_rd_pos_s3*
  cnu_rd_set_s3
  cnu_rd_v2c_s3*
  cnu_wr_pos_s1*
  cnu_wr_set_s1
  cnu_wr_sign_s1*
  cnu_wr_msg_s2*
}
set memory_ports {
  clk
  rst_n
  cnu_copy
  cnu_clear_next
  cnu_load_next
  cnu_row_in*
  cnu_rd_sign_s1*
  cnu_wr_edge_sign_s2*
  cnu_row_out*
}

# Check that every port has exactly one edge
set counts [dict create left 0 right 0]
foreach bterm [[ord::get_db_block] getBTerms] {
  set name [$bterm getName]
  set edges {}
  foreach {edge patterns} [list left $decoder_ports right $memory_ports] {
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        lappend edges $edge
        break
      }
    }
  }
  if {[llength $edges] != 1} {
    error "lane pin $name has [llength $edges] edges"
  }
  dict incr counts [lindex $edges 0]
}
puts "Lane pins: [dict get $counts left] on the left edge, [dict get $counts right] on the right edge"

set_io_pin_constraint -region left:* -pin_names $decoder_ports
set_io_pin_constraint -region right:* -pin_names $memory_ports
