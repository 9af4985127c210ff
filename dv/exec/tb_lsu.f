+incdir+rtl/include
-f rtl/exec/exec.f
dv/exec/rdn_lsu_sva.sv
dv/exec/tb_lsu.sv
