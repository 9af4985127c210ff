// =============================================================================
// tb_asrc_full.sv : sixteen converter channels at 96 kHz
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_full;

`include "tb_asrc_body.svh"

endmodule
