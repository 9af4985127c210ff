+incdir+rtl/include
-f rtl/tdm/tdm.f
dv/tdm/rdn_tdm_sva.sv
dv/tdm/tb_tdm_port.sv
