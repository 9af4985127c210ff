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
  localparam [STEP_W-1:0] S_ONE = 34'h1_0000_0000;
  localparam integer PAST_W = 58;
  localparam [PAST_W-1:0] PAST_LIMIT = {1'b0, ~(57'd9 << 33)};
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
  wire step_outside = (step < `RDN_ASRC_S_MIN) || (step > step_max) || step_past;

  // ===========================================================================
  // Locked threshold of the direct form
  // ===========================================================================
  // (2^33 - S) x EDGE_LOCKED < Tout x 2^33, with EDGE_LOCKED = 9 x 2^11, is
  // 9S + Tout x 2^22 > 9 x 2^33. The four terms, the limit complemented, go
  // through two carry-save levels, and the top bit of the sum is the answer.
  wire [PAST_W-1:0] past_eight = {{(PAST_W - STEP_W - 3) {1'b0}}, step, 3'd0};
  wire [PAST_W-1:0] past_one = {{(PAST_W - STEP_W) {1'b0}}, step};
  wire [PAST_W-1:0] past_period = {{(PAST_W - TIME_W - 22) {1'b0}}, out_period, 22'd0};
  wire [PAST_W-1:0] past_sum1 = past_eight ^ past_one ^ past_period;
  wire [PAST_W-1:0] past_carry1 = {
    (past_eight[PAST_W-2:0] & past_one[PAST_W-2:0]) |
        (past_eight[PAST_W-2:0] & past_period[PAST_W-2:0]) |
        (past_one[PAST_W-2:0] & past_period[PAST_W-2:0]),
    1'b0
  };
  wire [PAST_W-1:0] past_sum2 = past_sum1 ^ past_carry1 ^ PAST_LIMIT;
  wire [PAST_W-1:0] past_carry2 = {
    (past_sum1[PAST_W-2:0] & past_carry1[PAST_W-2:0]) |
        (past_sum1[PAST_W-2:0] & PAST_LIMIT[PAST_W-2:0]) |
        (past_carry1[PAST_W-2:0] & PAST_LIMIT[PAST_W-2:0]),
    1'b0
  };
  /* verilator lint_off UNUSEDSIGNAL */
  // only the top bit of the sum is used
  wire [PAST_W-1:0] past_total;
  /* verilator lint_on UNUSEDSIGNAL */

  rdn_asrc_add #(
      .WIDTH(PAST_W)
  ) u_past (
      .a       (past_sum2),
      .b       (past_carry2),
      .carry_in(1'b0),
      .sum     (past_total)
  );

  assign step_past = is_locked && !form && (step > S_ONE) && past_total[PAST_W-1];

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
