rtl/rlt/tkn_rlt.v
