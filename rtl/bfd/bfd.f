rtl/bfd/tkn_bfd_table.v
rtl/bfd/tkn_bfd_row.v
rtl/bfd/tkn_bfd_loop.v
rtl/bfd/tkn_bfd_count.v
rtl/bfd/tkn_bfd_thr.v
rtl/bfd/tkn_bfd.v
