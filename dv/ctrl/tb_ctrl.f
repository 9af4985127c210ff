+incdir+rtl/include
-f rtl/ctrl/ctrl.f
dv/ctrl/rdn_ctrl_sva.sv
dv/ctrl/tb_ctrl.sv
