// =============================================================================
// rdn_ram_1r1w_mem.sv : one-read one-write RAM stand-in that keeps its data
// =============================================================================

module rdn_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = 6
) (
    input               clk,
    input               rd_en,
    input  [ADDR_W-1:0] rd_addr,
    output [ WIDTH-1:0] rd_data,
    input               wr_en,
    input  [ADDR_W-1:0] wr_addr,
    input  [ WIDTH-1:0] wr_data
);

  // The L2 line state must stay as written, because the proofs rely on the
  // lock count it keeps. Its content after reset is free, and the clearing
  // walk overwrites it before the first read.
  (* anyinit *) reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
    if (rd_en) rd_data_reg <= mem[rd_addr];
  end

  assign rd_data = rd_data_reg;

endmodule
