[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . tkn_ram_1p_stub.v tkn_rlt.v tkn_rlt_formal.sv tkn_rlt_props.sv --top tkn_rlt_formal
prep -top tkn_rlt_formal
flatten
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/tkn_defs.vh
dv/formal/tkn_ram_1p_stub.v
rtl/rlt/tkn_rlt.v
dv/formal/tkn_rlt_formal.sv
dv/formal/tkn_rlt_props.sv
