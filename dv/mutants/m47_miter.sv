// =============================================================================
// m47_miter.sv : converter loop against its fault m47, from reset
// =============================================================================

// One sequencer drives the loop, divider and form choice of both versions,
// so that the miter compares the loop's fault where the sequencer uses it.
// Their registers are exposed as ports by the proof script. Every output and
// register must match, and the output period from the first check step after
// reset on. Before that step the sequencer stays on the path from reset to
// the check step and the form choice is idle. Together these are inductive.

`include "rdn_asrc_regs.vh"

module m47_miter #(
    parameter integer CHANNELS = 16,
    parameter integer RECORD_W = 330
) (
    input wire clk,
    input wire rst_n,

    // sequencer inputs
    input wire [7:0] cfg_lock_count,
    input wire [CHANNELS-1:0] head_output,
    input wire [CHANNELS-1:0] head_given,
    input wire [CHANNELS-1:0] head_marked,
    input wire [CHANNELS*32-1:0] head_time,
    input wire [38:0] in_head,
    input wire [1:0] in_entry,
    input wire job_ready,
    input wire err_ready,
    input wire [3:0] pick,
    input wire pick_valid,
    input wire [RECORD_W-1:0] load_record,
    input wire clearing,
    input wire restarting,

    // loop configuration
    input wire [ 4:0] cfg_lock_sh,
    input wire [ 4:0] cfg_unlock_sh,
    input wire [ 4:0] cfg_kp_acq,
    input wire [ 4:0] cfg_ki_acq,
    input wire [ 4:0] cfg_kp_trk,
    input wire [ 4:0] cfg_ki_trk,
    input wire [16:0] cfg_step
);

  localparam [4:0] P_IDLE = 5'd0;
  localparam [4:0] P_LOAD = 5'd1;
  localparam [4:0] P_CLEAR = 5'd2;
  localparam [4:0] P_CLEAR_DONE = 5'd3;
  localparam [4:0] P_START = 5'd4;
  localparam [4:0] P_STORE = 5'd19;
  localparam [4:0] P_CHECK = 5'd20;
  localparam [2:0] A_IDLE = 3'd0;

  // ===========================================================================
  // Sequencer shared by both versions
  // ===========================================================================
  wire take_gap;
  wire take_check;
  wire take_detect;
  wire take_target;
  wire take_pred;
  wire clear_error;
  wire take_error;
  wire take_shift;
  wire take_range;
  wire take_choose;
  wire [2:0] state;
  wire form;
  wire output_event;
  wire [31:0] event_time;
  wire [31:0] in_t0;
  wire [31:0] in_t1;
  wire [31:0] out_t0;
  wire [31:0] out_t1;
  wire [15:0] ref_count;
  wire [47:0] pos;
  wire [33:0] step;
  wire [15:0] gain;
  wire given;
  wire [38:0] in_word;
  wire [23:0] sample;
  wire [4:0] pstate_reg;
  wire clear_resume_reg;

  wire div_done_gold;
  wire div_done_gate;
  wire lost_gold;
  wire lost_gate;
  wire [47:0] target_gold;
  wire [47:0] target_gate;
  wire [31:0] phase_gold;
  wire [31:0] phase_gate;
  wire [47:0] pos_next_gold;
  wire [47:0] pos_next_gate;
  wire [33:0] step_next_gold;
  wire [33:0] step_next_gate;
  wire step_outside_gold;
  wire step_outside_gate;
  wire step_past_gold;
  wire step_past_gate;
  wire error_small_gold;
  wire error_small_gate;
  wire error_large_gold;
  wire error_large_gate;
  wire [15:0] gain_stepped_gold;
  wire [15:0] gain_stepped_gate;
  wire acq_done_gold;
  wire acq_done_gate;
  wire acq_form_gold;
  wire acq_form_gate;
  wire [24:0] acq_step_gold;
  wire [24:0] acq_step_gate;
  wire [23:0] in_sample_gold;
  wire [23:0] in_sample_gate;
  wire in_bad_gold;
  wire in_bad_gate;
  wire in_fixed_gold;
  wire in_fixed_gate;
  wire [6:0] in_synd_gold;
  wire [6:0] in_synd_gate;
  wire [46:0] history_entry_gold;
  wire [46:0] history_entry_gate;
  wire [31:0] loop_gap_gold;
  wire [31:0] loop_gap_gate;
  wire [31:0] loop_period_gold;
  wire [31:0] loop_period_gate;
  wire loop_lost_gold;
  wire loop_lost_gate;
  wire [15:0] loop_target_base_gold;
  wire [15:0] loop_target_base_gate;
  wire [47:0] loop_target_gold;
  wire [47:0] loop_target_gate;
  wire [47:0] loop_pred_gold;
  wire [47:0] loop_pred_gate;
  wire [47:0] loop_error_gold;
  wire [47:0] loop_error_gate;
  wire [33:0] loop_error_ki_gold;
  wire [33:0] loop_error_ki_gate;
  wire [47:0] loop_error_kp_gold;
  wire [47:0] loop_error_kp_gate;
  wire [47:0] loop_error_abs_gold;
  wire [47:0] loop_error_abs_gate;
  wire loop_step_outside_gold;
  wire loop_step_outside_gate;
  wire loop_step_past_gold;
  wire loop_step_past_gate;
  wire loop_error_small_gold;
  wire loop_error_small_gate;
  wire loop_error_large_gold;
  wire loop_error_large_gate;
  wire [31:0] loop_in_period_gold;
  wire [31:0] loop_in_period_gate;
  wire [31:0] loop_out_period_gold;
  wire [31:0] loop_out_period_gate;
  wire [2:0] acq_state_gold;
  wire [2:0] acq_state_gate;
  wire acq_second_gold;
  wire acq_second_gate;
  wire [33:0] acq_edge_gold;
  wire [33:0] acq_edge_gate;
  wire [2:0] acq_term_gold;
  wire [2:0] acq_term_gate;
  wire acq_div_start_gold;
  wire acq_div_start_gate;
  wire [32:0] div_remainder_gold;
  wire [32:0] div_remainder_gate;
  wire [31:0] div_divisor_gold;
  wire [31:0] div_divisor_gate;
  wire [3:0] div_count_gold;
  wire [3:0] div_count_gate;
  wire div_busy_gold;
  wire div_busy_gate;
  wire [23:0] div_bits_gold;
  wire [23:0] div_bits_gate;
  wire [24:0] div_quotient_gold;
  wire [24:0] div_quotient_gate;

  rdn_asrc_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_lock_count(cfg_lock_count),
      .head_output(head_output),
      .head_given(head_given),
      .head_marked(head_marked),
      .head_time(head_time),
      .pop(),
      .in_channel(),
      .in_pop(),
      .in_head(in_head),
      .in_entry(in_entry),
      .wr_en(),
      .wr_addr(),
      .wr_data(),
      .hwr_en(),
      .hwr_all(),
      .hwr_addr(),
      .hwr_data(),
      .job_valid(),
      .job_ready(job_ready),
      .job_kind(),
      .job_channel(),
      .job_base(),
      .job_frac(),
      .job_sample(),
      .job_scale(),
      .job_gain(),
      .job_last_emit(),
      .push_valid(),
      .push_channel(),
      .push_data(),
      .err_valid(),
      .err_corr(),
      .err_synd(),
      .err_addr(),
      .err_ready(err_ready),
      .status_valid(),
      .status_channel(),
      .status_bits(),
      .pick(pick),
      .pick_valid(pick_valid),
      .take(),
      .load_record(load_record),
      .store_record(),
      .store_en(),
      .clearing(clearing),
      .restarting(restarting),
      .busy_set(),
      .clear_set(),
      .clear_done(),
      .take_gap(take_gap),
      .take_check(take_check),
      .take_detect(take_detect),
      .take_target(take_target),
      .take_pred(take_pred),
      .clear_error(clear_error),
      .take_error(take_error),
      .take_shift(take_shift),
      .take_range(take_range),
      .take_choose(take_choose),
      .state_reg(state),
      .form_reg(form),
      .output_reg(output_event),
      .time_reg(event_time),
      .in_t0_reg(in_t0),
      .in_t1_reg(in_t1),
      .out_t0_reg(out_t0),
      .out_t1_reg(out_t1),
      .ref_count(ref_count),
      .pos_reg(pos),
      .step_reg(step),
      .gain_reg(gain),
      .given_reg(given),
      .in_word_reg(in_word),
      .sample_reg(sample),
      .div_done(div_done_gold),
      .lost(lost_gold),
      .target(target_gold),
      .phase(phase_gold),
      .pos_next(pos_next_gold),
      .step_next(step_next_gold),
      .step_outside(step_outside_gold),
      .step_past(step_past_gold),
      .error_small(error_small_gold),
      .error_large(error_large_gold),
      .gain_stepped(gain_stepped_gold),
      .acq_done(acq_done_gold),
      .acq_form(acq_form_gold),
      .acq_step(acq_step_gold),
      .in_sample(in_sample_gold),
      .in_bad(in_bad_gold),
      .in_fixed(in_fixed_gold),
      .in_synd(in_synd_gold),
      .history_entry(history_entry_gold),
      .pstate_reg(pstate_reg),
      .clear_resume_reg(clear_resume_reg)
  );

  // ===========================================================================
  // Loop, divider and form choice, before and after the fault
  // ===========================================================================
  rdn_asrc_track_gold gold (
      .clk(clk),
      .rst_n(rst_n),
      .take_gap(take_gap),
      .take_check(take_check),
      .take_detect(take_detect),
      .take_target(take_target),
      .take_pred(take_pred),
      .clear_error(clear_error),
      .take_error(take_error),
      .take_shift(take_shift),
      .take_range(take_range),
      .take_choose(take_choose),
      .cfg_lock_sh(cfg_lock_sh),
      .cfg_unlock_sh(cfg_unlock_sh),
      .cfg_kp_acq(cfg_kp_acq),
      .cfg_ki_acq(cfg_ki_acq),
      .cfg_kp_trk(cfg_kp_trk),
      .cfg_ki_trk(cfg_ki_trk),
      .cfg_step(cfg_step),
      .state(state),
      .form(form),
      .output_event(output_event),
      .event_time(event_time),
      .in_t0(in_t0),
      .in_t1(in_t1),
      .out_t0(out_t0),
      .out_t1(out_t1),
      .ref_count(ref_count),
      .pos(pos),
      .step(step),
      .gain(gain),
      .given(given),
      .in_word(in_word),
      .sample(sample),
      .div_done(div_done_gold),
      .lost(lost_gold),
      .target(target_gold),
      .phase(phase_gold),
      .pos_next(pos_next_gold),
      .step_next(step_next_gold),
      .step_outside(step_outside_gold),
      .step_past(step_past_gold),
      .error_small(error_small_gold),
      .error_large(error_large_gold),
      .gain_stepped(gain_stepped_gold),
      .acq_done(acq_done_gold),
      .acq_form(acq_form_gold),
      .acq_step(acq_step_gold),
      .in_sample(in_sample_gold),
      .in_bad(in_bad_gold),
      .in_fixed(in_fixed_gold),
      .in_synd(in_synd_gold),
      .history_entry(history_entry_gold),
      .\u_loop.gap_reg (loop_gap_gold),
      .\u_loop.period_reg (loop_period_gold),
      .\u_loop.lost_reg (loop_lost_gold),
      .\u_loop.target_base_reg (loop_target_base_gold),
      .\u_loop.target_reg (loop_target_gold),
      .\u_loop.pred_reg (loop_pred_gold),
      .\u_loop.error_reg (loop_error_gold),
      .\u_loop.error_ki_reg (loop_error_ki_gold),
      .\u_loop.error_kp_reg (loop_error_kp_gold),
      .\u_loop.error_abs_reg (loop_error_abs_gold),
      .\u_loop.step_outside_reg (loop_step_outside_gold),
      .\u_loop.step_past_reg (loop_step_past_gold),
      .\u_loop.error_small_reg (loop_error_small_gold),
      .\u_loop.error_large_reg (loop_error_large_gold),
      .\u_loop.in_period_reg (loop_in_period_gold),
      .\u_loop.out_period_reg (loop_out_period_gold),
      .\u_acq.state_reg (acq_state_gold),
      .\u_acq.second_reg (acq_second_gold),
      .\u_acq.edge_reg (acq_edge_gold),
      .\u_acq.term_reg (acq_term_gold),
      .\u_acq.div_start (acq_div_start_gold),
      .\u_div.remainder_reg (div_remainder_gold),
      .\u_div.divisor_reg (div_divisor_gold),
      .\u_div.count_reg (div_count_gold),
      .\u_div.busy_reg (div_busy_gold),
      .\u_div.bits_reg (div_bits_gold),
      .\u_div.quotient (div_quotient_gold)
  );

  rdn_asrc_track gate (
      .clk(clk),
      .rst_n(rst_n),
      .take_gap(take_gap),
      .take_check(take_check),
      .take_detect(take_detect),
      .take_target(take_target),
      .take_pred(take_pred),
      .clear_error(clear_error),
      .take_error(take_error),
      .take_shift(take_shift),
      .take_range(take_range),
      .take_choose(take_choose),
      .cfg_lock_sh(cfg_lock_sh),
      .cfg_unlock_sh(cfg_unlock_sh),
      .cfg_kp_acq(cfg_kp_acq),
      .cfg_ki_acq(cfg_ki_acq),
      .cfg_kp_trk(cfg_kp_trk),
      .cfg_ki_trk(cfg_ki_trk),
      .cfg_step(cfg_step),
      .state(state),
      .form(form),
      .output_event(output_event),
      .event_time(event_time),
      .in_t0(in_t0),
      .in_t1(in_t1),
      .out_t0(out_t0),
      .out_t1(out_t1),
      .ref_count(ref_count),
      .pos(pos),
      .step(step),
      .gain(gain),
      .given(given),
      .in_word(in_word),
      .sample(sample),
      .div_done(div_done_gate),
      .lost(lost_gate),
      .target(target_gate),
      .phase(phase_gate),
      .pos_next(pos_next_gate),
      .step_next(step_next_gate),
      .step_outside(step_outside_gate),
      .step_past(step_past_gate),
      .error_small(error_small_gate),
      .error_large(error_large_gate),
      .gain_stepped(gain_stepped_gate),
      .acq_done(acq_done_gate),
      .acq_form(acq_form_gate),
      .acq_step(acq_step_gate),
      .in_sample(in_sample_gate),
      .in_bad(in_bad_gate),
      .in_fixed(in_fixed_gate),
      .in_synd(in_synd_gate),
      .history_entry(history_entry_gate),
      .\u_loop.gap_reg (loop_gap_gate),
      .\u_loop.period_reg (loop_period_gate),
      .\u_loop.lost_reg (loop_lost_gate),
      .\u_loop.target_base_reg (loop_target_base_gate),
      .\u_loop.target_reg (loop_target_gate),
      .\u_loop.pred_reg (loop_pred_gate),
      .\u_loop.error_reg (loop_error_gate),
      .\u_loop.error_ki_reg (loop_error_ki_gate),
      .\u_loop.error_kp_reg (loop_error_kp_gate),
      .\u_loop.error_abs_reg (loop_error_abs_gate),
      .\u_loop.step_outside_reg (loop_step_outside_gate),
      .\u_loop.step_past_reg (loop_step_past_gate),
      .\u_loop.error_small_reg (loop_error_small_gate),
      .\u_loop.error_large_reg (loop_error_large_gate),
      .\u_loop.in_period_reg (loop_in_period_gate),
      .\u_loop.out_period_reg (loop_out_period_gate),
      .\u_acq.state_reg (acq_state_gate),
      .\u_acq.second_reg (acq_second_gate),
      .\u_acq.edge_reg (acq_edge_gate),
      .\u_acq.term_reg (acq_term_gate),
      .\u_acq.div_start (acq_div_start_gate),
      .\u_div.remainder_reg (div_remainder_gate),
      .\u_div.divisor_reg (div_divisor_gate),
      .\u_div.count_reg (div_count_gate),
      .\u_div.busy_reg (div_busy_gate),
      .\u_div.bits_reg (div_bits_gate),
      .\u_div.quotient (div_quotient_gate)
  );

  // ===========================================================================
  // Equivalence
  // ===========================================================================
  reg started = 1'b0;
  reg checked_reg = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) checked_reg <= 1'b0;
    else if (take_check) checked_reg <= 1'b1;
  end

  always @* if (!started) assume (!rst_n);

  always @* begin
    if (started) begin
      assert (div_done_gold == div_done_gate);
      assert (lost_gold == lost_gate);
      assert (target_gold == target_gate);
      assert (phase_gold == phase_gate);
      assert (pos_next_gold == pos_next_gate);
      assert (step_next_gold == step_next_gate);
      assert (step_outside_gold == step_outside_gate);
      assert (step_past_gold == step_past_gate);
      assert (error_small_gold == error_small_gate);
      assert (error_large_gold == error_large_gate);
      assert (gain_stepped_gold == gain_stepped_gate);
      assert (acq_done_gold == acq_done_gate);
      assert (acq_form_gold == acq_form_gate);
      assert (acq_step_gold == acq_step_gate);
      assert (in_sample_gold == in_sample_gate);
      assert (in_bad_gold == in_bad_gate);
      assert (in_fixed_gold == in_fixed_gate);
      assert (in_synd_gold == in_synd_gate);
      assert (history_entry_gold == history_entry_gate);
      assert (loop_gap_gold == loop_gap_gate);
      assert (loop_period_gold == loop_period_gate);
      assert (loop_lost_gold == loop_lost_gate);
      assert (loop_target_base_gold == loop_target_base_gate);
      assert (loop_target_gold == loop_target_gate);
      assert (loop_pred_gold == loop_pred_gate);
      assert (loop_error_gold == loop_error_gate);
      assert (loop_error_ki_gold == loop_error_ki_gate);
      assert (loop_error_kp_gold == loop_error_kp_gate);
      assert (loop_error_abs_gold == loop_error_abs_gate);
      assert (loop_step_outside_gold == loop_step_outside_gate);
      assert (loop_step_past_gold == loop_step_past_gate);
      assert (loop_error_small_gold == loop_error_small_gate);
      assert (loop_error_large_gold == loop_error_large_gate);
      assert (loop_in_period_gold == loop_in_period_gate);
      assert (acq_state_gold == acq_state_gate);
      assert (acq_second_gold == acq_second_gate);
      assert (acq_edge_gold == acq_edge_gate);
      assert (acq_term_gold == acq_term_gate);
      assert (acq_div_start_gold == acq_div_start_gate);
      assert (div_remainder_gold == div_remainder_gate);
      assert (div_divisor_gold == div_divisor_gate);
      assert (div_count_gold == div_count_gate);
      assert (div_busy_gold == div_busy_gate);
      assert (div_bits_gold == div_bits_gate);
      assert (div_quotient_gold == div_quotient_gate);

      // the period is loaded at the first check step after reset
      assert (!checked_reg || (loop_out_period_gold == loop_out_period_gate));
      assert (checked_reg || ((loop_out_period_gold == 32'd0) &&
                              (loop_out_period_gate == 32'hFFFFFFFF)));

      // before it, the sequencer has not passed a check step and the form
      // choice is idle
      assert (checked_reg || (pstate_reg == P_IDLE) || (pstate_reg == P_LOAD) ||
              ((pstate_reg == P_CLEAR) && !clear_resume_reg) || (pstate_reg == P_CLEAR_DONE) ||
              (pstate_reg == P_STORE) || (pstate_reg == P_START) || (pstate_reg == P_CHECK));
      assert (checked_reg || ((acq_state_gold == A_IDLE) && !acq_div_start_gold));
    end
  end

endmodule
