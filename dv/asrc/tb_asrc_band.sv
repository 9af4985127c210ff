// =============================================================================
// tb_asrc_band.sv : converter ratio drifting out of its band
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_band;

`include "tb_asrc_body.svh"

endmodule
