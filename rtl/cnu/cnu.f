rtl/cnu/tkn_cnu_lanes.v
rtl/cnu/tkn_cnu.v
