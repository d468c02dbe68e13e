rtl/enc/tkn_enc_host.v
rtl/enc/tkn_enc_par.v
rtl/enc/tkn_enc.v
