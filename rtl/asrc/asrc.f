+incdir+rtl/include
-f rtl/common/common.f
rtl/asrc/rdn_asrc_coef.v
rtl/asrc/rdn_asrc.v
