// =============================================================================
// tb_asrc_random.sv : converter at ratio one and random ratios
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_random;

`include "tb_asrc_body.svh"

endmodule
