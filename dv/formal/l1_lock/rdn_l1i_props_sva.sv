// =============================================================================
// rdn_l1i_props_sva.sv : L1 lock properties as bound assertions
// =============================================================================

module rdn_l1i_props_sva #(
    parameter SET_W = 7,
    parameter SETS  = 1 << SET_W,
    parameter TAG_W = 26 - SET_W
) (
    input               clk,
    input               rst_n,
    input [   SETS-1:0] valid0,
    input [   SETS-1:0] valid1,
    input [   SETS-1:0] lock0,
    input [   SETS-1:0] lock1,
    input               tag_wr_en,
    input [  SET_W-1:0] tag_wr_set,
    input [2*TAG_W+15:0] tag_wr_word,
    input               cmd_inv_all,
    input               cmd_inv_line,
    input               cmd_unlock_all,
    input               cmd_force,
    input [  SET_W-1:0] cmd_set,
    input [        1:0] cmd_match,
    input               f2_tag_err,
    input [        1:0] f2_double,
    input               f2_bad_way,
    input [  SET_W-1:0] f2_set,
    input               issue,
    input               issue_way,
    input [  SET_W-1:0] issue_set,
    input [  TAG_W-1:0] issue_tag,
    input               beat_write,
    input               fill_complete,
    input               fill_way,
    input [  SET_W-1:0] fill_set,
    input [       25:0] fill_line,
    input               l1_req_valid,
    input               l1_req_ready,
    input               l1_rsp_valid,
    input               l1_rsp_beat
);

  wire [SETS-1:0] valid[0:1];
  wire [SETS-1:0] lock [0:1];

  // Tags as the cache wrote them into its tag RAM, both ways of a set in
  // one word.
  reg  [2*TAG_W+15:0] tags_reg[0:SETS-1];
  wire [ TAG_W+7:0] tag0[0:SETS-1];
  wire [ TAG_W+7:0] tag1[0:SETS-1];

  always @(posedge clk) if (tag_wr_en) tags_reg[tag_wr_set] <= tag_wr_word;

  genvar index;
  generate
    for (index = 0; index < SETS; index = index + 1) begin : g_tags
      assign tag0[index] = tags_reg[index][TAG_W+7:0];
      assign tag1[index] = tags_reg[index][2*TAG_W+15:TAG_W+8];
    end
  endgenerate

  assign valid[0] = valid0;
  assign valid[1] = valid1;
  assign lock[0]  = lock0;
  assign lock[1]  = lock1;

  // out of reset in the previous cycle as well
  reg run_reg;

  always @(posedge clk) run_reg <= rst_n;

  // ===========================================================================
  // One request outstanding
  // ===========================================================================
  // A request taken waits for both beats of its answer.
  reg request_open_reg;

  always @(posedge clk) begin
    if (!rst_n) request_open_reg <= 1'b0;
    else if (l1_req_valid && l1_req_ready) request_open_reg <= 1'b1;
    else if (l1_rsp_valid && l1_rsp_beat) request_open_reg <= 1'b0;
  end

  one_request :
  assert property (@(posedge clk) disable iff (!rst_n || !run_reg) l1_req_valid |-> !request_open_reg);

  genvar set;
  genvar way;
  generate
    for (set = 0; set < SETS; set = set + 1) begin : g_set
      one_lock :
      assert property (@(posedge clk) disable iff (!rst_n) !(lock0[set] && lock1[set]));

      for (way = 0; way < 2; way = way + 1) begin : g_way
        wire [TAG_W-1:0] tag = way ? tag1[set][TAG_W-1:0] : tag0[set][TAG_W-1:0];
        wire [TAG_W-1:0] tag_other = way ? tag0[set][TAG_W-1:0] : tag1[set][TAG_W-1:0];
        wire unlock = cmd_unlock_all || (cmd_inv_all && cmd_force) ||
                      (cmd_inv_line && cmd_force && cmd_match[way] && (cmd_set == set)) ||
                      (f2_tag_err && f2_double[f2_bad_way] && (f2_bad_way == way) &&
                       (f2_set == set));
        wire fill_here = fill_complete && (fill_set == set) && (fill_way == way);

        // previous cycle, kept here rather than by $past inside sequences
        reg valid_prev_reg;
        reg lock_prev_reg;
        reg unlock_prev_reg;
        reg [TAG_W-1:0] tag_prev_reg;
        reg fill_prev_reg;
        reg [TAG_W-1:0] fill_tag_prev_reg;

        always @(posedge clk) begin
          valid_prev_reg    <= valid[way][set];
          lock_prev_reg     <= lock[way][set];
          unlock_prev_reg   <= unlock;
          tag_prev_reg      <= tag;
          fill_prev_reg     <= fill_here;
          fill_tag_prev_reg <= fill_line[25:SET_W];
        end

        lock_kept :
        assert property (@(posedge clk) disable iff (!rst_n || !run_reg)
            lock_prev_reg && !unlock_prev_reg |-> lock[way][set] && (tag == tag_prev_reg));

        refill_own_way :
        assert property (@(posedge clk) disable iff (!rst_n)
            issue && (issue_set == set) && lock[way][set] && (issue_tag == tag) |->
            issue_way == way);

        install_tag :
        assert property (@(posedge clk) disable iff (!rst_n || !run_reg)
            valid[way][set] && !valid_prev_reg |-> fill_prev_reg && (tag == fill_tag_prev_reg));

        install_not_locked_twice :
        assert property (@(posedge clk) disable iff (!rst_n || !run_reg)
            valid[way][set] && !valid_prev_reg |-> !(lock[!way][set] && (tag_other == tag)));

        beat_empty_way :
        assert property (@(posedge clk) disable iff (!rst_n)
            beat_write && (fill_set == set) && (fill_way == way) |-> !valid[way][set]);
      end
    end
  endgenerate

endmodule

bind rdn_l1i rdn_l1i_props_sva #(
    .SET_W(SET_W)
) u_l1i_props_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .valid0        (valid_reg[0]),
    .valid1        (valid_reg[1]),
    .lock0         (lock_reg[0]),
    .lock1         (lock_reg[1]),
    .tag_wr_en     (tag_wr_en),
    .tag_wr_set    (tag_wr_set),
    .tag_wr_word   (tag_wr_word),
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
    .beat_write    (beat_write),
    .fill_complete (fill_complete),
    .fill_way      (fill_way),
    .fill_set      (fill_set),
    .fill_line     (fill_line),
    .l1_req_valid  (l1_req_valid),
    .l1_req_ready  (l1_req_ready),
    .l1_rsp_valid  (l1_rsp_valid),
    .l1_rsp_beat   (l1_rsp_beat)
);
