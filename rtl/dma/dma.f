+incdir+rtl/include
-f rtl/common/common.f
rtl/dma/rdn_dma_mover.v
rtl/dma/rdn_dma.v
