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
  localparam TAG_WORD_W = WAYS * TAG_ENC_W;
  localparam PKT_W = 256;
  localparam SYL_W = 32;
  localparam SYL_N = 8;
  localparam SYL_CHECK_W = 7;
  localparam PKT_CHECK_W = SYL_N * SYL_CHECK_W;
  localparam RAM_DEPTH = 2 * SETS;
  localparam RAM_ADDR_W = SET_W + 1;

  // ===========================================================================
  // State
  // ===========================================================================
  reg  [      SETS-1:0] valid_reg        [0:WAYS-1];
  reg  [      SETS-1:0] lock_reg         [0:WAYS-1];
  reg  [      SETS-1:0] lru_reg;

  // F2 stage
  reg                   f2_valid_reg;
  reg  [     SET_W-1:0] f2_set_reg;
  reg  [          26:0] f2_addr_reg;

  // tag word written in the cycle of its read
  reg                   tag_fwd_reg;
  reg  [TAG_WORD_W-1:0] tag_fwd_word_reg;

  // error events
  reg  [           1:0] err_valid_reg;
  reg  [           1:0] err_uncorr_reg;
  reg  [          15:0] err_synd_reg;
  reg  [          63:0] err_addr_reg;

  // ===========================================================================
  // Fill, claim and command units
  // ===========================================================================
  wire                  fault_match;
  wire [           1:0] fault_status;
  wire                  claim_now;
  wire                  claim_write;
  wire [TAG_WORD_W-1:0] claim_word;
  wire                  issue_lock;
  // observed by the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  issue;
  wire                  issue_way;
  wire [     SET_W-1:0] issue_set;
  wire [    LINE_W-1:0] issue_line;
  wire [     TAG_W-1:0] issue_tag;
  wire [     TAG_W-1:0] issue_raw0;
  wire [     TAG_W-1:0] issue_raw1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  pend_any;
  wire                  beat_write;
  wire                  beat_index;
  wire [     PKT_W-1:0] beat_data;
  wire                  fill_active;
  wire                  fill_way;
  wire [     SET_W-1:0] fill_set;
  wire [    LINE_W-1:0] fill_line;
  wire                  fill_complete;
  wire                  fill_good;
  wire                  fill_cancel;
  wire                  fill_lock;

  wire                  cmd_read;
  wire [     SET_W-1:0] cmd_set;
  wire [    LINE_W-1:0] cmd_line;
  wire [TAG_WORD_W-1:0] cmd_word;
  wire                  cmd_force;
  wire                  cmd_inv_all;
  wire                  cmd_inv_line;
  wire                  cmd_unlock_all;
  wire                  cmd_lock_req;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  cmd_lock_wait;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      WAYS-1:0] cmd_match;
  wire [      WAYS-1:0] cmd_hit;
  wire                  cmd_hit_way;
  wire                  cmd_lock_hit;
  wire [      WAYS-1:0] cmd_lock_free;
  wire [      WAYS-1:0] cmd_lock_set;
  wire                  cmd_fill_match;
  wire [      WAYS-1:0] cmd_set_valid;
  wire [      WAYS-1:0] cmd_set_lock;

  wire                  tag_wr_en;
  wire [     SET_W-1:0] tag_wr_set;
  wire [TAG_WORD_W-1:0] tag_wr_word;

  // ===========================================================================
  // F1 lookup
  // ===========================================================================
  // Fill beats and the tag read of a command take the RAM ports ahead of F1.
  // Every lookup reads both ways, so a beat cannot share a cycle with one.
  wire [     SET_W-1:0] lk_set;
  wire                  lk_half;
  wire                  lk_lookup;

  assign lk_set = lk_addr[SET_W:1];
  assign lk_half = lk_addr[0];
  assign lk_ready = !pend_any && !cmd_read;
  assign lk_lookup = lk_valid && lk_ready && !fault_match;
  assign lk_fault = fault_match ? fault_status : `RDN_FILL_GOOD;

  // ===========================================================================
  // Tag array
  // ===========================================================================
  // Both ways of a set share one word. A claim and a correction never write
  // in one cycle, because a correction gives way to a claim.
  wire                  tag_rd_en;
  wire [     SET_W-1:0] tag_rd_set;
  wire [TAG_WORD_W-1:0] tag_rdata;
  wire [TAG_WORD_W-1:0] tag_word;
  wire                  fix_write;
  wire [TAG_WORD_W-1:0] fix_word;

  assign tag_rd_en   = lk_lookup || cmd_read;
  assign tag_rd_set  = cmd_read ? cmd_set : lk_set;
  assign tag_wr_en   = claim_write || fix_write;
  assign tag_wr_set  = claim_write ? fill_set : f2_set_reg;
  assign tag_wr_word = claim_write ? claim_word : fix_word;

  rdn_ram_1r1w #(
      .DEPTH (SETS),
      .WIDTH (TAG_WORD_W),
      .ADDR_W(SET_W)
  ) u_tags (
      .clk    (clk),
      .rd_en  (tag_rd_en),
      .rd_addr(tag_rd_set),
      .rd_data(tag_rdata),
      .wr_en  (tag_wr_en),
      .wr_addr(tag_wr_set),
      .wr_data(tag_wr_word)
  );

  // The RAM returns the old word when its set is written in the read cycle,
  // so the new word is forwarded instead.
  always @(posedge clk) begin
    if (!rst_n) tag_fwd_reg <= 1'b0;
    else if (tag_rd_en) tag_fwd_reg <= tag_wr_en && (tag_wr_set == tag_rd_set);
    if (tag_rd_en) tag_fwd_word_reg <= tag_wr_word;
  end

  assign tag_word = tag_fwd_reg ? tag_fwd_word_reg : tag_rdata;

  // ===========================================================================
  // Data and check bit arrays
  // ===========================================================================
  wire [      PKT_W-1:0] ram_rdata  [0:WAYS-1];
  wire [PKT_CHECK_W-1:0] check_rdata[0:WAYS-1];
  wire [PKT_CHECK_W-1:0] beat_check;
  wire [ RAM_ADDR_W-1:0] ram_addr;

  assign ram_addr = beat_write ? {fill_set, beat_index} : {lk_set, lk_half};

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

      assign ram_we = beat_write && (fill_way == way);
      assign ram_en = ram_we || lk_lookup;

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

      rdn_ram_1r1w #(
          .DEPTH (RAM_DEPTH),
          .WIDTH (PKT_CHECK_W),
          .ADDR_W(RAM_ADDR_W)
      ) u_check (
          .clk    (clk),
          .rd_en  (lk_lookup),
          .rd_addr({lk_set, lk_half}),
          .rd_data(check_rdata[way]),
          .wr_en  (ram_we),
          .wr_addr({fill_set, beat_index}),
          .wr_data(beat_check)
      );
    end
  endgenerate

  // ===========================================================================
  // F2 tag compare and way select
  // ===========================================================================
  // The valid bits are read in F2, so they show the writes of the F1 cycle
  // as the forwarded tag word does.
  wire [    TAG_W-1:0] f2_tag;
  wire [TAG_ENC_W-1:0] f2_raw       [0:WAYS-1];
  wire [     WAYS-1:0] f2_set_valid;
  wire [     WAYS-1:0] f2_set_lock;
  wire [     WAYS-1:0] f2_match;
  wire                 f2_hit;
  wire                 f2_way;

  assign f2_tag = f2_addr_reg[26:SET_W+1];

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_compare
      assign f2_raw[way] = tag_word[way*TAG_ENC_W+:TAG_ENC_W];
      assign f2_set_valid[way] = valid_reg[way][f2_set_reg];
      assign f2_set_lock[way] = lock_reg[way][f2_set_reg];
      assign f2_match[way] = f2_set_valid[way] && (f2_raw[way][TAG_W-1:0] == f2_tag);
    end
  endgenerate

  assign f2_hit  = f2_match != {WAYS{1'b0}};
  assign f2_way  = !f2_match[0];
  assign f2_data = f2_way ? ram_rdata[1] : ram_rdata[0];

  // ===========================================================================
  // F2 syllable check
  // ===========================================================================
  // The check bits serve for detection only. Any nonzero syndrome fails the
  // syllable, which is then refetched, so no correction is made. Both ways
  // are checked side by side, so the check does not wait for the compare.
  wire [PKT_CHECK_W-1:0] way_check_calc  [0:WAYS-1];
  wire [      SYL_N-1:0] way_check_bad   [0:WAYS-1];
  // observed by the cover points
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PKT_CHECK_W-1:0] f2_check_calc;
  wire [PKT_CHECK_W-1:0] f2_check_stored;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      SYL_N-1:0] f2_check_bad;
  wire                   f2_check_err;

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_check_way
      for (syl = 0; syl < SYL_N; syl = syl + 1) begin : g_syl
        rdn_secded7_enc #(
            .DATA_W(SYL_W)
        ) u_enc (
            .data (ram_rdata[way][syl*SYL_W+:SYL_W]),
            .check(way_check_calc[way][syl*SYL_CHECK_W+:SYL_CHECK_W])
        );

        assign way_check_bad[way][syl] = (way_check_calc[way][syl*SYL_CHECK_W+:SYL_CHECK_W] !=
                                          check_rdata[way][syl*SYL_CHECK_W+:SYL_CHECK_W]);
      end
    end
  endgenerate

  assign f2_check_calc = f2_way ? way_check_calc[1] : way_check_calc[0];
  assign f2_check_stored = f2_way ? check_rdata[1] : check_rdata[0];
  assign f2_check_bad = f2_way ? way_check_bad[1] : way_check_bad[0];
  assign f2_check_err = f2_valid_reg && f2_hit && (f2_check_bad != {SYL_N{1'b0}});

  // ===========================================================================
  // F2 tag check
  // ===========================================================================
  // Only ways that are valid or locked are checked, because other tags are
  // never used.
  wire [   64-1:0] f2_tag_fixed [0:WAYS-1];
  wire [ECC_W-1:0] f2_synd      [0:WAYS-1];
  wire [ WAYS-1:0] f2_single;
  wire [ WAYS-1:0] f2_double;
  wire [ WAYS-1:0] f2_tag_bad;
  wire             f2_tag_err;
  wire             f2_bad_way;
  wire [ECC_W-1:0] f2_fix_check;
  wire [TAG_W-1:0] f2_fix_tag;
  wire             f2_miss;

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_tag_check
      wire unused_poison;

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

  assign f2_tag_bad = (f2_set_valid | f2_set_lock) & (f2_single | f2_double) & {WAYS{f2_valid_reg}};
  assign f2_tag_err = f2_tag_bad != {WAYS{1'b0}};
  assign f2_bad_way = !f2_tag_bad[0];
  assign f2_fix_tag = f2_tag_fixed[f2_bad_way][TAG_W-1:0];

  rdn_secded_enc u_fix_enc (
      .data ({{(64 - TAG_W) {1'b0}}, f2_fix_tag}),
      .check(f2_fix_check)
  );

  // A correction gives way to a claim in the same cycle. The retry of the
  // lookup finds the error again and corrects it then.
  assign fix_write = f2_tag_err && !f2_double[f2_bad_way] && !claim_write;
  assign fix_word[TAG_ENC_W-1:0] = f2_bad_way ? f2_raw[0] : {f2_fix_check, f2_fix_tag};
  assign fix_word[TAG_WORD_W-1:TAG_ENC_W] = f2_bad_way ? {f2_fix_check, f2_fix_tag} : f2_raw[1];

  assign f2_miss = f2_valid_reg && !f2_hit && !f2_tag_err;
  assign f2_rewind = f2_valid_reg && (!f2_hit || f2_tag_err || f2_check_err);

  // ===========================================================================
  // Fill unit
  // ===========================================================================
  assign cmd_set_valid[0] = valid_reg[0][cmd_set];
  assign cmd_set_valid[1] = valid_reg[1][cmd_set];
  assign cmd_set_lock[0] = lock_reg[0][cmd_set];
  assign cmd_set_lock[1] = lock_reg[1][cmd_set];
  assign issue_tag = issue_line[LINE_W-1:SET_W];

  rdn_l1i_fill #(
      .SET_W(SET_W)
  ) u_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .l1_req_valid  (l1_req_valid),
      .l1_req_ready  (l1_req_ready),
      .l1_req_addr   (l1_req_addr),
      .l1_req_kind   (l1_req_kind),
      .l1_rsp_valid  (l1_rsp_valid),
      .l1_rsp_beat   (l1_rsp_beat),
      .l1_rsp_data   (l1_rsp_data),
      .l1_rsp_status (l1_rsp_status),
      .lk_valid      (lk_valid),
      .lk_line       (lk_addr[26:1]),
      .lk_flush      (lk_flush),
      .fault_match   (fault_match),
      .fault_status  (fault_status),
      .f2_miss       (f2_miss),
      .f2_check_err  (f2_check_err),
      .f2_tag_err    (f2_tag_err),
      .f2_way        (f2_way),
      .f2_set        (f2_set_reg),
      .f2_line       (f2_addr_reg[26:1]),
      .f2_word       (tag_word),
      .f2_set_valid  (f2_set_valid),
      .f2_set_lock   (f2_set_lock),
      .f2_set_lru    (lru_reg[f2_set_reg]),
      .cmd_lock_req  (cmd_lock_req),
      .cmd_inv_all   (cmd_inv_all),
      .cmd_inv_line  (cmd_inv_line),
      .cmd_fill_match(cmd_fill_match),
      .cmd_hit       (cmd_hit),
      .cmd_hit_way   (cmd_hit_way),
      .cmd_lock_hit  (cmd_lock_hit),
      .cmd_lock_free (cmd_lock_free),
      .cmd_set       (cmd_set),
      .cmd_line      (cmd_line),
      .cmd_word      (cmd_word),
      .cmd_set_valid (cmd_set_valid),
      .cmd_set_lock  (cmd_set_lock),
      .cmd_set_lru   (lru_reg[cmd_set]),
      .tag_wr_en     (tag_wr_en),
      .tag_wr_set    (tag_wr_set),
      .tag_wr_word   (tag_wr_word),
      .claim_now     (claim_now),
      .claim_write   (claim_write),
      .claim_word    (claim_word),
      .issue         (issue),
      .issue_lock    (issue_lock),
      .issue_way     (issue_way),
      .issue_set     (issue_set),
      .issue_line    (issue_line),
      .issue_raw0    (issue_raw0),
      .issue_raw1    (issue_raw1),
      .pend_any      (pend_any),
      .beat_write    (beat_write),
      .beat_index    (beat_index),
      .beat_data     (beat_data),
      .fill_active   (fill_active),
      .fill_way      (fill_way),
      .fill_set      (fill_set),
      .fill_line     (fill_line),
      .fill_complete (fill_complete),
      .fill_good     (fill_good),
      .fill_cancel   (fill_cancel),
      .fill_lock     (fill_lock)
  );

  // ===========================================================================
  // Command unit
  // ===========================================================================
  rdn_l1i_cmd #(
      .SET_W(SET_W)
  ) u_cmd (
      .clk           (clk),
      .rst_n         (rst_n),
      .l1_cmd_valid  (l1_cmd_valid),
      .l1_cmd_ready  (l1_cmd_ready),
      .l1_cmd_op     (l1_cmd_op),
      .l1_cmd_force  (l1_cmd_force),
      .l1_cmd_addr   (l1_cmd_addr),
      .l1_cmd_done   (l1_cmd_done),
      .tag_word      (tag_word),
      .tag_wr_en     (tag_wr_en),
      .tag_wr_set    (tag_wr_set),
      .tag_wr_word   (tag_wr_word),
      .cmd_read      (cmd_read),
      .set_valid     (cmd_set_valid),
      .set_lock      (cmd_set_lock),
      .claim_now     (claim_now),
      .fill_way      (fill_way),
      .fill_set      (fill_set),
      .fill_active   (fill_active),
      .fill_line     (fill_line),
      .fill_complete (fill_complete),
      .issue_lock    (issue_lock),
      .cmd_set       (cmd_set),
      .cmd_line      (cmd_line),
      .cmd_word      (cmd_word),
      .cmd_force     (cmd_force),
      .cmd_inv_all   (cmd_inv_all),
      .cmd_inv_line  (cmd_inv_line),
      .cmd_unlock_all(cmd_unlock_all),
      .cmd_lock_req  (cmd_lock_req),
      .cmd_lock_wait (cmd_lock_wait),
      .cmd_match     (cmd_match),
      .cmd_hit       (cmd_hit),
      .cmd_hit_way   (cmd_hit_way),
      .cmd_lock_hit  (cmd_lock_hit),
      .cmd_lock_free (cmd_lock_free),
      .cmd_lock_set  (cmd_lock_set),
      .cmd_fill_match(cmd_fill_match)
  );

  // ===========================================================================
  // Valid, lock and LRU
  // ===========================================================================
  // Later statements win: F2 results, then the claim, then the fill, then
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
      // F2 hit, LRU points at the other way
      if (f2_valid_reg && f2_hit) lru_reg[f2_set_reg] <= f2_match[0];

      // F2 errors; a locked way keeps its tag and lock and waits for the
      // refetch of a failed syllable
      if (f2_tag_err) begin
        if (f2_double[f2_bad_way]) begin
          valid_reg[f2_bad_way][f2_set_reg] <= 1'b0;
          lock_reg[f2_bad_way][f2_set_reg]  <= 1'b0;
        end
      end else if (f2_check_err) begin
        valid_reg[f2_way][f2_set_reg] <= 1'b0;
      end

      // way claimed by the request of the previous cycle
      if (claim_now) valid_reg[fill_way][fill_set] <= 1'b0;

      // fill done
      if (fill_complete && fill_good && !fill_cancel && !(cmd_inv_line && cmd_fill_match)) begin
        valid_reg[fill_way][fill_set] <= 1'b1;
        if (fill_lock) lock_reg[fill_way][fill_set] <= 1'b1;
        lru_reg[fill_set] <= !fill_way;
      end

      // commands
      if (cmd_inv_all) begin
        for (index = 0; index < WAYS; index = index + 1) begin
          if (cmd_force) begin
            valid_reg[index] <= {SETS{1'b0}};
            lock_reg[index]  <= {SETS{1'b0}};
          end else begin
            valid_reg[index] <= valid_reg[index] & lock_reg[index];
          end
        end
      end
      if (cmd_inv_line) begin
        for (index = 0; index < WAYS; index = index + 1) begin
          if (cmd_match[index] && (cmd_force || !lock_reg[index][cmd_set])) begin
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
  // The lookup behind a rewind is dropped here as it is in fetch.
  always @(posedge clk) begin
    if (!rst_n) f2_valid_reg <= 1'b0;
    else f2_valid_reg <= lk_lookup && !lk_flush && !f2_rewind;
    if (lk_lookup) begin
      f2_set_reg  <= lk_set;
      f2_addr_reg <= lk_addr;
    end
  end

  // ===========================================================================
  // Error events
  // ===========================================================================
  // A tag single-bit error is reported when its correction is written.
  wire tag_report;

  assign tag_report = f2_tag_err && (f2_double[f2_bad_way] || fix_write);

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg  <= 2'b00;
      err_uncorr_reg <= 2'b00;
      err_synd_reg   <= 16'd0;
      err_addr_reg   <= 64'd0;
    end else begin
      err_valid_reg[0] <= f2_check_err && !f2_tag_err;
      err_valid_reg[1] <= tag_report;
      err_uncorr_reg   <= {tag_report && f2_double[f2_bad_way], 1'b0};
      if (f2_check_err && !f2_tag_err) begin
        err_synd_reg[7:0]  <= f2_check_bad;
        err_addr_reg[31:0] <= {f2_addr_reg, 5'd0};
      end
      if (tag_report) begin
        err_synd_reg[15:8] <= f2_synd[f2_bad_way];
        err_addr_reg[63:32] <= f2_double[f2_bad_way] ? {{TAG_W{1'b0}}, f2_set_reg, 6'd0} :
                               {f2_fix_tag, f2_set_reg, 6'd0};
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign err_valid  = err_valid_reg;
  assign err_uncorr = err_uncorr_reg;
  assign err_synd   = err_synd_reg;
  assign err_addr   = err_addr_reg;

endmodule
