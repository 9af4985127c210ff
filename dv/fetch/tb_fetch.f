+incdir+rtl/include
+incdir+dv/fetch
-f rtl/fetch/fetch.f
dv/fetch/rdn_fetch_sva.sv
dv/formal/l1_lock/rdn_l1i_props_sva.sv
dv/fetch/tb_fetch.sv
