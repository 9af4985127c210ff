// =============================================================================
// tb_asrc_switch.sv : converter source switches and a locked drift
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_switch;

`include "tb_asrc_body.svh"

endmodule
