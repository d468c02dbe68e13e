[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . tkn_rrs_req.v tkn_rrs_req_formal.sv tkn_rrs_req_props.sv --top tkn_rrs_req_formal
prep -top tkn_rrs_req_formal
memory_map
flatten
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/tkn_defs.vh
rtl/rrs/tkn_rrs_req.v
dv/formal/tkn_rrs_req_formal.sv
dv/formal/tkn_rrs_req_props.sv
