+incdir+rtl/include
-f rtl/common/common.f
rtl/dma/rdn_dma_buf.v
rtl/dma/rdn_dma_sink.v
rtl/dma/rdn_dma_mover.v
rtl/dma/rdn_dma_csr.v
rtl/dma/rdn_dma_port.v
rtl/dma/rdn_dma_desc.v
rtl/dma/rdn_dma_sched.v
rtl/dma/rdn_dma_errq.v
rtl/dma/rdn_dma.v
