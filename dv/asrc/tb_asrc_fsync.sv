// =============================================================================
// tb_asrc_fsync.sv : converter form checked at lock, locked threshold
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_fsync;

`include "tb_asrc_body.svh"

endmodule
