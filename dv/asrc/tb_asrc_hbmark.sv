// =============================================================================
// tb_asrc_hbmark.sv : converter double-bit errors in half-band and 2x storage
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_hbmark;

`include "tb_asrc_body.svh"

endmodule
