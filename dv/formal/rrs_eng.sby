[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . tkn_rrs_eng.v tkn_rrs_eng_formal.sv --top tkn_rrs_eng_formal
prep -top tkn_rrs_eng_formal
flatten
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/tkn_defs.vh
rtl/include/tkn_rrs_ctx.vh
rtl/rrs/tkn_rrs_eng.v
dv/formal/tkn_rrs_eng_formal.sv
