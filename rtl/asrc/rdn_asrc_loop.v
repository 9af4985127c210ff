// =============================================================================
// rdn_asrc_loop.v : converter loop, loss and ramp arithmetic
// =============================================================================
`include "rdn_asrc_regs.vh"

module rdn_asrc_loop (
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
    input wire        output_event,
    input wire [31:0] event_time,
    input wire [31:0] in_t0,
    input wire [31:0] in_t1,
    input wire [31:0] out_t0,
    input wire [31:0] out_t1,
    input wire [31:0] gap,
    input wire [31:0] period,
    input wire [47:0] pos,
    input wire [33:0] step,
    input wire [47:0] target,
    input wire [47:0] pred,
    input wire [47:0] error,
    input wire [33:0] error_ki_held,
    input wire [47:0] error_kp_held,
    input wire [47:0] error_abs_held,
    input wire [15:0] gain,

    // results
    output wire        lost,
    output wire [31:0] gap_next,
    output wire [31:0] period_next,
    output wire [47:0] pred_next,
    output wire [47:0] error_next,
    output wire [33:0] error_ki,
    output wire [47:0] error_kp,
    output wire [47:0] error_abs,
    output wire [47:0] pos_next,
    output wire [33:0] step_next,
    output wire        error_small,
    output wire        error_large,
    output wire        step_outside,
    output reg  [15:0] gain_stepped,
    output wire [31:0] in_period,
    output wire [31:0] out_period
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer TIME_W = 32;
  localparam integer POS_W = 48;
  localparam integer STEP_W = 34;
  localparam integer GAIN_W = 16;
  localparam [16:0] UNITY = {1'b0, `RDN_ASRC_UNITY};

  wire is_locked = state == `RDN_ASRC_LOCKED;
  wire is_mute = state == `RDN_ASRC_MUTE;
  wire is_hold = state == `RDN_ASRC_HOLD;

  // ===========================================================================
  // Loss check
  // ===========================================================================
  assign lost = {1'b0, gap} >= {period, 1'b0};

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
  wire [POS_W-1:0] error_ki_wide = $signed(error) >>> ki;
  /* verilator lint_on UNUSEDSIGNAL */
  assign error_ki = error_ki_wide[STEP_W-1:0];
  assign error_kp = $signed(error) >>> kp;

  rdn_asrc_add #(
      .WIDTH(POS_W)
  ) u_abs (
      .a       (error ^ {POS_W{error[POS_W-1]}}),
      .b       ({POS_W{1'b0}}),
      .carry_in(error[POS_W-1]),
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
      .a       (target),
      .b       (~pred),
      .carry_in(1'b1),
      .sum     (error_next)
  );

  rdn_asrc_add #(
      .WIDTH(POS_W)
  ) u_pos (
      .a       (pred),
      .b       (error_kp_held),
      .carry_in(1'b0),
      .sum     (pos_next)
  );

  rdn_asrc_add #(
      .WIDTH(STEP_W)
  ) u_step (
      .a       (step),
      .b       (error_ki_held),
      .carry_in(1'b0),
      .sum     (step_next)
  );

  // ===========================================================================
  // Lock and range compares
  // ===========================================================================
  wire [5:0] lock_shift = 6'd32 - {1'b0, cfg_lock_sh};
  wire [5:0] unlock_shift = 6'd32 - {1'b0, cfg_unlock_sh};
  assign error_small = (error_abs_held >> lock_shift) == {POS_W{1'b0}};
  assign error_large = (error_abs_held >> unlock_shift) != {POS_W{1'b0}};
  assign step_outside = (step < `RDN_ASRC_S_MIN) || (step > `RDN_ASRC_S_MAX);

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

endmodule
