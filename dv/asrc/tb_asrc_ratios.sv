// =============================================================================
// tb_asrc_ratios.sv : converter ratios 1/4, 147/160, 160/147 and 4
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_ratios;

`include "tb_asrc_body.svh"

endmodule
