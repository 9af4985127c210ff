// =============================================================================
// tb_top_regs.svh : register addresses used by the top testbench
// =============================================================================
`ifndef TB_TOP_REGS_SVH
`define TB_TOP_REGS_SVH

`include "rdn_ctrl_regs.vh"

// APB addresses: window number in bits 15:12, offset below
`define TB_CTRL_REG(offset) {4'h0, `RDN_WIN_CTRL, offset}

`endif
