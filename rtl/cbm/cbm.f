rtl/cbm/tkn_cbm_bank.v
rtl/cbm/tkn_cbm.v
