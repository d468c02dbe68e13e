[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I . tkn_reg_cq.v tkn_reg_cq_formal.sv --top tkn_reg_cq_formal
prep -top tkn_reg_cq_formal
memory_map
flatten
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/tkn_defs.vh
rtl/reg/tkn_reg_cq.v
dv/formal/tkn_reg_cq_formal.sv
