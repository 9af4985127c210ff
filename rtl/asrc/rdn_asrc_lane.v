// =============================================================================
// rdn_asrc_lane.v : converter MAC lane and its job sequencer
// =============================================================================
`include "rdn_asrc_regs.vh"

module rdn_asrc_lane (
    input wire clk,
    input wire rst_n,

    // job from the scheduler, taken while idle
    input  wire        start,
    input  wire [ 1:0] job_kind,
    input  wire [ 3:0] job_channel,
    input  wire [15:0] job_base,
    input  wire [23:0] job_frac,
    input  wire [23:0] job_sample,
    input  wire [25:0] job_scale,
    input  wire [15:0] job_gain,
    input  wire [15:0] job_last_emit,
    output wire        idle,
    output reg         done,
    output reg  [ 3:0] done_channel,

    // sample buffer
    output wire        rd_req,
    output wire [ 9:0] rd_addr,
    input  wire        rd_gnt,
    input  wire [46:0] rd_data,
    output wire        wr_req,
    output wire [ 9:0] wr_addr,
    output wire [46:0] wr_data,
    input  wire        wr_gnt,

    // output sample
    output reg         push_valid,
    output reg  [ 3:0] push_channel,
    output reg  [23:0] push_data,

    // buffer error, correctable or not
    output wire        err_valid,
    output wire        err_corr,
    output wire [ 6:0] err_synd,
    output wire [11:0] err_addr,
    input  wire        err_ready,

    // one pulse per multiplication started
    output wire mult
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer TAPS = `RDN_ASRC_TAPS;
  localparam [2:0] LAST_TAP = 3'd7;
  localparam [2:0] LAST_BRANCH = 3'd5;
  localparam integer DATA_W = 40;
  localparam integer CHECK_W = 7;
  localparam integer ENTRY_W = DATA_W + CHECK_W;
  localparam [CHECK_W-1:0] BAD_MASK = `RDN_ASRC_BAD_MASK;
  localparam integer COEF_W = 28;
  localparam integer ACC_W = 72;
  localparam integer TAG_W = 6;
  localparam integer WIDE_W = 48;
  localparam integer SAMPLE_W = 24;
  localparam [TAG_W-4:0] DEST_NONE = 3'd0;
  localparam [TAG_W-4:0] DEST_V = 3'd1;
  localparam [TAG_W-4:0] DEST_T = 3'd2;
  localparam [TAG_W-4:0] DEST_U = 3'd3;
  localparam [TAG_W-4:0] DEST_X = 3'd4;
  localparam [TAG_W-4:0] DEST_SCALE = 3'd5;
  localparam [TAG_W-4:0] DEST_OUT = 3'd6;

  localparam [3:0] L_IDLE = 4'd0;
  localparam [3:0] L_LOAD = 4'd1;
  localparam [3:0] L_POWER = 4'd3;
  localparam [3:0] L_CHAIN = 4'd4;
  localparam [3:0] L_BRANCH = 4'd5;
  localparam [3:0] L_DRAIN = 4'd6;
  localparam [3:0] L_WRITE = 4'd9;
  localparam [3:0] L_SCALE = 4'd10;
  localparam [3:0] L_SCALE_WAIT = 4'd11;
  localparam [3:0] L_ROUND = 4'd12;
  localparam [3:0] L_GAIN = 4'd13;
  localparam [3:0] L_GAIN_WAIT = 4'd14;
  localparam [3:0] L_FINISH = 4'd15;

  localparam signed [WIDE_W-1:0] SAMPLE_MAX = 48'sd8388607;
  localparam signed [WIDE_W-1:0] SAMPLE_MIN = -48'sd8388608;

  // ===========================================================================
  // Job registers
  // ===========================================================================
  reg [ 3:0] state_reg;
  reg [ 1:0] kind_reg;
  reg [ 3:0] channel_reg;
  reg [15:0] base_reg;
  reg [23:0] frac_reg;
  reg [25:0] scale_reg;
  reg [15:0] gain_reg;
  reg [15:0] last_emit_reg;

  wire is_direct = kind_reg == `RDN_ASRC_JOB_DIRECT;
  wire is_spread = kind_reg == `RDN_ASRC_JOB_SPREAD;
  wire [3:0] load_count = (kind_reg == `RDN_ASRC_JOB_EMIT) ? 4'd1 : 4'd8;

  // ===========================================================================
  // Working registers
  // ===========================================================================
  reg [ DATA_W-1:0] tap_reg  [0:TAPS-1];
  // eight entries, so that every three-bit index stays inside
  reg [ DATA_W-1:0] value_reg[0:TAPS-1];
  reg [ WIDE_W-1:0] t_reg;
  reg [SAMPLE_W-1:0] y_reg;
  reg [   TAPS-1:0] bad_reg;
  reg [   TAPS-1:0] fresh_reg;

  // loop counters: issue, returned, outer and inner
  reg [3:0] issue_reg;
  reg [3:0] returned_reg;
  reg [2:0] outer_reg;
  reg [2:0] inner_reg;
  reg [2:0] step_reg;
  reg [2:0] inflight_reg;
  reg       rd_pending_reg;
  reg [2:0] rd_tap_reg;
  reg       err_pending_reg;
  reg       check_reg;
  reg [2:0] check_tap_reg;

  // read word held for its decode, and the first corrected tap of the job
  reg [ENTRY_W-1:0] read_reg;
  reg               fix_reg;
  reg [        2:0] fix_tap_reg;
  reg [CHECK_W-1:0] fix_synd_reg;

  // chained steps: the Horner steps of the direct form and the powers of
  // the spread each take the previous result straight from the accumulator
  reg [TAG_W-1:0] chain_tag_reg;
  reg             chain_first_reg;
  reg [      2:0] chain_left_reg;

  // ===========================================================================
  // Tap addresses
  // ===========================================================================
  // entry of tap i is base - 3 + i for the direct and spread jobs, and the
  // base itself for an emission
  wire [5:0] tap_offset = (kind_reg == `RDN_ASRC_JOB_EMIT) ? 6'd0 : 6'd61;
  wire [5:0] rd_entry = base_reg[5:0] + tap_offset + {3'd0, issue_reg[2:0]};
  wire [5:0] wr_entry = base_reg[5:0] + tap_offset + {3'd0, inner_reg};

  assign rd_req  = (state_reg != L_IDLE) && (issue_reg < load_count);
  assign rd_addr = {channel_reg, rd_entry};

  // ===========================================================================
  // Spread window
  // ===========================================================================
  // The window of every tap is registered from the base and the last
  // emission, which hold for the whole job, to keep the subtractions off the
  // write request and the error log. A spread writes many cycles after its
  // start, so the register is settled by then.
  wire [TAPS-1:0] in_window;
  reg  [TAPS-1:0] window_reg;

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_window
      localparam [15:0] OFFSET = tap - 3;
      wire [15:0] since_emit = base_reg + OFFSET - last_emit_reg;
      assign in_window[tap] = (since_emit != 16'd0) && (since_emit[15:6] == 10'd0);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      window_reg <= {TAPS{1'b0}};
    end else begin
      window_reg <= in_window;
    end
  end

  wire spread_write = is_spread && window_reg[inner_reg];
  wire emit_write = !is_spread;

  wire [DATA_W-1:0] write_value = emit_write ? {DATA_W{1'b0}} : tap_reg[inner_reg];
  wire [CHECK_W-1:0] write_check;
  wire [CHECK_W-1:0] write_mark = (!emit_write && bad_reg[inner_reg]) ? BAD_MASK : {CHECK_W{1'b0}};

  rdn_secded7_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (write_value),
      .check(write_check)
  );

  // A spread logs a failed tap before it writes the tap back marked, so
  // that an entry cleared before its emission still has its error logged.
  // The mark then stands for an error already logged.
  wire write_log = (state_reg == L_WRITE) && spread_write && fresh_reg[inner_reg];

  assign wr_req  = (state_reg == L_WRITE) && (spread_write || emit_write) && !write_log;
  assign wr_addr = {channel_reg, wr_entry};
  assign wr_data = {write_check ^ write_mark, write_value};

  // ===========================================================================
  // Read decode
  // ===========================================================================
  wire [ DATA_W-1:0] read_value;
  wire [CHECK_W-1:0] read_synd;
  wire               read_single;
  wire               read_double;

  rdn_secded7_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data          (read_reg[DATA_W-1:0]),
      .check         (read_reg[ENTRY_W-1:DATA_W]),
      .data_corrected(read_value),
      .syndrome      (read_synd),
      .err_single    (read_single),
      .err_double    (read_double)
  );

  // ===========================================================================
  // Coefficient table
  // ===========================================================================
  wire [2:0] coef_branch = is_direct ? outer_reg : inner_reg;
  wire [2:0] coef_tap = is_direct ? inner_reg : outer_reg;
  wire [COEF_W-1:0] coef;

  rdn_asrc_coef u_coef (
      .branch(coef_branch),
      .piece (3'd7 - coef_tap),
      .coef  (coef)
  );

  // ===========================================================================
  // Operation select
  // ===========================================================================
  // MAC results, declared ahead of the chained steps that read them
  wire             res_valid;
  wire [TAG_W-1:0] res_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  // the lowest bits are below every result field
  wire [ ACC_W-1:0] acc;
  /* verilator lint_on UNUSEDSIGNAL */

  reg              op_valid;
  reg              op_load;
  reg [DATA_W-1:0] op_a;
  reg [COEF_W-1:0] op_b;
  reg [DATA_W-1:0] op_preload;
  reg [ TAG_W-1:0] op_tag;

  wire [DATA_W-1:0] y_wide = {{(DATA_W - SAMPLE_W) {y_reg[SAMPLE_W-1]}}, y_reg};

  // a branch product waits for its tap to arrive from the buffer
  wire tap_ready = is_direct ? ((outer_reg != 3'd0) || (returned_reg > {1'b0, inner_reg})) :
      (returned_reg > {1'b0, outer_reg});
  wire chain_hit = res_valid && (res_tag == chain_tag_reg);
  wire chain_issue = (state_reg == L_CHAIN) && chain_hit && (chain_left_reg != 3'd0);
  wire [DATA_W-1:0] chain_value = chain_first_reg ? acc[57:18] : acc[63:24];
  wire branch_last = is_direct ? (inner_reg == LAST_TAP) : (inner_reg == LAST_BRANCH);

  always @* begin
    op_valid   = 1'b0;
    op_load    = 1'b0;
    op_a       = {DATA_W{1'b0}};
    op_b       = {COEF_W{1'b0}};
    op_preload = {DATA_W{1'b0}};
    op_tag     = {DEST_NONE, 3'd0};
    case (state_reg)
      L_POWER: begin
        op_valid = 1'b1;
        op_load  = 1'b1;
        op_a     = value_reg[0];
        op_b     = {4'd0, frac_reg};
        op_tag   = {DEST_U, 3'd1};
      end
      L_CHAIN: begin
        op_valid   = chain_issue;
        op_load    = 1'b1;
        op_a       = chain_value;
        op_b       = {4'd0, frac_reg};
        op_preload = is_direct ? value_reg[step_reg] : {DATA_W{1'b0}};
        op_tag     = is_direct ? {DEST_T, 3'd0} : {DEST_U, step_reg};
      end
      L_BRANCH: begin
        op_valid = tap_ready;
        op_b     = coef;
        if (is_direct) begin
          op_load = inner_reg == 3'd0;
          op_a    = tap_reg[inner_reg];
          op_tag  = branch_last ? {DEST_V, outer_reg} : {DEST_NONE, 3'd0};
        end else begin
          op_load    = inner_reg == 3'd0;
          op_a       = value_reg[inner_reg];
          op_preload = tap_reg[outer_reg];
          op_tag     = branch_last ? {DEST_X, outer_reg} : {DEST_NONE, 3'd0};
        end
      end
      L_SCALE: begin
        op_valid = 1'b1;
        op_load  = 1'b1;
        op_a     = tap_reg[0];
        op_b     = {2'd0, scale_reg};
        op_tag   = {DEST_SCALE, 3'd0};
      end
      L_GAIN: begin
        op_valid = 1'b1;
        op_load  = 1'b1;
        op_a     = y_wide;
        op_b     = {12'd0, gain_reg};
        op_tag   = {DEST_OUT, 3'd0};
      end
      default: begin
        op_valid = 1'b0;
      end
    endcase
  end

  assign mult = op_valid;

  // ===========================================================================
  // MAC pipeline
  // ===========================================================================

  rdn_asrc_mac #(
      .A_W  (DATA_W),
      .B_W  (COEF_W),
      .ACC_W(ACC_W),
      .TAG_W(TAG_W)
  ) u_mac (
      .clk       (clk),
      .rst_n     (rst_n),
      .op_valid  (op_valid),
      .op_load   (op_load),
      .op_a      (op_a),
      .op_b      (op_b),
      .op_preload(op_preload),
      .op_tag    (op_tag),
      .res_valid (res_valid),
      .res_tag   (res_tag),
      .acc       (acc)
  );

  wire drained = (inflight_reg == 3'd0) && !op_valid;

  // ===========================================================================
  // Rounding to a sample
  // ===========================================================================
  wire [WIDE_W-1:0] rounded = $signed(t_reg + 48'd32) >>> 6;
  wire [SAMPLE_W-1:0] saturated =
      ($signed(rounded) > SAMPLE_MAX) ? SAMPLE_MAX[SAMPLE_W-1:0] :
      ($signed(rounded) < SAMPLE_MIN) ? SAMPLE_MIN[SAMPLE_W-1:0] : rounded[SAMPLE_W-1:0];

  // first failing tap not yet logged, for the error address
  reg [2:0] bad_tap;
  integer   scan;
  always @* begin
    bad_tap = 3'd0;
    for (scan = TAPS - 1; scan >= 0; scan = scan - 1) begin
      if (fresh_reg[scan]) begin
        bad_tap = scan[2:0];
      end
    end
  end

  wire any_bad = |bad_reg;
  wire any_fresh = |fresh_reg;
  wire [5:0] bad_entry = base_reg[5:0] + tap_offset + {3'd0, bad_tap};
  wire [5:0] fix_entry = base_reg[5:0] + tap_offset + {3'd0, fix_tap_reg};

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  integer position;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= L_IDLE;
      kind_reg        <= `RDN_ASRC_JOB_DIRECT;
      channel_reg     <= 4'd0;
      base_reg        <= 16'd0;
      frac_reg        <= 24'd0;
      scale_reg       <= 26'd0;
      gain_reg        <= 16'd0;
      last_emit_reg   <= 16'd0;
      t_reg           <= {WIDE_W{1'b0}};
      y_reg           <= {SAMPLE_W{1'b0}};
      bad_reg         <= {TAPS{1'b0}};
      fresh_reg       <= {TAPS{1'b0}};
      issue_reg       <= 4'd0;
      returned_reg    <= 4'd0;
      outer_reg       <= 3'd0;
      inner_reg       <= 3'd0;
      step_reg        <= 3'd0;
      inflight_reg    <= 3'd0;
      rd_pending_reg  <= 1'b0;
      rd_tap_reg      <= 3'd0;
      err_pending_reg <= 1'b0;
      check_reg       <= 1'b0;
      check_tap_reg   <= 3'd0;
      read_reg        <= {ENTRY_W{1'b0}};
      fix_reg         <= 1'b0;
      fix_tap_reg     <= 3'd0;
      fix_synd_reg    <= {CHECK_W{1'b0}};
      chain_tag_reg   <= {TAG_W{1'b0}};
      chain_first_reg <= 1'b0;
      chain_left_reg  <= 3'd0;
      done            <= 1'b0;
      done_channel    <= 4'd0;
      push_valid      <= 1'b0;
      push_channel    <= 4'd0;
      push_data       <= {SAMPLE_W{1'b0}};
      for (position = 0; position < TAPS; position = position + 1) begin
        tap_reg[position] <= {DATA_W{1'b0}};
      end
      for (position = 0; position < TAPS; position = position + 1) begin
        value_reg[position] <= {DATA_W{1'b0}};
      end
    end else begin
      done       <= 1'b0;
      push_valid <= 1'b0;

      // operations in flight
      case ({op_valid, res_valid})
        2'b10:   inflight_reg <= inflight_reg + 3'd1;
        2'b01:   inflight_reg <= inflight_reg - 3'd1;
        default: inflight_reg <= inflight_reg;
      endcase

      // Buffer reads return a cycle after their grant and are decoded from
      // a register a cycle later, to keep the decoder off the RAM output.
      rd_pending_reg <= rd_req && rd_gnt;
      rd_tap_reg     <= issue_reg[2:0];
      check_reg      <= rd_pending_reg;
      check_tap_reg  <= rd_tap_reg;
      if (rd_pending_reg) begin
        read_reg <= rd_data;
      end
      if (check_reg) begin
        tap_reg[check_tap_reg] <= read_value;
        bad_reg[check_tap_reg]   <= read_double;
        fresh_reg[check_tap_reg] <= read_double && (read_synd != BAD_MASK);
        returned_reg           <= returned_reg + 4'd1;
        if (read_single && !fix_reg) begin
          fix_reg      <= 1'b1;
          fix_tap_reg  <= check_tap_reg;
          fix_synd_reg <= read_synd;
        end
      end
      if (rd_req && rd_gnt) begin
        issue_reg <= issue_reg + 4'd1;
      end

      // results by destination
      if (res_valid) begin
        case (res_tag[TAG_W-1:3])
          DEST_V:     value_reg[res_tag[2:0]] <= acc[57:18];
          DEST_U:     value_reg[res_tag[2:0]] <= acc[63:24];
          DEST_X:     tap_reg[res_tag[2:0]] <= acc[63:24];
          DEST_T:     t_reg <= {{(WIDE_W - DATA_W) {acc[63]}}, acc[63:24]};
          DEST_SCALE: t_reg <= acc[71:24];
          DEST_OUT:   push_data <= acc[38:15];
          default:    t_reg <= t_reg;
        endcase
      end

      case (state_reg)
        L_IDLE: begin
          if (start) begin
            kind_reg      <= job_kind;
            channel_reg   <= job_channel;
            base_reg      <= job_base;
            frac_reg      <= job_frac;
            scale_reg     <= job_scale;
            gain_reg      <= job_gain;
            last_emit_reg <= job_last_emit;
            value_reg[0]  <= {{(DATA_W - SAMPLE_W - 6) {job_sample[SAMPLE_W-1]}}, job_sample, 6'd0};
            issue_reg     <= 4'd0;
            returned_reg  <= 4'd0;
            bad_reg       <= {TAPS{1'b0}};
            fresh_reg     <= {TAPS{1'b0}};
            fix_reg       <= 1'b0;
            outer_reg     <= 3'd0;
            inner_reg     <= 3'd0;
            case (job_kind)
              `RDN_ASRC_JOB_DIRECT: state_reg <= L_BRANCH;
              `RDN_ASRC_JOB_SPREAD: state_reg <= L_POWER;
              default:              state_reg <= L_LOAD;
            endcase
          end
        end

        L_LOAD: begin
          if (returned_reg == load_count) begin
            state_reg <= L_WRITE;
          end
        end

        // first power of the spread position; the others are chained
        L_POWER: begin
          chain_tag_reg   <= {DEST_U, 3'd1};
          chain_first_reg <= 1'b0;
          chain_left_reg  <= 3'd4;
          step_reg        <= 3'd2;
          state_reg       <= L_CHAIN;
        end

        L_CHAIN: begin
          if (chain_hit) begin
            if (chain_left_reg == 3'd0) begin
              state_reg <= is_direct ? L_ROUND : L_BRANCH;
            end else begin
              chain_tag_reg   <= op_tag;
              chain_first_reg <= 1'b0;
              chain_left_reg  <= chain_left_reg - 3'd1;
              step_reg        <= is_direct ? step_reg - 3'd1 : step_reg + 3'd1;
            end
          end
        end

        // 48 branch products, streamed as the taps arrive
        L_BRANCH: begin
          if (tap_ready) begin
            if (branch_last) begin
              inner_reg <= 3'd0;
              if (outer_reg == (is_direct ? LAST_BRANCH : LAST_TAP)) begin
                if (is_direct) begin
                  // Horner from branch 4 down, on the last branch result
                  chain_tag_reg   <= {DEST_V, LAST_BRANCH};
                  chain_first_reg <= 1'b1;
                  chain_left_reg  <= 3'd5;
                  step_reg        <= 3'd4;
                  state_reg       <= L_CHAIN;
                end else begin
                  state_reg <= L_DRAIN;
                end
              end else begin
                outer_reg <= outer_reg + 3'd1;
              end
            end else begin
              inner_reg <= inner_reg + 3'd1;
            end
          end
        end

        L_DRAIN: begin
          if (drained) begin
            inner_reg <= 3'd0;
            state_reg <= L_WRITE;
          end
        end

        // spread results back, or the emitted entry cleared
        L_WRITE: begin
          if (write_log) begin
            if (err_ready) begin
              fresh_reg[inner_reg] <= 1'b0;
            end
          end else if (!wr_req || wr_gnt) begin
            if (!is_spread) begin
              state_reg <= L_SCALE;
            end else if (inner_reg == 3'd7) begin
              err_pending_reg <= fix_reg;
              state_reg       <= L_FINISH;
            end else begin
              inner_reg <= inner_reg + 3'd1;
            end
          end
        end

        L_SCALE: begin
          state_reg <= L_SCALE_WAIT;
        end

        L_SCALE_WAIT: begin
          if (res_valid) begin
            state_reg <= L_ROUND;
          end
        end

        L_ROUND: begin
          y_reg     <= any_bad ? {SAMPLE_W{1'b0}} : saturated;
          state_reg <= L_GAIN;
        end

        L_GAIN: begin
          state_reg <= L_GAIN_WAIT;
        end

        L_GAIN_WAIT: begin
          if (res_valid) begin
            push_valid      <= 1'b1;
            push_channel    <= channel_reg;
            err_pending_reg <= any_fresh || fix_reg;
            state_reg       <= L_FINISH;
          end
        end

        L_FINISH: begin
          if (!err_pending_reg || err_ready) begin
            err_pending_reg <= 1'b0;
            done            <= 1'b1;
            done_channel    <= channel_reg;
            state_reg       <= L_IDLE;
          end
        end

        default: begin
          state_reg <= L_IDLE;
        end
      endcase
    end
  end

  // error of the job: a spread logs its failed taps as it writes them and a
  // corrected one at the end, an output job its first failed tap or else
  // its first corrected one
  assign idle      = state_reg == L_IDLE;
  assign err_valid = write_log || ((state_reg == L_FINISH) && err_pending_reg);
  assign err_corr  = !write_log && (is_spread || !any_fresh);
  assign err_synd  = fix_synd_reg;
  assign err_addr  = {channel_reg, 2'd0, write_log ? wr_entry : err_corr ? fix_entry : bad_entry};

endmodule
