// =============================================================================
// m36_miter.sv : converter sequencer against its fault m36, from reset
// =============================================================================
// The internal registers of both versions are exposed as ports by the proof
// script. Every output and every register but the resume flag must match,
// and the flag must match wherever the sequencer reads it, in the clearing
// state. Together these are inductive.

module m36_miter #(
    parameter integer CHANNELS = 16,
    parameter integer RECORD_W = 330,
    parameter integer COUNT_W  = 16,
    parameter integer TIME_W   = 32
) (
    input wire clk,
    input wire rst_n,
    input wire [7:0] cfg_lock_count,
    input wire [   CHANNELS-1:0] head_output,
    input wire [   CHANNELS-1:0] head_given,
    input wire [   CHANNELS-1:0] head_marked,
    input wire [CHANNELS*32-1:0] head_time,
    input wire [38:0] in_head,
    input wire [ 1:0] in_entry,
    input wire job_ready,
    input wire err_ready,
    input wire [         3:0] pick,
    input wire pick_valid,
    input wire [RECORD_W-1:0] load_record,
    input wire clearing,
    input wire restarting,
    input wire div_done,
    input wire lost,
    input wire [47:0] target,
    input wire [31:0] phase,
    input wire [47:0] pos_next,
    input wire [33:0] step_next,
    input wire step_outside,
    input wire step_past,
    input wire error_small,
    input wire error_large,
    input wire [15:0] gain_stepped,
    input wire acq_done,
    input wire acq_form,
    input wire [24:0] acq_step,
    input wire [23:0] in_sample,
    input wire in_bad,
    input wire in_fixed,
    input wire [ 6:0] in_synd,
    input wire [46:0] history_entry
);

  localparam [4:0] P_CLEAR = 5'd2;

  wire [   CHANNELS-1:0] pop_gold;
  wire [   CHANNELS-1:0] pop_gate;
  wire [ 3:0] in_channel_gold;
  wire [ 3:0] in_channel_gate;
  wire in_pop_gold;
  wire in_pop_gate;
  wire wr_en_gold;
  wire wr_en_gate;
  wire [ 9:0] wr_addr_gold;
  wire [ 9:0] wr_addr_gate;
  wire [46:0] wr_data_gold;
  wire [46:0] wr_data_gate;
  wire hwr_en_gold;
  wire hwr_en_gate;
  wire hwr_all_gold;
  wire hwr_all_gate;
  wire [11:0] hwr_addr_gold;
  wire [11:0] hwr_addr_gate;
  wire [46:0] hwr_data_gold;
  wire [46:0] hwr_data_gate;
  wire job_valid_gold;
  wire job_valid_gate;
  wire [ 1:0] job_kind_gold;
  wire [ 1:0] job_kind_gate;
  wire [ 3:0] job_channel_gold;
  wire [ 3:0] job_channel_gate;
  wire [15:0] job_base_gold;
  wire [15:0] job_base_gate;
  wire [23:0] job_frac_gold;
  wire [23:0] job_frac_gate;
  wire [23:0] job_sample_gold;
  wire [23:0] job_sample_gate;
  wire [25:0] job_scale_gold;
  wire [25:0] job_scale_gate;
  wire [15:0] job_gain_gold;
  wire [15:0] job_gain_gate;
  wire [15:0] job_last_emit_gold;
  wire [15:0] job_last_emit_gate;
  wire push_valid_gold;
  wire push_valid_gate;
  wire [ 3:0] push_channel_gold;
  wire [ 3:0] push_channel_gate;
  wire [23:0] push_data_gold;
  wire [23:0] push_data_gate;
  wire err_valid_gold;
  wire err_valid_gate;
  wire err_corr_gold;
  wire err_corr_gate;
  wire [ 6:0] err_synd_gold;
  wire [ 6:0] err_synd_gate;
  wire [11:0] err_addr_gold;
  wire [11:0] err_addr_gate;
  wire status_valid_gold;
  wire status_valid_gate;
  wire [3:0] status_channel_gold;
  wire [3:0] status_channel_gate;
  wire [7:0] status_bits_gold;
  wire [7:0] status_bits_gate;
  wire take_gold;
  wire take_gate;
  wire [RECORD_W-1:0] store_record_gold;
  wire [RECORD_W-1:0] store_record_gate;
  wire store_en_gold;
  wire store_en_gate;
  wire busy_set_gold;
  wire busy_set_gate;
  wire clear_set_gold;
  wire clear_set_gate;
  wire clear_done_gold;
  wire clear_done_gate;
  wire take_gap_gold;
  wire take_gap_gate;
  wire take_check_gold;
  wire take_check_gate;
  wire take_detect_gold;
  wire take_detect_gate;
  wire take_target_gold;
  wire take_target_gate;
  wire take_pred_gold;
  wire take_pred_gate;
  wire clear_error_gold;
  wire clear_error_gate;
  wire take_error_gold;
  wire take_error_gate;
  wire take_shift_gold;
  wire take_shift_gate;
  wire take_range_gold;
  wire take_range_gate;
  wire take_choose_gold;
  wire take_choose_gate;
  wire [ 2:0] state_reg_gold;
  wire [ 2:0] state_reg_gate;
  wire form_reg_gold;
  wire form_reg_gate;
  wire output_reg_gold;
  wire output_reg_gate;
  wire [31:0] time_reg_gold;
  wire [31:0] time_reg_gate;
  wire [31:0] in_t0_reg_gold;
  wire [31:0] in_t0_reg_gate;
  wire [31:0] in_t1_reg_gold;
  wire [31:0] in_t1_reg_gate;
  wire [31:0] out_t0_reg_gold;
  wire [31:0] out_t0_reg_gate;
  wire [31:0] out_t1_reg_gold;
  wire [31:0] out_t1_reg_gate;
  wire [15:0] ref_count_gold;
  wire [15:0] ref_count_gate;
  wire [47:0] pos_reg_gold;
  wire [47:0] pos_reg_gate;
  wire [33:0] step_reg_gold;
  wire [33:0] step_reg_gate;
  wire [15:0] gain_reg_gold;
  wire [15:0] gain_reg_gate;
  wire given_reg_gold;
  wire given_reg_gate;
  wire [38:0] in_word_reg_gold;
  wire [38:0] in_word_reg_gate;
  wire [23:0] sample_reg_gold;
  wire [23:0] sample_reg_gate;
  wire [        4:0] pstate_reg_gold;
  wire [        4:0] pstate_reg_gate;
  wire [        3:0] channel_reg_gold;
  wire [        3:0] channel_reg_gate;
  wire marked_reg_gold;
  wire marked_reg_gate;
  wire [COUNT_W-1:0] in_cnt_reg_gold;
  wire [COUNT_W-1:0] in_cnt_reg_gate;
  wire [COUNT_W-1:0] out_cnt_reg_gold;
  wire [COUNT_W-1:0] out_cnt_reg_gate;
  wire [ TIME_W-1:0] phase_reg_gold;
  wire [ TIME_W-1:0] phase_reg_gate;
  wire [        7:0] lock_cnt_reg_gold;
  wire [        7:0] lock_cnt_reg_gate;
  wire pos_valid_reg_gold;
  wire pos_valid_reg_gate;
  wire [        1:0] in_seen_reg_gold;
  wire [        1:0] in_seen_reg_gate;
  wire [        1:0] out_seen_reg_gold;
  wire [        1:0] out_seen_reg_gate;
  wire [COUNT_W-1:0] last_emit_reg_gold;
  wire [COUNT_W-1:0] last_emit_reg_gate;
  wire [        6:0] fill_reg_gold;
  wire [        6:0] fill_reg_gate;
  wire               half_job_reg_gold;
  wire               half_job_reg_gate;
  wire clear_after_reg_gold;
  wire clear_after_reg_gate;
  wire [COUNT_W-1:0] index_reg_gold;
  wire [COUNT_W-1:0] index_reg_gate;
  wire [        5:0] clear_index_reg_gold;
  wire [        5:0] clear_index_reg_gate;
  wire clear_resume_reg_gold;
  wire clear_resume_reg_gate;
  wire err_pending_reg_gold;
  wire err_pending_reg_gate;
  wire err_corr_reg_gold;
  wire err_corr_reg_gate;
  wire [        6:0] err_synd_reg_gold;
  wire [        6:0] err_synd_reg_gate;
  wire [       11:0] err_addr_reg_gold;
  wire [       11:0] err_addr_reg_gate;

  // the first cycle is a reset
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  always @* begin
    if (started) begin
      assert (pop_gold == pop_gate);
      assert (in_channel_gold == in_channel_gate);
      assert (in_pop_gold == in_pop_gate);
      assert (wr_en_gold == wr_en_gate);
      assert (wr_addr_gold == wr_addr_gate);
      assert (wr_data_gold == wr_data_gate);
      assert (hwr_en_gold == hwr_en_gate);
      assert (hwr_all_gold == hwr_all_gate);
      assert (hwr_addr_gold == hwr_addr_gate);
      assert (hwr_data_gold == hwr_data_gate);
      assert (job_valid_gold == job_valid_gate);
      assert (job_kind_gold == job_kind_gate);
      assert (job_channel_gold == job_channel_gate);
      assert (job_base_gold == job_base_gate);
      assert (job_frac_gold == job_frac_gate);
      assert (job_sample_gold == job_sample_gate);
      assert (job_scale_gold == job_scale_gate);
      assert (job_gain_gold == job_gain_gate);
      assert (job_last_emit_gold == job_last_emit_gate);
      assert (push_valid_gold == push_valid_gate);
      assert (push_channel_gold == push_channel_gate);
      assert (push_data_gold == push_data_gate);
      assert (err_valid_gold == err_valid_gate);
      assert (err_corr_gold == err_corr_gate);
      assert (err_synd_gold == err_synd_gate);
      assert (err_addr_gold == err_addr_gate);
      assert (status_valid_gold == status_valid_gate);
      assert (status_channel_gold == status_channel_gate);
      assert (status_bits_gold == status_bits_gate);
      assert (take_gold == take_gate);
      assert (store_record_gold == store_record_gate);
      assert (store_en_gold == store_en_gate);
      assert (busy_set_gold == busy_set_gate);
      assert (clear_set_gold == clear_set_gate);
      assert (clear_done_gold == clear_done_gate);
      assert (take_gap_gold == take_gap_gate);
      assert (take_check_gold == take_check_gate);
      assert (take_detect_gold == take_detect_gate);
      assert (take_target_gold == take_target_gate);
      assert (take_pred_gold == take_pred_gate);
      assert (clear_error_gold == clear_error_gate);
      assert (take_error_gold == take_error_gate);
      assert (take_shift_gold == take_shift_gate);
      assert (take_range_gold == take_range_gate);
      assert (take_choose_gold == take_choose_gate);
      assert (state_reg_gold == state_reg_gate);
      assert (form_reg_gold == form_reg_gate);
      assert (output_reg_gold == output_reg_gate);
      assert (time_reg_gold == time_reg_gate);
      assert (in_t0_reg_gold == in_t0_reg_gate);
      assert (in_t1_reg_gold == in_t1_reg_gate);
      assert (out_t0_reg_gold == out_t0_reg_gate);
      assert (out_t1_reg_gold == out_t1_reg_gate);
      assert (ref_count_gold == ref_count_gate);
      assert (pos_reg_gold == pos_reg_gate);
      assert (step_reg_gold == step_reg_gate);
      assert (gain_reg_gold == gain_reg_gate);
      assert (given_reg_gold == given_reg_gate);
      assert (in_word_reg_gold == in_word_reg_gate);
      assert (sample_reg_gold == sample_reg_gate);
      assert (pstate_reg_gold == pstate_reg_gate);
      assert (channel_reg_gold == channel_reg_gate);
      assert (marked_reg_gold == marked_reg_gate);
      assert (in_cnt_reg_gold == in_cnt_reg_gate);
      assert (out_cnt_reg_gold == out_cnt_reg_gate);
      assert (phase_reg_gold == phase_reg_gate);
      assert (lock_cnt_reg_gold == lock_cnt_reg_gate);
      assert (pos_valid_reg_gold == pos_valid_reg_gate);
      assert (in_seen_reg_gold == in_seen_reg_gate);
      assert (out_seen_reg_gold == out_seen_reg_gate);
      assert (last_emit_reg_gold == last_emit_reg_gate);
      assert (fill_reg_gold == fill_reg_gate);
      assert (half_job_reg_gold == half_job_reg_gate);
      assert (clear_after_reg_gold == clear_after_reg_gate);
      assert (index_reg_gold == index_reg_gate);
      assert (clear_index_reg_gold == clear_index_reg_gate);
      assert (err_pending_reg_gold == err_pending_reg_gate);
      assert (err_corr_reg_gold == err_corr_reg_gate);
      assert (err_synd_reg_gold == err_synd_reg_gate);
      assert (err_addr_reg_gold == err_addr_reg_gate);
      assert (pstate_reg_gold != P_CLEAR || clear_resume_reg_gold == clear_resume_reg_gate);
    end
  end

  rdn_asrc_seq_gold gold (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_lock_count(cfg_lock_count),
      .head_output(head_output),
      .head_given(head_given),
      .head_marked(head_marked),
      .head_time(head_time),
      .in_head(in_head),
      .in_entry(in_entry),
      .job_ready(job_ready),
      .err_ready(err_ready),
      .pick(pick),
      .pick_valid(pick_valid),
      .load_record(load_record),
      .clearing(clearing),
      .restarting(restarting),
      .div_done(div_done),
      .lost(lost),
      .target(target),
      .phase(phase),
      .pos_next(pos_next),
      .step_next(step_next),
      .step_outside(step_outside),
      .step_past(step_past),
      .error_small(error_small),
      .error_large(error_large),
      .gain_stepped(gain_stepped),
      .acq_done(acq_done),
      .acq_form(acq_form),
      .acq_step(acq_step),
      .in_sample(in_sample),
      .in_bad(in_bad),
      .in_fixed(in_fixed),
      .in_synd(in_synd),
      .history_entry(history_entry),
      .pop(pop_gold),
      .in_channel(in_channel_gold),
      .in_pop(in_pop_gold),
      .wr_en(wr_en_gold),
      .wr_addr(wr_addr_gold),
      .wr_data(wr_data_gold),
      .hwr_en(hwr_en_gold),
      .hwr_all(hwr_all_gold),
      .hwr_addr(hwr_addr_gold),
      .hwr_data(hwr_data_gold),
      .job_valid(job_valid_gold),
      .job_kind(job_kind_gold),
      .job_channel(job_channel_gold),
      .job_base(job_base_gold),
      .job_frac(job_frac_gold),
      .job_sample(job_sample_gold),
      .job_scale(job_scale_gold),
      .job_gain(job_gain_gold),
      .job_last_emit(job_last_emit_gold),
      .push_valid(push_valid_gold),
      .push_channel(push_channel_gold),
      .push_data(push_data_gold),
      .err_valid(err_valid_gold),
      .err_corr(err_corr_gold),
      .err_synd(err_synd_gold),
      .err_addr(err_addr_gold),
      .status_valid(status_valid_gold),
      .status_channel(status_channel_gold),
      .status_bits(status_bits_gold),
      .take(take_gold),
      .store_record(store_record_gold),
      .store_en(store_en_gold),
      .busy_set(busy_set_gold),
      .clear_set(clear_set_gold),
      .clear_done(clear_done_gold),
      .take_gap(take_gap_gold),
      .take_check(take_check_gold),
      .take_detect(take_detect_gold),
      .take_target(take_target_gold),
      .take_pred(take_pred_gold),
      .clear_error(clear_error_gold),
      .take_error(take_error_gold),
      .take_shift(take_shift_gold),
      .take_range(take_range_gold),
      .take_choose(take_choose_gold),
      .state_reg(state_reg_gold),
      .form_reg(form_reg_gold),
      .output_reg(output_reg_gold),
      .time_reg(time_reg_gold),
      .in_t0_reg(in_t0_reg_gold),
      .in_t1_reg(in_t1_reg_gold),
      .out_t0_reg(out_t0_reg_gold),
      .out_t1_reg(out_t1_reg_gold),
      .ref_count(ref_count_gold),
      .pos_reg(pos_reg_gold),
      .step_reg(step_reg_gold),
      .gain_reg(gain_reg_gold),
      .given_reg(given_reg_gold),
      .in_word_reg(in_word_reg_gold),
      .sample_reg(sample_reg_gold),
      .pstate_reg(pstate_reg_gold),
      .channel_reg(channel_reg_gold),
      .marked_reg(marked_reg_gold),
      .in_cnt_reg(in_cnt_reg_gold),
      .out_cnt_reg(out_cnt_reg_gold),
      .phase_reg(phase_reg_gold),
      .lock_cnt_reg(lock_cnt_reg_gold),
      .pos_valid_reg(pos_valid_reg_gold),
      .in_seen_reg(in_seen_reg_gold),
      .out_seen_reg(out_seen_reg_gold),
      .last_emit_reg(last_emit_reg_gold),
      .fill_reg(fill_reg_gold),
      .half_job_reg(half_job_reg_gold),
      .clear_after_reg(clear_after_reg_gold),
      .index_reg(index_reg_gold),
      .clear_index_reg(clear_index_reg_gold),
      .clear_resume_reg(clear_resume_reg_gold),
      .err_pending_reg(err_pending_reg_gold),
      .err_corr_reg(err_corr_reg_gold),
      .err_synd_reg(err_synd_reg_gold),
      .err_addr_reg(err_addr_reg_gold)
  );

  rdn_asrc_seq gate (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_lock_count(cfg_lock_count),
      .head_output(head_output),
      .head_given(head_given),
      .head_marked(head_marked),
      .head_time(head_time),
      .in_head(in_head),
      .in_entry(in_entry),
      .job_ready(job_ready),
      .err_ready(err_ready),
      .pick(pick),
      .pick_valid(pick_valid),
      .load_record(load_record),
      .clearing(clearing),
      .restarting(restarting),
      .div_done(div_done),
      .lost(lost),
      .target(target),
      .phase(phase),
      .pos_next(pos_next),
      .step_next(step_next),
      .step_outside(step_outside),
      .step_past(step_past),
      .error_small(error_small),
      .error_large(error_large),
      .gain_stepped(gain_stepped),
      .acq_done(acq_done),
      .acq_form(acq_form),
      .acq_step(acq_step),
      .in_sample(in_sample),
      .in_bad(in_bad),
      .in_fixed(in_fixed),
      .in_synd(in_synd),
      .history_entry(history_entry),
      .pop(pop_gate),
      .in_channel(in_channel_gate),
      .in_pop(in_pop_gate),
      .wr_en(wr_en_gate),
      .wr_addr(wr_addr_gate),
      .wr_data(wr_data_gate),
      .hwr_en(hwr_en_gate),
      .hwr_all(hwr_all_gate),
      .hwr_addr(hwr_addr_gate),
      .hwr_data(hwr_data_gate),
      .job_valid(job_valid_gate),
      .job_kind(job_kind_gate),
      .job_channel(job_channel_gate),
      .job_base(job_base_gate),
      .job_frac(job_frac_gate),
      .job_sample(job_sample_gate),
      .job_scale(job_scale_gate),
      .job_gain(job_gain_gate),
      .job_last_emit(job_last_emit_gate),
      .push_valid(push_valid_gate),
      .push_channel(push_channel_gate),
      .push_data(push_data_gate),
      .err_valid(err_valid_gate),
      .err_corr(err_corr_gate),
      .err_synd(err_synd_gate),
      .err_addr(err_addr_gate),
      .status_valid(status_valid_gate),
      .status_channel(status_channel_gate),
      .status_bits(status_bits_gate),
      .take(take_gate),
      .store_record(store_record_gate),
      .store_en(store_en_gate),
      .busy_set(busy_set_gate),
      .clear_set(clear_set_gate),
      .clear_done(clear_done_gate),
      .take_gap(take_gap_gate),
      .take_check(take_check_gate),
      .take_detect(take_detect_gate),
      .take_target(take_target_gate),
      .take_pred(take_pred_gate),
      .clear_error(clear_error_gate),
      .take_error(take_error_gate),
      .take_shift(take_shift_gate),
      .take_range(take_range_gate),
      .take_choose(take_choose_gate),
      .state_reg(state_reg_gate),
      .form_reg(form_reg_gate),
      .output_reg(output_reg_gate),
      .time_reg(time_reg_gate),
      .in_t0_reg(in_t0_reg_gate),
      .in_t1_reg(in_t1_reg_gate),
      .out_t0_reg(out_t0_reg_gate),
      .out_t1_reg(out_t1_reg_gate),
      .ref_count(ref_count_gate),
      .pos_reg(pos_reg_gate),
      .step_reg(step_reg_gate),
      .gain_reg(gain_reg_gate),
      .given_reg(given_reg_gate),
      .in_word_reg(in_word_reg_gate),
      .sample_reg(sample_reg_gate),
      .pstate_reg(pstate_reg_gate),
      .channel_reg(channel_reg_gate),
      .marked_reg(marked_reg_gate),
      .in_cnt_reg(in_cnt_reg_gate),
      .out_cnt_reg(out_cnt_reg_gate),
      .phase_reg(phase_reg_gate),
      .lock_cnt_reg(lock_cnt_reg_gate),
      .pos_valid_reg(pos_valid_reg_gate),
      .in_seen_reg(in_seen_reg_gate),
      .out_seen_reg(out_seen_reg_gate),
      .last_emit_reg(last_emit_reg_gate),
      .fill_reg(fill_reg_gate),
      .half_job_reg(half_job_reg_gate),
      .clear_after_reg(clear_after_reg_gate),
      .index_reg(index_reg_gate),
      .clear_index_reg(clear_index_reg_gate),
      .clear_resume_reg(clear_resume_reg_gate),
      .err_pending_reg(err_pending_reg_gate),
      .err_corr_reg(err_corr_reg_gate),
      .err_synd_reg(err_synd_reg_gate),
      .err_addr_reg(err_addr_reg_gate)
  );

endmodule
