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
    output reg  [   CHANNELS-1:0] pop,

    // input FIFO of the current channel
    output wire [ 3:0] in_channel,
    output reg         in_pop,
    input  wire [38:0] in_head,
    input  wire [ 1:0] in_entry,

    // sample buffer writes
    output reg         wr_en,
    output reg  [ 9:0] wr_addr,
    output reg  [46:0] wr_data,

    // jobs
    output reg         job_valid,
    input  wire        job_ready,
    output reg  [ 1:0] job_kind,
    output wire [ 3:0] job_channel,
    output reg  [15:0] job_base,
    output reg  [23:0] job_frac,
    output reg  [23:0] job_sample,
    output reg  [25:0] job_scale,
    output reg  [15:0] job_gain,
    output reg  [15:0] job_last_emit,
    input  wire        lane0_done,
    input  wire [ 3:0] lane0_done_channel,
    input  wire        lane1_done,
    input  wire [ 3:0] lane1_done_channel,

    // output samples of a channel in WAIT
    output reg         push_valid,
    output wire [ 3:0] push_channel,
    output wire [23:0] push_data,

    // input FIFO error, correctable or not
    output wire        err_valid,
    output wire        err_corr,
    output wire [ 6:0] err_synd,
    output wire [11:0] err_addr,
    input  wire        err_ready,

    // status events of the current channel
    output reg        status_valid,
    output wire [3:0] status_channel,
    output reg  [7:0] status_bits,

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
  localparam integer TIME_W = 32;
  localparam integer COUNT_W = 16;
  localparam integer POS_W = 48;
  localparam integer STEP_W = 34;
  localparam integer GAIN_W = 16;
  localparam integer FRAC_W = 25;
  localparam [COUNT_W-1:0] EMIT_LAG = `RDN_ASRC_LAG;
  localparam [FRAC_W-1:0] S0_MIN = 25'h040_0000;
  localparam integer RECORD_W = 323;

  localparam [4:0] P_IDLE = 5'd0;
  localparam [4:0] P_LOAD = 5'd1;
  localparam [4:0] P_CLEAR = 5'd2;
  localparam [4:0] P_CLEAR_DONE = 5'd3;
  localparam [4:0] P_START = 5'd4;
  localparam [4:0] P_LOSS = 5'd5;
  localparam [4:0] P_HISTORY = 5'd6;
  localparam [4:0] P_DETECT = 5'd7;
  localparam [4:0] P_DETECT_WAIT = 5'd8;
  localparam [4:0] P_TARGET = 5'd9;
  localparam [4:0] P_PREDICT = 5'd10;
  localparam [4:0] P_ERROR = 5'd11;
  localparam [4:0] P_UPDATE = 5'd12;
  localparam [4:0] P_LOCK = 5'd13;
  localparam [4:0] P_SAMPLE = 5'd14;
  localparam [4:0] P_JOB = 5'd15;
  localparam [4:0] P_COUNT = 5'd16;
  localparam [4:0] P_CHOOSE = 5'd17;
  localparam [4:0] P_CHOOSE_WAIT = 5'd18;
  localparam [4:0] P_STORE = 5'd19;
  localparam [4:0] P_CHECK = 5'd20;
  localparam [4:0] P_SHIFT = 5'd21;
  localparam [4:0] P_RANGE = 5'd22;
  localparam [4:0] P_ACQUIRE = 5'd23;

  // ===========================================================================
  // Channel state
  // ===========================================================================
  // the store's busy flags, read here by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHANNELS-1:0] busy_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Working copy of one channel
  // ===========================================================================
  reg [        4:0] pstate_reg;
  reg [        3:0] channel_reg;
  reg               output_reg;
  reg               given_reg;
  reg               marked_reg;
  reg [ TIME_W-1:0] time_reg;
  reg [        2:0] state_reg;
  reg               form_reg;
  reg [ TIME_W-1:0] in_t0_reg;
  reg [ TIME_W-1:0] in_t1_reg;
  reg [ TIME_W-1:0] out_t0_reg;
  reg [ TIME_W-1:0] out_t1_reg;
  reg [COUNT_W-1:0] in_cnt_reg;
  reg [COUNT_W-1:0] out_cnt_reg;
  reg [  POS_W-1:0] pos_reg;
  reg [ STEP_W-1:0] step_reg;
  reg [ TIME_W-1:0] phase_reg;
  reg [ GAIN_W-1:0] gain_reg;
  reg [        7:0] lock_cnt_reg;
  reg               pos_valid_reg;
  reg [        1:0] in_seen_reg;
  reg [        1:0] out_seen_reg;
  reg [COUNT_W-1:0] last_emit_reg;
  reg               clear_after_reg;

  // event temporaries
  reg [COUNT_W-1:0] index_reg;
  reg [       23:0] sample_reg;
  reg [        5:0] clear_index_reg;
  reg               clear_resume_reg;
  reg               err_pending_reg;
  reg               err_corr_reg;
  reg [        6:0] err_synd_reg;
  reg [       11:0] err_addr_reg;
  reg [       38:0] in_word_reg;

  assign in_channel     = channel_reg;
  assign job_channel    = channel_reg;
  assign push_channel   = channel_reg;
  assign push_data      = 24'd0;
  assign status_channel = channel_reg;
  assign err_valid      = err_pending_reg && (pstate_reg == P_STORE);
  assign err_corr       = err_corr_reg;
  assign err_synd       = err_synd_reg;
  assign err_addr       = err_addr_reg;

  // ===========================================================================
  // Loop arithmetic
  // ===========================================================================
  wire is_acq = state_reg == `RDN_ASRC_ACQ;
  wire is_locked = state_reg == `RDN_ASRC_LOCKED;
  wire is_mute = state_reg == `RDN_ASRC_MUTE;
  wire is_hold = state_reg == `RDN_ASRC_HOLD;
  wire is_wait = state_reg == `RDN_ASRC_WAIT;
  wire is_tracking = is_acq || is_locked || is_mute;
  wire is_running = is_tracking || is_hold;

  // reference count: input events in the direct form, output events in
  // the transposed form
  wire [COUNT_W-1:0] ref_count = form_reg ? out_cnt_reg : in_cnt_reg;
  wire [7:0] lock_next = lock_cnt_reg + 8'd1;

  wire               div_done;
  wire [ FRAC_W-1:0] quotient;
  wire [ TIME_W-1:0] gap;
  wire [ TIME_W-1:0] period;
  wire               lost;
  wire [  POS_W-1:0] target;
  wire [ TIME_W-1:0] phase;
  wire [  POS_W-1:0] pos_next;
  wire [ STEP_W-1:0] step_next;
  wire               step_outside;
  wire               step_past;
  wire               error_small;
  wire               error_large;
  wire [ GAIN_W-1:0] gain_stepped;
  wire [ TIME_W-1:0] in_period;
  wire [ TIME_W-1:0] out_period;

  rdn_asrc_loop u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .take_gap        (pstate_reg == P_START),
      .take_lost       (pstate_reg == P_CHECK),
      .take_base       (pstate_reg == P_DETECT),
      .take_target     (pstate_reg == P_TARGET),
      .take_pred       (pstate_reg == P_PREDICT),
      .clear_error     ((pstate_reg == P_PREDICT) && !pos_valid_reg),
      .take_error      (pstate_reg == P_ERROR),
      .take_shift      (pstate_reg == P_SHIFT),
      .take_range      (pstate_reg == P_RANGE),
      .take_periods    (pstate_reg == P_CHECK),
      .cfg_lock_sh     (cfg_lock_sh),
      .cfg_unlock_sh   (cfg_unlock_sh),
      .cfg_kp_acq      (cfg_kp_acq),
      .cfg_ki_acq      (cfg_ki_acq),
      .cfg_kp_trk      (cfg_kp_trk),
      .cfg_ki_trk      (cfg_ki_trk),
      .cfg_step        (cfg_step),
      .state           (state_reg),
      .form            (form_reg),
      .output_event    (output_reg),
      .event_time      (time_reg),
      .in_t0           (in_t0_reg),
      .in_t1           (in_t1_reg),
      .out_t0          (out_t0_reg),
      .out_t1          (out_t1_reg),
      .ref_count       (ref_count),
      .quotient        (quotient),
      .pos             (pos_reg),
      .step            (step_reg),
      .gain            (gain_reg),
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

  // input sample given at arrival, decoded a cycle after its pop
  /* verilator lint_off UNUSEDSIGNAL */
  // the low byte of an endpoint word carries no sample
  wire [31:0] in_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 6:0] in_synd;
  wire        in_single;
  wire        in_double;

  rdn_secded7_dec #(
      .DATA_W(32)
  ) u_in_dec (
      .data          (in_word_reg[31:0]),
      .check         (in_word_reg[38:32]),
      .data_corrected(in_word),
      .syndrome      (in_synd),
      .err_single    (in_single),
      .err_double    (in_double)
  );

  wire in_bad = given_reg && in_double;
  wire in_fixed = given_reg && in_single;
  wire [23:0] in_sample = (!given_reg || in_bad) ? 24'd0 : in_word[31:8];

  // history entry of the input sample
  wire [39:0] history_value = {{16{sample_reg[23]}}, sample_reg};
  wire [ 6:0] history_check;

  rdn_secded7_enc #(
      .DATA_W(40)
  ) u_history_enc (
      .data (history_value),
      .check(history_check)
  );

  // ===========================================================================
  // Divider
  // ===========================================================================
  wire              acq_done;
  wire              acq_form;
  wire [FRAC_W-1:0] acq_step;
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
    div_start    = (pstate_reg == P_DETECT) || acq_div_start;
    div_dividend = acq_div_start ? acq_dividend : gap;
    div_divisor  = acq_div_start ? acq_divisor : period;
  end

  // ===========================================================================
  // Form choice
  // ===========================================================================
  wire both_seen = is_wait && (in_seen_reg == 2'd2) && (out_seen_reg == 2'd2);

  rdn_asrc_acq #(
      .TIME_W(TIME_W),
      .FRAC_W(FRAC_W)
  ) u_acq (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       ((pstate_reg == P_CHOOSE) && both_seen),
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
  // State store
  // ===========================================================================
  wire                         store_en = (pstate_reg == P_STORE) && (!err_pending_reg || err_ready);
  wire [        RECORD_W-1:0] load_record;
  wire [        RECORD_W-1:0] store_record = {
    last_emit_reg,
    out_seen_reg,
    in_seen_reg,
    pos_valid_reg,
    lock_cnt_reg,
    gain_reg,
    phase_reg,
    step_reg,
    pos_reg,
    out_cnt_reg,
    in_cnt_reg,
    out_t1_reg,
    out_t0_reg,
    in_t1_reg,
    in_t0_reg,
    form_reg,
    state_reg
  };

  wire [3:0] pick;
  wire       pick_valid;
  wire       clearing;
  wire       restarting;

  rdn_asrc_store #(
      .CHANNELS(CHANNELS),
      .WIDTH   (RECORD_W)
  ) u_store (
      .clk               (clk),
      .rst_n             (rst_n),
      .head_valid        (head_valid),
      .ch_active         (ch_active),
      .take              ((pstate_reg == P_IDLE) && pick_valid),
      .pick              (pick),
      .pick_valid        (pick_valid),
      .channel           (channel_reg),
      .wr_en             (store_en),
      .wr_data           (store_record),
      .rd_data           (load_record),
      .clearing          (clearing),
      .restarting        (restarting),
      .busy_set          ((pstate_reg == P_JOB) && job_valid && job_ready),
      .clear_set         (store_en && clear_after_reg),
      .clear_done        (pstate_reg == P_CLEAR_DONE),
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

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      pstate_reg       <= P_IDLE;
      channel_reg      <= 4'd0;
      output_reg       <= 1'b0;
      given_reg        <= 1'b0;
      marked_reg       <= 1'b0;
      time_reg         <= {TIME_W{1'b0}};
      {last_emit_reg, out_seen_reg, in_seen_reg, pos_valid_reg, lock_cnt_reg, gain_reg,
       phase_reg, step_reg, pos_reg, out_cnt_reg, in_cnt_reg, out_t1_reg, out_t0_reg,
       in_t1_reg, in_t0_reg, form_reg, state_reg} <= {RECORD_W{1'b0}};
      clear_after_reg  <= 1'b0;
      index_reg        <= {COUNT_W{1'b0}};
      sample_reg       <= 24'd0;
      clear_index_reg  <= 6'd0;
      clear_resume_reg <= 1'b0;
      err_pending_reg  <= 1'b0;
      err_corr_reg     <= 1'b0;
      err_synd_reg     <= 7'd0;
      err_addr_reg     <= 12'd0;
      in_word_reg      <= 39'd0;
      pop              <= {CHANNELS{1'b0}};
      in_pop           <= 1'b0;
      wr_en            <= 1'b0;
      wr_addr          <= 10'd0;
      wr_data          <= 47'd0;
      job_valid        <= 1'b0;
      job_kind         <= `RDN_ASRC_JOB_DIRECT;
      job_base         <= 16'd0;
      job_frac         <= 24'd0;
      job_sample       <= 24'd0;
      job_scale        <= 26'd0;
      job_gain         <= 16'd0;
      job_last_emit    <= 16'd0;
      push_valid       <= 1'b0;
      status_valid     <= 1'b0;
      status_bits      <= 8'd0;
    end else begin
      pop          <= {CHANNELS{1'b0}};
      in_pop       <= 1'b0;
      wr_en        <= 1'b0;
      push_valid   <= 1'b0;
      status_valid <= 1'b0;

      case (pstate_reg)
        P_IDLE: begin
          if (pick_valid) begin
            channel_reg   <= pick;
            pstate_reg    <= P_LOAD;
          end
        end

        P_LOAD: begin
          output_reg      <= head_output[channel_reg];
          time_reg        <= head_time[channel_reg*TIME_W+:TIME_W];
          given_reg       <= head_given[channel_reg];
          marked_reg      <= head_marked[channel_reg];
          {last_emit_reg, out_seen_reg, in_seen_reg, pos_valid_reg, lock_cnt_reg, gain_reg,
           phase_reg, step_reg, pos_reg, out_cnt_reg, in_cnt_reg, out_t1_reg, out_t0_reg,
           in_t1_reg, in_t0_reg, form_reg, state_reg} <= load_record;
          clear_after_reg <= 1'b0;
          status_bits     <= 8'd0;
          clear_index_reg <= 6'd0;
          if (clearing) begin
            clear_resume_reg <= 1'b0;
            pstate_reg       <= P_CLEAR;
          end else begin
            pop[channel_reg] <= 1'b1;
            pstate_reg       <= P_START;
          end
        end

        // 64 buffer entries to zero, whose check bits are zero too
        P_CLEAR: begin
          wr_en           <= 1'b1;
          wr_addr         <= {channel_reg, clear_index_reg};
          wr_data         <= 47'd0;
          clear_index_reg <= clear_index_reg + 6'd1;
          if (clear_index_reg == 6'd63) begin
            pstate_reg <= clear_resume_reg ? P_HISTORY : P_CLEAR_DONE;
          end
        end

        P_CLEAR_DONE: begin
          if (restarting) begin
            state_reg    <= `RDN_ASRC_WAIT;
            gain_reg     <= {GAIN_W{1'b0}};
            in_cnt_reg   <= {COUNT_W{1'b0}};
            out_cnt_reg  <= {COUNT_W{1'b0}};
            in_seen_reg  <= 2'd0;
            out_seen_reg <= 2'd0;
          end
          pstate_reg <= P_STORE;
        end

        // counts, timestamps and the input sample
        P_START: begin
          if (output_reg) begin
            index_reg   <= out_cnt_reg;
            out_t0_reg  <= out_t1_reg;
            out_t1_reg  <= time_reg;
            out_cnt_reg <= out_cnt_reg + 1'b1;
          end else begin
            index_reg   <= in_cnt_reg;
            in_t0_reg   <= in_t1_reg;
            in_t1_reg   <= time_reg;
            in_cnt_reg  <= in_cnt_reg + 1'b1;
            in_pop      <= given_reg;
            in_word_reg <= in_head;
            if (!given_reg) begin
              status_bits[`RDN_ASRC_EV_IN_UNF] <= 1'b1;
            end
          end
          pstate_reg <= P_CHECK;
        end

        P_CHECK: begin
          if (!output_reg) begin
            sample_reg <= in_sample;
            // the pop lands at the end of this step, so in_entry still
            // names the popped entry
            if (in_bad || in_fixed) begin
              err_pending_reg <= 1'b1;
              err_corr_reg    <= !in_bad;
              err_synd_reg    <= in_synd;
              err_addr_reg    <= {channel_reg, 6'd0, in_entry};
            end
          end
          pstate_reg <= P_LOSS;
        end

        // lost events of the other side
        P_LOSS: begin
          if (output_reg) begin
            if (marked_reg) begin
              state_reg       <= `RDN_ASRC_WAIT;
              gain_reg        <= {GAIN_W{1'b0}};
              in_seen_reg     <= 2'd0;
              out_seen_reg    <= 2'd0;
              clear_after_reg <= 1'b1;
              pstate_reg      <= P_SAMPLE;
            end else if (is_tracking && lost) begin
              state_reg                      <= `RDN_ASRC_HOLD;
              status_bits[`RDN_ASRC_EV_LOSS] <= 1'b1;
              pstate_reg                     <= P_SAMPLE;
            end else if (!form_reg && is_tracking) begin
              pstate_reg <= P_DETECT;
            end else begin
              pstate_reg <= P_SAMPLE;
            end
          end else begin
            if (marked_reg || (is_running && lost)) begin
              // the clearing must land before this sample is written
              state_reg                      <= `RDN_ASRC_WAIT;
              gain_reg                       <= {GAIN_W{1'b0}};
              in_seen_reg                    <= 2'd0;
              out_seen_reg                   <= 2'd0;
              status_bits[`RDN_ASRC_EV_LOSS] <= !marked_reg;
              clear_resume_reg               <= 1'b1;
              pstate_reg                     <= P_CLEAR;
            end else begin
              pstate_reg <= P_HISTORY;
            end
          end
        end

        // history write of the direct form and of WAIT
        P_HISTORY: begin
          if (!form_reg || is_wait) begin
            wr_en   <= 1'b1;
            wr_addr <= {channel_reg, index_reg[5:0]};
            wr_data <= {history_check, history_value};
          end
          if (form_reg && is_tracking) begin
            pstate_reg <= P_DETECT;
          end else begin
            pstate_reg <= is_wait ? P_COUNT : P_STORE;
          end
        end

        // phase detector
        P_DETECT: begin
          pstate_reg <= P_DETECT_WAIT;
        end

        P_DETECT_WAIT: begin
          if (div_done) begin
            pstate_reg <= P_TARGET;
          end
        end

        P_TARGET: begin
          pstate_reg <= P_PREDICT;
        end

        // loop update
        P_PREDICT: begin
          if (!pos_valid_reg) begin
            pos_reg       <= target;
            phase_reg     <= {TIME_W{1'b0}};
            pos_valid_reg <= 1'b1;
            pstate_reg    <= output_reg ? P_SAMPLE : P_JOB;
          end else begin
            pstate_reg <= P_ERROR;
          end
        end

        P_ERROR: begin
          pstate_reg <= P_SHIFT;
        end

        P_SHIFT: begin
          pstate_reg <= P_UPDATE;
        end

        P_UPDATE: begin
          step_reg   <= step_next;
          phase_reg  <= phase;
          pos_reg    <= pos_next;
          pstate_reg <= P_RANGE;
        end

        P_RANGE: begin
          pstate_reg <= P_LOCK;
        end

        // lock detection, where a direct form past its locked threshold
        // counts as a step outside the band
        P_LOCK: begin
          if (is_acq) begin
            if (step_outside || (step_past && (lock_next == cfg_lock_count) && error_small)) begin
              state_reg                       <= `RDN_ASRC_WAIT;
              gain_reg                        <= {GAIN_W{1'b0}};
              in_seen_reg                     <= 2'd0;
              out_seen_reg                    <= 2'd0;
              clear_after_reg                 <= 1'b1;
              status_bits[`RDN_ASRC_EV_RANGE] <= 1'b1;
            end else if (error_small) begin
              lock_cnt_reg <= lock_next;
              if (lock_next == cfg_lock_count) begin
                state_reg                      <= `RDN_ASRC_LOCKED;
                status_bits[`RDN_ASRC_EV_LOCK] <= 1'b1;
              end
            end else begin
              lock_cnt_reg <= 8'd0;
            end
          end else if (is_locked && (error_large || step_outside)) begin
            state_reg                        <= `RDN_ASRC_MUTE;
            status_bits[`RDN_ASRC_EV_UNLOCK] <= 1'b1;
          end
          pstate_reg <= output_reg ? P_SAMPLE : P_JOB;
        end

        // gain step and the output sample
        P_SAMPLE: begin
          gain_reg <= gain_stepped;
          if (is_wait) begin
            push_valid <= 1'b1;
            pstate_reg <= P_COUNT;
          end else begin
            pstate_reg <= P_JOB;
          end
          if ((is_mute || is_hold) && (gain_stepped == {GAIN_W{1'b0}})) begin
            state_reg       <= `RDN_ASRC_WAIT;
            in_seen_reg     <= 2'd0;
            out_seen_reg    <= 2'd0;
            clear_after_reg <= 1'b1;
          end
        end

        // job to a lane: the spread of an input, or an output sample
        P_JOB: begin
          if (!job_valid) begin
            if (output_reg || (is_tracking && form_reg)) begin
              job_valid     <= 1'b1;
              job_kind      <= !output_reg ? `RDN_ASRC_JOB_SPREAD :
                  form_reg ? `RDN_ASRC_JOB_EMIT : `RDN_ASRC_JOB_DIRECT;
              job_base      <= (output_reg && form_reg) ? index_reg - EMIT_LAG :
                  pos_reg[POS_W-1:32];
              job_frac      <= pos_reg[31:8];
              job_sample    <= sample_reg;
              job_scale     <= step_reg[STEP_W-1:8];
              job_gain      <= gain_reg;
              job_last_emit <= last_emit_reg;
              if (output_reg && form_reg) begin
                last_emit_reg <= index_reg - EMIT_LAG;
              end
            end else begin
              pstate_reg <= is_wait ? P_COUNT : P_STORE;
            end
          end else if (job_ready) begin
            job_valid             <= 1'b0;
            pstate_reg            <= is_wait ? P_COUNT : P_STORE;
          end
        end

        // WAIT counts events and tries the form choice
        P_COUNT: begin
          if (is_wait) begin
            if (output_reg) begin
              out_seen_reg <= out_seen_reg + {1'b0, out_seen_reg != 2'd2};
            end else begin
              in_seen_reg <= in_seen_reg + {1'b0, in_seen_reg != 2'd2};
            end
          end
          pstate_reg     <= P_CHOOSE;
        end

        P_CHOOSE: begin
          if (both_seen) begin
            pstate_reg <= P_CHOOSE_WAIT;
          end else begin
            pstate_reg <= P_STORE;
          end
        end

        P_CHOOSE_WAIT: begin
          if (acq_done) begin
            pstate_reg <= P_ACQUIRE;
          end
        end

        P_ACQUIRE: begin
          if (acq_step < S0_MIN) begin
            status_bits[`RDN_ASRC_EV_RANGE] <= 1'b1;
          end else begin
            state_reg     <= `RDN_ASRC_ACQ;
            form_reg      <= acq_form;
            step_reg      <= {1'b0, acq_step, 8'd0};
            lock_cnt_reg  <= 8'd0;
            pos_valid_reg <= 1'b0;
            if (acq_form) begin
              clear_after_reg <= 1'b1;
              last_emit_reg   <= out_cnt_reg - EMIT_LAG - 1'b1;
            end
          end
          pstate_reg <= P_STORE;
        end

        // write back, once the input FIFO error is logged
        P_STORE: begin
          if (store_en) begin
            err_pending_reg <= 1'b0;
            status_valid    <= 1'b1;
            pstate_reg      <= P_IDLE;
          end
        end

        default: begin
          pstate_reg <= P_IDLE;
        end
      endcase
    end
  end

endmodule
