# Takin-ECC timing constraints

# Clock
set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]

# Every peer runs on the same clock. Its outputs settle within 30% of the
# period and hold for at least 0.3 ns after the edge.
set input_max [expr {0.3 * $clk_period}]
set input_min 0.3

# A peer needs 30% of the period for wiring and setup, and 0.1 ns of hold.
set output_max [expr {0.3 * $clk_period}]
set output_min -0.1

# Inputs, rst_n included
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs

# Outputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
set_load 0.02 [all_outputs]
