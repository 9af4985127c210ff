// =============================================================================
// tb_asrc_hist.sv : converter half-band and 2x history against the model
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_hist;

`include "tb_asrc_body.svh"

endmodule
