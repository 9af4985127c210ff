// =============================================================================
// rdn_tdm_reset_sync.v : serial reset synchronizer with a clear
// =============================================================================

module rdn_tdm_reset_sync (
    input  clk,
    /* verilator lint_off SYNCASYNCNET */
    // asserts the reset without a clock
    input  clear,
    /* verilator lint_on SYNCASYNCNET */
    input  rst_in_n,
    output rst_out_n
);

  localparam STAGES = 2;

  // The clear asserts the output at once, also with the clock stopped, and
  // the release passes the two stages as in rdn_reset_sync.
  reg [STAGES-1:0] stage_reg;

  always @(posedge clk or posedge clear) begin
    if (clear) stage_reg <= {STAGES{1'b0}};
    else stage_reg <= {stage_reg[STAGES-2:0], rst_in_n};
  end

  assign rst_out_n = stage_reg[STAGES-1];

endmodule
