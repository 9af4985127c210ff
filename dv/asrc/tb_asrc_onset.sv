// =============================================================================
// tb_asrc_onset.sv : converter relock at ratios two and four, ramp-up
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_onset;

`include "tb_asrc_body.svh"

endmodule
