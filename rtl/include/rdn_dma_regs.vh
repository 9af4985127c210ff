// =============================================================================
// rdn_dma_regs.vh : audio DMA registers, descriptor and endpoints
// =============================================================================
`ifndef RDN_DMA_REGS_VH
`define RDN_DMA_REGS_VH

// =============================================================================
// Geometry
// =============================================================================
`define RDN_DMA_CHANNELS       16
`define RDN_DMA_ENDPOINTS      8
`define RDN_DMA_ENTRIES        4

// endpoints 0 to 3 are the TDM ports, 4 to 7 the converter channel groups
`define RDN_DMA_EP_TDM0        3'd0
`define RDN_DMA_EP_ASRC0       3'd4

// =============================================================================
// Channel registers, at RDN_DMA_CH_BASE + channel * RDN_DMA_CH_STRIDE
// =============================================================================
`define RDN_DMA_CH_BASE        12'h100
`define RDN_DMA_CH_STRIDE      12'h020
`define RDN_DMA_CH_CTRL        5'h00
`define RDN_DMA_CH_RING        5'h04
`define RDN_DMA_CH_DESC        5'h08
`define RDN_DMA_CH_STATUS      5'h0C
`define RDN_DMA_CH_SUBST       5'h10
`define RDN_DMA_CH_FRAMES      5'h14

// CH_CTRL
`define RDN_DMA_CTRL_ENABLE    0
`define RDN_DMA_CTRL_RESET     1
`define RDN_DMA_CTRL_KIND      3:2
`define RDN_DMA_CTRL_EP        6:4
`define RDN_DMA_CTRL_BUF_AXI   7
`define RDN_DMA_CTRL_WIDTH     11:8
`define RDN_DMA_CTRL_SRC_AXI   12
`define RDN_DMA_CTRL_W         13

`define RDN_DMA_KIND_RX        2'd0
`define RDN_DMA_KIND_TX        2'd1
`define RDN_DMA_KIND_M2M       2'd2

// CH_STATUS
`define RDN_DMA_ST_ACTIVE      0
`define RDN_DMA_ST_STARVED     1
`define RDN_DMA_ST_RESETTING   2
`define RDN_DMA_ST_BUSY        3
`define RDN_DMA_ST_AXI_ERR     8
`define RDN_DMA_ST_DATA_ERR    9
`define RDN_DMA_ST_SLIP        10
`define RDN_DMA_ST_DONE        11

// =============================================================================
// Descriptor, four words in DMEM
// =============================================================================
`define RDN_DMA_DESC_LEN       15:0
`define RDN_DMA_DESC_WIDTH     19:16
`define RDN_DMA_DESC_WRAP      29
`define RDN_DMA_DESC_IRQ       30
`define RDN_DMA_DESC_OWN       31

`define RDN_DMA_DSTAT_SUBST    15:0
`define RDN_DMA_DSTAT_SLIP     28
`define RDN_DMA_DSTAT_DATA_ERR 29
`define RDN_DMA_DSTAT_AXI_ERR  30
`define RDN_DMA_DSTAT_DONE     31

// =============================================================================
// Mover job ends
// =============================================================================
`define RDN_DMA_END_NONE       2'd0
`define RDN_DMA_END_EP         2'd1
`define RDN_DMA_END_DMEM       2'd2
`define RDN_DMA_END_AXI        2'd3

// error syndromes on the DMA error source
`define RDN_DMA_SYND_DATA      8'h01
`define RDN_DMA_SYND_AXI       8'h02
`define RDN_DMA_SYND_EP        8'h03
`define RDN_DMA_SYND_CORR      8'h04

`endif
