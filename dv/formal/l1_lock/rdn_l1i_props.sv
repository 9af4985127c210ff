// =============================================================================
// rdn_l1i_props.sv : L1 lock properties in proof form
// =============================================================================

module rdn_l1i_props #(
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
    input [2*TAG_W+15:0] tags         [0:SETS-1],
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
    input [       25:0] fill_line
);

  // ===========================================================================
  // One way of one set, chosen by the solver
  // ===========================================================================
  // The undriven pick is free in every cycle. It is taken once, in the first
  // cycle, and then held, so that the solver chooses the set and way.
  wire [  SET_W:0] pick;
  reg              picked_reg = 1'b0;
  reg  [SET_W-1:0] set_sel;
  reg              way_sel;

  always @(posedge clk) begin
    picked_reg <= 1'b1;
    if (!picked_reg) {way_sel, set_sel} <= pick;
  end

  wire valid_sel = way_sel ? valid1[set_sel] : valid0[set_sel];
  wire lock_sel = way_sel ? lock1[set_sel] : lock0[set_sel];
  wire lock_other = way_sel ? lock0[set_sel] : lock1[set_sel];
  wire [2*TAG_W+15:0] tag_word_sel = tags[set_sel];
  wire [TAG_W-1:0] tag_sel = way_sel ? tag_word_sel[TAG_W+8+:TAG_W] : tag_word_sel[TAG_W-1:0];
  wire [TAG_W-1:0] tag_other = way_sel ? tag_word_sel[TAG_W-1:0] : tag_word_sel[TAG_W+8+:TAG_W];

  // forced invalidates, unlock-all and a tag double-bit error may drop a lock
  wire        unlock = cmd_unlock_all || (cmd_inv_all && cmd_force) ||
                       (cmd_inv_line && cmd_force && cmd_match[way_sel] && (cmd_set == set_sel)) ||
                       (f2_tag_err && f2_double[f2_bad_way] && (f2_bad_way == way_sel) &&
                        (f2_set == set_sel));

  // ===========================================================================
  // Previous cycle
  // ===========================================================================
  reg run_reg = 1'b0;
  reg valid_prev_reg;
  reg lock_prev_reg;
  reg unlock_prev_reg;
  reg [TAG_W-1:0] tag_prev_reg;
  reg fill_prev_reg;
  reg [TAG_W-1:0] fill_tag_prev_reg;

  always @(posedge clk) begin
    run_reg           <= rst_n;
    valid_prev_reg    <= valid_sel;
    lock_prev_reg     <= lock_sel;
    unlock_prev_reg   <= unlock;
    tag_prev_reg      <= tag_sel;
    fill_prev_reg     <= fill_complete && (fill_set == set_sel) && (fill_way == way_sel);
    fill_tag_prev_reg <= fill_line[25:SET_W];
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always @(*) begin
    if (rst_n && run_reg) begin
      // at most one locked way
      one_lock : assert (!(lock0[set_sel] && lock1[set_sel]));

      // a locked way keeps its lock and tag
      lock_kept : assert (!lock_prev_reg || unlock_prev_reg || lock_sel);
      tag_kept : assert (!lock_prev_reg || unlock_prev_reg || (tag_sel == tag_prev_reg));

      // a request for a locked line refills its own way
      refill_own_way :
      assert (!(issue && (issue_set == set_sel) && lock_sel &&
                                 (issue_tag == tag_sel)) || (issue_way == way_sel));

      // a way becomes valid only by a fill of the line its tag names, and
      // never beside a locked copy of that line
      install_tag :
      assert (valid_prev_reg || !valid_sel || (fill_prev_reg && (tag_sel == fill_tag_prev_reg)));
      install_not_locked_twice :
      assert (valid_prev_reg || !valid_sel || !lock_other || (tag_other != tag_sel));

      // fill data never overwrites a valid line
      beat_empty_way :
      assert (!(beat_write && (fill_set == set_sel) && (fill_way == way_sel)) || !valid_sel);
    end
  end

endmodule

bind rdn_l1i rdn_l1i_props #(
    .SET_W(SET_W)
) u_l1i_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .valid0        (valid_reg[0]),
    .valid1        (valid_reg[1]),
    .lock0         (lock_reg[0]),
    .lock1         (lock_reg[1]),
    .tags          (u_tags.mem),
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
    .fill_line     (fill_line)
);
