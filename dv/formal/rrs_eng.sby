[tasks]
turns
reserved
cpl

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . tkn_rrs_eng.v tkn_rrs_eng_formal.sv --top tkn_rrs_eng_formal
prep -top tkn_rrs_eng_formal
# Keep each task's own assertions and check their count
turns: chformal -remove */*.a_reserved_turns */a_reserved_wait */a_cpl_kept
turns: select -assert-count 14 t:$check r:FLAVOR=assert %i
reserved: chformal -remove */*.a_turns */a_turn_length */a_cpl_kept
reserved: select -assert-count 14 t:$check r:FLAVOR=assert %i
cpl: chformal -remove */*.a_turns */a_turn_length */*.a_reserved_turns */a_reserved_wait
cpl: select -assert-count 1 t:$check r:FLAVOR=assert %i
flatten
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/tkn_defs.vh
rtl/include/tkn_rrs_ctx.vh
rtl/rrs/tkn_rrs_eng.v
dv/formal/tkn_rrs_eng_formal.sv
