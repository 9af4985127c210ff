// =============================================================================
// tb_asrc_edge.sv : converter form kept across its threshold
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_edge;

`include "tb_asrc_body.svh"

endmodule
