// =============================================================================
// rdn_asrc_seq.v : converter event sequencer and working channel copy
// =============================================================================
`include "rdn_asrc_regs.vh"

module rdn_asrc_seq #(
    parameter integer CHANNELS = 16,
    parameter integer RECORD_W = 330
) (
    input wire clk,
    input wire rst_n,

    input wire [7:0] cfg_lock_count,

    // head event of the picked channel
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

    // sample buffer clearing
    output reg         wr_en,
    output reg  [ 9:0] wr_addr,
    output reg  [46:0] wr_data,

    // half-band buffer writes: input history, and clearing of all banks
    output reg         hwr_en,
    output reg         hwr_all,
    output reg  [11:0] hwr_addr,
    output reg  [46:0] hwr_data,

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

    // state store
    input  wire [         3:0] pick,
    input  wire                pick_valid,
    output wire                take,
    input  wire [RECORD_W-1:0] load_record,
    output wire [RECORD_W-1:0] store_record,
    output wire                store_en,
    input  wire                clearing,
    input  wire                restarting,
    output wire                busy_set,
    output wire                clear_set,
    output wire                clear_done,

    // steps of the arithmetic
    output wire take_gap,
    output wire take_check,
    output wire take_detect,
    output wire take_target,
    output wire take_pred,
    output wire clear_error,
    output wire take_error,
    output wire take_shift,
    output wire take_range,
    output wire take_choose,

    // working copy, toward the arithmetic
    output reg  [ 2:0] state_reg,
    output reg         form_reg,
    output reg         output_reg,
    output reg  [31:0] time_reg,
    output reg  [31:0] in_t0_reg,
    output reg  [31:0] in_t1_reg,
    output reg  [31:0] out_t0_reg,
    output reg  [31:0] out_t1_reg,
    output wire [15:0] ref_count,
    output reg  [47:0] pos_reg,
    output reg  [33:0] step_reg,
    output reg  [15:0] gain_reg,
    output reg         given_reg,
    output reg  [38:0] in_word_reg,
    output reg  [23:0] sample_reg,

    // arithmetic results
    input wire        div_done,
    input wire        lost,
    input wire [47:0] target,
    input wire [31:0] phase,
    input wire [47:0] pos_next,
    input wire [33:0] step_next,
    input wire        step_outside,
    input wire        step_past,
    input wire        error_small,
    input wire        error_large,
    input wire [15:0] gain_stepped,
    input wire        acq_done,
    input wire        acq_form,
    input wire [24:0] acq_step,
    input wire [23:0] in_sample,
    input wire        in_bad,
    input wire        in_fixed,
    input wire [ 6:0] in_synd,
    input wire [46:0] history_entry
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
  localparam [6:0] FILL = `RDN_ASRC_FILL;
  localparam [6:0] FILL_MAX = 7'd127;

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
  // Working copy of one channel
  // ===========================================================================
  reg [        4:0] pstate_reg;
  reg [        3:0] channel_reg;
  reg               marked_reg;
  reg [COUNT_W-1:0] in_cnt_reg;
  reg [COUNT_W-1:0] out_cnt_reg;
  reg [ TIME_W-1:0] phase_reg;
  reg [        7:0] lock_cnt_reg;
  reg               pos_valid_reg;
  reg [        1:0] in_seen_reg;
  reg [        1:0] out_seen_reg;
  reg [COUNT_W-1:0] last_emit_reg;
  reg [        6:0] fill_reg;
  reg               clear_after_reg;

  // event temporaries
  reg [COUNT_W-1:0] index_reg;
  reg [        5:0] clear_index_reg;
  reg               clear_resume_reg;
  reg               err_pending_reg;
  reg               err_corr_reg;
  reg [        6:0] err_synd_reg;
  reg [       11:0] err_addr_reg;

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
  // State tests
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
  assign ref_count = form_reg ? out_cnt_reg : in_cnt_reg;
  wire [7:0] lock_next = lock_cnt_reg + 8'd1;
  wire both_seen = is_wait && (in_seen_reg == 2'd2) && (out_seen_reg == 2'd2);
  wire filled = fill_reg >= FILL;
  wire [6:0] fill_next = fill_reg + {6'd0, fill_reg != FILL_MAX};

  // an input of the direct form or of WAIT runs the half-band, decided
  // before the loop can change the state
  wire half_input = !output_reg && (!form_reg || is_wait);
  reg  half_job_reg;

  // emission index of an output of the transposed form, and the last sum
  // of the doubled rate emitted before an entry into ACQ
  wire [COUNT_W-1:0] emit_index = index_reg - EMIT_LAG;
  wire [COUNT_W-1:0] acq_emit = ((out_cnt_reg - EMIT_LAG) << 1) - 16'd1;

  // ===========================================================================
  // Step strobes
  // ===========================================================================
  assign take_gap    = pstate_reg == P_START;
  assign take_check  = pstate_reg == P_CHECK;
  assign take_detect = pstate_reg == P_DETECT;
  assign take_target = pstate_reg == P_TARGET;
  assign take_pred   = pstate_reg == P_PREDICT;
  assign clear_error = (pstate_reg == P_PREDICT) && !pos_valid_reg;
  assign take_error  = pstate_reg == P_ERROR;
  assign take_shift  = pstate_reg == P_SHIFT;
  assign take_range  = pstate_reg == P_RANGE;
  assign take_choose = (pstate_reg == P_CHOOSE) && both_seen;

  // ===========================================================================
  // State store
  // ===========================================================================
  assign store_en = (pstate_reg == P_STORE) && (!err_pending_reg || err_ready);
  assign store_record = {
    fill_reg,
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
  assign take       = (pstate_reg == P_IDLE) && pick_valid;
  assign busy_set   = (pstate_reg == P_JOB) && job_valid && job_ready;
  assign clear_set  = store_en && clear_after_reg;
  assign clear_done = pstate_reg == P_CLEAR_DONE;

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
      {fill_reg, last_emit_reg, out_seen_reg, in_seen_reg, pos_valid_reg, lock_cnt_reg,
       gain_reg, phase_reg, step_reg, pos_reg, out_cnt_reg, in_cnt_reg, out_t1_reg, out_t0_reg,
       in_t1_reg, in_t0_reg, form_reg, state_reg} <= {RECORD_W{1'b0}};
      clear_after_reg  <= 1'b0;
      half_job_reg         <= 1'b0;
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
      hwr_en           <= 1'b0;
      hwr_all          <= 1'b0;
      hwr_addr         <= 12'd0;
      hwr_data         <= 47'd0;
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
      hwr_en       <= 1'b0;
      hwr_all      <= 1'b0;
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
          {fill_reg, last_emit_reg, out_seen_reg, in_seen_reg, pos_valid_reg, lock_cnt_reg,
           gain_reg, phase_reg, step_reg, pos_reg, out_cnt_reg, in_cnt_reg, out_t1_reg,
           out_t0_reg, in_t1_reg, in_t0_reg, form_reg, state_reg} <= load_record;
          clear_after_reg <= 1'b0;
          half_job_reg        <= 1'b0;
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

        // 64 sample buffer entries and four banks of half-band entries to
        // zero, whose check bits are zero too
        P_CLEAR: begin
          wr_en           <= 1'b1;
          wr_addr         <= {channel_reg, clear_index_reg};
          wr_data         <= 47'd0;
          hwr_en          <= 1'b1;
          hwr_all         <= 1'b1;
          hwr_addr        <= {channel_reg, 2'd0, clear_index_reg};
          hwr_data        <= 47'd0;
          fill_reg        <= 7'd0;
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

        // input history of the direct form and of WAIT, then its half-band
        P_HISTORY: begin
          half_job_reg <= half_input;
          if (half_input) begin
            hwr_en     <= 1'b1;
            hwr_addr   <= {channel_reg, 1'b0, index_reg[6:0]};
            hwr_data   <= history_entry;
            fill_reg   <= fill_next;
            pstate_reg <= P_JOB;
          end else if (form_reg && is_tracking) begin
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
              // the count waits one short of the lock for a full history
              if (lock_next != cfg_lock_count) begin
                lock_cnt_reg <= lock_next;
              end else if (filled) begin
                lock_cnt_reg                   <= lock_next;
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

        // job to a lane: the half-band or spread of an input, or an output
        // sample, with positions taken at the doubled rate
        P_JOB: begin
          if (!job_valid) begin
            if (output_reg || half_job_reg || (is_tracking && form_reg)) begin
              job_valid     <= 1'b1;
              job_kind      <= half_job_reg ? `RDN_ASRC_JOB_HALF : !output_reg ? `RDN_ASRC_JOB_SPREAD :
                  form_reg ? `RDN_ASRC_JOB_EMIT : `RDN_ASRC_JOB_DIRECT;
              job_base      <= half_job_reg ? index_reg : (output_reg && form_reg) ? emit_index :
                  pos_reg[POS_W-2:31];
              job_frac      <= pos_reg[30:7];
              job_sample    <= sample_reg;
              job_scale     <= step_reg[STEP_W-1:8];
              job_gain      <= gain_reg;
              job_last_emit <= last_emit_reg;
              if (output_reg && form_reg) begin
                last_emit_reg <= {emit_index[COUNT_W-2:0], 1'b1};
                fill_reg      <= fill_next;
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
              last_emit_reg   <= acq_emit;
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
