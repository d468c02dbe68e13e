rtl/sfb/tkn_sfb_spill.v
rtl/sfb/tkn_sfb_stats.v
rtl/sfb/tkn_sfb.v
