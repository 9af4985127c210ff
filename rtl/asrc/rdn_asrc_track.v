// =============================================================================
// rdn_asrc_track.v : converter processor arithmetic, divider and sample codes
// =============================================================================
`include "rdn_asrc_regs.vh"

module rdn_asrc_track (
    input wire clk,
    input wire rst_n,

    // steps of the sequencer
    input wire take_gap,
    input wire take_check,
    input wire take_detect,
    input wire take_target,
    input wire take_pred,
    input wire clear_error,
    input wire take_error,
    input wire take_shift,
    input wire take_range,
    input wire take_choose,

    // configuration
    input wire [ 4:0] cfg_lock_sh,
    input wire [ 4:0] cfg_unlock_sh,
    input wire [ 4:0] cfg_kp_acq,
    input wire [ 4:0] cfg_ki_acq,
    input wire [ 4:0] cfg_kp_trk,
    input wire [ 4:0] cfg_ki_trk,
    input wire [16:0] cfg_step,

    // working copy of the channel
    input wire [ 2:0] state,
    input wire        form,
    input wire        output_event,
    input wire [31:0] event_time,
    input wire [31:0] in_t0,
    input wire [31:0] in_t1,
    input wire [31:0] out_t0,
    input wire [31:0] out_t1,
    input wire [15:0] ref_count,
    input wire [47:0] pos,
    input wire [33:0] step,
    input wire [15:0] gain,
    input wire        given,
    input wire [38:0] in_word,
    input wire [23:0] sample,

    // loop results
    output wire        div_done,
    output wire        lost,
    output wire [47:0] target,
    output wire [31:0] phase,
    output wire [47:0] pos_next,
    output wire [33:0] step_next,
    output wire        step_outside,
    output wire        step_past,
    output wire        error_small,
    output wire        error_large,
    output wire [15:0] gain_stepped,

    // form choice
    output wire        acq_done,
    output wire        acq_form,
    output wire [24:0] acq_step,

    // input sample and its history entry
    output wire [23:0] in_sample,
    output wire        in_bad,
    output wire        in_fixed,
    output wire [ 6:0] in_synd,
    output wire [46:0] history_entry
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer TIME_W = 32;
  localparam integer FRAC_W = 25;

  // ===========================================================================
  // Loop
  // ===========================================================================
  wire [FRAC_W-1:0] quotient;
  wire [TIME_W-1:0] gap;
  wire [TIME_W-1:0] period;
  wire [TIME_W-1:0] in_period;
  wire [TIME_W-1:0] out_period;

  rdn_asrc_loop u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .take_gap        (take_gap),
      .take_lost       (take_check),
      .take_base       (take_detect),
      .take_target     (take_target),
      .take_pred       (take_pred),
      .clear_error     (clear_error),
      .take_error      (take_error),
      .take_shift      (take_shift),
      .take_range      (take_range),
      .take_periods    (take_check),
      .cfg_lock_sh     (cfg_lock_sh),
      .cfg_unlock_sh   (cfg_unlock_sh),
      .cfg_kp_acq      (cfg_kp_acq),
      .cfg_ki_acq      (cfg_ki_acq),
      .cfg_kp_trk      (cfg_kp_trk),
      .cfg_ki_trk      (cfg_ki_trk),
      .cfg_step        (cfg_step),
      .state           (state),
      .form            (form),
      .output_event    (output_event),
      .event_time      (event_time),
      .in_t0           (in_t0),
      .in_t1           (in_t1),
      .out_t0          (out_t0),
      .out_t1          (out_t1),
      .ref_count       (ref_count),
      .quotient        (quotient),
      .pos             (pos),
      .step            (step),
      .gain            (gain),
      .gap_reg         (gap),
      .period_reg      (period),
      .lost_reg        (lost),
      .target_reg      (target),
      .phase           (phase),
      .pos_next        (pos_next),
      .step_next       (step_next),
      .step_outside_reg(step_outside),
      .step_past_reg   (step_past),
      .error_small_reg (error_small),
      .error_large_reg (error_large),
      .gain_stepped    (gain_stepped),
      .in_period_reg   (in_period),
      .out_period_reg  (out_period)
  );

  // ===========================================================================
  // Divider
  // ===========================================================================
  wire              acq_div_start;
  wire [TIME_W-1:0] acq_dividend;
  wire [TIME_W-1:0] acq_divisor;
  reg               div_start;
  reg  [TIME_W-1:0] div_dividend;
  reg  [TIME_W-1:0] div_divisor;

  rdn_asrc_div #(
      .WORD_W(TIME_W),
      .QUOT_W(FRAC_W)
  ) u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (div_start),
      .dividend(div_dividend),
      .divisor (div_divisor),
      .done    (div_done),
      .quotient(quotient)
  );

  always @* begin
    div_start    = take_detect || acq_div_start;
    div_dividend = acq_div_start ? acq_dividend : gap;
    div_divisor  = acq_div_start ? acq_divisor : period;
  end

  // ===========================================================================
  // Form choice
  // ===========================================================================
  rdn_asrc_acq #(
      .TIME_W(TIME_W),
      .FRAC_W(FRAC_W)
  ) u_acq (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (take_choose),
      .in_period   (in_period),
      .out_period  (out_period),
      .done        (acq_done),
      .form        (acq_form),
      .step        (acq_step),
      .div_start   (acq_div_start),
      .div_dividend(acq_dividend),
      .div_divisor (acq_divisor),
      .div_done    (div_done),
      .quotient    (quotient)
  );

  // ===========================================================================
  // Input word decode
  // ===========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  // the low byte of an endpoint word carries no sample
  wire [31:0] in_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        in_single;
  wire        in_double;

  rdn_secded7_dec #(
      .DATA_W(32)
  ) u_in_dec (
      .data          (in_word[31:0]),
      .check         (in_word[38:32]),
      .data_corrected(in_data),
      .syndrome      (in_synd),
      .err_single    (in_single),
      .err_double    (in_double)
  );

  assign in_bad    = given && in_double;
  assign in_fixed  = given && in_single;
  assign in_sample = (!given || in_bad) ? 24'd0 : in_data[31:8];

  // ===========================================================================
  // History entry
  // ===========================================================================
  wire [39:0] history_value = {{16{sample[23]}}, sample};
  wire [ 6:0] history_check;

  rdn_secded7_enc #(
      .DATA_W(40)
  ) u_history_enc (
      .data (history_value),
      .check(history_check)
  );

  assign history_entry = {history_check, history_value};

endmodule
