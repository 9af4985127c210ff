+incdir+rtl/include
+incdir+dv/asrc
-f rtl/asrc/asrc.f
dv/asrc/rdn_asrc_sva.sv
dv/asrc/tb_asrc_thdn_near.sv
