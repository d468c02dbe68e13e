`verilator_config

// The macro models take every BIST input so that their ports match the PDK
// macros, and read only the enable, which the wrappers hold low.
lint_off -rule UNUSEDSIGNAL -file "*dv/macros/RM_IHPSG13_*" -match "*BIST_*"
