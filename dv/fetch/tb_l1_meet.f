+incdir+rtl/include
-f rtl/common/common.f
rtl/fetch/rdn_l1i_fill.v
rtl/fetch/rdn_l1i_cmd.v
rtl/fetch/rdn_l1i.v
dv/formal/l1_lock/rdn_l1i_props_sva.sv
dv/fetch/tb_l1_meet.sv
