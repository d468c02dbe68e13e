rtl/reg/tkn_reg_apb.v
rtl/reg/tkn_reg_tables.v
rtl/reg/tkn_reg_jq.v
rtl/reg/tkn_reg_jt.v
rtl/reg/tkn_reg_cq.v
rtl/reg/tkn_reg_axi.v
rtl/reg/tkn_reg.v
