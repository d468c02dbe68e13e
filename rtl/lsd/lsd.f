rtl/lsd/tkn_lsd_table.v
rtl/lsd/tkn_lsd_ctrl.v
rtl/lsd/tkn_lsd_app_slice.v
rtl/lsd/tkn_lsd_app.v
rtl/lsd/tkn_lsd_vnu.v
rtl/lsd/tkn_lsd_v2c.v
rtl/lsd/tkn_lsd_stop.v
rtl/lsd/tkn_lsd.v
