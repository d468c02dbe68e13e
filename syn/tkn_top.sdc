# Takin-ECC timing constraints

# Clock
set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]

# Port delays refer to the clock that a flop of the block itself sees. A
# port models a neighbour's flop on the same tree, which gets the clock about
# when the block's own flops do, and that insertion delay differs by corner
# (0.612 ns at the slow corner and 0.317 ns at the fast one on tkn_out), so
# no single latency figure holds setup at the slow corner and hold at the
# fast one together. Each port delay is therefore given against the clock
# arrival at one reference flop (-reference_pin): before the clock tree the
# clock is ideal and the arrival is zero; after it the arrival is the
# propagated insertion delay of that flop at each corner. The reference is
# the first standard-cell flop by name, so that every step picks the same one;
# the layout checks print its arrival beside the block's mean at both
# corners. The minimum input delay then holds against the block's propagated
# clock, and hold repair leaves the inputs alone.
#
# The floorplan step deletes logic whose output reaches nothing, after these
# constraints are read, and a reference pin on a deleted flop crashes the
# timer. A flop whose only endpoint is its own input is skipped for that
# reason (the status flop of the bit-flipping decoder is one in tkn_hdp).
set ref_names {}
foreach ref_cell [all_registers -edge_triggered -cells] {
  if {[string match sg13g2_* [get_property $ref_cell ref_name]]} {
    lappend ref_names [get_full_name $ref_cell]
  }
}
set ref_name ""
foreach name [lsort $ref_names] {
  foreach path_end [find_timing_paths -from [get_cells $name] -unconstrained \
      -group_path_count 2 -endpoint_path_count 1] {
    if {[string first "$name/" [get_full_name [get_property $path_end endpoint]]] != 0} {
      set ref_name $name
      break
    }
  }
  if {$ref_name ne ""} {
    break
  }
}
if {$ref_name eq ""} {
  error "no standard-cell flop that drives other logic to refer the port delays to"
}
set ref_pin [get_pins -of_objects [get_cells $ref_name] -filter "direction == input && is_clock"]
if {[llength $ref_pin] != 1} {
  error "the reference flop $ref_name has no single clock pin"
}

# Every output settles within 30% of the period and holds for 0.3 ns after
# the edge. Every input is assumed to arrive only at 40% of the period and to
# hold for only 0.1 ns, so that 1.25 ns of setup and 0.2 ns of hold are left
# for the route between two blocks and the skew between their clock trees,
# which no block run sees.
#
# An output launched straight from a flop leaves it about 0.13 ns after the
# edge at the fast corner, so holding 0.3 ns takes a hold buffer or two per
# output bit. With the flat tables on its ports, 2,842 outputs of tkn_reg
# needed them, and the flow's hold margin of 0.2 ns, which exceeds that
# clock-to-output delay, added about 8,400 flop-to-flop transfers with no
# logic between them (the table copies at a commit among them). The tables
# now cross no block boundary, which removes most of those outputs.
set output_settle [expr {0.3 * $clk_period}]
set output_hold 0.3
set input_max [expr {0.4 * $clk_period}]
set input_min 0.1
set output_max [expr {$clk_period - $output_settle}]
set output_min [expr {-$output_hold}]

# No path crosses a block from an input to an output through logic, except
# the ports between tkn_cnu, its lane groups and tkn_lsd, which the parent
# times from flop to flop through the abstracts' timing arcs. The table gives
# each such port the time after the edge by which it settles. Its block's
# output delay leaves the rest of the period to the receiver, and the block
# that receives it assumes that arrival. The figures split the period between
# the parent's wire and the abstract: the s1 tags cross the die of tkn_cnu to
# every group, the signs leave SRAM macros about 5.3 ns after the edge at the
# slow corner, and the s2 messages leave the groups' flops through a lane arc
# of about 3 ns.
set settle_budget {
  cnu_lsd_rd_msg_s2   6.25
  cnu_lsd_wr_msg_s2   6.25
  lsd_cnu_wr_sign_s1  7.25
  cnu_rd_pos_s1       8.25
  cnu_wr_pos_s1       8.25
  cnu_wr_set_s1       8.25
  cnu_rd_sign_s1      7.75
  cnu_wr_sign_s1      9.75
  cnu_rd_msg_s2       4.75
  cnu_wr_msg_s2       4.75
  cnu_wr_edge_sign_s2 4.75
}

# Inputs, rst_n included
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -reference_pin $ref_pin -max $input_max $data_inputs
set_input_delay -clock clk -reference_pin $ref_pin -min $input_min $data_inputs
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs

# Outputs
set_output_delay -clock clk -reference_pin $ref_pin -max $output_max [all_outputs]
set_output_delay -clock clk -reference_pin $ref_pin -min $output_min [all_outputs]
set_load 0.02 [all_outputs]

# Ports between tkn_cnu, its lane groups and tkn_lsd, by the time at which
# they settle
foreach {port_name settle} $settle_budget {
  set pattern [format {%s(\[[0-9]+\])?} $port_name]
  set budget_inputs [get_ports -quiet -regexp -filter "direction == input" $pattern]
  if {[llength $budget_inputs] > 0} {
    set_input_delay -clock clk -reference_pin $ref_pin -max $settle $budget_inputs
  }
  set budget_outputs [get_ports -quiet -regexp -filter "direction == output" $pattern]
  if {[llength $budget_outputs] > 0} {
    set_output_delay -clock clk -reference_pin $ref_pin -max [expr {$clk_period - $settle}] \
      $budget_outputs
  }
}
