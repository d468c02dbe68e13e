# Elaboration checks

# Elaborate the design read by read_slang
hierarchy -check
proc
flatten

# List latches, which the design never infers on purpose
log TKN_ELAB_LATCHES_BEGIN
select -list t:$dlatch t:$adlatch t:$dlatchsr t:$sr
log TKN_ELAB_LATCHES_END

# Report undriven and multiply driven nets and logic loops
check
scc

# Follow every input except clk to the outputs, stopping at flops. A RAM
# wrapper registers its read data, so a read address stops there too.
opt_clean
select -set tkn_inputs i:* w:clk %d
select -set tkn_port_paths @tkn_inputs %co*:-$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre,$ff o:* %i
log TKN_ELAB_PORT_PATHS_BEGIN
select -list @tkn_port_paths
log TKN_ELAB_PORT_PATHS_END

# Name the inputs behind those outputs
log TKN_ELAB_PORT_SOURCES_BEGIN
select -list @tkn_port_paths %ci*:-$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre,$ff @tkn_inputs %i
log TKN_ELAB_PORT_SOURCES_END
