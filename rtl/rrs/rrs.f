rtl/rrs/tkn_rrs.v
rtl/rrs/tkn_rrs_cpl.v
