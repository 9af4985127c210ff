+incdir+rtl/include
-f rtl/tdm/tdm.f
dv/tdm/rdn_tdm_sva.sv
dv/tdm/rdn_tdm_bind.sv
dv/formal/fifo/rdn_frame_fifo_props_sva.sv
dv/formal/slotmap/rdn_tdm_slotmap_sva.sv
dv/tdm/tb_tdm_port.sv
