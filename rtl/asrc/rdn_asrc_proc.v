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
    input  wire [CHANNELS*32-1:0] head_time,
    output reg  [   CHANNELS-1:0] pop,

    // input FIFO of the current channel
    output wire [ 3:0] in_channel,
    output reg         in_pop,
    input  wire [32:0] in_head,
    input  wire        in_empty,
    input  wire [ 1:0] in_entry,

    // sample buffer writes
    output reg         wr_en,
    output reg  [ 9:0] wr_addr,
    output reg  [40:0] wr_data,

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

    // input FIFO parity error
    output wire        err_valid,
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
  localparam [COUNT_W-1:0] TARGET_OFFSET = 16'd1 + `RDN_ASRC_DELAY;
  localparam [COUNT_W-1:0] EMIT_LAG = `RDN_ASRC_LAG;
  localparam [16:0] UNITY = {1'b0, `RDN_ASRC_UNITY};
  localparam [FRAC_W-1:0] S0_MIN = 25'h040_0000;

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

  // ===========================================================================
  // Channel state
  // ===========================================================================
  reg [       2:0] st_state    [0:CHANNELS-1];
  reg              st_form     [0:CHANNELS-1];
  reg [TIME_W-1:0] st_in_t0    [0:CHANNELS-1];
  reg [TIME_W-1:0] st_in_t1    [0:CHANNELS-1];
  reg [TIME_W-1:0] st_out_t0   [0:CHANNELS-1];
  reg [TIME_W-1:0] st_out_t1   [0:CHANNELS-1];
  reg [COUNT_W-1:0] st_in_cnt  [0:CHANNELS-1];
  reg [COUNT_W-1:0] st_out_cnt [0:CHANNELS-1];
  reg [ POS_W-1:0] st_pos      [0:CHANNELS-1];
  reg [STEP_W-1:0] st_step     [0:CHANNELS-1];
  reg [TIME_W-1:0] st_phase    [0:CHANNELS-1];
  reg [GAIN_W-1:0] st_gain     [0:CHANNELS-1];
  reg [       7:0] st_lock_cnt [0:CHANNELS-1];
  reg              st_pos_valid[0:CHANNELS-1];
  reg [       1:0] st_in_seen  [0:CHANNELS-1];
  reg [       1:0] st_out_seen [0:CHANNELS-1];
  reg [COUNT_W-1:0] st_last_emit[0:CHANNELS-1];

  reg [CHANNELS-1:0] busy_reg;
  reg [CHANNELS-1:0] clear_reg;
  reg [CHANNELS-1:0] restart_reg;

  // ===========================================================================
  // Working copy of one channel
  // ===========================================================================
  reg [        4:0] pstate_reg;
  reg [        3:0] channel_reg;
  reg [        3:0] last_pick_reg;
  reg               output_reg;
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
  reg [ TIME_W-1:0] gap_reg;
  reg [ TIME_W-1:0] period_reg;
  reg [  POS_W-1:0] target_reg;
  reg [  POS_W-1:0] pred_reg;
  reg [  POS_W-1:0] error_reg;
  reg [ STEP_W-1:0] error_ki_reg;
  reg [  POS_W-1:0] error_kp_reg;
  reg [  POS_W-1:0] error_abs_reg;
  reg               lost_reg;
  reg               step_outside_reg;
  reg               error_small_reg;
  reg               error_large_reg;
  reg [COUNT_W-1:0] target_base_reg;
  reg [COUNT_W-1:0] emit_start_reg;
  reg [ TIME_W-1:0] in_period_reg;
  reg [ TIME_W-1:0] out_period_reg;
  reg [        5:0] clear_index_reg;
  reg               clear_resume_reg;
  reg               err_pending_reg;
  reg [       11:0] err_addr_reg;

  assign in_channel     = channel_reg;
  assign job_channel    = channel_reg;
  assign push_channel   = channel_reg;
  assign push_data      = 24'd0;
  assign status_channel = channel_reg;
  assign err_valid      = err_pending_reg && (pstate_reg == P_STORE);
  assign err_addr       = err_addr_reg;

  // ===========================================================================
  // Channel choice, round robin
  // ===========================================================================
  wire [CHANNELS-1:0] eligible = ~busy_reg & (clear_reg | (head_valid & ch_active));
  reg [3:0] pick;
  reg       pick_valid;
  integer   scan;

  always @* begin
    pick       = 4'd0;
    pick_valid = 1'b0;
    for (scan = CHANNELS - 1; scan >= 0; scan = scan - 1) begin
      if (eligible[scan]) begin
        pick       = scan[3:0];
        pick_valid = 1'b1;
      end
    end
    for (scan = CHANNELS - 1; scan >= 0; scan = scan - 1) begin
      if (eligible[scan] && (scan > last_pick_reg)) begin
        pick = scan[3:0];
      end
    end
  end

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

  wire lost = {1'b0, gap_reg} >= {period_reg, 1'b0};

  // the other side's last two timestamps, for the loss check
  wire [TIME_W-1:0] other_last = output_reg ? in_t1_reg : out_t1_reg;
  wire [TIME_W-1:0] other_first = output_reg ? in_t0_reg : out_t0_reg;
  wire [TIME_W-1:0] gap_next;
  wire [TIME_W-1:0] period_next;

  rdn_asrc_add #(
      .WIDTH(TIME_W)
  ) u_gap (
      .a       (time_reg),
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

  // reference count: input events in the direct form, output events in
  // the transposed form
  wire [COUNT_W-1:0] ref_count = form_reg ? out_cnt_reg : in_cnt_reg;

  wire [4:0] kp = is_locked ? cfg_kp_trk : cfg_kp_acq;
  wire [4:0] ki = is_locked ? cfg_ki_trk : cfg_ki_acq;
  /* verilator lint_off UNUSEDSIGNAL */
  // the step keeps 34 bits of the shifted error
  wire [POS_W-1:0] error_ki = $signed(error_reg) >>> ki;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [POS_W-1:0] error_kp = $signed(error_reg) >>> kp;
  wire [POS_W-1:0] error_abs;
  wire [POS_W-1:0] pred_next;
  wire [POS_W-1:0] error_next;
  wire [POS_W-1:0] pos_next;
  wire [STEP_W-1:0] step_next;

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
      .a       (pos_reg),
      .b       ({{(POS_W - STEP_W) {1'b0}}, step_reg}),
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
      .a       (step_reg),
      .b       (error_ki_reg),
      .carry_in(1'b0),
      .sum     (step_next)
  );
  wire [5:0] lock_shift = 6'd32 - {1'b0, cfg_lock_sh};
  wire [5:0] unlock_shift = 6'd32 - {1'b0, cfg_unlock_sh};
  wire error_small = (error_abs_reg >> lock_shift) == {POS_W{1'b0}};
  wire error_large = (error_abs_reg >> unlock_shift) != {POS_W{1'b0}};
  wire step_outside = (step_reg < `RDN_ASRC_S_MIN) || (step_reg > `RDN_ASRC_S_MAX);
  wire [7:0] lock_next = lock_cnt_reg + 8'd1;

  // gain ramp
  wire [16:0] gain_up = {1'b0, gain_reg} + cfg_step;
  wire [16:0] gain_down = {1'b0, gain_reg} - cfg_step;
  reg  [GAIN_W-1:0] gain_stepped;
  always @* begin
    if (is_locked) begin
      gain_stepped = (gain_up > UNITY) ? UNITY[GAIN_W-1:0] : gain_up[GAIN_W-1:0];
    end else if (is_mute || is_hold) begin
      gain_stepped = gain_down[16] ? {GAIN_W{1'b0}} : gain_down[GAIN_W-1:0];
    end else begin
      gain_stepped = {GAIN_W{1'b0}};
    end
  end

  // input sample
  wire in_bad = !in_empty && (^in_head);
  wire [23:0] in_sample = (in_empty || in_bad) ? 24'd0 : in_head[31:8];

  // acquisition periods
  wire [TIME_W-1:0] in_period;
  wire [TIME_W-1:0] out_period;
  wire choose_transposed = out_period_reg > in_period_reg;

  rdn_asrc_add #(
      .WIDTH(TIME_W)
  ) u_in_period (
      .a       (in_t1_reg),
      .b       (~in_t0_reg),
      .carry_in(1'b1),
      .sum     (in_period)
  );

  rdn_asrc_add #(
      .WIDTH(TIME_W)
  ) u_out_period (
      .a       (out_t1_reg),
      .b       (~out_t0_reg),
      .carry_in(1'b1),
      .sum     (out_period)
  );

  // ===========================================================================
  // Divider
  // ===========================================================================
  reg               div_start;
  reg  [TIME_W-1:0] div_dividend;
  reg  [TIME_W-1:0] div_divisor;
  wire              div_done;
  wire [FRAC_W-1:0] quotient;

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
    div_start    = 1'b0;
    div_dividend = gap_reg;
    div_divisor  = period_reg;
    if (pstate_reg == P_DETECT) begin
      div_start = 1'b1;
    end else if (pstate_reg == P_CHOOSE) begin
      div_start    = 1'b1;
      div_dividend = choose_transposed ? in_period_reg : out_period_reg;
      div_divisor  = choose_transposed ? out_period_reg : in_period_reg;
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  integer channel;

  always @(posedge clk) begin
    if (!rst_n) begin
      pstate_reg       <= P_IDLE;
      channel_reg      <= 4'd0;
      last_pick_reg    <= 4'd0;
      output_reg       <= 1'b0;
      time_reg         <= {TIME_W{1'b0}};
      state_reg        <= `RDN_ASRC_WAIT;
      form_reg         <= 1'b0;
      in_t0_reg        <= {TIME_W{1'b0}};
      in_t1_reg        <= {TIME_W{1'b0}};
      out_t0_reg       <= {TIME_W{1'b0}};
      out_t1_reg       <= {TIME_W{1'b0}};
      in_cnt_reg       <= {COUNT_W{1'b0}};
      out_cnt_reg      <= {COUNT_W{1'b0}};
      pos_reg          <= {POS_W{1'b0}};
      step_reg         <= {STEP_W{1'b0}};
      phase_reg        <= {TIME_W{1'b0}};
      gain_reg         <= {GAIN_W{1'b0}};
      lock_cnt_reg     <= 8'd0;
      pos_valid_reg    <= 1'b0;
      in_seen_reg      <= 2'd0;
      out_seen_reg     <= 2'd0;
      last_emit_reg    <= {COUNT_W{1'b0}};
      clear_after_reg  <= 1'b0;
      index_reg        <= {COUNT_W{1'b0}};
      sample_reg       <= 24'd0;
      gap_reg          <= {TIME_W{1'b0}};
      period_reg       <= {TIME_W{1'b0}};
      target_reg       <= {POS_W{1'b0}};
      pred_reg         <= {POS_W{1'b0}};
      error_reg        <= {POS_W{1'b0}};
      error_ki_reg     <= {STEP_W{1'b0}};
      error_kp_reg     <= {POS_W{1'b0}};
      error_abs_reg    <= {POS_W{1'b0}};
      lost_reg         <= 1'b0;
      step_outside_reg <= 1'b0;
      error_small_reg  <= 1'b0;
      error_large_reg  <= 1'b0;
      target_base_reg  <= {COUNT_W{1'b0}};
      emit_start_reg   <= {COUNT_W{1'b0}};
      in_period_reg    <= {TIME_W{1'b0}};
      out_period_reg   <= {TIME_W{1'b0}};
      clear_index_reg  <= 6'd0;
      clear_resume_reg <= 1'b0;
      err_pending_reg  <= 1'b0;
      err_addr_reg     <= 12'd0;
      pop              <= {CHANNELS{1'b0}};
      in_pop           <= 1'b0;
      wr_en            <= 1'b0;
      wr_addr          <= 10'd0;
      wr_data          <= 41'd0;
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
      busy_reg         <= {CHANNELS{1'b0}};
      clear_reg        <= {CHANNELS{1'b0}};
      restart_reg      <= {CHANNELS{1'b0}};
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        st_state[channel]     <= `RDN_ASRC_WAIT;
        st_form[channel]      <= 1'b0;
        st_in_t0[channel]     <= {TIME_W{1'b0}};
        st_in_t1[channel]     <= {TIME_W{1'b0}};
        st_out_t0[channel]    <= {TIME_W{1'b0}};
        st_out_t1[channel]    <= {TIME_W{1'b0}};
        st_in_cnt[channel]    <= {COUNT_W{1'b0}};
        st_out_cnt[channel]   <= {COUNT_W{1'b0}};
        st_pos[channel]       <= {POS_W{1'b0}};
        st_step[channel]      <= {STEP_W{1'b0}};
        st_phase[channel]     <= {TIME_W{1'b0}};
        st_gain[channel]      <= {GAIN_W{1'b0}};
        st_lock_cnt[channel]  <= 8'd0;
        st_pos_valid[channel] <= 1'b0;
        st_in_seen[channel]   <= 2'd0;
        st_out_seen[channel]  <= 2'd0;
        st_last_emit[channel] <= {COUNT_W{1'b0}};
      end
    end else begin
      pop          <= {CHANNELS{1'b0}};
      in_pop       <= 1'b0;
      wr_en        <= 1'b0;
      push_valid   <= 1'b0;
      status_valid <= 1'b0;

      // jobs finished by the lanes
      if (lane0_done) begin
        busy_reg[lane0_done_channel] <= 1'b0;
      end
      if (lane1_done) begin
        busy_reg[lane1_done_channel] <= 1'b0;
      end

      case (pstate_reg)
        P_IDLE: begin
          if (pick_valid) begin
            channel_reg   <= pick;
            last_pick_reg <= pick;
            pstate_reg    <= P_LOAD;
          end
        end

        P_LOAD: begin
          output_reg      <= head_output[channel_reg];
          time_reg        <= head_time[channel_reg*TIME_W+:TIME_W];
          state_reg       <= st_state[channel_reg];
          form_reg        <= st_form[channel_reg];
          in_t0_reg       <= st_in_t0[channel_reg];
          in_t1_reg       <= st_in_t1[channel_reg];
          out_t0_reg      <= st_out_t0[channel_reg];
          out_t1_reg      <= st_out_t1[channel_reg];
          in_cnt_reg      <= st_in_cnt[channel_reg];
          out_cnt_reg     <= st_out_cnt[channel_reg];
          pos_reg         <= st_pos[channel_reg];
          step_reg        <= st_step[channel_reg];
          phase_reg       <= st_phase[channel_reg];
          gain_reg        <= st_gain[channel_reg];
          lock_cnt_reg    <= st_lock_cnt[channel_reg];
          pos_valid_reg   <= st_pos_valid[channel_reg];
          in_seen_reg     <= st_in_seen[channel_reg];
          out_seen_reg    <= st_out_seen[channel_reg];
          last_emit_reg   <= st_last_emit[channel_reg];
          clear_after_reg <= 1'b0;
          status_bits     <= 8'd0;
          clear_index_reg <= 6'd0;
          if (clear_reg[channel_reg]) begin
            clear_resume_reg <= 1'b0;
            pstate_reg       <= P_CLEAR;
          end else begin
            pop[channel_reg] <= 1'b1;
            pstate_reg       <= P_START;
          end
        end

        // 64 buffer entries to zero with good parity
        P_CLEAR: begin
          wr_en           <= 1'b1;
          wr_addr         <= {channel_reg, clear_index_reg};
          wr_data         <= 41'd0;
          clear_index_reg <= clear_index_reg + 6'd1;
          if (clear_index_reg == 6'd63) begin
            pstate_reg <= clear_resume_reg ? P_HISTORY : P_CLEAR_DONE;
          end
        end

        P_CLEAR_DONE: begin
          clear_reg[channel_reg] <= 1'b0;
          if (restart_reg[channel_reg]) begin
            restart_reg[channel_reg] <= 1'b0;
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
            in_pop      <= 1'b1;
            sample_reg  <= in_sample;
            if (in_empty) begin
              status_bits[`RDN_ASRC_EV_IN_UNF] <= 1'b1;
            end
            if (in_bad) begin
              err_pending_reg <= 1'b1;
              err_addr_reg    <= {channel_reg, 6'd0, in_entry};
            end
          end
          gap_reg    <= gap_next;
          period_reg <= period_next;
          pstate_reg <= P_CHECK;
        end

        P_CHECK: begin
          lost_reg   <= lost;
          pstate_reg <= P_LOSS;
        end

        // lost events of the other side
        P_LOSS: begin
          if (output_reg) begin
            if (is_tracking && lost_reg) begin
              state_reg                      <= `RDN_ASRC_HOLD;
              status_bits[`RDN_ASRC_EV_LOSS] <= 1'b1;
              pstate_reg                     <= P_SAMPLE;
            end else if (!form_reg && is_tracking) begin
              pstate_reg <= P_DETECT;
            end else begin
              pstate_reg <= P_SAMPLE;
            end
          end else begin
            if (is_running && lost_reg) begin
              // the clearing must land before this sample is written
              state_reg                      <= `RDN_ASRC_WAIT;
              gain_reg                       <= {GAIN_W{1'b0}};
              in_seen_reg                    <= 2'd0;
              out_seen_reg                   <= 2'd0;
              status_bits[`RDN_ASRC_EV_LOSS] <= 1'b1;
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
            wr_data <= {^sample_reg, {16{sample_reg[23]}}, sample_reg};
          end
          if (form_reg && is_tracking) begin
            pstate_reg <= P_DETECT;
          end else begin
            pstate_reg <= is_wait ? P_COUNT : P_STORE;
          end
        end

        // phase detector
        P_DETECT: begin
          target_base_reg <= ref_count - TARGET_OFFSET;
          pstate_reg      <= P_DETECT_WAIT;
        end

        P_DETECT_WAIT: begin
          if (div_done) begin
            pstate_reg <= P_TARGET;
          end
        end

        P_TARGET: begin
          target_reg <= {target_base_reg, 32'd0} + {15'd0, quotient, 8'd0};
          pstate_reg <= P_PREDICT;
        end

        // loop update
        P_PREDICT: begin
          if (!pos_valid_reg) begin
            pos_reg       <= target_reg;
            error_reg     <= {POS_W{1'b0}};
            phase_reg     <= {TIME_W{1'b0}};
            pos_valid_reg <= 1'b1;
            pstate_reg    <= output_reg ? P_SAMPLE : P_JOB;
          end else begin
            pred_reg   <= pred_next;
            pstate_reg <= P_ERROR;
          end
        end

        P_ERROR: begin
          error_reg  <= error_next;
          pstate_reg <= P_SHIFT;
        end

        P_SHIFT: begin
          error_ki_reg  <= error_ki[STEP_W-1:0];
          error_kp_reg  <= error_kp;
          error_abs_reg <= error_abs;
          pstate_reg    <= P_UPDATE;
        end

        P_UPDATE: begin
          step_reg   <= step_next;
          phase_reg  <= error_reg[POS_W-1:16];
          pos_reg    <= pos_next;
          pstate_reg <= P_RANGE;
        end

        P_RANGE: begin
          step_outside_reg <= step_outside;
          error_small_reg  <= error_small;
          error_large_reg  <= error_large;
          pstate_reg       <= P_LOCK;
        end

        // lock detection
        P_LOCK: begin
          if (is_acq) begin
            if (step_outside_reg) begin
              state_reg                       <= `RDN_ASRC_WAIT;
              gain_reg                        <= {GAIN_W{1'b0}};
              in_seen_reg                     <= 2'd0;
              out_seen_reg                    <= 2'd0;
              clear_after_reg                 <= 1'b1;
              status_bits[`RDN_ASRC_EV_RANGE] <= 1'b1;
            end else if (error_small_reg) begin
              lock_cnt_reg <= lock_next;
              if (lock_next == cfg_lock_count) begin
                state_reg                      <= `RDN_ASRC_LOCKED;
                status_bits[`RDN_ASRC_EV_LOCK] <= 1'b1;
              end
            end else begin
              lock_cnt_reg <= 8'd0;
            end
          end else if (is_locked && (error_large_reg || step_outside_reg)) begin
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
            busy_reg[channel_reg] <= 1'b1;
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
          in_period_reg  <= in_period;
          out_period_reg <= out_period;
          emit_start_reg <= out_cnt_reg - EMIT_LAG - 1'b1;
          pstate_reg     <= P_CHOOSE;
        end

        P_CHOOSE: begin
          if (is_wait && (in_seen_reg == 2'd2) && (out_seen_reg == 2'd2)) begin
            pstate_reg <= P_CHOOSE_WAIT;
          end else begin
            pstate_reg <= P_STORE;
          end
        end

        P_CHOOSE_WAIT: begin
          if (div_done) begin
            if (quotient < S0_MIN) begin
              status_bits[`RDN_ASRC_EV_RANGE] <= 1'b1;
            end else begin
              state_reg     <= `RDN_ASRC_ACQ;
              form_reg      <= choose_transposed;
              step_reg      <= {1'b0, quotient, 8'd0};
              lock_cnt_reg  <= 8'd0;
              pos_valid_reg <= 1'b0;
              if (choose_transposed) begin
                clear_after_reg <= 1'b1;
                last_emit_reg   <= emit_start_reg;
              end
            end
            pstate_reg <= P_STORE;
          end
        end

        // write back, once the input parity error is logged
        P_STORE: begin
          if (!err_pending_reg || err_ready) begin
            err_pending_reg                <= 1'b0;
            st_state[channel_reg]          <= state_reg;
            st_form[channel_reg]           <= form_reg;
            st_in_t0[channel_reg]          <= in_t0_reg;
            st_in_t1[channel_reg]          <= in_t1_reg;
            st_out_t0[channel_reg]         <= out_t0_reg;
            st_out_t1[channel_reg]         <= out_t1_reg;
            st_in_cnt[channel_reg]         <= in_cnt_reg;
            st_out_cnt[channel_reg]        <= out_cnt_reg;
            st_pos[channel_reg]            <= pos_reg;
            st_step[channel_reg]           <= step_reg;
            st_phase[channel_reg]          <= phase_reg;
            st_gain[channel_reg]           <= gain_reg;
            st_lock_cnt[channel_reg]       <= lock_cnt_reg;
            st_pos_valid[channel_reg]      <= pos_valid_reg;
            st_in_seen[channel_reg]        <= in_seen_reg;
            st_out_seen[channel_reg]       <= out_seen_reg;
            st_last_emit[channel_reg]      <= last_emit_reg;
            if (clear_after_reg) begin
              clear_reg[channel_reg] <= 1'b1;
            end
            status_valid <= 1'b1;
            pstate_reg   <= P_IDLE;
          end
        end

        default: begin
          pstate_reg <= P_IDLE;
        end
      endcase

      // register requests win over the write-back above
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        if (ch_clear_req[channel]) begin
          clear_reg[channel]   <= 1'b1;
          restart_reg[channel] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Register view
  // ===========================================================================
  genvar view;
  generate
    for (view = 0; view < CHANNELS; view = view + 1) begin : g_view
      assign ch_state[view*3+:3]   = st_state[view];
      assign ch_form[view]         = st_form[view];
      assign ch_ratio[view*32+:32] = st_step[view][STEP_W-1:2];
      assign ch_phase[view*32+:32] = st_phase[view];
      assign ch_gain[view*16+:16]  = st_gain[view];
    end
  endgenerate

  assign ch_clearing = restart_reg;

endmodule
