+incdir+rtl/include
dv/cover/rdn_cover_err.sv
dv/cover/rdn_cover_parity.sv
dv/cover/rdn_cover_reset.sv
dv/cover/rdn_cover_dma.sv
dv/cover/rdn_cover_tdm.sv
dv/cover/rdn_cover_asrc.sv
