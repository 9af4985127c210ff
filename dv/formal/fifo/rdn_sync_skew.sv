// =============================================================================
// rdn_sync_skew.sv : synchronizer model, edge-adjacent bits resolve either way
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

  // A bit that changed in the proof step just before the capturing edge may
  // resolve to its old or its new value, each bit on its own. Earlier changes
  // are always taken correctly, however many there were since the last edge.
  (* anyseq *) reg [WIDTH-1:0] late;

  wire [WIDTH-1:0] d_before;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_step
      rdn_step_delay u_step (
          .d(d[bit_index]),
          .q(d_before[bit_index])
      );
    end
  endgenerate

  wire [WIDTH-1:0] keep = late & (d ^ d_before);

  reg [WIDTH-1:0] stage_reg[0:STAGES-1];

  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < STAGES; index = index + 1) begin
        stage_reg[index] <= {WIDTH{1'b0}};
      end
    end else begin
      stage_reg[0] <= (d & ~keep) | (d_before & keep);
      for (index = 1; index < STAGES; index = index + 1) begin
        stage_reg[index] <= stage_reg[index-1];
      end
    end
  end

  assign q = stage_reg[STAGES-1];

endmodule
