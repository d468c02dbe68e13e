[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . tkn_rot.v tkn_bfd_table.v tkn_bfd_row.v tkn_bfd_loop.v tkn_bfd_count.v tkn_bfd.v tkn_bfd_rows_prop.sv --top tkn_bfd_rows_prop
prep -flatten -top tkn_bfd_rows_prop
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/include/tkn_defs.vh
rtl/include/tkn_code.vh
rtl/common/tkn_rot.v
rtl/bfd/tkn_bfd_table.v
rtl/bfd/tkn_bfd_row.v
rtl/bfd/tkn_bfd_loop.v
rtl/bfd/tkn_bfd_count.v
rtl/bfd/tkn_bfd.v
dv/unit/bfd/tkn_bfd_rows_prop.sv
