+incdir+rtl/include
+incdir+dv/asrc
-f rtl/asrc/asrc.f
dv/asrc/tb_asrc_thdn.sv
