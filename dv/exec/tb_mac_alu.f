+incdir+rtl/include
-f rtl/exec/exec.f
dv/exec/tb_mac_alu.sv
