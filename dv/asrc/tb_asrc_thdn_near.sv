// =============================================================================
// tb_asrc_thdn_near.sv : converter THD+N records near a ratio of one
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_thdn_near;

`include "tb_asrc_body.svh"

endmodule
