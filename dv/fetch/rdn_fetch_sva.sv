// =============================================================================
// rdn_fetch_sva.sv : bound checkers of the fetch unit and L1
// =============================================================================

// =============================================================================
// Fetch handshakes
// =============================================================================
module rdn_fetch_sva (
    input         clk,
    input         rst_n,
    input         core_run,
    input         core_soft_reset,
    input         flush,
    input [ 29:0] flush_word,
    input         fd_valid,
    input         fd_ready,
    input [ 31:0] fd_pc,
    input [127:0] fd_syl,
    input [  2:0] fd_count,
    input [  1:0] fd_fault,
    input [ 31:0] fd_next_pc,
    input         l1_req_valid,
    input         l1_req_ready,
    input [ 25:0] l1_req_addr,
    input [  1:0] l1_req_kind,
    input         l1_rsp_valid,
    input         l1_rsp_beat,
    input         l1_cmd_valid,
    input         l1_cmd_ready,
    input         l1_cmd_done
);

  reg        expect_valid_reg;
  reg [31:0] expect_pc_reg;
  reg [ 1:0] outstanding_reg;
  reg        cmd_open_reg;

  always @(posedge clk) begin
    if (!rst_n || core_soft_reset) begin
      expect_valid_reg <= 1'b0;
    end else if (flush) begin
      expect_valid_reg <= 1'b1;
      expect_pc_reg    <= {flush_word, 2'b00};
    end else if (fd_valid && fd_ready) begin
      expect_pc_reg <= fd_next_pc;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 2'd0;
      cmd_open_reg    <= 1'b0;
    end else begin
      if (l1_req_valid && l1_req_ready) outstanding_reg <= outstanding_reg + 2'd1;
      if (l1_rsp_valid && l1_rsp_beat) outstanding_reg <= outstanding_reg - 2'd1;
      if (l1_cmd_done) cmd_open_reg <= 1'b0;
      if (l1_cmd_valid && l1_cmd_ready) cmd_open_reg <= 1'b1;
    end
  end

  // one bundle per handshake, in order, none lost or repeated
  a_bundle_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fd_valid && expect_valid_reg |-> fd_pc == expect_pc_reg);

  a_bundle_hold :
  assert property (@(posedge clk) disable iff (!rst_n || core_soft_reset)
      fd_valid && !fd_ready && !flush |=>
      flush || !core_run ||
      (fd_valid && $stable(
      fd_pc
  ) && $stable(
      fd_syl
  ) && $stable(
      fd_count
  ) && $stable(
      fd_fault
  ) && $stable(
      fd_next_pc
  )));

  a_bundle_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      fd_valid |-> (fd_count >= 3'd1) && (fd_count <= 3'd4));

  // one miss outstanding, request held until taken
  a_one_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_req_valid && l1_req_ready |-> outstanding_reg == 2'd0);

  a_fill_expected :
  assert property (@(posedge clk) disable iff (!rst_n) l1_rsp_valid |-> outstanding_reg == 2'd1);

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_req_valid && !l1_req_ready |=>
      l1_req_valid && $stable(
      l1_req_addr
  ) && $stable(
      l1_req_kind
  ));

  a_cmd_done :
  assert property (@(posedge clk) disable iff (!rst_n) l1_cmd_done |-> cmd_open_reg);

endmodule

// =============================================================================
// Cache invariants
// =============================================================================
module rdn_l1i_sva (
    input         clk,
    input         rst_n,
    input [127:0] valid0,
    input [127:0] valid1,
    input [127:0] lock0,
    input [127:0] lock1,
    input         cmd_inv_all,
    input         cmd_inv_line,
    input         cmd_unlock_all,
    input         cmd_force,
    input [  6:0] cmd_set,
    input [  1:0] cmd_match,
    input         f2_tag_err,
    input [  1:0] f2_double,
    input         f2_bad_way,
    input [  6:0] f2_set,
    input         issue,
    input         issue_way,
    input [  6:0] issue_set,
    input [ 18:0] issue_tag,
    input [ 18:0] issue_raw0,
    input [ 18:0] issue_raw1,
    input         beat_valid,
    input         fill_way,
    input [  6:0] fill_set,
    input         fill_complete,
    input         fill_good,
    input         fill_cancel,
    input [ 18:0] fill_tag,
    input [ 18:0] cmd_tag,
    input         tag_wr_en,
    input [  6:0] tag_wr_set,
    input [ 53:0] tag_wr_word
);

  // Tags as the cache wrote them, so that an injected flip does not hide a
  // second copy of a line.
  reg  [53:0] tags_reg[0:127];
  wire [18:0] fill_tag0;
  wire [18:0] fill_tag1;
  wire [18:0] cmd_tag0;
  wire [18:0] cmd_tag1;

  always @(posedge clk) if (tag_wr_en) tags_reg[tag_wr_set] <= tag_wr_word;

  assign fill_tag0 = tags_reg[fill_set][18:0];
  assign fill_tag1 = tags_reg[fill_set][45:27];
  assign cmd_tag0  = tags_reg[cmd_set][18:0];
  assign cmd_tag1  = tags_reg[cmd_set][45:27];

  reg [127:0] lock0_prev_reg;
  reg [127:0] lock1_prev_reg;
  reg [127:0] free0_reg;
  reg [127:0] free1_reg;
  reg [127:0] free0;
  reg [127:0] free1;
  reg         bad_fill_reg;
  reg         bad_way_reg;
  reg [  6:0] bad_set_reg;

  // lock bits allowed to fall this cycle
  always @(*) begin
    free0 = 128'd0;
    free1 = 128'd0;
    if ((cmd_inv_all && cmd_force) || cmd_unlock_all) begin
      free0 = {128{1'b1}};
      free1 = {128{1'b1}};
    end
    if (cmd_inv_line && cmd_force) begin
      if (cmd_match[0]) free0[cmd_set] = 1'b1;
      if (cmd_match[1]) free1[cmd_set] = 1'b1;
    end
    if (f2_tag_err && f2_double[f2_bad_way]) begin
      if (f2_bad_way) free1[f2_set] = 1'b1;
      else free0[f2_set] = 1'b1;
    end
  end

  always @(posedge clk) begin
    lock0_prev_reg <= lock0;
    lock1_prev_reg <= lock1;
    free0_reg      <= free0;
    free1_reg      <= free1;
    bad_fill_reg   <= fill_complete && !fill_good;
    bad_way_reg    <= fill_way;
    bad_set_reg    <= fill_set;
  end

  a_one_lock_per_set :
  assert property (@(posedge clk) disable iff (!rst_n) (lock0 & lock1) == 128'd0);

  a_lock_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((lock0_prev_reg & ~lock0 & ~free0_reg) == 128'd0) &&
      ((lock1_prev_reg & ~lock1 & ~free1_reg) == 128'd0));

  // a refetch of a locked line goes back into its way
  a_locked_refill0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && lock0[issue_set] && !valid0[issue_set] && (issue_raw0 == issue_tag) |->
      issue_way == 1'b0);

  a_locked_refill1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && lock1[issue_set] && !valid1[issue_set] && (issue_raw1 == issue_tag) |->
      issue_way == 1'b1);

  // fills land only in empty ways, and failed fills stay out
  a_fill_empty_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> !(fill_way ? valid1[fill_set] : valid0[fill_set]));

  // a line is never held in both ways
  a_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_complete && fill_good && !fill_cancel |->
      !(fill_way ? (valid0[fill_set] && (fill_tag0 == fill_tag)) :
                   (valid1[fill_set] && (fill_tag1 == fill_tag))));

  // an invalidate of a line is never undone by a fill that meets it
  a_inv_line_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_inv_line |=>
      !(valid0[cmd_set] && !lock0[cmd_set] && (cmd_tag0 == cmd_tag)) &&
      !(valid1[cmd_set] && !lock1[cmd_set] && (cmd_tag1 == cmd_tag)));

  a_bad_fill_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      bad_fill_reg |-> !(bad_way_reg ? valid1[bad_set_reg] : valid0[bad_set_reg]));

endmodule

bind rdn_fetch rdn_fetch_sva u_fetch_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .core_run       (core_run),
    .core_soft_reset(core_soft_reset),
    .flush          (flush),
    .flush_word     (flush_word),
    .fd_valid       (fd_valid),
    .fd_ready       (fd_ready),
    .fd_pc          (fd_pc),
    .fd_syl         (fd_syl),
    .fd_count       (fd_count),
    .fd_fault       (fd_fault),
    .fd_next_pc     (fd_next_pc),
    .l1_req_valid   (l1_req_valid),
    .l1_req_ready   (l1_req_ready),
    .l1_req_addr    (l1_req_addr),
    .l1_req_kind    (l1_req_kind),
    .l1_rsp_valid   (l1_rsp_valid),
    .l1_rsp_beat    (l1_rsp_beat),
    .l1_cmd_valid   (l1_cmd_valid),
    .l1_cmd_ready   (l1_cmd_ready),
    .l1_cmd_done    (l1_cmd_done)
);

bind rdn_l1i rdn_l1i_sva u_l1i_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .valid0        (valid_reg[0]),
    .valid1        (valid_reg[1]),
    .lock0         (lock_reg[0]),
    .lock1         (lock_reg[1]),
    .cmd_inv_all   (cmd_inv_all),
    .cmd_inv_line  (cmd_inv_line),
    .cmd_unlock_all(cmd_unlock_all),
    .cmd_force     (cmd_force),
    .cmd_set       (cmd_set),
    .cmd_match     (cmd_match),
    .f2_tag_err    (f2_tag_err),
    .f2_double     (f2_double),
    .f2_bad_way    (f2_bad_way),
    .f2_set        (f2_set_reg),
    .issue         (issue),
    .issue_way     (issue_way),
    .issue_set     (issue_set),
    .issue_tag     (issue_tag),
    .issue_raw0    (issue_raw0),
    .issue_raw1    (issue_raw1),
    .beat_valid    (beat_write),
    .fill_way      (fill_way),
    .fill_set      (fill_set),
    .fill_complete (fill_complete),
    .fill_good     (fill_good),
    .fill_cancel   (fill_cancel),
    .fill_tag      (fill_line[25:7]),
    .cmd_tag       (cmd_line[25:7]),
    .tag_wr_en     (tag_wr_en),
    .tag_wr_set    (tag_wr_set),
    .tag_wr_word   (tag_wr_word)
);
