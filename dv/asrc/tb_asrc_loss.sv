// =============================================================================
// tb_asrc_loss.sv : converter input loss and unlock in both forms
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"

module tb_asrc_loss;

`include "tb_asrc_body.svh"

endmodule
