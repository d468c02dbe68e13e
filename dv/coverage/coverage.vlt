`verilator_config

// Count lines and branches of the RTL only. The cover points of the
// testbench and the bound checkers still count.
coverage_off -file "*dv/*"
