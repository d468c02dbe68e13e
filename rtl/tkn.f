+incdir+rtl/include
-f rtl/common.f
-f rtl/reg/reg.f
-f rtl/rrs/rrs.f
-f rtl/rlt/rlt.f
-f rtl/ing/ing.f
-f rtl/cbm/cbm.f
-f rtl/bfd/bfd.f
-f rtl/cnu/cnu.f
-f rtl/lsd/lsd.f
-f rtl/sfb/sfb.f
-f rtl/out/out.f
-f rtl/enc/enc.f
rtl/top/tkn_hdp.v
rtl/top/tkn_top.v
