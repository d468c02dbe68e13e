# Takin-ECC timing constraints

# Clock
set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]

# Port delays refer to a virtual clock on the same tree. Its source latency
# is the insertion delay that the block's own flops see after the clock-tree
# step (TKN_CLOCK_LATENCY, one figure per layout block in syn/config.mk), so
# a port models a neighbour's flop on that tree. The minimum input delay then
# holds against the block's propagated clock, and hold repair leaves the
# inputs alone. Synthesis times an ideal clock, so it sets no latency. The
# latency is given as source latency because the flow drops a virtual
# clock's network latency after the clock tree.
set clk_latency 0.0
if {[info exists ::env(TKN_CLOCK_LATENCY)] && $::env(TKN_CLOCK_LATENCY) ne ""} {
  set clk_latency $::env(TKN_CLOCK_LATENCY)
}
create_clock -name clk_port -period $clk_period
set_clock_latency -source $clk_latency [get_clocks clk_port]

# Every peer runs on the same clock. Its outputs settle within 30% of the
# period and hold for at least 0.3 ns after the edge.
set input_max [expr {0.3 * $clk_period}]
set input_min 0.3

# A peer needs 30% of the period for wiring and setup. Every output holds
# for as long as every input is assumed to, so that two blocks that each
# meet their own constraints also meet hold between them.
set output_max [expr {0.3 * $clk_period}]
set output_min [expr {-$input_min}]

# Inputs, rst_n included
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_port -max $input_max $data_inputs
set_input_delay -clock clk_port -min $input_min $data_inputs
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs

# Outputs
set_output_delay -clock clk_port -max $output_max [all_outputs]
set_output_delay -clock clk_port -min $output_min [all_outputs]
set_load 0.02 [all_outputs]
