// =============================================================================
// rdn_dmem_regs.vh : data memory control window offsets and fields
// =============================================================================
`ifndef RDN_DMEM_REGS_VH
`define RDN_DMEM_REGS_VH

// =============================================================================
// Offsets in window RDN_WIN_DMEM_CSR
// =============================================================================
`define RDN_DMEM_REG_SCRUB_CTRL 12'h000
`define RDN_DMEM_REG_SCRUB_INTERVAL 12'h004
`define RDN_DMEM_REG_SCRUB_POS 12'h008
`define RDN_DMEM_REG_SCRUB_PASSES 12'h00C
`define RDN_DMEM_REG_ECC_STATUS 12'h010
`define RDN_DMEM_REG_CORR_COUNT 12'h014
`define RDN_DMEM_REG_UNCORR_COUNT 12'h018
`define RDN_DMEM_REG_FIXED_COUNT 12'h01C
`define RDN_DMEM_REG_LAST_ADDR 12'h020
`define RDN_DMEM_REG_LAST_INFO 12'h024
`define RDN_DMEM_REG_INIT_CTRL 12'h028

// =============================================================================
// Fields
// =============================================================================
`define RDN_DMEM_SCRUB_CTRL_EN 0

`define RDN_DMEM_SCRUB_INTERVAL_W 16

`define RDN_DMEM_INIT_CTRL_START 0
`define RDN_DMEM_INIT_CTRL_BUSY 1
`define RDN_DMEM_INIT_CTRL_DONE 2

`define RDN_DMEM_STATUS_CORR 0
`define RDN_DMEM_STATUS_UNCORR 1
`define RDN_DMEM_STATUS_POISON 2
`define RDN_DMEM_STATUS_FIX_DROP 3
`define RDN_DMEM_STATUS_EVENT_LOST 4
`define RDN_DMEM_STATUS_W 5

`define RDN_DMEM_INFO_SYND 7:0
`define RDN_DMEM_INFO_UNCORR 8
`define RDN_DMEM_INFO_POISON 9
`define RDN_DMEM_INFO_SOURCE 11:10
`define RDN_DMEM_SOURCE_LOAD 2'd0
`define RDN_DMEM_SOURCE_DMA 2'd1
`define RDN_DMEM_SOURCE_SCRUB 2'd2

// Reset value of the walk interval in cycles
`define RDN_DMEM_SCRUB_INTERVAL_RST 16'd1024

`endif
