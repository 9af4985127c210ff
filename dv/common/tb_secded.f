+incdir+rtl/include
-f rtl/common/common.f
dv/common/tb_secded.sv
