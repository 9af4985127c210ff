// =============================================================================
// tb_asrc_gen.sv : converter channels driven by the rate generators
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_gen;

`include "tb_asrc_body.svh"

endmodule
