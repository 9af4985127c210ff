// =============================================================================
// tb_asrc_offer.sv : converter channel resets at the group endpoints
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_offer;

`include "tb_asrc_body.svh"

endmodule
