// =============================================================================
// rdn_asrc_sched.v : converter job scheduler over the two MAC lanes
// =============================================================================

module rdn_asrc_sched (
    input wire clk,
    input wire rst_n,

    input  wire       job_valid,
    output wire       job_ready,
    input  wire [1:0] lane_idle,
    output wire [1:0] lane_start
);

  // the lane not taken last goes first when both are idle
  reg prefer_reg;

  wire pick_one = lane_idle[1] && (!lane_idle[0] || prefer_reg);

  assign job_ready  = |lane_idle;
  assign lane_start = {job_valid && pick_one, job_valid && lane_idle[0] && !pick_one};

  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_reg <= 1'b0;
    end else if (job_valid && job_ready) begin
      prefer_reg <= !pick_one;
    end
  end

endmodule
