[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . tkn_fifo.v tkn_cbm_bank_stub.v tkn_cbm.v tkn_cbm_formal.sv tkn_cbm_props.sv --top tkn_cbm_formal
prep -top tkn_cbm_formal
memory_map
flatten
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/tkn_defs.vh
rtl/common/tkn_fifo.v
dv/formal/tkn_cbm_bank_stub.v
rtl/cbm/tkn_cbm.v
dv/formal/tkn_cbm_formal.sv
dv/formal/tkn_cbm_props.sv
