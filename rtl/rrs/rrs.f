rtl/rrs/tkn_rrs.v
rtl/rrs/tkn_rrs_req.v
rtl/rrs/tkn_rrs_hard.v
rtl/rrs/tkn_rrs_lad.v
rtl/rrs/tkn_rrs_ctx.v
rtl/rrs/tkn_rrs_reqq.v
rtl/rrs/tkn_rrs_eng.v
rtl/rrs/tkn_rrs_rule.v
rtl/rrs/tkn_rrs_cond.v
rtl/rrs/tkn_rrs_valley.v
rtl/rrs/tkn_rrs_table.v
rtl/rrs/tkn_rrs_track.v
rtl/rrs/tkn_rrs_softq.v
rtl/rrs/tkn_rrs_wr.v
rtl/rrs/tkn_rrs_cpl.v
rtl/rrs/tkn_rrs_soft.v
