+incdir+rtl/include
rtl/axi/rdn_axi_slice.v
rtl/axi/rdn_axi_master.v
