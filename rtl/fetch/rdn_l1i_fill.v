// =============================================================================
// rdn_l1i_fill.v : L1 requests, way claims, fills and repairs
// =============================================================================

`include "rdn_defs.vh"

module rdn_l1i_fill #(
    parameter SET_W = 7
) (
    input clk,
    input rst_n,

    // L2 requests and fills
    output         l1_req_valid,
    input          l1_req_ready,
    output [ 25:0] l1_req_addr,
    output [  1:0] l1_req_kind,
    input          l1_rsp_valid,
    input          l1_rsp_beat,
    input  [255:0] l1_rsp_data,
    input  [  1:0] l1_rsp_status,

    // F1 lookup
    input         lk_valid,
    input  [25:0] lk_line,
    input         lk_flush,
    output        fault_match,
    output [ 1:0] fault_status,

    // F2 result
    input                      f2_miss,
    input                      f2_check_err,
    input                      f2_tag_err,
    input                      f2_way,
    input [         SET_W-1:0] f2_set,
    input [              25:0] f2_line,
    input [2*(26-SET_W+8)-1:0] f2_word,
    input [               1:0] f2_set_valid,
    input [               1:0] f2_set_lock,
    input                      f2_set_lru,

    // commands
    input                      cmd_lock_req,
    input                      cmd_inv_all,
    input                      cmd_inv_line,
    input                      cmd_fill_match,
    input [               1:0] cmd_hit,
    input                      cmd_hit_way,
    input                      cmd_lock_hit,
    input [               1:0] cmd_lock_free,
    input [         SET_W-1:0] cmd_set,
    input [              25:0] cmd_line,
    input [2*(26-SET_W+8)-1:0] cmd_word,
    input [               1:0] cmd_set_valid,
    input [               1:0] cmd_set_lock,
    input                      cmd_set_lru,

    // tag writes of this cycle
    input                      tag_wr_en,
    input [         SET_W-1:0] tag_wr_set,
    input [2*(26-SET_W+8)-1:0] tag_wr_word,

    // way claim
    output                      claim_now,
    output                      claim_write,
    output [2*(26-SET_W+8)-1:0] claim_word,

    // request issued in this cycle
    output              issue,
    output              issue_lock,
    output              issue_way,
    output [ SET_W-1:0] issue_set,
    output [      25:0] issue_line,
    output [25-SET_W:0] issue_raw0,
    output [25-SET_W:0] issue_raw1,

    // fill state and beats
    output             pend_any,
    output             beat_write,
    output             beat_index,
    output [    255:0] beat_data,
    output             fill_active,
    output             fill_way,
    output [SET_W-1:0] fill_set,
    output [     25:0] fill_line,
    output             fill_complete,
    output             fill_good,
    output             fill_cancel,
    output             fill_lock
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam WAYS = 2;
  localparam LINE_W = 26;
  localparam TAG_W = LINE_W - SET_W;
  localparam ECC_W = 8;
  localparam TAG_ENC_W = TAG_W + ECC_W;
  localparam WORD_W = WAYS * TAG_ENC_W;
  localparam PKT_W = 256;

  // ===========================================================================
  // State
  // ===========================================================================
  // request and fill
  reg              req_valid_reg;
  reg [LINE_W-1:0] req_addr_reg;
  reg [       1:0] req_kind_reg;
  reg              fill_active_reg;
  reg              fill_way_reg;
  reg [ SET_W-1:0] fill_set_reg;
  reg [LINE_W-1:0] fill_line_reg;
  reg [       1:0] fill_kind_reg;
  reg              fill_cancel_reg;
  reg              fill_flushed_reg;
  reg              fill_lock_reg;

  // request of the previous cycle, claiming its way now or dropped
  reg              claim_valid_reg;
  reg              claim_repair_reg;
  reg              claim_drop_reg;
  reg [WORD_W-1:0] claim_word_reg;

  // fill beats wait here until the RAM ports are free
  reg [       1:0] pend_valid_reg;
  reg [ PKT_W-1:0] pend_data_reg     [0:1];
  reg [       1:0] pend_status_reg   [0:1];

  // failed fill, handed to the next fetch of that line
  reg              failed_valid_reg;
  reg [LINE_W-1:0] failed_line_reg;
  reg [       1:0] failed_status_reg;

  // syllable repair waiting for the request port
  reg              repair_valid_reg;
  reg              repair_way_reg;
  reg [LINE_W-1:0] repair_line_reg;

  // ===========================================================================
  // Victim choice
  // ===========================================================================
  // A locked way waiting for its refetch takes the fill of its own line.
  // Otherwise the locked way is never chosen, then an empty way, then LRU.
  function victim_way;
    input valid0;
    input valid1;
    input lock0;
    input lock1;
    input tag_match0;
    input tag_match1;
    input lru;
    begin
      if (lock0 && !valid0 && tag_match0) victim_way = 1'b0;
      else if (lock1 && !valid1 && tag_match1) victim_way = 1'b1;
      else if (lock0) victim_way = 1'b1;
      else if (lock1) victim_way = 1'b0;
      else if (!valid0) victim_way = 1'b0;
      else if (!valid1) victim_way = 1'b1;
      else victim_way = lru;
    end
  endfunction

  // ===========================================================================
  // Fill beats and failed fills
  // ===========================================================================
  assign pend_any = pend_valid_reg != 2'b00;
  assign beat_write = pend_any;
  assign beat_index = !pend_valid_reg[0];
  assign beat_data = pend_data_reg[beat_index];
  assign fill_complete = beat_write && beat_index;
  assign fill_good      = (pend_status_reg[0] != `RDN_FILL_POISONED) &&
                          (pend_status_reg[0] != `RDN_FILL_BUS_ERROR) &&
                          (pend_status_reg[1] != `RDN_FILL_POISONED) &&
                          (pend_status_reg[1] != `RDN_FILL_BUS_ERROR);

  assign fault_match = failed_valid_reg && (failed_line_reg == lk_line);
  assign fault_status = failed_status_reg;

  // ===========================================================================
  // Request arbitration
  // ===========================================================================
  // Repairs go first, then demand misses seen in F2, then lock preloads. The
  // redirect of the F2 cycle is too late to stop a demand miss, so the miss
  // is requested and then dropped in the next cycle, before it leaves L1 and
  // before its way is claimed. A demand miss whose way a lock command locks
  // in the same cycle is dropped the same way, and F1 asks for it again.
  wire              req_idle;
  wire              issue_repair;
  wire              issue_demand;
  wire [ TAG_W-1:0] demand_tag;
  wire [ TAG_W-1:0] lock_tag;
  wire [ TAG_W-1:0] f2_raw0;
  wire [ TAG_W-1:0] f2_raw1;
  wire [ TAG_W-1:0] cmd_raw0;
  wire [ TAG_W-1:0] cmd_raw1;
  wire              demand_victim;
  wire              lock_victim;
  wire              issue_victim;
  wire              issue_lock_ok;
  wire [WORD_W-1:0] issue_word;
  wire [       1:0] issue_kind;

  assign req_idle = !req_valid_reg && !fill_active_reg;
  assign issue_repair = req_idle && repair_valid_reg;
  assign issue_demand = req_idle && !repair_valid_reg && f2_miss;
  assign issue_lock = req_idle && !repair_valid_reg && !f2_miss && cmd_lock_req &&
      (cmd_hit == {WAYS{1'b0}});
  assign issue = issue_repair || issue_demand || issue_lock;

  assign issue_line = issue_repair ? repair_line_reg : issue_demand ? f2_line : cmd_line;
  assign issue_set = issue_line[SET_W-1:0];
  assign issue_kind   = issue_repair ? `RDN_L1_REQ_REFETCH :
                        issue_demand ? `RDN_L1_REQ_DEMAND : `RDN_L1_REQ_LOCK;

  // A demand miss uses the tags read for its lookup, a lock preload those
  // held by the command. A repair keeps its way. Both victims are found from
  // their own sets, and the request kind picks one at the end.
  assign f2_raw0 = f2_word[TAG_W-1:0];
  assign f2_raw1 = f2_word[TAG_ENC_W+:TAG_W];
  assign cmd_raw0 = cmd_word[TAG_W-1:0];
  assign cmd_raw1 = cmd_word[TAG_ENC_W+:TAG_W];
  assign issue_raw0 = issue_demand ? f2_raw0 : cmd_raw0;
  assign issue_raw1 = issue_demand ? f2_raw1 : cmd_raw1;
  assign issue_word = issue_demand ? f2_word : cmd_word;
  assign demand_tag = f2_line[LINE_W-1:SET_W];
  assign lock_tag = cmd_line[LINE_W-1:SET_W];

  assign demand_victim = victim_way(
      f2_set_valid[0],
      f2_set_valid[1],
      f2_set_lock[0],
      f2_set_lock[1],
      f2_raw0 == demand_tag,
      f2_raw1 == demand_tag,
      f2_set_lru
  );
  assign lock_victim = victim_way(
      cmd_set_valid[0],
      cmd_set_valid[1],
      cmd_set_lock[0],
      cmd_set_lock[1],
      cmd_raw0 == lock_tag,
      cmd_raw1 == lock_tag,
      cmd_set_lru
  );
  assign issue_victim = issue_demand ? demand_victim : lock_victim;
  assign issue_way = issue_repair ? repair_way_reg : issue_victim;

  // A lock preload locks its way only when the other way of the set is free.
  assign issue_lock_ok = issue_way ? cmd_lock_free[1] : cmd_lock_free[0];

  // ===========================================================================
  // Way claim
  // ===========================================================================
  // A request claims its way one cycle after it is made: the way is made
  // invalid and, except for a repair, takes the new tag. A dropped demand
  // miss claims nothing. The tag word is written whole, so the other way
  // keeps the tag held since the request, with later writes of the set
  // folded in.
  wire [TAG_W-1:0] claim_tag;
  wire [ECC_W-1:0] claim_check;

  assign claim_now   = claim_valid_reg && !claim_drop_reg;
  assign claim_write = claim_now && !claim_repair_reg;
  assign claim_tag   = fill_line_reg[LINE_W-1:SET_W];

  rdn_secded_enc u_claim_enc (
      .data ({{(64 - TAG_W) {1'b0}}, claim_tag}),
      .check(claim_check)
  );

  assign claim_word[TAG_ENC_W-1:0] = fill_way_reg ? claim_word_reg[TAG_ENC_W-1:0] :
      {claim_check, claim_tag};
  assign claim_word[WORD_W-1:TAG_ENC_W] = fill_way_reg ? {claim_check, claim_tag} :
      claim_word_reg[WORD_W-1:TAG_ENC_W];

  // ===========================================================================
  // Repair way check
  // ===========================================================================
  // No repair is made for a way that a fill in flight, or a request issued
  // in this cycle, has given to another line, because the refetch would
  // install the old line under the new tag. The fetch is sent back, misses
  // and asks for the line as a demand miss. Locked ways are never given away.
  wire repair_way_taken;

  assign repair_way_taken = (fill_active_reg && (fill_set_reg == f2_set) &&
                             (fill_way_reg == f2_way)) ||
                            (issue && !issue_repair && (issue_set == f2_set) &&
                             (issue_way == f2_way));

  // ===========================================================================
  // Requests, fills, repairs and failed fills
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg    <= 1'b0;
      fill_active_reg  <= 1'b0;
      fill_cancel_reg  <= 1'b0;
      fill_flushed_reg <= 1'b0;
      claim_valid_reg  <= 1'b0;
      claim_repair_reg <= 1'b0;
      claim_drop_reg   <= 1'b0;
      pend_valid_reg   <= 2'b00;
      failed_valid_reg <= 1'b0;
      repair_valid_reg <= 1'b0;
    end else begin
      // request handshake
      if (l1_req_ready) req_valid_reg <= 1'b0;
      claim_valid_reg <= issue;
      claim_repair_reg <= issue_repair;
      claim_drop_reg   <= issue_demand && (lk_flush || (cmd_lock_hit && (cmd_set == issue_set) &&
                                                     (cmd_hit_way == issue_way)));
      if (claim_valid_reg && claim_drop_reg) begin
        req_valid_reg   <= 1'b0;
        fill_active_reg <= 1'b0;
      end
      if (issue) begin
        req_valid_reg   <= 1'b1;
        req_addr_reg    <= issue_line;
        req_kind_reg    <= issue_kind;
        fill_active_reg <= 1'b1;
        fill_way_reg    <= issue_way;
        fill_set_reg    <= issue_set;
        fill_line_reg   <= issue_line;
        fill_kind_reg   <= issue_kind;
        fill_cancel_reg <= 1'b0;
        fill_lock_reg   <= issue_lock && issue_lock_ok;
      end

      // beats
      if (beat_write) pend_valid_reg[beat_index] <= 1'b0;
      if (l1_rsp_valid) begin
        pend_valid_reg[l1_rsp_beat]  <= 1'b1;
        pend_data_reg[l1_rsp_beat]   <= l1_rsp_data;
        pend_status_reg[l1_rsp_beat] <= l1_rsp_status;
      end
      if (fill_complete) fill_active_reg <= 1'b0;

      // Failed fills wait for the fetch that asked for them. A fill in flight
      // at a redirect belongs to the flushed path, so its failure is dropped.
      if (issue) fill_flushed_reg <= 1'b0;
      if (lk_flush) fill_flushed_reg <= 1'b1;
      if (issue || lk_flush) failed_valid_reg <= 1'b0;
      if (lk_valid && fault_match) failed_valid_reg <= 1'b0;
      if (fill_complete && !fill_good && !fill_cancel_reg && !fill_flushed_reg && !lk_flush &&
          (fill_kind_reg != `RDN_L1_REQ_LOCK)) begin
        failed_valid_reg <= 1'b1;
        failed_line_reg <= fill_line_reg;
        failed_status_reg <= (pend_status_reg[0] == `RDN_FILL_BUS_ERROR) ||
                             (pend_status_reg[1] == `RDN_FILL_BUS_ERROR) ?
                             `RDN_FILL_BUS_ERROR : `RDN_FILL_POISONED;
      end

      // syllable repair into the same way
      if (issue_repair) repair_valid_reg <= 1'b0;
      if (f2_check_err && !f2_tag_err && !repair_valid_reg && !repair_way_taken) begin
        repair_valid_reg <= 1'b1;
        repair_way_reg   <= f2_way;
        repair_line_reg  <= f2_line;
      end

      // invalidates cancel fills and repairs of the lines they cover
      if (cmd_inv_all || (cmd_inv_line && cmd_fill_match)) fill_cancel_reg <= 1'b1;
      if (cmd_inv_all || (cmd_inv_line && (repair_line_reg == cmd_line))) begin
        repair_valid_reg <= 1'b0;
      end
      if (cmd_inv_all || cmd_inv_line) failed_valid_reg <= 1'b0;
    end
  end

  // The word the claim writes is that of the request, with a tag write of
  // the same set in the request cycle taken in.
  always @(posedge clk) begin
    if (issue) begin
      claim_word_reg <= (tag_wr_en && (tag_wr_set == issue_set)) ? tag_wr_word : issue_word;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign l1_req_valid = req_valid_reg && !(claim_valid_reg && claim_drop_reg);
  assign l1_req_addr = req_addr_reg;
  assign l1_req_kind = req_kind_reg;
  assign fill_active = fill_active_reg;
  assign fill_way = fill_way_reg;
  assign fill_set = fill_set_reg;
  assign fill_line = fill_line_reg;
  assign fill_cancel = fill_cancel_reg;
  assign fill_lock = fill_lock_reg;

endmodule
