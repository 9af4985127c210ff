// =============================================================================
// tb_asrc.sv : converter faults, resets and ratios against the model
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc;

`include "tb_asrc_body.svh"

endmodule
