// =============================================================================
// rdn_l2_regs.vh : cache control window offsets and fields
// =============================================================================
`ifndef RDN_L2_REGS_VH
`define RDN_L2_REGS_VH

// =============================================================================
// Offsets in window RDN_WIN_CACHE
// =============================================================================
`define RDN_L2_REG_CTRL        12'h000
`define RDN_L2_REG_CMD         12'h004
`define RDN_L2_REG_START       12'h008
`define RDN_L2_REG_END         12'h00C
`define RDN_L2_REG_STATUS      12'h010

// =============================================================================
// Fields
// =============================================================================
`define RDN_L2_CTRL_PF_EN      0

`define RDN_L2_CMD_OP          1:0
`define RDN_L2_CMD_FORCE       4
`define RDN_L2_OP_INV_ALL      2'd0
`define RDN_L2_OP_INV_RANGE    2'd1
`define RDN_L2_OP_LOCK_L2      2'd2
`define RDN_L2_OP_LOCK_L1      2'd3

`define RDN_L2_STATUS_BUSY     0
`define RDN_L2_STATUS_REFUSED  1
`define RDN_L2_STATUS_FAILED   2

`endif
