+incdir+rtl/include
-f rtl/asrc/asrc.f
dv/asrc/tb_asrc_smoke.sv
