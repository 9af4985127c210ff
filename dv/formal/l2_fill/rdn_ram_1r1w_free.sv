// =============================================================================
// rdn_ram_1r1w_free.sv : 1R1W RAM stand-in with free read data
// =============================================================================

module rdn_ram_1r1w #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input               clk,
    input               rd_en,
    input  [ADDR_W-1:0] rd_addr,
    output [ WIDTH-1:0] rd_data,
    input               wr_en,
    input  [ADDR_W-1:0] wr_addr,
    input  [ WIDTH-1:0] wr_data
);

  // Any value may come back, so the line state gives every case.
  (* anyseq *) reg [WIDTH-1:0] free_data;

  assign rd_data = free_data;

endmodule
