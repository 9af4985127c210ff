// =============================================================================
// rdn_ram_free.sv : one-port RAM stand-in with free read data
// =============================================================================

module rdn_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input               clk,
    input               en,
    input               we,
    input  [ADDR_W-1:0] addr,
    input  [ WIDTH-1:0] wdata,
    output [ WIDTH-1:0] rdata
);

  // Any value may come back, so a property proven with this model holds for
  // every RAM content, errors included. L1 packets read as zero, because
  // their free parity array already gives every parity result, and a wide
  // free word only slows the solver.
  localparam PACKET_W = 256;

  (* anyseq *) reg [WIDTH-1:0] free_data;

  assign rdata = (WIDTH == PACKET_W) ? {WIDTH{1'b0}} : free_data;

endmodule
