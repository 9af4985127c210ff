// =============================================================================
// rdn_reset_sync.v : reset synchronizer into one clock domain
// =============================================================================

module rdn_reset_sync (
    input  clk,
    input  rst_in_n,
    output rst_out_n
);

  localparam STAGES = 2;

  // Every flop of the design takes its reset synchronously, so assertion
  // needs no asynchronous path here. Both edges of rst_in_n are simply
  // double-flopped, and the clock must run while reset is held. These flops
  // have no reset of their own, because they are the reset.
  reg [STAGES-1:0] stage_reg;

  always @(posedge clk) begin
    stage_reg <= {stage_reg[STAGES-2:0], rst_in_n};
  end

  assign rst_out_n = stage_reg[STAGES-1];

endmodule
