// =============================================================================
// rdn_l1i.v : L1 instruction cache, two-way with lockable lines
// =============================================================================

`include "rdn_defs.vh"

module rdn_l1i #(
    parameter SET_W = 7
) (
    input clk,
    input rst_n,

    // F1 lookup
    input         lk_valid,
    input  [26:0] lk_addr,
    input         lk_flush,
    output        lk_ready,
    output        lk_hit,
    output [ 1:0] lk_fault,

    // F2 result
    output [255:0] f2_data,
    output         f2_rewind,

    // L2 requests and fills
    output         l1_req_valid,
    input          l1_req_ready,
    output [ 25:0] l1_req_addr,
    output [  1:0] l1_req_kind,
    input          l1_rsp_valid,
    input          l1_rsp_beat,
    input  [255:0] l1_rsp_data,
    input  [  1:0] l1_rsp_status,

    // cache commands
    input         l1_cmd_valid,
    output        l1_cmd_ready,
    input  [ 2:0] l1_cmd_op,
    input         l1_cmd_force,
    input  [25:0] l1_cmd_addr,
    output        l1_cmd_done,

    // error events, index 0 syllable check, index 1 tag
    output [ 1:0] err_valid,
    output [ 1:0] err_uncorr,
    output [15:0] err_synd,
    output [63:0] err_addr
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam WAYS = 2;
  localparam LINE_W = 26;
  localparam SETS = 1 << SET_W;
  localparam TAG_W = LINE_W - SET_W;
  localparam ECC_W = 8;
  localparam TAG_ENC_W = TAG_W + ECC_W;
  localparam PKT_W = 256;
  localparam SYL_W = 32;
  localparam SYL_N = 8;
  localparam SYL_CHECK_W = 7;
  localparam PKT_CHECK_W = SYL_N * SYL_CHECK_W;
  localparam RAM_DEPTH = 2 * SETS;
  localparam RAM_ADDR_W = SET_W + 1;

  // command sequencer
  localparam CMD_IDLE = 2'd0;
  localparam CMD_EXEC = 2'd1;
  localparam CMD_LOCK_REQ = 2'd2;
  localparam CMD_LOCK_FILL = 2'd3;

  // ===========================================================================
  // State
  // ===========================================================================
  // Tags are kept as {check, tag}; index is {way, set}.
  reg [TAG_ENC_W-1:0] tag0_reg          [0:SETS-1];
  reg [TAG_ENC_W-1:0] tag1_reg          [0:SETS-1];
  reg [     SETS-1:0] valid_reg         [0:WAYS-1];
  reg [     SETS-1:0] lock_reg          [0:WAYS-1];
  reg [     SETS-1:0] lru_reg;

  // F2 stage
  reg                 f2_valid_reg;
  reg                 f2_hit_reg;
  reg                 f2_way_reg;
  reg [    SET_W-1:0] f2_set_reg;
  reg [TAG_ENC_W-1:0] f2_tag0_reg;
  reg [TAG_ENC_W-1:0] f2_tag1_reg;
  reg [     WAYS-1:0] f2_stale_reg;
  reg                 f2_after_fill_reg;
  reg [         26:0] f2_addr_reg;

  // request and fill
  reg                 req_valid_reg;
  reg [   LINE_W-1:0] req_addr_reg;
  reg [          1:0] req_kind_reg;
  reg                 fill_active_reg;
  reg                 fill_way_reg;
  reg [    SET_W-1:0] fill_set_reg;
  reg [   LINE_W-1:0] fill_line_reg;
  reg [          1:0] fill_kind_reg;
  reg                 fill_cancel_reg;
  reg                 fill_flushed_reg;
  reg                 fill_lock_reg;

  // request of the previous cycle, claiming its way now or dropped
  reg                 claim_valid_reg;
  reg                 claim_repair_reg;
  reg                 claim_drop_reg;

  // fill beats wait here until the RAM port is free
  reg [          1:0] pend_valid_reg;
  reg [    PKT_W-1:0] pend_data_reg     [     0:1];
  reg [          1:0] pend_status_reg   [     0:1];

  // failed fill, handed to the next fetch of that line
  reg                 failed_valid_reg;
  reg [   LINE_W-1:0] failed_line_reg;
  reg [          1:0] failed_status_reg;

  // syllable repair waiting for the request port
  reg                 repair_valid_reg;
  reg                 repair_way_reg;
  reg [   LINE_W-1:0] repair_line_reg;

  // commands
  reg [          1:0] cmd_state_reg;
  reg [          2:0] cmd_op_reg;
  reg                 cmd_force_reg;
  reg [   LINE_W-1:0] cmd_addr_reg;
  reg                 cmd_done_reg;
  reg                 cmd_open_reg;

  // error events
  reg [          1:0] err_valid_reg;
  reg [          1:0] err_uncorr_reg;
  reg [         15:0] err_synd_reg;
  reg [         63:0] err_addr_reg;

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
  // F1 lookup
  // ===========================================================================
  wire [    SET_W-1:0] lk_set;
  wire                 lk_half;
  wire [    TAG_W-1:0] lk_tag;
  wire [TAG_ENC_W-1:0] lk_raw0;
  wire [TAG_ENC_W-1:0] lk_raw1;
  wire                 lk_hit0;
  wire                 lk_hit1;
  wire                 lk_fire;
  wire                 fault_match;
  wire                 ram_read;

  assign lk_set  = lk_addr[SET_W:1];
  assign lk_half = lk_addr[0];
  assign lk_tag  = lk_addr[26:SET_W+1];
  assign lk_raw0 = tag0_reg[lk_set];
  assign lk_raw1 = tag1_reg[lk_set];
  assign lk_hit0 = valid_reg[0][lk_set] && (lk_raw0[TAG_W-1:0] == lk_tag);
  assign lk_hit1 = valid_reg[1][lk_set] && (lk_raw1[TAG_W-1:0] == lk_tag);
  assign lk_hit  = lk_hit0 || lk_hit1;

  // Fill beats take the RAM port only in cycles without an F1 hit, so a
  // fill for a line that nobody waits for does not stall a running loop.
  // The beats go ahead of F1 once a lock preload or a repair waits for the
  // fill. A demand miss needs no such rule, because F1 retries its missing
  // packet and never hits meanwhile.
  wire             pend_any;
  wire             pend_urgent;
  wire             beat_write;
  wire             beat_index;
  wire [PKT_W-1:0] beat_data;

  assign pend_any = pend_valid_reg != 2'b00;
  assign pend_urgent = repair_valid_reg || (cmd_state_reg == CMD_LOCK_REQ) ||
                       (cmd_state_reg == CMD_LOCK_FILL);
  assign lk_ready = !(pend_any && pend_urgent);
  assign lk_fire = lk_valid && lk_ready;
  assign ram_read = lk_fire && lk_hit;
  assign beat_write = pend_any && !ram_read;
  assign beat_index = !pend_valid_reg[0];
  assign beat_data = pend_data_reg[beat_index];

  assign fault_match = failed_valid_reg && (failed_line_reg == lk_addr[26:1]);
  assign lk_fault = (!lk_hit && fault_match) ? failed_status_reg : `RDN_FILL_GOOD;

  // ===========================================================================
  // Data and check bit arrays
  // ===========================================================================
  wire [      PKT_W-1:0] ram_rdata  [0:WAYS-1];
  wire [PKT_CHECK_W-1:0] check_rdata[0:WAYS-1];
  wire [PKT_CHECK_W-1:0] beat_check;
  wire [ RAM_ADDR_W-1:0] ram_addr;

  assign ram_addr = ram_read ? {lk_set, lk_half} : {fill_set_reg, beat_index};

  genvar way;
  genvar syl;
  generate
    for (syl = 0; syl < SYL_N; syl = syl + 1) begin : g_fill_check
      rdn_secded7_enc #(
          .DATA_W(SYL_W)
      ) u_enc (
          .data (beat_data[syl*SYL_W+:SYL_W]),
          .check(beat_check[syl*SYL_CHECK_W+:SYL_CHECK_W])
      );
    end

    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire ram_en;
      wire ram_we;

      assign ram_we = beat_write && (fill_way_reg == way);
      assign ram_en = ram_we || ram_read;

      rdn_ram_sp #(
          .DEPTH (RAM_DEPTH),
          .WIDTH (PKT_W),
          .ADDR_W(RAM_ADDR_W)
      ) u_data (
          .clk  (clk),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(beat_data),
          .rdata(ram_rdata[way])
      );

      // The check bit array is read on every lookup at the F1 address, so its
      // read does not wait for the hit. A beat written in the same cycle is
      // never one whose check bits are used, because beats are written only
      // in cycles without a hit.
      rdn_ram_1r1w #(
          .DEPTH (RAM_DEPTH),
          .WIDTH (PKT_CHECK_W),
          .ADDR_W(RAM_ADDR_W)
      ) u_check (
          .clk    (clk),
          .rd_en  (lk_fire),
          .rd_addr({lk_set, lk_half}),
          .rd_data(check_rdata[way]),
          .wr_en  (ram_we),
          .wr_addr({fill_set_reg, beat_index}),
          .wr_data(beat_check)
      );
    end
  endgenerate

  // ===========================================================================
  // F2 way select and syllable check
  // ===========================================================================
  // The check bits serve for detection only. Any nonzero syndrome fails the
  // syllable, which is then refetched, so no correction is made.
  wire [PKT_CHECK_W-1:0] f2_check_stored;
  wire [PKT_CHECK_W-1:0] f2_check_calc;
  wire [      SYL_N-1:0] f2_check_bad;
  wire                   f2_check_err;

  assign f2_data = f2_way_reg ? ram_rdata[1] : ram_rdata[0];
  assign f2_check_stored = f2_way_reg ? check_rdata[1] : check_rdata[0];

  generate
    for (syl = 0; syl < SYL_N; syl = syl + 1) begin : g_check_syl
      rdn_secded7_enc #(
          .DATA_W(SYL_W)
      ) u_enc (
          .data (f2_data[syl*SYL_W+:SYL_W]),
          .check(f2_check_calc[syl*SYL_CHECK_W+:SYL_CHECK_W])
      );

      assign f2_check_bad[syl] = (f2_check_calc[syl*SYL_CHECK_W+:SYL_CHECK_W] !=
                                  f2_check_stored[syl*SYL_CHECK_W+:SYL_CHECK_W]);
    end
  endgenerate

  assign f2_check_err = f2_valid_reg && f2_hit_reg && (f2_check_bad != {SYL_N{1'b0}});

  // ===========================================================================
  // F2 tag check
  // ===========================================================================
  // The tags read in F1 are checked in F2. A way whose tag was written in the
  // F1 cycle is not checked, so that a correction never undoes a newer tag.
  // Only ways that are valid or locked are checked, because other tags are
  // never used.
  wire [TAG_ENC_W-1:0] f2_raw       [0:WAYS-1];
  wire [       64-1:0] f2_tag_fixed [0:WAYS-1];
  wire [    ECC_W-1:0] f2_synd      [0:WAYS-1];
  wire [     WAYS-1:0] f2_single;
  wire [     WAYS-1:0] f2_double;
  wire [     WAYS-1:0] f2_checked;
  wire [     WAYS-1:0] f2_tag_bad;
  wire                 f2_tag_err;
  wire                 f2_bad_way;
  wire [    ECC_W-1:0] f2_fix_check;
  wire [    TAG_W-1:0] f2_fix_tag;

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_tag_check
      wire unused_poison;

      assign f2_raw[way] = way ? f2_tag1_reg : f2_tag0_reg;
      assign f2_checked[way] = (valid_reg[way][f2_set_reg] || lock_reg[way][f2_set_reg]) &&
          !f2_stale_reg[way];

      rdn_secded_dec u_dec (
          .data          ({{(64 - TAG_W) {1'b0}}, f2_raw[way][TAG_W-1:0]}),
          .check         (f2_raw[way][TAG_ENC_W-1:TAG_W]),
          .data_corrected(f2_tag_fixed[way]),
          .syndrome      (f2_synd[way]),
          .err_single    (f2_single[way]),
          .err_double    (f2_double[way]),
          .err_poison    (unused_poison)
      );
    end
  endgenerate

  assign f2_tag_bad = f2_checked & (f2_single | f2_double) & {WAYS{f2_valid_reg}};
  assign f2_tag_err = f2_tag_bad != {WAYS{1'b0}};
  assign f2_bad_way = !f2_tag_bad[0];
  assign f2_fix_tag = f2_tag_fixed[f2_bad_way][TAG_W-1:0];

  rdn_secded_enc u_fix_enc (
      .data ({{(64 - TAG_W) {1'b0}}, f2_fix_tag}),
      .check(f2_fix_check)
  );

  assign f2_rewind = f2_valid_reg && f2_hit_reg && (f2_tag_err || f2_check_err);

  // ===========================================================================
  // Way claim state
  // ===========================================================================
  wire             claim_now;
  wire [TAG_W-1:0] claim_tag;
  wire [ECC_W-1:0] claim_check;

  assign claim_now = claim_valid_reg && !claim_drop_reg;
  assign claim_tag = fill_line_reg[LINE_W-1:SET_W];

  // ===========================================================================
  // Command lookup
  // ===========================================================================
  wire [    SET_W-1:0] cmd_set;
  wire [TAG_ENC_W-1:0] cmd_raw        [0:WAYS-1];
  wire [    TAG_W-1:0] cmd_tag;
  wire [     WAYS-1:0] cmd_match;
  wire [     WAYS-1:0] cmd_hit;
  wire                 cmd_hit_way;
  wire                 cmd_exec;
  wire                 cmd_inv_all;
  wire                 cmd_inv_line;
  wire                 cmd_unlock_all;
  wire                 cmd_lock_line;
  wire                 cmd_lock_hit;
  wire                 cmd_fill_match;
  wire                 fill_complete;
  wire                 fill_good;

  assign cmd_set = cmd_addr_reg[SET_W-1:0];
  assign cmd_tag = cmd_addr_reg[LINE_W-1:SET_W];

  // A way claimed in this cycle still shows its old line, which a lock
  // command must not take as a hit.
  wire [WAYS-1:0] claim_way;

  assign claim_way[0] = claim_now && !fill_way_reg && (fill_set_reg == cmd_set);
  assign claim_way[1] = claim_now && fill_way_reg && (fill_set_reg == cmd_set);

  // A way whose tag fails its check is dropped by an invalidate as well,
  // because its line is not known. It is never taken as a hit.
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_cmd_tag
      wire [TAG_ENC_W-1:0] raw;
      wire [    ECC_W-1:0] expected;

      assign cmd_raw[way] = raw;
      wire present;
      wire exact;
      wire in_error;

      assign raw = way ? tag1_reg[cmd_set] : tag0_reg[cmd_set];

      rdn_secded_enc u_enc (
          .data ({{(64 - TAG_W) {1'b0}}, raw[TAG_W-1:0]}),
          .check(expected)
      );

      assign present        = valid_reg[way][cmd_set] || lock_reg[way][cmd_set];
      assign in_error       = expected != raw[TAG_ENC_W-1:TAG_W];
      assign exact          = present && !in_error && (raw[TAG_W-1:0] == cmd_tag);
      assign cmd_match[way] = exact || (present && in_error);
      assign cmd_hit[way]   = exact && valid_reg[way][cmd_set] && !claim_way[way];
    end
  endgenerate

  assign cmd_hit_way = !cmd_hit[0];
  assign cmd_exec = (cmd_state_reg == CMD_EXEC);
  assign cmd_inv_all = cmd_exec && (cmd_op_reg == `RDN_L1_CMD_INV_ALL);
  assign cmd_inv_line = cmd_exec && (cmd_op_reg == `RDN_L1_CMD_INV_LINE);
  assign cmd_unlock_all = cmd_exec && (cmd_op_reg == `RDN_L1_CMD_UNLOCK_ALL);
  assign cmd_lock_line = cmd_exec && (cmd_op_reg == `RDN_L1_CMD_LOCK_LINE);
  assign cmd_fill_match = (fill_active_reg && (fill_line_reg == cmd_addr_reg));

  // A line that arrived while the preload waited for the port is locked
  // where it is, so the set never holds it twice.
  assign cmd_lock_hit   = (cmd_lock_line || (cmd_state_reg == CMD_LOCK_REQ)) &&
                          (cmd_hit != {WAYS{1'b0}});

  // The lock of the other way is read from the command set alone, so that
  // only the hit reaches the lock write.
  wire [WAYS-1:0] cmd_lock_free;
  wire [WAYS-1:0] cmd_lock_set;

  assign cmd_lock_free[0] = !lock_reg[1][cmd_set];
  assign cmd_lock_free[1] = !lock_reg[0][cmd_set];
  assign cmd_lock_set[0]  = cmd_lock_hit && cmd_hit[0] && cmd_lock_free[0];
  assign cmd_lock_set[1]  = cmd_lock_hit && !cmd_hit[0] && cmd_lock_free[1];

  assign fill_complete = beat_write && beat_index;
  assign fill_good      = (pend_status_reg[0] != `RDN_FILL_POISONED) &&
                          (pend_status_reg[0] != `RDN_FILL_BUS_ERROR) &&
                          (pend_status_reg[1] != `RDN_FILL_POISONED) &&
                          (pend_status_reg[1] != `RDN_FILL_BUS_ERROR);

  // ===========================================================================
  // Request arbitration
  // ===========================================================================
  // Repairs go first, then demand misses seen in F2, then lock preloads. The
  // redirect of the F2 cycle is too late to stop a demand miss, so the miss
  // is requested and then dropped in the next cycle, before it leaves L1 and
  // before its way is claimed. A demand miss whose way a lock command locks
  // in the same cycle is dropped the same way, and F1 asks for it again.
  wire              req_idle;
  wire              f2_miss;
  wire              issue_repair;
  wire              issue_demand;
  wire              issue_lock;
  wire              issue;
  wire [LINE_W-1:0] issue_line;
  wire [ SET_W-1:0] issue_set;
  wire [       1:0] issue_kind;
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ TAG_W-1:0] issue_tag;
  wire [ TAG_W-1:0] issue_raw0;
  wire [ TAG_W-1:0] issue_raw1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire              issue_victim;
  wire              issue_way;
  wire              issue_lock_ok;
  wire [ SET_W-1:0] demand_set;
  wire [ TAG_W-1:0] demand_tag;
  wire              demand_victim;
  wire              lock_victim;

  assign req_idle = !req_valid_reg && !fill_active_reg;
  assign f2_miss = f2_valid_reg && !f2_hit_reg && !f2_tag_err &&
      (f2_stale_reg == {WAYS{1'b0}}) && !f2_after_fill_reg;
  assign issue_repair = req_idle && repair_valid_reg;
  assign issue_demand = req_idle && !repair_valid_reg && f2_miss;
  assign issue_lock   = req_idle && !repair_valid_reg && !f2_miss && (cmd_state_reg == CMD_LOCK_REQ) &&
                        (cmd_hit == {WAYS{1'b0}});
  assign issue = issue_repair || issue_demand || issue_lock;

  assign issue_line   = issue_repair ? repair_line_reg :
                        issue_demand ? f2_addr_reg[26:1] : cmd_addr_reg;
  assign issue_set = issue_line[SET_W-1:0];
  assign issue_tag = issue_line[LINE_W-1:SET_W];
  assign issue_kind   = issue_repair ? `RDN_L1_REQ_REFETCH :
                        issue_demand ? `RDN_L1_REQ_DEMAND : `RDN_L1_REQ_LOCK;

  // A demand miss uses the tags read for its lookup, a lock preload those of
  // the command port. A repair keeps its way. Both victims are found from
  // their own sets, and the request kind picks one at the end.
  assign issue_raw0 = issue_demand ? f2_tag0_reg[TAG_W-1:0] : cmd_raw[0][TAG_W-1:0];
  assign issue_raw1 = issue_demand ? f2_tag1_reg[TAG_W-1:0] : cmd_raw[1][TAG_W-1:0];
  assign demand_set = f2_addr_reg[SET_W:1];
  assign demand_tag = f2_addr_reg[26:SET_W+1];

  assign demand_victim = victim_way(
      valid_reg[0][demand_set],
      valid_reg[1][demand_set],
      lock_reg[0][demand_set],
      lock_reg[1][demand_set],
      f2_tag0_reg[TAG_W-1:0] == demand_tag,
      f2_tag1_reg[TAG_W-1:0] == demand_tag,
      lru_reg[demand_set]
  );
  assign lock_victim = victim_way(
      valid_reg[0][cmd_set],
      valid_reg[1][cmd_set],
      lock_reg[0][cmd_set],
      lock_reg[1][cmd_set],
      cmd_raw[0][TAG_W-1:0] == cmd_tag,
      cmd_raw[1][TAG_W-1:0] == cmd_tag,
      lru_reg[cmd_set]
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
  // miss claims nothing.
  rdn_secded_enc u_claim_enc (
      .data ({{(64 - TAG_W) {1'b0}}, claim_tag}),
      .check(claim_check)
  );

  // ===========================================================================
  // Repair way check
  // ===========================================================================
  // No repair is made for a way that a fill in flight, or a request issued
  // in this cycle, has given to another line, because the refetch would
  // install the old line under the new tag. The fetch is sent back, misses
  // and asks for the line as a demand miss. Locked ways are never given away.
  wire repair_way_taken;

  assign repair_way_taken = (fill_active_reg && (fill_set_reg == f2_set_reg) &&
                             (fill_way_reg == f2_way_reg)) ||
                            (issue && !issue_repair && (issue_set == f2_set_reg) &&
                             (issue_way == f2_way_reg));

  // ===========================================================================
  // Tags, valid, lock and LRU
  // ===========================================================================
  // Later statements win: F2 checks, then a new request, then the fill, then
  // commands, so an invalidate that meets a fill leaves the way empty.
  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < WAYS; index = index + 1) begin
        valid_reg[index] <= {SETS{1'b0}};
        lock_reg[index]  <= {SETS{1'b0}};
      end
      lru_reg <= {SETS{1'b0}};
    end else begin
      // F1 hit, LRU points at the other way
      if (ram_read) lru_reg[lk_set] <= lk_hit0;

      // F2 tag errors
      if (f2_tag_err) begin
        if (f2_double[f2_bad_way]) begin
          valid_reg[f2_bad_way][f2_set_reg] <= 1'b0;
          lock_reg[f2_bad_way][f2_set_reg]  <= 1'b0;
        end else begin
          if (f2_bad_way) tag1_reg[f2_set_reg] <= {f2_fix_check, f2_fix_tag};
          else tag0_reg[f2_set_reg] <= {f2_fix_check, f2_fix_tag};
        end
      end else if (f2_check_err) begin
        // a locked way keeps its tag and lock and waits for the refetch
        valid_reg[f2_way_reg][f2_set_reg] <= 1'b0;
      end

      // way claimed by the request of the previous cycle
      if (claim_now) begin
        valid_reg[fill_way_reg][fill_set_reg] <= 1'b0;
        if (!claim_repair_reg && fill_way_reg) tag1_reg[fill_set_reg] <= {claim_check, claim_tag};
        if (!claim_repair_reg && !fill_way_reg) tag0_reg[fill_set_reg] <= {claim_check, claim_tag};
      end

      // fill done
      if (fill_complete && fill_good && !fill_cancel_reg && !(cmd_inv_line && cmd_fill_match)) begin
        valid_reg[fill_way_reg][fill_set_reg] <= 1'b1;
        if (fill_lock_reg) lock_reg[fill_way_reg][fill_set_reg] <= 1'b1;
        lru_reg[fill_set_reg] <= !fill_way_reg;
      end

      // commands
      if (cmd_inv_all) begin
        for (index = 0; index < WAYS; index = index + 1) begin
          if (cmd_force_reg) begin
            valid_reg[index] <= {SETS{1'b0}};
            lock_reg[index]  <= {SETS{1'b0}};
          end else begin
            valid_reg[index] <= valid_reg[index] & lock_reg[index];
          end
        end
      end
      if (cmd_inv_line) begin
        for (index = 0; index < WAYS; index = index + 1) begin
          if (cmd_match[index] && (cmd_force_reg || !lock_reg[index][cmd_set])) begin
            valid_reg[index][cmd_set] <= 1'b0;
            lock_reg[index][cmd_set]  <= 1'b0;
          end
        end
      end
      if (cmd_unlock_all) begin
        for (index = 0; index < WAYS; index = index + 1) lock_reg[index] <= {SETS{1'b0}};
      end
      if (cmd_lock_set[0]) lock_reg[0][cmd_set] <= 1'b1;
      if (cmd_lock_set[1]) lock_reg[1][cmd_set] <= 1'b1;
    end
  end

  // ===========================================================================
  // F2 stage
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      f2_valid_reg <= 1'b0;
      f2_hit_reg   <= 1'b0;
    end else begin
      f2_valid_reg <= lk_fire && !lk_flush && (lk_hit || !fault_match);
      f2_hit_reg   <= lk_hit;
    end
    if (lk_fire) begin
      f2_way_reg  <= !lk_hit0;
      f2_set_reg  <= lk_set;
      f2_addr_reg <= lk_addr;
      f2_tag0_reg <= lk_raw0;
      f2_tag1_reg <= lk_raw1;
    end

    // A lookup that missed while a fill completed may have missed the line
    // just installed, so its miss is not sent.
    f2_after_fill_reg <= fill_complete;

    // tags written in this cycle, so that the copies just taken are stale
    f2_stale_reg[0] <= (claim_now && !claim_repair_reg && !fill_way_reg &&
                        (fill_set_reg == lk_set)) ||
        (f2_tag_err && !f2_bad_way && (f2_set_reg == lk_set));
    f2_stale_reg[1] <= (claim_now && !claim_repair_reg && fill_way_reg &&
                        (fill_set_reg == lk_set)) ||
        (f2_tag_err && f2_bad_way && (f2_set_reg == lk_set));
  end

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
      claim_valid_reg  <= issue;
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
      if (lk_valid && !lk_hit && fault_match) failed_valid_reg <= 1'b0;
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
        repair_way_reg   <= f2_way_reg;
        repair_line_reg  <= f2_addr_reg[26:1];
      end

      // invalidates cancel fills and repairs of the lines they cover
      if (cmd_inv_all || (cmd_inv_line && cmd_fill_match)) fill_cancel_reg <= 1'b1;
      if (cmd_inv_all || (cmd_inv_line && (repair_line_reg == cmd_addr_reg))) begin
        repair_valid_reg <= 1'b0;
      end
      if (cmd_inv_all || cmd_inv_line) failed_valid_reg <= 1'b0;
    end
  end

  // ===========================================================================
  // Command sequencer
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_state_reg <= CMD_IDLE;
      cmd_done_reg  <= 1'b0;
      cmd_open_reg  <= 1'b0;
    end else begin
      cmd_done_reg <= 1'b0;
      cmd_open_reg <= 1'b1;
      case (cmd_state_reg)
        CMD_IDLE: begin
          if (l1_cmd_valid && cmd_open_reg) begin
            cmd_state_reg <= CMD_EXEC;
            cmd_op_reg    <= l1_cmd_op;
            cmd_force_reg <= l1_cmd_force;
            cmd_addr_reg  <= l1_cmd_addr;
          end
        end
        CMD_EXEC: begin
          if (cmd_lock_line && (cmd_hit == {WAYS{1'b0}})) begin
            cmd_state_reg <= CMD_LOCK_REQ;
          end else begin
            cmd_state_reg <= CMD_IDLE;
            cmd_done_reg  <= 1'b1;
          end
        end
        CMD_LOCK_REQ: begin
          if (cmd_lock_hit) begin
            cmd_state_reg <= CMD_IDLE;
            cmd_done_reg  <= 1'b1;
          end else if (issue_lock) begin
            cmd_state_reg <= CMD_LOCK_FILL;
          end
        end
        default: begin
          if (fill_complete) begin
            cmd_state_reg <= CMD_IDLE;
            cmd_done_reg  <= 1'b1;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Error events
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg  <= 2'b00;
      err_uncorr_reg <= 2'b00;
      err_synd_reg   <= 16'd0;
      err_addr_reg   <= 64'd0;
    end else begin
      err_valid_reg[0] <= f2_check_err && !f2_tag_err;
      err_valid_reg[1] <= f2_tag_err;
      err_uncorr_reg   <= {f2_tag_err && f2_double[f2_bad_way], 1'b0};
      if (f2_check_err && !f2_tag_err) begin
        err_synd_reg[7:0]  <= f2_check_bad;
        err_addr_reg[31:0] <= {f2_addr_reg, 5'd0};
      end
      if (f2_tag_err) begin
        err_synd_reg[15:8] <= f2_synd[f2_bad_way];
        err_addr_reg[63:32] <= f2_double[f2_bad_way] ? {{TAG_W{1'b0}}, f2_set_reg, 6'd0} :
                               {f2_fix_tag, f2_set_reg, 6'd0};
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign l1_req_valid = req_valid_reg && !(claim_valid_reg && claim_drop_reg);
  assign l1_req_addr  = req_addr_reg;
  assign l1_req_kind  = req_kind_reg;
  // no command is taken in reset or in the cycle after it
  assign l1_cmd_ready = cmd_open_reg && (cmd_state_reg == CMD_IDLE);
  assign l1_cmd_done  = cmd_done_reg;
  assign err_valid    = err_valid_reg;
  assign err_uncorr   = err_uncorr_reg;
  assign err_synd     = err_synd_reg;
  assign err_addr     = err_addr_reg;

endmodule
