// =============================================================================
// tb_asrc_thdn.sv : converter measurement runs, THD+N, relock and load
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_thdn;

`include "tb_asrc_body.svh"

endmodule
