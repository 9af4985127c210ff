// =============================================================================
// rdn_asrc_loop.v : converter loop, loss and ramp arithmetic
// =============================================================================
`include "rdn_asrc_regs.vh"

module rdn_asrc_loop (
    input wire clk,
    input wire rst_n,

    // steps of the event processor
    input wire take_gap,
    input wire take_lost,
    input wire take_base,
    input wire take_target,
    input wire take_pred,
    input wire clear_error,
    input wire take_error,
    input wire take_shift,
    input wire take_range,
    input wire take_periods,

    // configuration
    input wire [ 4:0] cfg_lock_sh,
    input wire [ 4:0] cfg_unlock_sh,
    input wire [ 4:0] cfg_kp_acq,
    input wire [ 4:0] cfg_ki_acq,
    input wire [ 4:0] cfg_kp_trk,
    input wire [ 4:0] cfg_ki_trk,
    input wire [16:0] cfg_step,

    // working state of the event processor
    input wire [ 2:0] state,
    input wire        form,
    input wire        output_event,
    input wire [31:0] event_time,
    input wire [31:0] in_t0,
    input wire [31:0] in_t1,
    input wire [31:0] out_t0,
    input wire [31:0] out_t1,
    input wire [15:0] ref_count,
    input wire [24:0] quotient,
    input wire [47:0] pos,
    input wire [33:0] step,
    input wire [15:0] gain,

    // results
    output reg  [31:0] gap_reg,
    output reg  [31:0] period_reg,
    output reg         lost_reg,
    output reg  [47:0] target_reg,
    output wire [31:0] phase,
    output wire [47:0] pos_next,
    output wire [33:0] step_next,
    output reg         step_outside_reg,
    output reg         step_past_reg,
    output reg         error_small_reg,
    output reg         error_large_reg,
    output reg  [15:0] gain_stepped,
    output reg  [31:0] in_period_reg,
    output reg  [31:0] out_period_reg
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer TIME_W = 32;
  localparam integer POS_W = 48;
  localparam integer STEP_W = 34;
  localparam integer GAIN_W = 16;
  localparam [16:0] UNITY = {1'b0, `RDN_ASRC_UNITY};
  localparam [STEP_W-1:0] S_MAX_DIR = 34'h1_FFFF_FFFF;
  localparam [STEP_W-1:0] H_LOCK = 34'h0_0400_0000;
  localparam [STEP_W-1:0] S_PAST = 34'h1_0000_0000 + H_LOCK;
  localparam integer PAST_W = 63;
  localparam [PAST_W-2:0] PAST_K = 62'd1125 * (62'h2_0000_0000 + {28'd0, H_LOCK});
  localparam [PAST_W-1:0] PAST_LIMIT = {1'b0, ~PAST_K};
  localparam integer COUNT_W = 16;
  localparam [COUNT_W-1:0] TARGET_OFFSET = 16'd1 + `RDN_ASRC_DELAY;

  reg  [COUNT_W-1:0] target_base_reg;
  reg  [  POS_W-1:0] error_reg;
  reg  [  POS_W-1:0] pred_reg;
  reg  [ STEP_W-1:0] error_ki_reg;
  reg  [  POS_W-1:0] error_kp_reg;
  reg  [  POS_W-1:0] error_abs_reg;
  wire [ TIME_W-1:0] gap_next;
  wire [ TIME_W-1:0] period_next;
  wire [  POS_W-1:0] pred_next;
  wire [  POS_W-1:0] error_next;
  wire [ STEP_W-1:0] error_ki;
  wire [  POS_W-1:0] error_kp;
  wire [  POS_W-1:0] error_abs;
  wire [ TIME_W-1:0] in_period;
  wire [ TIME_W-1:0] out_period;

  // carry row of a carry-save adder
  function [62:0] carry_of;
    input [62:0] a;
    input [62:0] b;
    input [62:0] c;
    begin
      carry_of = ((a & b) | (a & c) | (b & c)) << 1;
    end
  endfunction

  wire is_locked = state == `RDN_ASRC_LOCKED;
  wire is_mute = state == `RDN_ASRC_MUTE;
  wire is_hold = state == `RDN_ASRC_HOLD;

  // ===========================================================================
  // Loss check
  // ===========================================================================
  wire lost = {1'b0, gap_reg} >= {period_reg, 1'b0};
  assign phase = error_reg[POS_W-1:16];

  // the other side's last two timestamps
  wire [TIME_W-1:0] other_last = output_event ? in_t1 : out_t1;
  wire [TIME_W-1:0] other_first = output_event ? in_t0 : out_t0;

  rdn_asrc_add #(
      .WIDTH(TIME_W)
  ) u_gap (
      .a       (event_time),
      .b       (~other_last),
      .carry_in(1'b1),
      .sum     (gap_next)
  );

  rdn_asrc_add #(
      .WIDTH(TIME_W)
  ) u_period (
      .a       (other_last),
      .b       (~other_first),
      .carry_in(1'b1),
      .sum     (period_next)
  );

  // ===========================================================================
  // Loop update
  // ===========================================================================
  wire [4:0] kp = is_locked ? cfg_kp_trk : cfg_kp_acq;
  wire [4:0] ki = is_locked ? cfg_ki_trk : cfg_ki_acq;
  /* verilator lint_off UNUSEDSIGNAL */
  // the step keeps 34 bits of the shifted error
  wire [POS_W-1:0] error_ki_wide = $signed(error_reg) >>> ki;
  /* verilator lint_on UNUSEDSIGNAL */
  assign error_ki = error_ki_wide[STEP_W-1:0];
  assign error_kp = $signed(error_reg) >>> kp;

  rdn_asrc_add #(
      .WIDTH(POS_W)
  ) u_abs (
      .a       (error_reg ^ {POS_W{error_reg[POS_W-1]}}),
      .b       ({POS_W{1'b0}}),
      .carry_in(error_reg[POS_W-1]),
      .sum     (error_abs)
  );

  rdn_asrc_add #(
      .WIDTH(POS_W)
  ) u_pred (
      .a       (pos),
      .b       ({{(POS_W - STEP_W) {1'b0}}, step}),
      .carry_in(1'b0),
      .sum     (pred_next)
  );

  rdn_asrc_add #(
      .WIDTH(POS_W)
  ) u_error (
      .a       (target_reg),
      .b       (~pred_reg),
      .carry_in(1'b1),
      .sum     (error_next)
  );

  rdn_asrc_add #(
      .WIDTH(POS_W)
  ) u_pos (
      .a       (pred_reg),
      .b       (error_kp_reg),
      .carry_in(1'b0),
      .sum     (pos_next)
  );

  rdn_asrc_add #(
      .WIDTH(STEP_W)
  ) u_step (
      .a       (step),
      .b       (error_ki_reg),
      .carry_in(1'b0),
      .sum     (step_next)
  );

  // ===========================================================================
  // Lock and range compares
  // ===========================================================================
  wire [5:0] lock_shift = 6'd32 - {1'b0, cfg_lock_sh};
  wire [5:0] unlock_shift = 6'd32 - {1'b0, cfg_unlock_sh};
  wire error_small = (error_abs_reg >> lock_shift) == {POS_W{1'b0}};
  wire error_large = (error_abs_reg >> unlock_shift) != {POS_W{1'b0}};
  wire [STEP_W-1:0] step_max = form ? `RDN_ASRC_S_MAX : S_MAX_DIR;
  wire step_past;
  wire step_outside = (step < `RDN_ASRC_S_MIN) || (step > step_max) || (is_locked && step_past);

  // ===========================================================================
  // Locked threshold of the direct form
  // ===========================================================================
  // The form rule on S - H_LOCK, (2^33 - S + H_LOCK) x 1125 < Tout x 2^29,
  // is 1125 x S + Tout x 2^29 > 1125 x (2^33 + H_LOCK). The seven terms, the
  // limit complemented, go through four carry-save levels, and the top bit
  // of the sum is the answer.
  wire [PAST_W-1:0] past_s10 = {{(PAST_W - STEP_W - 10) {1'b0}}, step, 10'd0};
  wire [PAST_W-1:0] past_s6 = {{(PAST_W - STEP_W - 6) {1'b0}}, step, 6'd0};
  wire [PAST_W-1:0] past_s5 = {{(PAST_W - STEP_W - 5) {1'b0}}, step, 5'd0};
  wire [PAST_W-1:0] past_s2 = {{(PAST_W - STEP_W - 2) {1'b0}}, step, 2'd0};
  wire [PAST_W-1:0] past_s0 = {{(PAST_W - STEP_W) {1'b0}}, step};
  wire [PAST_W-1:0] past_period = {{(PAST_W - TIME_W - 29) {1'b0}}, out_period_reg, 29'd0};
  wire [PAST_W-1:0] past_sum1 = past_s10 ^ past_s6 ^ past_s5;
  wire [PAST_W-1:0] past_carry1 = carry_of(past_s10, past_s6, past_s5);
  wire [PAST_W-1:0] past_sum2 = past_s2 ^ past_s0 ^ PAST_LIMIT;
  wire [PAST_W-1:0] past_carry2 = carry_of(past_s2, past_s0, PAST_LIMIT);
  wire [PAST_W-1:0] past_sum3 = past_sum1 ^ past_carry1 ^ past_sum2;
  wire [PAST_W-1:0] past_carry3 = carry_of(past_sum1, past_carry1, past_sum2);
  wire [PAST_W-1:0] past_sum4 = past_sum3 ^ past_carry3 ^ past_carry2;
  wire [PAST_W-1:0] past_carry4 = carry_of(past_sum3, past_carry3, past_carry2);
  wire [PAST_W-1:0] past_sum5 = past_sum4 ^ past_carry4 ^ past_period;
  wire [PAST_W-1:0] past_carry5 = carry_of(past_sum4, past_carry4, past_period);
  /* verilator lint_off UNUSEDSIGNAL */
  // only the top bit of the sum is used
  wire [PAST_W-1:0] past_total;
  /* verilator lint_on UNUSEDSIGNAL */

  rdn_asrc_add #(
      .WIDTH(PAST_W)
  ) u_past (
      .a       (past_sum5),
      .b       (past_carry5),
      .carry_in(1'b0),
      .sum     (past_total)
  );

  assign step_past = !form && (step > S_PAST) && past_total[PAST_W-1];

  // ===========================================================================
  // Gain ramp
  // ===========================================================================
  wire [16:0] gain_up = {1'b0, gain} + cfg_step;
  wire [16:0] gain_down = {1'b0, gain} - cfg_step;
  always @* begin
    if (is_locked) begin
      gain_stepped = (gain_up > UNITY) ? UNITY[GAIN_W-1:0] : gain_up[GAIN_W-1:0];
    end else if (is_mute || is_hold) begin
      gain_stepped = gain_down[16] ? {GAIN_W{1'b0}} : gain_down[GAIN_W-1:0];
    end else begin
      gain_stepped = {GAIN_W{1'b0}};
    end
  end

  // ===========================================================================
  // Acquisition periods
  // ===========================================================================
  rdn_asrc_add #(
      .WIDTH(TIME_W)
  ) u_in_period (
      .a       (in_t1),
      .b       (~in_t0),
      .carry_in(1'b1),
      .sum     (in_period)
  );

  rdn_asrc_add #(
      .WIDTH(TIME_W)
  ) u_out_period (
      .a       (out_t1),
      .b       (~out_t0),
      .carry_in(1'b1),
      .sum     (out_period)
  );

  // ===========================================================================
  // Held results of the processor steps
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      gap_reg          <= {TIME_W{1'b0}};
      period_reg       <= {TIME_W{1'b0}};
      lost_reg         <= 1'b0;
      target_base_reg  <= {COUNT_W{1'b0}};
      target_reg       <= {POS_W{1'b0}};
      pred_reg         <= {POS_W{1'b0}};
      error_reg        <= {POS_W{1'b0}};
      error_ki_reg     <= {STEP_W{1'b0}};
      error_kp_reg     <= {POS_W{1'b0}};
      error_abs_reg    <= {POS_W{1'b0}};
      step_outside_reg <= 1'b0;
      step_past_reg    <= 1'b0;
      error_small_reg  <= 1'b0;
      error_large_reg  <= 1'b0;
      in_period_reg    <= {TIME_W{1'b0}};
      out_period_reg   <= {TIME_W{1'b0}};
    end else begin
      if (take_gap) begin
        gap_reg    <= gap_next;
        period_reg <= period_next;
      end
      if (take_lost) begin
        lost_reg <= lost;
      end
      if (take_base) begin
        target_base_reg <= ref_count - TARGET_OFFSET;
      end
      if (take_target) begin
        target_reg <= {target_base_reg, 32'd0} + {15'd0, quotient, 8'd0};
      end
      if (take_pred) begin
        pred_reg <= pred_next;
      end
      if (clear_error) begin
        error_reg <= {POS_W{1'b0}};
      end else if (take_error) begin
        error_reg <= error_next;
      end
      if (take_shift) begin
        error_ki_reg  <= error_ki;
        error_kp_reg  <= error_kp;
        error_abs_reg <= error_abs;
      end
      if (take_range) begin
        step_outside_reg <= step_outside;
        step_past_reg    <= step_past;
        error_small_reg  <= error_small;
        error_large_reg  <= error_large;
      end
      if (take_periods) begin
        in_period_reg  <= in_period;
        out_period_reg <= out_period;
      end
    end
  end

endmodule
