+incdir+rtl/include
-f rtl/dma/dma.f
dv/dma/rdn_dma_sva.sv
dv/dma/tb_dma.sv
