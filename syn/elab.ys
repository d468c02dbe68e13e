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
