+incdir+rtl/include
-f rtl/common/common.f
rtl/fetch/rdn_fetch_btb.v
rtl/fetch/rdn_fetch_align.v
rtl/fetch/rdn_l1i_fill.v
rtl/fetch/rdn_l1i_cmd.v
rtl/fetch/rdn_l1i.v
rtl/fetch/rdn_fetch.v
