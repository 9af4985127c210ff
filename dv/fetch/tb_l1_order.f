+incdir+rtl/include
-f rtl/fetch/fetch.f
dv/formal/l1_lock/rdn_l1i_props_sva.sv
dv/fetch/tb_l1_order.sv
