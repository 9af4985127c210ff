// =============================================================================
// rdn_divsqrt_sva.sv : divider handshake and recurrence checks
// =============================================================================

module rdn_divsqrt_sva (
    input        clk,
    input        rst_n,
    input        start,
    input [ 4:0] dest,
    input        kill,
    input        busy,
    input        done,
    input [ 4:0] done_dest,
    input [31:0] result,
    input        sqrt_reg,
    input        zero_reg,
    input [35:0] sum_reg,
    input [35:0] carry_reg,
    input [31:0] divisor_reg,
    input [ 6:0] first_estimate,
    input [ 6:0] second_estimate,
    input        stepping,
    input        normalized
);

  localparam LATENCY = 20;

  // Residual estimates in eighths. Every reachable square-root residual lies
  // in (-5, 4) after doubling, and a divide residual in (-2, 2).
  localparam signed [6:0] ESTIMATE_MIN = -7'sd42;
  localparam signed [6:0] ESTIMATE_MAX = 7'sd31;

  wire signed [35:0] residual = sum_reg + carry_reg;
  wire signed [35:0] divisor_wide = {4'd0, divisor_reg};

  // ===========================================================================
  // Start and busy
  // ===========================================================================
  a_no_start_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_start_sets_busy :
  assert property (@(posedge clk) disable iff (!rst_n) start && !kill |=> busy);

  a_idle_stays_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && !start |=> !busy);

  a_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !kill && !start |=> busy || done);

  // ===========================================================================
  // Kill
  // ===========================================================================
  a_kill_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) kill |=> !busy && !done);

  // ===========================================================================
  // Done
  // ===========================================================================
  a_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy);

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(
      start, LATENCY - 1
  ) && (done_dest == $past(
      dest, LATENCY - 1
  )));

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (start && !kill) ##1 (!kill && !start) [* (LATENCY - 2)] |=> done);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {busy, done, done_dest, result}
  ));

  // ===========================================================================
  // Recurrence
  // ===========================================================================
  a_divide_residual_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      normalized && !sqrt_reg && !zero_reg |-> (residual < divisor_wide) && (residual > -divisor_wide));

  a_estimate_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) stepping && !zero_reg |-> ($signed(
      first_estimate
  ) >= ESTIMATE_MIN) && ($signed(
      first_estimate
  ) <= ESTIMATE_MAX) && ($signed(
      second_estimate
  ) >= ESTIMATE_MIN) && ($signed(
      second_estimate
  ) <= ESTIMATE_MAX));

  // ===========================================================================
  // Coverage
  // ===========================================================================
  c_start_on_done :
  cover property (@(posedge clk) disable iff (!rst_n) done && start);

  c_kill_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) busy && kill ##1 start);

  c_kill_with_start :
  cover property (@(posedge clk) disable iff (!rst_n) !busy && start && kill);

endmodule

bind rdn_divsqrt rdn_divsqrt_sva u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (start),
    .dest           (dest),
    .kill           (kill),
    .busy           (busy),
    .done           (done),
    .done_dest      (done_dest),
    .result         (result),
    .sqrt_reg       (sqrt_reg),
    .zero_reg       (zero_reg),
    .sum_reg        (sum_reg),
    .carry_reg      (carry_reg),
    .divisor_reg    (divisor_reg),
    .first_estimate (u_step_first.estimate),
    .second_estimate(u_step_second.estimate),
    .stepping       (state_reg == STATE_STEP),
    .normalized     (busy && (state_reg != STATE_NORM))
);
