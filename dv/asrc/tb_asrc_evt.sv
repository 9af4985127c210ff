// =============================================================================
// tb_asrc_evt.sv : converter event queue overflow
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_evt;

`include "tb_asrc_body.svh"

endmodule
