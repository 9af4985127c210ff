+incdir+rtl/include
-f rtl/top/top.f
dv/common/rdn_common_sva.sv
dv/tdm/rdn_tdm_sva.sv
dv/top/tb_axi_mem.sv
dv/system/tb_power.sv
