// =============================================================================
// rdn_fetch_align.v : fetch buffer, bundle aligner and loop engine
// =============================================================================

`include "rdn_defs.vh"

module rdn_fetch_align (
    input clk,
    input rst_n,

    // restart at a new bundle
    input                      flush,
    input [              29:0] flush_word,
    input                      flush_state_load,
    input [`RDN_LOOP_ST_W-1:0] flush_state,
    input                      kill,
    input                      enable,

    // packet from F2
    input          wr_valid,
    input  [ 26:0] wr_packet,
    input  [255:0] wr_data,
    input  [  1:0] wr_fault,
    input          wr_pred_valid,
    input  [  2:0] wr_pred_offset,
    input  [ 29:0] wr_pred_target,
    input  [  4:0] wr_pred_index,
    input          wr_pred_extra,
    output [  3:0] free_slots,

    // loop state seen by the F1 loop-end predictor
    output [`RDN_LOOP_ST_W-1:0] loop_state,
    output [               1:0] loop_small,

    // packet stream off the bundle path
    output        resteer_valid,
    output [29:0] resteer_word,
    output        btb_drop_valid,
    output [ 4:0] btb_drop_index,
    output        btb_trim_valid,
    output [ 4:0] btb_trim_index,

    // bundles to decode
    output                      fd_valid,
    input                       fd_ready,
    output [              31:0] fd_pc,
    output [             127:0] fd_syl,
    output [               2:0] fd_count,
    output                      fd_nostop,
    output [               1:0] fd_fault,
    output [              31:0] fd_next_pc,
    output                      fd_pred_taken,
    output [`RDN_LOOP_ST_W-1:0] fd_loop_state
);

  `include "rdn_loop_func.vh"

  localparam SLOTS = 8;
  localparam PTR_W = 4;
  localparam SLOT_W = 3;
  localparam PKT_W = 256;
  localparam SYL_W = 32;
  localparam BUNDLE_MAX = 4;
  localparam WORD_W = 30;
  localparam PACKET_W = 27;

  // ===========================================================================
  // Fetch buffer
  // ===========================================================================
  reg  [         PKT_W-1:0] slot_data_reg       [0:SLOTS-1];
  reg  [      PACKET_W-1:0] slot_packet_reg     [0:SLOTS-1];
  reg  [               1:0] slot_fault_reg      [0:SLOTS-1];
  reg  [         SLOTS-1:0] slot_seq_reg;
  reg  [         SLOTS-1:0] slot_pred_valid_reg;
  reg  [               2:0] slot_pred_offset_reg[0:SLOTS-1];
  reg  [        WORD_W-1:0] slot_pred_target_reg[0:SLOTS-1];
  reg  [               4:0] slot_pred_index_reg [0:SLOTS-1];
  reg  [         SLOTS-1:0] slot_pred_extra_reg;

  reg  [         PTR_W-1:0] wr_ptr_reg;
  reg  [         PTR_W-1:0] cur_ptr_reg;
  reg                       last_valid_reg;
  reg  [      PACKET_W-1:0] last_packet_reg;

  // aligner and loops
  reg  [        WORD_W-1:0] align_word_reg;
  reg  [`RDN_LOOP_ST_W-1:0] loop_state_reg;
  reg  [               1:0] pin_valid_reg;
  reg  [         PTR_W-1:0] pin_ptr_reg         [      0:1];
  reg                       halt_reg;
  reg                       skip_reg;
  reg                       left_pred_valid_reg;
  reg  [               4:0] left_pred_index_reg;

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  // The oldest pinned loop start holds the tail, so its packets stay put.
  wire [         PTR_W-1:0] pin_dist0;
  wire [         PTR_W-1:0] pin_dist1;
  wire [         PTR_W-1:0] tail_ptr;
  wire [         PTR_W-1:0] used;
  wire [         PTR_W-1:0] ahead;

  assign pin_dist0 = cur_ptr_reg - pin_ptr_reg[0];
  assign pin_dist1 = cur_ptr_reg - pin_ptr_reg[1];
  assign tail_ptr   = (pin_valid_reg[0] && (!pin_valid_reg[1] || (pin_dist0 >= pin_dist1))) ?
                      pin_ptr_reg[0] : pin_valid_reg[1] ? pin_ptr_reg[1] : cur_ptr_reg;
  assign used = wr_ptr_reg - tail_ptr;
  assign free_slots = SLOTS[PTR_W-1:0] - used;
  assign ahead = wr_ptr_reg - cur_ptr_reg;

  // ===========================================================================
  // Bundle window
  // ===========================================================================
  wire    [          SLOT_W-1:0] cur_slot;
  wire    [          SLOT_W-1:0] next_slot;
  wire                           cur_ok;
  wire                           next_ok;
  wire                           cur_match;
  wire    [                 2:0] offset;
  wire    [         2*PKT_W-1:0] window;
  wire    [                 3:0] room;
  reg     [      BUNDLE_MAX-1:0] stop;
  reg     [SYL_W*BUNDLE_MAX-1:0] syllables;
  reg     [                 3:0] lane_pos;
  integer                        lane;

  assign cur_slot  = cur_ptr_reg[SLOT_W-1:0];
  assign next_slot = cur_slot + 1'b1;
  assign cur_ok    = ahead != {PTR_W{1'b0}};
  assign next_ok   = ahead >= 4'd2;
  assign cur_match = slot_packet_reg[cur_slot] == align_word_reg[WORD_W-1:3];
  assign offset    = align_word_reg[2:0];
  assign window    = {slot_data_reg[next_slot], slot_data_reg[cur_slot]};
  assign room      = 4'd8 - {1'b0, offset};

  // Stop bits past the packet end count only once the next packet is in.
  always @(*) begin
    for (lane = 0; lane < BUNDLE_MAX; lane = lane + 1) begin
      lane_pos = {1'b0, offset} + lane[3:0];
      syllables[lane*SYL_W+:SYL_W] = window[{lane_pos, 5'd0}+:SYL_W];
      stop[lane] = (!lane_pos[3] || next_ok) ? syllables[lane*SYL_W+`RDN_SYL_STOP] : 1'b0;
    end
  end

  // ===========================================================================
  // Bundle length and faults
  // ===========================================================================
  wire [2:0] stop_count;
  wire       cur_fault;
  wire [2:0] count;
  wire       straddle;
  wire [1:0] bundle_fault;
  wire       align_live;
  wire       ready_to_emit;
  wire       straddle_bad;
  wire       mismatch;
  wire       fire;
  wire       skip_now;

  assign stop_count = stop[0] ? 3'd1 : stop[1] ? 3'd2 : stop[2] ? 3'd3 : 3'd4;
  assign cur_fault = slot_fault_reg[cur_slot] != `RDN_FILL_GOOD;

  // A bundle that starts in a failed fill is given one syllable, because its
  // stop bits are not to be trusted.
  assign count = cur_fault ? 3'd1 : stop_count;
  assign straddle = !cur_fault && ({1'b0, stop_count} > room);
  assign bundle_fault  = cur_fault ? slot_fault_reg[cur_slot] :
                         straddle ? slot_fault_reg[next_slot] : `RDN_FILL_GOOD;

  assign align_live = cur_ok && !halt_reg && !skip_reg;
  assign ready_to_emit = align_live && cur_match && (!straddle || (next_ok && slot_seq_reg[next_slot]));
  assign straddle_bad = align_live && cur_match && straddle && next_ok && !slot_seq_reg[next_slot];
  assign mismatch = align_live && !cur_match;
  assign skip_now = skip_reg && cur_ok && !halt_reg;

  assign fd_valid = ready_to_emit && enable && !kill;
  assign fire = fd_valid && fd_ready;

  // Syllables past the end of the bundle read as zero.
  wire [SYL_W*BUNDLE_MAX-1:0] syllable_mask;

  assign syllable_mask = {
    {SYL_W{count > 3'd3}}, {SYL_W{count > 3'd2}}, {SYL_W{count > 3'd1}}, {SYL_W{1'b1}}
  };

  // ===========================================================================
  // Next bundle address
  // ===========================================================================
  wire [         WORD_W-1:0] seq_word;
  wire                       pred_hit;
  wire [`RDN_LOOP_ST_W+32:0] rule;
  wire                       back_edge;
  /* verilator lint_off UNUSEDSIGNAL */
  // bundles are word aligned, so address bits 1:0 are not used
  wire [               31:0] rule_pc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ `RDN_LOOP_ST_W-1:0] rule_state;
  wire                       back_edge0;
  wire                       back_loop;
  wire [         WORD_W-1:0] next_word;
  wire [ `RDN_LOOP_ST_W-1:0] next_state;

  assign seq_word = align_word_reg + {{(WORD_W - 3) {1'b0}}, count};
  assign pred_hit   = slot_pred_valid_reg[cur_slot] && (slot_pred_offset_reg[cur_slot] == offset) &&
                      !cur_fault;
  assign rule = rdn_loop_step(loop_state_reg, {seq_word, 2'b00});
  assign back_edge = rule[`RDN_LOOP_ST_W+32];
  assign rule_pc = rule[`RDN_LOOP_ST_W+31:`RDN_LOOP_ST_W];
  assign rule_state = rule[`RDN_LOOP_ST_W-1:0];

  // which loop branched back, for the replay pin
  assign back_edge0 = (loop_state_reg[`RDN_LOOP_LC0] != 32'd0) &&
                      (loop_state_reg[`RDN_LOOP_LC0] != 32'd1) &&
                      ({seq_word, 2'b00} == loop_state_reg[`RDN_LOOP_LE0]);
  assign back_loop = !back_edge0;

  assign next_word = pred_hit ? slot_pred_target_reg[cur_slot] : rule_pc[31:2];
  assign next_state = pred_hit ? loop_state_reg : rule_state;

  // ===========================================================================
  // Next slot
  // ===========================================================================
  wire [      3:0] offset_sum;
  wire             wrap;
  wire [PTR_W-1:0] last_ptr;
  reg  [PTR_W-1:0] next_cur;
  reg              next_skip;
  wire [      1:0] capture;

  assign offset_sum = {1'b0, offset} + {1'b0, count};
  assign wrap       = offset_sum > 4'd7;
  assign last_ptr   = cur_ptr_reg + {{(PTR_W - 1) {1'b0}}, straddle};

  // A predicted branch late in a packet also fetched the next packet, which
  // is stepped over when the branch did not reach into it.
  always @(*) begin
    next_skip = 1'b0;
    if (pred_hit) begin
      if (slot_pred_extra_reg[cur_slot] && !straddle && !next_ok) begin
        next_cur  = cur_ptr_reg + 4'd1;
        next_skip = 1'b1;
      end else if (slot_pred_extra_reg[cur_slot]) begin
        next_cur = cur_ptr_reg + 4'd2;
      end else begin
        next_cur = cur_ptr_reg + 4'd1;
      end
    end else if (back_edge && (capture[back_loop] || pin_valid_reg[back_loop])) begin
      next_cur = capture[back_loop] ? cur_ptr_reg : pin_ptr_reg[back_loop];
    end else if (back_edge) begin
      next_cur = last_ptr + 4'd1;
    end else begin
      next_cur = cur_ptr_reg + {{(PTR_W - 1) {1'b0}}, wrap};
    end
  end

  // ===========================================================================
  // Loop capture
  // ===========================================================================
  // A body of at most seven packets is pinned when its first bundle is
  // aligned, and replayed from the buffer while the loop runs.
  wire [      1:0] pin_next_valid;
  wire [PTR_W-1:0] pin_next_ptr   [0:1];
  wire [      1:0] pin_far;

  genvar loop_index;
  generate
    for (loop_index = 0; loop_index < 2; loop_index = loop_index + 1) begin : g_loop
      wire [  WORD_W-1:0] start_word;
      wire [  WORD_W-1:0] end_word;
      wire [        31:0] count_now;
      wire [        31:0] count_next;
      wire [PACKET_W-1:0] last_packet;
      wire [PACKET_W-1:0] span;

      assign start_word = loop_state_reg[loop_index*96+2+:WORD_W];
      assign end_word = loop_state_reg[loop_index*96+34+:WORD_W];
      assign count_now = loop_state_reg[loop_index*96+64+:32];
      assign count_next = next_state[loop_index*96+64+:32];
      assign last_packet = end_word[WORD_W-1:3] - {{(PACKET_W - 1) {1'b0}}, end_word[2:0] == 3'd0};
      assign span = last_packet - start_word[WORD_W-1:3];

      assign loop_small[loop_index] = span < SLOTS - 1;
      assign capture[loop_index] = (align_word_reg == start_word) &&
          (count_now != 32'd0) && loop_small[loop_index];
      assign pin_next_valid[loop_index] = (capture[loop_index] || pin_valid_reg[loop_index]) &&
          (count_next != 32'd0);
      assign pin_next_ptr[loop_index] = capture[loop_index] ? cur_ptr_reg : pin_ptr_reg[loop_index];
      assign pin_far[loop_index] = (next_cur - pin_next_ptr[loop_index]) >= SLOTS - 1;
    end
  endgenerate

  // ===========================================================================
  // Stale predictions
  // ===========================================================================
  wire leaving;
  wire left_stale;

  assign leaving = fire && (next_cur != cur_ptr_reg);
  assign left_stale = leaving && !pred_hit && slot_pred_valid_reg[cur_slot] &&
                      (slot_pred_offset_reg[cur_slot] > offset);

  assign resteer_valid = mismatch || straddle_bad;
  assign resteer_word = align_word_reg;
  assign btb_drop_valid = (mismatch && left_pred_valid_reg) ||
                          (straddle_bad && slot_pred_valid_reg[cur_slot]);
  assign btb_drop_index = mismatch ? left_pred_index_reg : slot_pred_index_reg[cur_slot];
  assign btb_trim_valid = fire && pred_hit && slot_pred_extra_reg[cur_slot] && !straddle;
  assign btb_trim_index = slot_pred_index_reg[cur_slot];

  // ===========================================================================
  // Buffer write
  // ===========================================================================
  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg          <= {PTR_W{1'b0}};
      last_valid_reg      <= 1'b0;
      slot_seq_reg        <= {SLOTS{1'b0}};
      slot_pred_valid_reg <= {SLOTS{1'b0}};
      slot_pred_extra_reg <= {SLOTS{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) slot_fault_reg[slot] <= `RDN_FILL_GOOD;
    end else if (flush) begin
      wr_ptr_reg     <= {PTR_W{1'b0}};
      last_valid_reg <= 1'b0;
    end else if (wr_valid) begin
      slot_data_reg[wr_ptr_reg[SLOT_W-1:0]] <= wr_data;
      slot_packet_reg[wr_ptr_reg[SLOT_W-1:0]] <= wr_packet;
      slot_fault_reg[wr_ptr_reg[SLOT_W-1:0]] <= wr_fault;
      slot_seq_reg[wr_ptr_reg[SLOT_W-1:0]]         <= last_valid_reg &&
                                                      (wr_packet == last_packet_reg + 1'b1);
      slot_pred_valid_reg[wr_ptr_reg[SLOT_W-1:0]] <= wr_pred_valid;
      slot_pred_offset_reg[wr_ptr_reg[SLOT_W-1:0]] <= wr_pred_offset;
      slot_pred_target_reg[wr_ptr_reg[SLOT_W-1:0]] <= wr_pred_target;
      slot_pred_index_reg[wr_ptr_reg[SLOT_W-1:0]] <= wr_pred_index;
      slot_pred_extra_reg[wr_ptr_reg[SLOT_W-1:0]] <= wr_pred_extra;
      wr_ptr_reg <= wr_ptr_reg + 1'b1;
      last_valid_reg <= 1'b1;
      last_packet_reg <= wr_packet;
    end
  end

  // ===========================================================================
  // Aligner state
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      cur_ptr_reg         <= {PTR_W{1'b0}};
      align_word_reg      <= {WORD_W{1'b0}};
      loop_state_reg      <= {`RDN_LOOP_ST_W{1'b0}};
      pin_valid_reg       <= 2'b00;
      pin_ptr_reg[0]      <= {PTR_W{1'b0}};
      pin_ptr_reg[1]      <= {PTR_W{1'b0}};
      halt_reg            <= 1'b0;
      skip_reg            <= 1'b0;
      left_pred_valid_reg <= 1'b0;
      left_pred_index_reg <= 5'd0;
    end else if (flush) begin
      cur_ptr_reg    <= {PTR_W{1'b0}};
      align_word_reg <= flush_word;
      if (flush_state_load) loop_state_reg <= flush_state;
      pin_valid_reg       <= 2'b00;
      halt_reg            <= 1'b0;
      skip_reg            <= 1'b0;
      left_pred_valid_reg <= 1'b0;
    end else if (skip_now) begin
      cur_ptr_reg <= cur_ptr_reg + 1'b1;
      skip_reg    <= 1'b0;
    end else if (fire) begin
      cur_ptr_reg    <= next_cur;
      skip_reg       <= next_skip;
      align_word_reg <= next_word;
      loop_state_reg <= next_state;
      pin_valid_reg  <= pin_next_valid & ~pin_far;
      pin_ptr_reg[0] <= pin_next_ptr[0];
      pin_ptr_reg[1] <= pin_next_ptr[1];
      if (bundle_fault != `RDN_FILL_GOOD) halt_reg <= 1'b1;
      if (left_stale) begin
        left_pred_valid_reg <= 1'b1;
        left_pred_index_reg <= slot_pred_index_reg[cur_slot];
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign loop_state    = loop_state_reg;
  assign fd_pc         = {align_word_reg, 2'b00};
  assign fd_syl        = syllables & syllable_mask;
  assign fd_count      = count;
  assign fd_nostop     = !cur_fault && (stop == {BUNDLE_MAX{1'b0}});
  assign fd_fault      = bundle_fault;
  assign fd_next_pc    = {next_word, 2'b00};
  assign fd_pred_taken = pred_hit;
  assign fd_loop_state = loop_state_reg;

endmodule
