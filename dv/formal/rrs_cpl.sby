[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . tkn_rrs_cpl.v tkn_rrs_cpl_formal.sv --top tkn_rrs_cpl_formal
prep -top tkn_rrs_cpl_formal
flatten
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/tkn_defs.vh
rtl/rrs/tkn_rrs_cpl.v
dv/formal/tkn_rrs_cpl_formal.sv
