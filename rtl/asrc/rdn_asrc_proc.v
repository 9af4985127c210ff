// =============================================================================
// rdn_asrc_proc.v : converter event processor, tracking loops and jobs
// =============================================================================
`include "rdn_asrc_regs.vh"

module rdn_asrc_proc #(
    parameter integer CHANNELS = 16
) (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire [ 7:0] cfg_lock_count,
    input wire [ 4:0] cfg_lock_sh,
    input wire [ 4:0] cfg_unlock_sh,
    input wire [ 4:0] cfg_kp_acq,
    input wire [ 4:0] cfg_ki_acq,
    input wire [ 4:0] cfg_kp_trk,
    input wire [ 4:0] cfg_ki_trk,
    input wire [16:0] cfg_step,

    // channel control
    input  wire [CHANNELS-1:0] ch_active,
    input  wire [CHANNELS-1:0] ch_clear_req,
    output wire [CHANNELS-1:0] ch_clearing,

    // event queues
    input  wire [   CHANNELS-1:0] head_valid,
    input  wire [   CHANNELS-1:0] head_output,
    input  wire [   CHANNELS-1:0] head_given,
    input  wire [   CHANNELS-1:0] head_marked,
    input  wire [CHANNELS*32-1:0] head_time,
    output wire [   CHANNELS-1:0] pop,

    // input FIFO of the current channel
    output wire [ 3:0] in_channel,
    output wire        in_pop,
    input  wire [38:0] in_head,
    input  wire [ 1:0] in_entry,

    // sample buffer clearing
    output wire        wr_en,
    output wire [ 9:0] wr_addr,
    output wire [46:0] wr_data,

    // half-band buffer writes
    output wire        hwr_en,
    output wire        hwr_all,
    output wire [11:0] hwr_addr,
    output wire [46:0] hwr_data,

    // jobs
    output wire        job_valid,
    input  wire        job_ready,
    output wire [ 1:0] job_kind,
    output wire [ 3:0] job_channel,
    output wire [15:0] job_base,
    output wire [23:0] job_frac,
    output wire [23:0] job_sample,
    output wire [25:0] job_scale,
    output wire [15:0] job_gain,
    output wire [15:0] job_last_emit,
    input  wire        lane0_done,
    input  wire [ 3:0] lane0_done_channel,
    input  wire        lane1_done,
    input  wire [ 3:0] lane1_done_channel,

    // output samples of a channel in WAIT
    output wire        push_valid,
    output wire [ 3:0] push_channel,
    output wire [23:0] push_data,

    // input FIFO error, correctable or not
    output wire        err_valid,
    output wire        err_corr,
    output wire [ 6:0] err_synd,
    output wire [11:0] err_addr,
    input  wire        err_ready,

    // status events of the current channel
    output wire       status_valid,
    output wire [3:0] status_channel,
    output wire [7:0] status_bits,

    // channel state for the registers
    output wire [CHANNELS*3-1:0]  ch_state,
    output wire [  CHANNELS-1:0]  ch_form,
    output wire [CHANNELS*32-1:0] ch_ratio,
    output wire [CHANNELS*32-1:0] ch_phase,
    output wire [CHANNELS*16-1:0] ch_gain
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer RECORD_W = 330;

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  // the store's busy flags, read here by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHANNELS-1:0] busy_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [         3:0] pick;
  wire                pick_valid;
  wire                take;
  wire [RECORD_W-1:0] load_record;
  wire [RECORD_W-1:0] store_record;
  wire                store_en;
  wire                clearing;
  wire                restarting;
  wire                busy_set;
  wire                clear_set;
  wire                clear_done;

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

  wire [ 2:0] state;
  wire        form;
  wire        output_event;
  wire [31:0] event_time;
  wire [31:0] in_t0;
  wire [31:0] in_t1;
  wire [31:0] out_t0;
  wire [31:0] out_t1;
  wire [15:0] ref_count;
  wire [47:0] pos;
  wire [33:0] step;
  wire [15:0] gain;
  wire        given;
  wire [38:0] in_word;
  wire [23:0] sample;

  wire        div_done;
  wire        lost;
  wire [47:0] target;
  wire [31:0] phase;
  wire [47:0] pos_next;
  wire [33:0] step_next;
  wire        step_outside;
  wire        step_past;
  wire        error_small;
  wire        error_large;
  wire [15:0] gain_stepped;
  wire        acq_done;
  wire        acq_form;
  wire [24:0] acq_step;
  wire [23:0] in_sample;
  wire        in_bad;
  wire        in_fixed;
  wire [ 6:0] in_synd;
  wire [46:0] history_entry;

  rdn_asrc_seq #(
      .CHANNELS(CHANNELS),
      .RECORD_W(RECORD_W)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_lock_count(cfg_lock_count),
      .head_output   (head_output),
      .head_given    (head_given),
      .head_marked   (head_marked),
      .head_time     (head_time),
      .pop           (pop),
      .in_channel    (in_channel),
      .in_pop        (in_pop),
      .in_head       (in_head),
      .in_entry      (in_entry),
      .wr_en         (wr_en),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .hwr_en        (hwr_en),
      .hwr_all       (hwr_all),
      .hwr_addr      (hwr_addr),
      .hwr_data      (hwr_data),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job_kind      (job_kind),
      .job_channel   (job_channel),
      .job_base      (job_base),
      .job_frac      (job_frac),
      .job_sample    (job_sample),
      .job_scale     (job_scale),
      .job_gain      (job_gain),
      .job_last_emit (job_last_emit),
      .push_valid    (push_valid),
      .push_channel  (push_channel),
      .push_data     (push_data),
      .err_valid     (err_valid),
      .err_corr      (err_corr),
      .err_synd      (err_synd),
      .err_addr      (err_addr),
      .err_ready     (err_ready),
      .status_valid  (status_valid),
      .status_channel(status_channel),
      .status_bits   (status_bits),
      .pick          (pick),
      .pick_valid    (pick_valid),
      .take          (take),
      .load_record   (load_record),
      .store_record  (store_record),
      .store_en      (store_en),
      .clearing      (clearing),
      .restarting    (restarting),
      .busy_set      (busy_set),
      .clear_set     (clear_set),
      .clear_done    (clear_done),
      .take_gap      (take_gap),
      .take_check    (take_check),
      .take_detect   (take_detect),
      .take_target   (take_target),
      .take_pred     (take_pred),
      .clear_error   (clear_error),
      .take_error    (take_error),
      .take_shift    (take_shift),
      .take_range    (take_range),
      .take_choose   (take_choose),
      .state_reg     (state),
      .form_reg      (form),
      .output_reg    (output_event),
      .time_reg      (event_time),
      .in_t0_reg     (in_t0),
      .in_t1_reg     (in_t1),
      .out_t0_reg    (out_t0),
      .out_t1_reg    (out_t1),
      .ref_count     (ref_count),
      .pos_reg       (pos),
      .step_reg      (step),
      .gain_reg      (gain),
      .given_reg     (given),
      .in_word_reg   (in_word),
      .sample_reg    (sample),
      .div_done      (div_done),
      .lost          (lost),
      .target        (target),
      .phase         (phase),
      .pos_next      (pos_next),
      .step_next     (step_next),
      .step_outside  (step_outside),
      .step_past     (step_past),
      .error_small   (error_small),
      .error_large   (error_large),
      .gain_stepped  (gain_stepped),
      .acq_done      (acq_done),
      .acq_form      (acq_form),
      .acq_step      (acq_step),
      .in_sample     (in_sample),
      .in_bad        (in_bad),
      .in_fixed      (in_fixed),
      .in_synd       (in_synd),
      .history_entry (history_entry)
  );

  // ===========================================================================
  // Loop, divider and form choice
  // ===========================================================================
  rdn_asrc_track u_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .take_gap     (take_gap),
      .take_check   (take_check),
      .take_detect  (take_detect),
      .take_target  (take_target),
      .take_pred    (take_pred),
      .clear_error  (clear_error),
      .take_error   (take_error),
      .take_shift   (take_shift),
      .take_range   (take_range),
      .take_choose  (take_choose),
      .cfg_lock_sh  (cfg_lock_sh),
      .cfg_unlock_sh(cfg_unlock_sh),
      .cfg_kp_acq   (cfg_kp_acq),
      .cfg_ki_acq   (cfg_ki_acq),
      .cfg_kp_trk   (cfg_kp_trk),
      .cfg_ki_trk   (cfg_ki_trk),
      .cfg_step     (cfg_step),
      .state        (state),
      .form         (form),
      .output_event (output_event),
      .event_time   (event_time),
      .in_t0        (in_t0),
      .in_t1        (in_t1),
      .out_t0       (out_t0),
      .out_t1       (out_t1),
      .ref_count    (ref_count),
      .pos          (pos),
      .step         (step),
      .gain         (gain),
      .given        (given),
      .in_word      (in_word),
      .sample       (sample),
      .div_done     (div_done),
      .lost         (lost),
      .target       (target),
      .phase        (phase),
      .pos_next     (pos_next),
      .step_next    (step_next),
      .step_outside (step_outside),
      .step_past    (step_past),
      .error_small  (error_small),
      .error_large  (error_large),
      .gain_stepped (gain_stepped),
      .acq_done     (acq_done),
      .acq_form     (acq_form),
      .acq_step     (acq_step),
      .in_sample    (in_sample),
      .in_bad       (in_bad),
      .in_fixed     (in_fixed),
      .in_synd      (in_synd),
      .history_entry(history_entry)
  );

  // ===========================================================================
  // State store
  // ===========================================================================
  rdn_asrc_store #(
      .CHANNELS(CHANNELS),
      .WIDTH   (RECORD_W)
  ) u_store (
      .clk               (clk),
      .rst_n             (rst_n),
      .head_valid        (head_valid),
      .ch_active         (ch_active),
      .take              (take),
      .pick              (pick),
      .pick_valid        (pick_valid),
      .channel           (job_channel),
      .wr_en             (store_en),
      .wr_data           (store_record),
      .rd_data           (load_record),
      .clearing          (clearing),
      .restarting        (restarting),
      .busy_set          (busy_set),
      .clear_set         (clear_set),
      .clear_done        (clear_done),
      .lane0_done        (lane0_done),
      .lane0_done_channel(lane0_done_channel),
      .lane1_done        (lane1_done),
      .lane1_done_channel(lane1_done_channel),
      .ch_clear_req      (ch_clear_req),
      .ch_clearing       (ch_clearing),
      .busy_all          (busy_reg),
      .ch_state          (ch_state),
      .ch_form           (ch_form),
      .ch_ratio          (ch_ratio),
      .ch_phase          (ch_phase),
      .ch_gain           (ch_gain)
  );

endmodule
