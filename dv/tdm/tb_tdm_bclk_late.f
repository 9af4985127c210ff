+incdir+rtl/include
-f rtl/tdm/tdm.f
dv/common/rdn_common_sva.sv
dv/common/rdn_common_bind.sv
dv/tdm/tb_tdm_bclk_late.sv
