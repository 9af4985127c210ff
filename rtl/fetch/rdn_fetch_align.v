// =============================================================================
// rdn_fetch_align.v : fetch buffer, bundle aligner and loop engine
// =============================================================================

`include "rdn_defs.vh"

module rdn_fetch_align (
    input clk,
    input rst_n,

    // restart at a new bundle
    input                      flush,
    input                      flush_base,
    input [              29:0] flush_word,
    input                      flush_state_load,
    input [`RDN_LOOP_ST_W-1:0] flush_state,
    input                      ex_state_load,
    input [`RDN_LOOP_ST_W-1:0] ex_state,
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
    output                      fd_fault_next,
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

  // True when to is from plus one. The bits that differ must be the low
  // ones of from up to its first zero. A plain sum is built as a ripple
  // chain by synthesis, which is too slow on the back edge path.
  function packet_step;
    input [PACKET_W-1:0] from;
    input [PACKET_W-1:0] to;
    reg [PACKET_W-1:0] flip;
    begin
      flip        = from ^ to;
      packet_step = flip[0] && (flip[PACKET_W-1:1] == (flip[PACKET_W-2:0] & from[PACKET_W-2:0]));
    end
  endfunction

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
  reg  [               1:0] loop_small_reg;

  // The rotate takes the bundle offset one-hot from its own register, because
  // decoding it ahead of 128 mux selects set the decode timing.
  reg  [               7:0] offset_hot_reg;

  // window of the current and next slot
  reg  [       2*PKT_W-1:0] win_data_reg;
  reg  [      PACKET_W-1:0] win_packet_reg;
  reg  [               1:0] win_cur_fault_reg;
  reg  [               1:0] win_next_fault_reg;
  reg                       win_next_seq_reg;
  reg                       win_pred_valid_reg;
  reg  [               2:0] win_pred_offset_reg;
  reg  [        WORD_W-1:0] win_pred_target_reg;
  reg  [               4:0] win_pred_index_reg;
  reg                       win_pred_extra_reg;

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
  wire                           cur_ok;
  wire                           next_ok;
  wire                           cur_match;
  wire    [                 2:0] offset;
  wire    [         2*PKT_W-1:0] window;
  reg     [      BUNDLE_MAX-1:0] stop;
  reg     [SYL_W*BUNDLE_MAX-1:0] syllables;
  integer                        lane;
  integer                        start;
  reg                            tail_open;
  integer                        position;

  assign cur_ok    = ahead != {PTR_W{1'b0}};
  assign next_ok   = ahead >= 4'd2;
  assign cur_match = win_packet_reg == align_word_reg[WORD_W-1:3];
  assign offset    = align_word_reg[2:0];
  assign window    = win_data_reg;

  // Stop bits past the packet end are read before the next packet is in. A
  // bundle that reaches them then straddles and waits, so its count is not
  // used, and next_ok stays off the count path.
  always @(*) begin
    for (lane = 0; lane < BUNDLE_MAX; lane = lane + 1) begin
      syllables[lane*SYL_W+:SYL_W] = {SYL_W{1'b0}};
      for (start = 0; start < 8; start = start + 1) begin
        syllables[lane*SYL_W+:SYL_W] = syllables[lane*SYL_W+:SYL_W] |
            ({SYL_W{offset_hot_reg[start]}} & window[(start+lane)*SYL_W+:SYL_W]);
      end
      stop[lane] = syllables[lane*SYL_W+`RDN_SYL_STOP];
    end
  end

  // no stop bit from the bundle start to the packet end
  always @(*) begin
    tail_open = 1'b1;
    for (position = 5; position < 8; position = position + 1) begin
      if (({1'b0, offset} <= position[3:0]) && window[position*SYL_W+`RDN_SYL_STOP]) begin
        tail_open = 1'b0;
      end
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
  assign cur_fault = win_cur_fault_reg != `RDN_FILL_GOOD;

  // A bundle that starts in a failed fill is given one syllable, because its
  // stop bits are not to be trusted.
  assign count = cur_fault ? 3'd1 : stop_count;

  // Only a bundle that starts in the last three syllables can straddle, and
  // it does when its own packet holds no stop bit. This keeps the next
  // packet and the count off the fd_valid path.
  assign straddle = !cur_fault && (offset > 3'd4) && tail_open;
  assign bundle_fault  = cur_fault ? win_cur_fault_reg :
                         straddle ? win_next_fault_reg : `RDN_FILL_GOOD;

  assign align_live = cur_ok && !halt_reg && !skip_reg;
  assign ready_to_emit = align_live && cur_match && (!straddle || (next_ok && win_next_seq_reg));
  assign straddle_bad = align_live && cur_match && straddle && next_ok && !win_next_seq_reg;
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
  wire                       back_edge;
  /* verilator lint_off UNUSEDSIGNAL */
  // the back edge is found apart, and bundles are word aligned, so the flag
  // and address bits 1:0 of the rule are not used
  wire [`RDN_LOOP_ST_W+32:0] rule;
  wire [               31:0] rule_pc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ `RDN_LOOP_ST_W-1:0] rule_state;
  wire                       back_edge0;
  wire                       back_loop;
  wire [         WORD_W-1:0] next_word;
  wire [ `RDN_LOOP_ST_W-1:0] next_state;

  assign seq_word = align_word_reg + {{(WORD_W - 3) {1'b0}}, count};
  assign pred_hit = win_pred_valid_reg && (win_pred_offset_reg == offset) && !cur_fault;
  assign rule = rdn_loop_step(loop_state_reg, {seq_word, 2'b00});
  assign rule_pc = rule[`RDN_LOOP_ST_W+31:`RDN_LOOP_ST_W];
  assign rule_state = rule[`RDN_LOOP_ST_W-1:0];

  // The back edge steers the window read, so the loop end compare must not
  // wait for a 30-bit sum. The packet compares are made from the registers
  // alone and the count picks one. This must agree with the rule above.
  wire [PACKET_W-1:0] align_packet;
  wire [         3:0] offset_sum;
  wire [         1:0] end_hit;
  wire                back_edge1;

  assign align_packet = align_word_reg[WORD_W-1:3];
  assign offset_sum   = {1'b0, offset} + {1'b0, count};

  genvar end_index;
  generate
    for (end_index = 0; end_index < 2; end_index = end_index + 1) begin : g_end
      wire [WORD_W-1:0] end_word;
      wire              same_packet;
      wire              next_packet;

      assign end_word = loop_state_reg[end_index*96+34+:WORD_W];
      assign same_packet = end_word[WORD_W-1:3] == align_packet;
      assign next_packet = packet_step(align_packet, end_word[WORD_W-1:3]);
      assign end_hit[end_index] = (loop_state_reg[end_index*96+32+:2] == 2'b00) &&
          (end_word[2:0] == offset_sum[2:0]) && (offset_sum[3] ? next_packet : same_packet);
    end
  endgenerate

  assign back_edge0 = (loop_state_reg[`RDN_LOOP_LC0] != 32'd0) &&
                      (loop_state_reg[`RDN_LOOP_LC0] != 32'd1) && end_hit[0];
  assign back_edge1 = (loop_state_reg[`RDN_LOOP_LC1] != 32'd0) &&
                      (loop_state_reg[`RDN_LOOP_LC1] != 32'd1) && end_hit[1];
  assign back_edge = back_edge0 || back_edge1;
  assign back_loop = !back_edge0;

  assign next_word = pred_hit ? win_pred_target_reg : rule_pc[31:2];
  assign next_state = pred_hit ? loop_state_reg : rule_state;

  // ===========================================================================
  // Next slot
  // ===========================================================================
  wire             wrap;
  wire [PTR_W-1:0] last_ptr;
  reg  [PTR_W-1:0] next_cur;
  reg              next_skip;
  wire [      1:0] capture;

  assign wrap     = offset_sum[3];
  assign last_ptr = cur_ptr_reg + {{(PTR_W - 1) {1'b0}}, straddle};

  // A predicted branch late in a packet also fetched the next packet, which
  // is stepped over when the branch did not reach into it.
  always @(*) begin
    next_skip = 1'b0;
    if (pred_hit) begin
      if (win_pred_extra_reg && !straddle && !next_ok) begin
        next_cur  = cur_ptr_reg + 4'd1;
        next_skip = 1'b1;
      end else if (win_pred_extra_reg) begin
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
          (count_now != 32'd0) && loop_small_reg[loop_index];
      assign pin_next_valid[loop_index] = (capture[loop_index] || pin_valid_reg[loop_index]) &&
          (count_next != 32'd0);
      assign pin_next_ptr[loop_index] = capture[loop_index] ? cur_ptr_reg : pin_ptr_reg[loop_index];
      assign pin_far[loop_index] = (next_cur - pin_next_ptr[loop_index]) >= SLOTS - 1;
    end
  endgenerate

  // Loop start and end change only on a flush, and the buffer is empty in
  // the cycle after one, so the capture takes the size check a cycle late.
  always @(posedge clk) begin
    if (!rst_n) begin
      loop_small_reg <= 2'b00;
    end else begin
      loop_small_reg <= loop_small;
    end
  end

  // ===========================================================================
  // Stale predictions
  // ===========================================================================
  wire leaving;
  wire left_stale;

  assign leaving = fire && (next_cur != cur_ptr_reg);
  assign left_stale = leaving && !pred_hit && win_pred_valid_reg && (win_pred_offset_reg > offset);

  assign resteer_valid = mismatch || straddle_bad;
  assign resteer_word = align_word_reg;
  assign btb_drop_valid = (mismatch && left_pred_valid_reg) || (straddle_bad && win_pred_valid_reg);
  assign btb_drop_index = mismatch ? left_pred_index_reg : win_pred_index_reg;
  assign btb_trim_valid = fire && pred_hit && win_pred_extra_reg && !straddle;
  assign btb_trim_index = win_pred_index_reg;

  // ===========================================================================
  // Buffer write
  // ===========================================================================
  wire [SLOT_W-1:0] wr_slot;
  wire              wr_seq;

  assign wr_slot = wr_ptr_reg[SLOT_W-1:0];
  assign wr_seq  = last_valid_reg && (wr_packet == last_packet_reg + 1'b1);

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
      slot_data_reg[wr_slot]        <= wr_data;
      slot_packet_reg[wr_slot]      <= wr_packet;
      slot_fault_reg[wr_slot]       <= wr_fault;
      slot_seq_reg[wr_slot]         <= wr_seq;
      slot_pred_valid_reg[wr_slot]  <= wr_pred_valid;
      slot_pred_offset_reg[wr_slot] <= wr_pred_offset;
      slot_pred_target_reg[wr_slot] <= wr_pred_target;
      slot_pred_index_reg[wr_slot]  <= wr_pred_index;
      slot_pred_extra_reg[wr_slot]  <= wr_pred_extra;
      wr_ptr_reg                    <= wr_ptr_reg + 1'b1;
      last_valid_reg                <= 1'b1;
      last_packet_reg               <= wr_packet;
    end
  end

  // ===========================================================================
  // Aligner state
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      cur_ptr_reg         <= {PTR_W{1'b0}};
      align_word_reg      <= {WORD_W{1'b0}};
      offset_hot_reg      <= 8'd1;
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
      offset_hot_reg <= 8'd1 << flush_word[2:0];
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
      offset_hot_reg <= 8'd1 << next_word[2:0];
      pin_valid_reg  <= pin_next_valid & ~pin_far;
      pin_ptr_reg[0] <= pin_next_ptr[0];
      pin_ptr_reg[1] <= pin_next_ptr[1];
      if (bundle_fault != `RDN_FILL_GOOD) halt_reg <= 1'b1;
      if (left_stale) begin
        left_pred_valid_reg <= 1'b1;
        left_pred_index_reg <= win_pred_index_reg;
      end
    end
  end

  // ===========================================================================
  // Loop state
  // ===========================================================================
  // The EX1 redirect arrives late in the cycle, so it is the last choice. The
  // other flushes (WB redirect, run start, resteer) and the bundle taken by
  // decode are resolved ahead of it, and a bundle is taken only without a
  // kill, which always comes with a flush.
  reg  [`RDN_LOOP_ST_W-1:0] loop_state_base;
  wire                      fire_base;

  assign fire_base = ready_to_emit && enable && fd_ready;

  always @(*) begin
    loop_state_base = loop_state_reg;
    if (flush_base) begin
      if (flush_state_load) loop_state_base = flush_state;
    end else if (!skip_now && fire_base) begin
      loop_state_base = next_state;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) loop_state_reg <= {`RDN_LOOP_ST_W{1'b0}};
    else loop_state_reg <= ex_state_load ? ex_state : loop_state_base;
  end

  // ===========================================================================
  // Window load
  // ===========================================================================
  // The window is read at the pointer the aligner moves to, so no pointer
  // decode lies between the buffer and decode. A packet written this cycle
  // is taken from the write port.
  //
  // A kill or flush is left out of the slot choice to keep the EX1 redirect
  // off the read muxes. The window is then stale, but the buffer is empty
  // and each slot is written again before the aligner reads it.
  localparam PRED_W = 1 + 3 + WORD_W + 5 + 1;

  wire [   PKT_W-1:0] view_data     [0:SLOTS-1];
  wire [PACKET_W-1:0] view_packet   [0:SLOTS-1];
  wire [         1:0] view_fault    [0:SLOTS-1];
  wire [   SLOTS-1:0] view_seq;
  wire [  PRED_W-1:0] view_pred     [0:SLOTS-1];
  wire [  PRED_W-1:0] wr_pred;
  wire                take;
  wire [  SLOT_W-1:0] hold_slot;
  wire [  PRED_W-1:0] win_pred;

  assign wr_pred = {wr_pred_valid, wr_pred_offset, wr_pred_target, wr_pred_index, wr_pred_extra};

  // buffer as it stands after this cycle's write
  genvar view_index;
  generate
    for (view_index = 0; view_index < SLOTS; view_index = view_index + 1) begin : g_view
      localparam [SLOT_W-1:0] SLOT = view_index;
      wire written;

      assign written = wr_valid && (wr_slot == SLOT);
      assign view_data[view_index] = written ? wr_data : slot_data_reg[view_index];
      assign view_packet[view_index] = written ? wr_packet : slot_packet_reg[view_index];
      assign view_fault[view_index] = written ? wr_fault : slot_fault_reg[view_index];
      assign view_seq[view_index] = written ? wr_seq : slot_seq_reg[view_index];
      assign view_pred[view_index] = written ? wr_pred : {
        slot_pred_valid_reg[view_index],
        slot_pred_offset_reg[view_index],
        slot_pred_target_reg[view_index],
        slot_pred_index_reg[view_index],
        slot_pred_extra_reg[view_index]
      };
    end
  endgenerate

  // Slot the aligner moves to. Both candidates are read, and the take,
  // which waits for the decode stall, picks one at the end.
  wire [SLOT_W-1:0] take_slot;
  wire [SLOT_W-1:0] take_next_slot;
  wire [SLOT_W-1:0] hold_next_slot;
  wire [PRED_W-1:0] take_pred;
  wire [PRED_W-1:0] hold_pred;

  assign take           = ready_to_emit && enable && fd_ready;
  assign hold_slot      = cur_ptr_reg[SLOT_W-1:0] + {{(SLOT_W - 1) {1'b0}}, skip_now};
  assign hold_next_slot = hold_slot + 1'b1;
  assign take_slot      = next_cur[SLOT_W-1:0];
  assign take_next_slot = take_slot + 1'b1;
  assign take_pred      = view_pred[take_slot];
  assign hold_pred      = view_pred[hold_slot];
  assign win_pred       = take ? take_pred : hold_pred;

  always @(posedge clk) begin
    win_data_reg <= take ? {view_data[take_next_slot], view_data[take_slot]} :
        {view_data[hold_next_slot], view_data[hold_slot]};
    win_packet_reg <= take ? view_packet[take_slot] : view_packet[hold_slot];
    win_pred_offset_reg <= win_pred[PRED_W-2-:3];
    win_pred_target_reg <= win_pred[6+:WORD_W];
    win_pred_index_reg <= win_pred[1+:5];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      win_cur_fault_reg  <= `RDN_FILL_GOOD;
      win_next_fault_reg <= `RDN_FILL_GOOD;
      win_next_seq_reg   <= 1'b0;
      win_pred_valid_reg <= 1'b0;
      win_pred_extra_reg <= 1'b0;
    end else begin
      win_cur_fault_reg  <= take ? view_fault[take_slot] : view_fault[hold_slot];
      win_next_fault_reg <= take ? view_fault[take_next_slot] : view_fault[hold_next_slot];
      win_next_seq_reg   <= take ? view_seq[take_next_slot] : view_seq[hold_next_slot];
      win_pred_valid_reg <= win_pred[PRED_W-1];
      win_pred_extra_reg <= win_pred[0];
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
  assign fd_fault_next = !cur_fault;
  assign fd_next_pc    = {next_word, 2'b00};
  assign fd_pred_taken = pred_hit;
  assign fd_loop_state = loop_state_reg;

endmodule
