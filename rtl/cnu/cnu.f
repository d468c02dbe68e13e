rtl/cnu/tkn_cnu_lane.v
rtl/cnu/tkn_cnu.v
