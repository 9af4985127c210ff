// =============================================================================
// tb_asrc_relock.sv : converter relock after a source-rate change
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_relock;

`include "tb_asrc_body.svh"

endmodule
