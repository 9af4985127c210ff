// =============================================================================
// tb_asrc_thdn_high.sv : converter THD+N record from 96 and 192 kHz
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_thdn_high;

`include "tb_asrc_body.svh"

endmodule
