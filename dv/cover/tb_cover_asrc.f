+incdir+rtl/include
-f rtl/asrc/asrc.f
dv/asrc/rdn_asrc_sva.sv
dv/cover/tb_cover_asrc.sv
