// =============================================================================
// rdn_ram_1r1w_free.sv : 1R1W RAM stand-in, free check bits and held tags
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

  // The L1 check bit arrays (56 bits wide) return any value, so they give
  // every check result. Any other array is the L1 tag array, which holds
  // what was written and reads the old word at a write of the same cycle,
  // as the macro does. Its first contents are free.
  localparam CHECK_W = 56;

  (* anyseq *) reg [WIDTH-1:0] free_data;

  reg [WIDTH-1:0] mem        [0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
    if (rd_en) rd_data_reg <= mem[rd_addr];
  end

  assign rd_data = (WIDTH == CHECK_W) ? free_data : rd_data_reg;

endmodule
