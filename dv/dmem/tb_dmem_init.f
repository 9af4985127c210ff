+incdir+rtl/include
-f rtl/dmem/dmem.f
dv/dmem/rdn_dmem_sva.sv
dv/dmem/tb_dmem_init.sv
