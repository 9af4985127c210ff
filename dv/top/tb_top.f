+incdir+rtl/include
+incdir+dv/top
+incdir+dv/iss
-f rtl/top/top.f
dv/iss/rdn_iss.c
dv/iss/rdn_iss_dpi.c
dv/top/tb_axi_mem.sv
dv/top/tb_tdm_codec.sv
dv/top/tb_top.sv
