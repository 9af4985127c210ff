// =============================================================================
// rdn_sync.v : multi-flop level synchronizer
// =============================================================================

module rdn_sync #(
    parameter WIDTH  = 1,
    parameter STAGES = 2
) (
    input              clk,
    input              rst_n,
    input  [WIDTH-1:0] d,
    output [WIDTH-1:0] q
);

  // Each bit crosses on its own, so a bus must be Gray coded or otherwise
  // held stable for STAGES cycles by the sender.
  reg [WIDTH-1:0] stage_reg[0:STAGES-1];

  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < STAGES; index = index + 1) begin
        stage_reg[index] <= {WIDTH{1'b0}};
      end
    end else begin
      stage_reg[0] <= d;
      for (index = 1; index < STAGES; index = index + 1) begin
        stage_reg[index] <= stage_reg[index-1];
      end
    end
  end

  assign q = stage_reg[STAGES-1];

endmodule
