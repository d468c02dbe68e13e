rtl/out/tkn_out.v
rtl/out/tkn_out_stats.v
