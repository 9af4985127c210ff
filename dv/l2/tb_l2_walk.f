+incdir+rtl/include
-f rtl/l2/l2.f
-f rtl/axi/axi.f
dv/l2/rdn_l2_sva.sv
dv/l2/rdn_axi_sva.sv
dv/formal/l2_fill/rdn_l2_props_sva.sv
dv/l2/l2_axi_dut.sv
+incdir+dv/l2
dv/l2/tb_l2_walk.sv
