+incdir+rtl/include
+incdir+dv/iss
dv/iss/rdn_iss.c
dv/iss/rdn_iss_dpi.c
dv/top/tb_axi_mem.sv
dv/gate/tb_gate_fir.sv
