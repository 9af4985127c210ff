// =============================================================================
// rdn_sync_skew.sv : synchronizer model with per-bit capture skew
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

  // A bit that changed since the previous edge may still resolve to its old
  // value, each bit on its own. Bits that were stable for a whole cycle are
  // always taken correctly.
  (* anyseq *) reg [WIDTH-1:0] late;

  reg [WIDTH-1:0] stage_reg[0:STAGES-1];
  reg [WIDTH-1:0] last_reg;

  wire [WIDTH-1:0] change = d ^ last_reg;
  wire [WIDTH-1:0] keep = late & change;

  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < STAGES; index = index + 1) begin
        stage_reg[index] <= {WIDTH{1'b0}};
      end
      last_reg <= d;
    end else begin
      last_reg     <= d;
      stage_reg[0] <= (d & ~keep) | (last_reg & keep);
      for (index = 1; index < STAGES; index = index + 1) begin
        stage_reg[index] <= stage_reg[index-1];
      end
    end
  end

  assign q = stage_reg[STAGES-1];

endmodule
