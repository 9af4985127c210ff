+incdir+rtl/include
-f rtl/tdm/tdm.f
dv/common/rdn_common_sva.sv
dv/common/rdn_common_bind.sv
dv/tdm/rdn_tdm_sva.sv
dv/tdm/rdn_tdm_bind.sv
dv/tdm/tb_tdm_powerup.sv
