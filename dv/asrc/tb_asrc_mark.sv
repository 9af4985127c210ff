// =============================================================================
// tb_asrc_mark.sv : converter partial sum errors logged once
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_mark;

`include "tb_asrc_body.svh"

endmodule
