// =============================================================================
// tb_asrc_lock.sv : converter LOCK_COUNT of zero
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_lock;

`include "tb_asrc_body.svh"

endmodule
