+incdir+rtl/include
+incdir+dv/core
-f rtl/core/core.f
dv/core/rdn_core_sva.sv
dv/core/tb_core.sv
dv/core/tb_core_iss.c
dv/iss/rdn_iss.c
