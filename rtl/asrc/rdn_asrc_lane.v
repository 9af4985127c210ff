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

    // half-band buffer
    output wire        hrd_req,
    output wire [11:0] hrd_addr,
    input  wire        hrd_gnt,
    input  wire [46:0] hrd_data,
    output wire        hwr_req,
    output wire [11:0] hwr_addr,
    output wire [46:0] hwr_data,
    input  wire        hwr_gnt,

    // output sample
    output reg        push_valid,
    output reg [ 3:0] push_channel,
    output reg [23:0] push_data,

    // buffer error, correctable or not, and the buffer it is in
    output wire        err_valid,
    output wire        err_corr,
    output wire        err_half,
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
  localparam integer LAST_TAP_INDEX = TAPS - 1;
  localparam [3:0] LAST_TAP = LAST_TAP_INDEX[3:0];
  localparam [3:0] LAST_BRANCH = 4'd5;
  localparam [6:0] HB_TAPS = `RDN_ASRC_HB_TAPS;
  localparam [6:0] HB_MID = `RDN_ASRC_HB_MID;
  localparam [6:0] HB_CENTRE = HB_TAPS / 2;
  localparam integer DATA_W = 40;
  localparam integer CHECK_W = 7;
  localparam integer ENTRY_W = DATA_W + CHECK_W;
  localparam [CHECK_W-1:0] BAD_MASK = `RDN_ASRC_BAD_MASK;
  localparam integer COEF_W = 28;
  localparam [COEF_W-1:0] COEF_HALF = 28'sd67108864;
  localparam integer ACC_W = 72;
  localparam integer TAG_W = 7;
  localparam integer WIDE_W = 48;
  localparam integer SAMPLE_W = 24;
  localparam integer FIX_DEPTH = 4;
  localparam [TAG_W-5:0] DEST_NONE = 3'd0;
  localparam [TAG_W-5:0] DEST_V = 3'd1;
  localparam [TAG_W-5:0] DEST_T = 3'd2;
  localparam [TAG_W-5:0] DEST_U = 3'd3;
  localparam [TAG_W-5:0] DEST_X = 3'd4;
  localparam [TAG_W-5:0] DEST_D = 3'd5;
  localparam [TAG_W-5:0] DEST_OUT = 3'd6;
  localparam [TAG_W-5:0] DEST_SUM = 3'd7;

  localparam [4:0] L_IDLE = 5'd0;
  localparam [4:0] L_LOAD = 5'd1;
  localparam [4:0] L_POWER = 5'd3;
  localparam [4:0] L_CHAIN = 5'd4;
  localparam [4:0] L_BRANCH = 5'd5;
  localparam [4:0] L_DRAIN = 5'd6;
  localparam [4:0] L_WRITE = 5'd9;
  localparam [4:0] L_SCALE = 5'd10;
  localparam [4:0] L_SCALE_WAIT = 5'd11;
  localparam [4:0] L_ROUND = 5'd12;
  localparam [4:0] L_GAIN = 5'd13;
  localparam [4:0] L_GAIN_WAIT = 5'd14;
  localparam [4:0] L_FINISH = 5'd15;
  localparam [4:0] L_STORE = 5'd16;
  localparam [4:0] L_STREAM = 5'd17;
  localparam [4:0] L_SUM_WAIT = 5'd18;
  localparam [4:0] L_RESULT = 5'd19;

  localparam signed [WIDE_W-1:0] SAMPLE_MAX = 48'sd8388607;
  localparam signed [WIDE_W-1:0] SAMPLE_MIN = -48'sd8388608;

  // ===========================================================================
  // Job registers
  // ===========================================================================
  reg  [         4:0] state_reg;
  reg  [         1:0] kind_reg;
  reg  [         3:0] channel_reg;
  reg  [        15:0] base_reg;
  reg  [        23:0] frac_reg;
  reg  [        25:0] scale_reg;
  reg  [        15:0] gain_reg;
  reg  [        15:0] last_emit_reg;

  wire                is_direct = kind_reg == `RDN_ASRC_JOB_DIRECT;
  wire                is_spread = kind_reg == `RDN_ASRC_JOB_SPREAD;
  wire                is_emit = kind_reg == `RDN_ASRC_JOB_EMIT;
  wire                is_half = kind_reg == `RDN_ASRC_JOB_HALF;

  // ===========================================================================
  // Working registers
  // ===========================================================================
  reg  [  DATA_W-1:0] tap_reg                                      [0:TAPS-1];
  // sixteen entries, so that every four-bit index stays inside
  reg  [  DATA_W-1:0] value_reg                                    [    0:15];
  reg  [  WIDE_W-1:0] t_reg;
  reg  [SAMPLE_W-1:0] y_reg;
  reg  [    TAPS-1:0] bad_reg;
  reg  [    TAPS-1:0] fresh_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // the copied phase is shifted left by six, out of its top bits
  reg  [  DATA_W-1:0] mid_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                 mid_bad_reg;
  reg                 sum_bad_reg;

  // loop counters: issue, returned, outer and inner
  reg  [         6:0] issue_reg;
  reg  [         6:0] returned_reg;
  reg  [         3:0] outer_reg;
  reg  [         3:0] inner_reg;
  reg  [         3:0] step_reg;
  reg  [         2:0] inflight_reg;
  reg                 stream_reg;
  reg                 rd_pending_reg;
  reg                 rd_half_reg;
  reg  [         6:0] rd_tap_reg;
  reg                 err_pending_reg;
  reg                 check_reg;
  reg  [         6:0] check_tap_reg;
  reg  [         7:0] check_entry_reg;
  reg  [         7:0] rd_entry_reg;
  reg  [  COEF_W-1:0] check_coef_reg;

  // read word held for its decode, and the first corrected tap of the job
  reg  [ ENTRY_W-1:0] read_reg;
  reg                 fix_reg;
  reg                 fix_half_reg;
  reg  [         7:0] fix_entry_reg;
  reg  [ CHECK_W-1:0] fix_synd_reg;

  // chained steps: the Horner steps of the direct form and the powers of
  // the spread each take the previous result straight from the accumulator
  reg  [   TAG_W-1:0] chain_tag_reg;
  reg  [         2:0] chain_left_reg;

  // ===========================================================================
  // Tap addresses
  // ===========================================================================
  // Direct and spread taps are base - 5 + i in the sample buffer, and the
  // emission reads the two sums of base. The half-band taps run back from
  // the base in the low half of the channel's half-band entries, and the
  // decimator's centre sits in the high half, 40 emissions back.
  localparam [5:0] TAP_OFFSET = 6'd59;

  wire [5:0] near_entry = base_reg[5:0] + TAP_OFFSET + {2'd0, issue_reg[3:0]};
  wire [5:0] sum_entry = {base_reg[4:0], issue_reg[0]};
  wire [6:0] back_entry = base_reg[6:0] - issue_reg;
  wire [6:0] centre_entry = base_reg[6:0] - {1'b0, HB_CENTRE[5:0]};
  wire [7:0] stream_entry = (issue_reg == HB_TAPS) ? {1'b1, centre_entry} : {1'b0, back_entry};
  wire [7:0] read_entry = stream_reg ? stream_entry : {2'd0, is_emit ? sum_entry : near_entry};

  wire [6:0] load_count = stream_reg ? (is_emit ? HB_TAPS + 7'd1 : HB_TAPS) :
      is_emit ? 7'd2 : TAPS[6:0];

  // ===========================================================================
  // Tap repairs
  // ===========================================================================
  // Taps of the direct output, the half-band and the decimator that need a
  // write-back (logged and marked, or corrected) wait in a small queue.
  // Reads stop while it holds one, so at most the reads already in flight
  // join it.
  reg [DATA_W-1:0] fix_value_reg[0:FIX_DEPTH-1];
  reg [7:0] fix_where_reg[0:FIX_DEPTH-1];
  reg [FIX_DEPTH-1:0] fix_bad_reg;
  reg [FIX_DEPTH-1:0] fix_logged_reg;
  reg [1:0] fix_head_reg;
  reg [1:0] fix_tail_reg;
  reg [2:0] fix_count_reg;

  wire fix_empty = fix_count_reg == 3'd0;
  wire fix_bad = fix_bad_reg[fix_head_reg];
  wire fix_log = !fix_empty && fix_bad && !fix_logged_reg[fix_head_reg];

  // Reads also wait for a half-band write still held in its register, so
  // that no read overtakes it (the stream reads the entry that L_STORE has
  // just written, and a repaired entry can be read again).
  reg half_hold_reg;

  wire reading = (state_reg != L_IDLE) && (issue_reg < load_count) && fix_empty && !half_hold_reg;

  assign rd_req   = reading && !stream_reg;
  assign rd_addr  = {channel_reg, read_entry[5:0]};
  assign hrd_req  = reading && stream_reg;
  assign hrd_addr = {channel_reg, read_entry};

  wire read_gnt = stream_reg ? hrd_gnt : rd_gnt;

  // ===========================================================================
  // Spread window
  // ===========================================================================
  // The window of every tap is registered from the base and the last
  // emission, which hold for the whole job, to keep the subtractions off the
  // write request and the error log. A spread writes many cycles after its
  // start, so the register is settled by then.
  wire [TAPS-1:0] in_window;
  reg [TAPS-1:0] window_reg;

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_window
      localparam [15:0] OFFSET = tap - 5;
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

  // ===========================================================================
  // Buffer writes
  // ===========================================================================
  // One write at a time, to either buffer: the repair queue first, then the
  // spread and emission writes of L_WRITE, the emitted sums of L_STORE and
  // the half-band results of L_RESULT.
  wire [5:0] spread_entry = base_reg[5:0] + TAP_OFFSET + {2'd0, inner_reg};
  wire spread_write = is_spread && window_reg[inner_reg];
  wire [5:0] write_log_entry = is_emit ? {base_reg[4:0], inner_reg[0]} : spread_entry;

  // the spread logs a failed tap, and the emission a failed sum, before the
  // write that marks or clears it
  wire write_log = (state_reg == L_WRITE) && (is_emit || spread_write) && fresh_reg[inner_reg];

  reg write_req;
  reg write_half;
  reg [7:0] write_entry;
  reg [DATA_W-1:0] write_value;
  reg write_mark;

  always @* begin
    write_req   = 1'b0;
    write_half  = 1'b0;
    write_entry = 8'd0;
    write_value = {DATA_W{1'b0}};
    write_mark  = 1'b0;
    if (!fix_empty) begin
      write_req   = !fix_log;
      write_half  = !is_direct;
      write_entry = fix_where_reg[fix_head_reg];
      write_value = fix_value_reg[fix_head_reg];
      write_mark  = fix_bad;
    end else begin
      case (state_reg)
        L_WRITE: begin
          write_req   = (spread_write || is_emit) && !write_log;
          write_entry = {2'd0, is_emit ? {base_reg[4:0], inner_reg[0]} : spread_entry};
          write_value = is_emit ? {DATA_W{1'b0}} : tap_reg[inner_reg];
          write_mark  = !is_emit && bad_reg[inner_reg];
        end
        L_STORE: begin
          write_req   = 1'b1;
          write_half  = 1'b1;
          write_entry = {inner_reg[0], base_reg[6:0]};
          write_value = value_reg[inner_reg];
          write_mark  = bad_reg[inner_reg];
        end
        L_RESULT: begin
          write_req   = 1'b1;
          write_entry = {2'd0, base_reg[4:0], inner_reg[0]};
          write_value = inner_reg[0] ? {mid_reg[DATA_W-7:0], 6'd0} : t_reg[DATA_W-1:0];
          write_mark  = inner_reg[0] ? mid_bad_reg : sum_bad_reg;
        end
        default: begin
          write_req = 1'b0;
        end
      endcase
    end
  end

  wire [CHECK_W-1:0] write_check;

  rdn_secded7_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (write_value),
      .check(write_check)
  );

  wire [ENTRY_W-1:0] write_word = {
    write_check ^ (write_mark ? BAD_MASK : {CHECK_W{1'b0}}), write_value
  };
  // Half-band writes are registered after the encoder, because the encoder
  // and the bank arbiter do not fit in one cycle. A write is taken while the
  // register is empty or drains in the same cycle. The job is not done
  // before the register is empty, so the processor (history, clearing) and
  // the other lane, which wait for the job, never see the old entry.
  reg [11:0] half_addr_reg;
  reg [ENTRY_W-1:0] half_word_reg;

  wire half_take = !half_hold_reg || hwr_gnt;
  wire write_gnt = write_half ? half_take : wr_gnt;
  wire write_done = write_req && write_gnt;
  wire half_load = write_done && write_half;

  always @(posedge clk) begin
    if (!rst_n) begin
      half_hold_reg <= 1'b0;
      half_addr_reg <= 12'd0;
      half_word_reg <= {ENTRY_W{1'b0}};
    end else begin
      if (half_load) begin
        half_hold_reg <= 1'b1;
        half_addr_reg <= {channel_reg, write_entry};
        half_word_reg <= write_word;
      end else if (hwr_gnt) begin
        half_hold_reg <= 1'b0;
      end
    end
  end

  assign wr_req   = write_req && !write_half;
  assign wr_addr  = {channel_reg, write_entry[5:0]};
  assign wr_data  = write_word;
  assign hwr_req  = half_hold_reg;
  assign hwr_addr = half_addr_reg;
  assign hwr_data = half_word_reg;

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

  wire read_fresh = read_double && (read_synd != BAD_MASK);

  // a decoded tap of these jobs is repaired through the queue
  wire check_repair = check_reg && (read_fresh || read_single) &&
      (is_direct || is_half || (is_emit && stream_reg));

  // ===========================================================================
  // Coefficient tables
  // ===========================================================================
  wire [2:0] coef_branch = is_direct ? outer_reg[2:0] : inner_reg[2:0];
  wire [3:0] coef_tap = is_direct ? inner_reg : outer_reg;
  wire [COEF_W-1:0] coef;

  rdn_asrc_coef u_coef (
      .branch(coef_branch),
      .piece (LAST_TAP - coef_tap),
      .coef  (coef)
  );

  // half-band tap j uses G[min(j, 79 - j)], and the decimator's centre 2^26
  localparam [6:0] HB_LAST = HB_TAPS - 7'd1;
  wire [5:0] mirror_tap = HB_LAST[5:0] - rd_tap_reg[5:0];
  wire [5:0] hb_index = (rd_tap_reg < HB_CENTRE) ? rd_tap_reg[5:0] : mirror_tap[5:0];
  wire [COEF_W-1:0] hb_coef;

  rdn_asrc_hb_coef u_hb_coef (
      .index(hb_index),
      .coef (hb_coef)
  );

  // ===========================================================================
  // Operation select
  // ===========================================================================
  // MAC results, declared ahead of the chained steps that read them
  wire res_valid;
  wire [TAG_W-1:0] res_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  // the lowest bits are below every result field
  wire [ACC_W-1:0] acc;
  /* verilator lint_on UNUSEDSIGNAL */

  reg op_valid;
  reg op_load;
  reg [DATA_W-1:0] op_a;
  reg [COEF_W-1:0] op_b;
  reg [DATA_W-1:0] op_preload;
  reg [TAG_W-1:0] op_tag;

  wire [DATA_W-1:0] y_wide = {{(DATA_W - SAMPLE_W) {y_reg[SAMPLE_W-1]}}, y_reg};

  // a branch product waits for its tap to arrive from the buffer
  wire tap_ready = is_direct ? ((outer_reg != 4'd0) || (returned_reg > {3'd0, inner_reg})) :
      (returned_reg > {3'd0, outer_reg});
  wire chain_hit = res_valid && (res_tag == chain_tag_reg);
  wire chain_issue = (state_reg == L_CHAIN) && chain_hit && (chain_left_reg != 3'd0);
  wire [DATA_W-1:0] chain_value = acc[63:24];
  wire branch_last = is_direct ? (inner_reg == LAST_TAP) : (inner_reg == LAST_BRANCH);
  wire stream_last = check_tap_reg == load_count - 7'd1;

  always @* begin
    op_valid   = 1'b0;
    op_load    = 1'b0;
    op_a       = {DATA_W{1'b0}};
    op_b       = {COEF_W{1'b0}};
    op_preload = {DATA_W{1'b0}};
    op_tag     = {DEST_NONE, 4'd0};
    if (stream_reg && check_reg) begin
      // half-band and decimator taps go straight from the decoder
      op_valid = 1'b1;
      op_load  = check_tap_reg == 7'd0;
      op_a     = read_double ? {DATA_W{1'b0}} : read_value;
      op_b     = check_coef_reg;
      op_tag   = stream_last ? {DEST_SUM, 4'd0} : {DEST_NONE, 4'd0};
    end else begin
      case (state_reg)
        L_POWER: begin
          op_valid = 1'b1;
          op_load  = 1'b1;
          op_a     = value_reg[0];
          op_b     = {4'd0, frac_reg};
          op_tag   = {DEST_U, 4'd1};
        end
        L_CHAIN: begin
          op_valid   = chain_issue;
          op_load    = 1'b1;
          op_a       = chain_value;
          op_b       = {4'd0, frac_reg};
          op_preload = is_direct ? value_reg[step_reg] : {DATA_W{1'b0}};
          op_tag     = is_direct ? {DEST_T, 4'd0} : {DEST_U, step_reg};
        end
        L_BRANCH: begin
          op_valid = tap_ready;
          op_b     = coef;
          op_load  = inner_reg == 4'd0;
          if (is_direct) begin
            op_a   = tap_reg[inner_reg];
            op_tag = branch_last ? {DEST_V, outer_reg} : {DEST_NONE, 4'd0};
          end else begin
            op_a       = value_reg[inner_reg];
            op_preload = tap_reg[outer_reg];
            op_tag     = branch_last ? {DEST_X, outer_reg} : {DEST_NONE, 4'd0};
          end
        end
        L_SCALE: begin
          op_valid = 1'b1;
          op_load  = 1'b1;
          op_a     = tap_reg[inner_reg];
          op_b     = {2'd0, scale_reg};
          op_tag   = {DEST_D, 3'd0, inner_reg[0]};
        end
        L_GAIN: begin
          op_valid = 1'b1;
          op_load  = 1'b1;
          op_a     = y_wide;
          op_b     = {12'd0, gain_reg};
          op_tag   = {DEST_OUT, 4'd0};
        end
        default: begin
          op_valid = 1'b0;
        end
      endcase
    end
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
  wire writes_done = fix_empty && !half_hold_reg;

  // ===========================================================================
  // Rounding to a sample
  // ===========================================================================
  wire [WIDE_W-1:0] rounded = $signed(t_reg + 48'd32) >>> 6;
  wire [SAMPLE_W-1:0] saturated = ($signed(
      rounded
  ) > SAMPLE_MAX) ? SAMPLE_MAX[SAMPLE_W-1:0] : ($signed(
      rounded
  ) < SAMPLE_MIN) ? SAMPLE_MIN[SAMPLE_W-1:0] : rounded[SAMPLE_W-1:0];

  wire muted = is_direct ? |bad_reg : sum_bad_reg;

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
      mid_reg         <= {DATA_W{1'b0}};
      mid_bad_reg     <= 1'b0;
      sum_bad_reg     <= 1'b0;
      issue_reg       <= 7'd0;
      returned_reg    <= 7'd0;
      outer_reg       <= 4'd0;
      inner_reg       <= 4'd0;
      step_reg        <= 4'd0;
      inflight_reg    <= 3'd0;
      stream_reg      <= 1'b0;
      rd_pending_reg  <= 1'b0;
      rd_half_reg     <= 1'b0;
      rd_tap_reg      <= 7'd0;
      rd_entry_reg    <= 8'd0;
      err_pending_reg <= 1'b0;
      check_reg       <= 1'b0;
      check_tap_reg   <= 7'd0;
      check_entry_reg <= 8'd0;
      check_coef_reg  <= {COEF_W{1'b0}};
      read_reg        <= {ENTRY_W{1'b0}};
      fix_reg         <= 1'b0;
      fix_half_reg    <= 1'b0;
      fix_entry_reg   <= 8'd0;
      fix_synd_reg    <= {CHECK_W{1'b0}};
      fix_bad_reg     <= {FIX_DEPTH{1'b0}};
      fix_logged_reg  <= {FIX_DEPTH{1'b0}};
      fix_head_reg    <= 2'd0;
      fix_tail_reg    <= 2'd0;
      fix_count_reg   <= 3'd0;
      chain_tag_reg   <= {TAG_W{1'b0}};
      chain_left_reg  <= 3'd0;
      done            <= 1'b0;
      done_channel    <= 4'd0;
      push_valid      <= 1'b0;
      push_channel    <= 4'd0;
      push_data       <= {SAMPLE_W{1'b0}};
      for (position = 0; position < TAPS; position = position + 1) begin
        tap_reg[position] <= {DATA_W{1'b0}};
      end
      for (position = 0; position < 16; position = position + 1) begin
        value_reg[position] <= {DATA_W{1'b0}};
      end
      for (position = 0; position < FIX_DEPTH; position = position + 1) begin
        fix_value_reg[position] <= {DATA_W{1'b0}};
        fix_where_reg[position] <= 8'd0;
      end
    end else begin
      done       <= 1'b0;
      push_valid <= 1'b0;

      // operations in flight
      case ({
        op_valid, res_valid
      })
        2'b10:   inflight_reg <= inflight_reg + 3'd1;
        2'b01:   inflight_reg <= inflight_reg - 3'd1;
        default: inflight_reg <= inflight_reg;
      endcase

      // Buffer reads return a cycle after their grant and are decoded from
      // a register a cycle later, to keep the decoder off the RAM output.
      rd_pending_reg  <= reading && read_gnt;
      rd_half_reg     <= stream_reg;
      rd_tap_reg      <= issue_reg;
      rd_entry_reg    <= read_entry;
      check_reg       <= rd_pending_reg;
      check_tap_reg   <= rd_tap_reg;
      check_entry_reg <= rd_entry_reg;
      check_coef_reg  <= (rd_tap_reg == HB_TAPS) ? COEF_HALF : hb_coef;
      if (rd_pending_reg) begin
        read_reg <= rd_half_reg ? hrd_data : rd_data;
      end
      if (check_reg) begin
        returned_reg <= returned_reg + 7'd1;
        if (stream_reg) begin
          if (read_double) begin
            sum_bad_reg <= 1'b1;
          end
          if (check_tap_reg == HB_MID) begin
            mid_reg     <= read_value;
            mid_bad_reg <= read_double;
          end
        end else begin
          tap_reg[check_tap_reg[3:0]]   <= read_value;
          bad_reg[check_tap_reg[3:0]]   <= read_double;
          fresh_reg[check_tap_reg[3:0]] <= read_fresh;
        end
        if (read_single && !fix_reg) begin
          fix_reg       <= 1'b1;
          fix_half_reg  <= stream_reg;
          fix_entry_reg <= check_entry_reg;
          fix_synd_reg  <= read_synd;
        end
      end
      if (reading && read_gnt) begin
        issue_reg <= issue_reg + 7'd1;
      end

      // repair queue: a failed tap is logged, then written back marked,
      // and a corrected one written back with new check bits
      if (check_repair) begin
        fix_value_reg[fix_tail_reg]  <= read_value;
        fix_where_reg[fix_tail_reg]  <= check_entry_reg;
        fix_bad_reg[fix_tail_reg]    <= read_fresh;
        fix_logged_reg[fix_tail_reg] <= 1'b0;
        fix_tail_reg                 <= fix_tail_reg + 2'd1;
      end
      if (fix_log && err_ready) begin
        fix_logged_reg[fix_head_reg] <= 1'b1;
      end
      if (!fix_empty && write_done) begin
        fix_head_reg <= fix_head_reg + 2'd1;
      end
      case ({
        check_repair, !fix_empty && write_done
      })
        2'b10:   fix_count_reg <= fix_count_reg + 3'd1;
        2'b01:   fix_count_reg <= fix_count_reg - 3'd1;
        default: fix_count_reg <= fix_count_reg;
      endcase

      // results by destination
      if (res_valid) begin
        case (res_tag[TAG_W-1:4])
          DEST_V:   value_reg[res_tag[3:0]] <= acc[63:24];
          DEST_U:   value_reg[res_tag[3:0]] <= acc[63:24];
          DEST_X:   tap_reg[res_tag[3:0]] <= acc[63:24];
          DEST_T:   t_reg <= {{(WIDE_W - DATA_W) {acc[63]}}, acc[63:24]};
          DEST_D:   value_reg[{3'd0, res_tag[0]}] <= acc[62:23];
          DEST_SUM: begin
            if (is_half) begin
              t_reg <= {{(WIDE_W - DATA_W) {acc[59]}}, acc[59:20]};
            end else begin
              t_reg <= {{(WIDE_W - DATA_W) {acc[66]}}, acc[66:27]};
            end
          end
          DEST_OUT: push_data <= acc[38:15];
          default:  t_reg <= t_reg;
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
            issue_reg     <= 7'd0;
            returned_reg  <= 7'd0;
            bad_reg       <= {TAPS{1'b0}};
            fresh_reg     <= {TAPS{1'b0}};
            sum_bad_reg   <= 1'b0;
            mid_bad_reg   <= 1'b0;
            fix_reg       <= 1'b0;
            outer_reg     <= 4'd0;
            inner_reg     <= 4'd0;
            stream_reg    <= job_kind == `RDN_ASRC_JOB_HALF;
            case (job_kind)
              `RDN_ASRC_JOB_DIRECT: state_reg <= L_BRANCH;
              `RDN_ASRC_JOB_SPREAD: state_reg <= L_POWER;
              `RDN_ASRC_JOB_HALF:   state_reg <= L_STREAM;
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
          chain_tag_reg  <= {DEST_U, 4'd1};
          chain_left_reg <= 3'd4;
          step_reg       <= 4'd2;
          state_reg      <= L_CHAIN;
        end

        L_CHAIN: begin
          if (chain_hit) begin
            if (chain_left_reg == 3'd0) begin
              state_reg <= is_direct ? L_ROUND : L_BRANCH;
            end else begin
              chain_tag_reg  <= op_tag;
              chain_left_reg <= chain_left_reg - 3'd1;
              step_reg       <= is_direct ? step_reg - 4'd1 : step_reg + 4'd1;
            end
          end
        end

        // 72 branch products, streamed as the taps arrive
        L_BRANCH: begin
          if (tap_ready) begin
            if (branch_last) begin
              inner_reg <= 4'd0;
              if (outer_reg == (is_direct ? LAST_BRANCH : LAST_TAP)) begin
                if (is_direct) begin
                  // Horner from branch 4 down, on the last branch result
                  chain_tag_reg  <= {DEST_V, LAST_BRANCH};
                  chain_left_reg <= 3'd5;
                  step_reg       <= 4'd4;
                  state_reg      <= L_CHAIN;
                end else begin
                  state_reg <= L_DRAIN;
                end
              end else begin
                outer_reg <= outer_reg + 4'd1;
              end
            end else begin
              inner_reg <= inner_reg + 4'd1;
            end
          end
        end

        L_DRAIN: begin
          if (drained) begin
            inner_reg <= 4'd0;
            state_reg <= L_WRITE;
          end
        end

        // spread results back, or the two emitted sums cleared
        L_WRITE: begin
          if (write_log) begin
            if (err_ready) begin
              fresh_reg[inner_reg] <= 1'b0;
            end
          end else if (!write_req || write_gnt) begin
            if (is_emit) begin
              if (inner_reg[0]) begin
                inner_reg <= 4'd0;
                state_reg <= L_SCALE;
              end else begin
                inner_reg <= 4'd1;
              end
            end else if (inner_reg == LAST_TAP) begin
              err_pending_reg <= fix_reg;
              state_reg       <= L_FINISH;
            end else begin
              inner_reg <= inner_reg + 4'd1;
            end
          end
        end

        // both sums scaled by the step, at twice the output rate
        L_SCALE: begin
          if (inner_reg[0]) begin
            inner_reg <= 4'd0;
            state_reg <= L_SCALE_WAIT;
          end else begin
            inner_reg <= 4'd1;
          end
        end

        L_SCALE_WAIT: begin
          if (drained) begin
            state_reg <= L_STORE;
          end
        end

        // emitted sums into the decimator history, then the decimator
        L_STORE: begin
          if (write_gnt) begin
            if (inner_reg[0]) begin
              inner_reg    <= 4'd0;
              issue_reg    <= 7'd0;
              returned_reg <= 7'd0;
              stream_reg   <= 1'b1;
              state_reg    <= L_STREAM;
            end else begin
              inner_reg <= 4'd1;
            end
          end
        end

        L_STREAM: begin
          if (returned_reg == load_count) begin
            state_reg <= L_SUM_WAIT;
          end
        end

        L_SUM_WAIT: begin
          if (drained && writes_done) begin
            stream_reg <= 1'b0;
            state_reg  <= is_half ? L_RESULT : L_ROUND;
          end
        end

        // computed and copied samples of the doubled rate
        L_RESULT: begin
          if (write_gnt) begin
            if (inner_reg[0]) begin
              err_pending_reg <= fix_reg;
              state_reg       <= L_FINISH;
            end else begin
              inner_reg <= 4'd1;
            end
          end
        end

        L_ROUND: begin
          y_reg     <= muted ? {SAMPLE_W{1'b0}} : saturated;
          state_reg <= L_GAIN;
        end

        L_GAIN: begin
          state_reg <= L_GAIN_WAIT;
        end

        L_GAIN_WAIT: begin
          if (res_valid) begin
            push_valid      <= 1'b1;
            push_channel    <= channel_reg;
            err_pending_reg <= fix_reg;
            state_reg       <= L_FINISH;
          end
        end

        L_FINISH: begin
          if (writes_done && (!err_pending_reg || err_ready)) begin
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

  // error of the job: failed taps as they are written back, and the first
  // corrected tap once at the end
  wire finish_log = (state_reg == L_FINISH) && writes_done && err_pending_reg;

  assign idle = state_reg == L_IDLE;
  assign err_valid = fix_log || write_log || finish_log;
  assign err_corr = finish_log && !fix_log && !write_log;
  assign err_half = fix_log ? !is_direct : write_log ? 1'b0 : fix_half_reg;
  assign err_synd = fix_synd_reg;
  assign err_addr = {
    channel_reg,
    fix_log ? fix_where_reg[fix_head_reg] : write_log ? {2'd0, write_log_entry} : fix_entry_reg
  };

endmodule
