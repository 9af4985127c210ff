// =============================================================================
// l1_lock_formal.sv : L1 lock retention proof harness
// =============================================================================

`include "rdn_defs.vh"

module l1_lock_formal (
    input         clk,
    input         rst_n,
    input         lk_valid,
    input [ 26:0] lk_addr,
    input         lk_flush,
    input         l1_req_ready,
    input         l1_rsp_valid,
    input         l1_rsp_beat,
    input [255:0] l1_rsp_data,
    input [  1:0] l1_rsp_status,
    input         l1_cmd_valid,
    input [  2:0] l1_cmd_op,
    input         l1_cmd_force,
    input [ 25:0] l1_cmd_addr
);

  // Two sets keep the tag arrays small. Sets only meet in invalidate-all and
  // unlock-all, which two sets already cover.
  localparam SET_W = 1;

  // Addresses use the two low tag bits only. Tags are only compared and
  // protected, so four lines per set show every case.
  localparam TAG_FREE_W = 2;

  localparam L2_IDLE = 2'd0;
  localparam L2_BEAT0 = 2'd1;
  localparam L2_BEAT1 = 2'd2;

  wire         lk_ready;
  wire [  1:0] lk_fault;
  wire [255:0] f2_data;
  wire         f2_rewind;
  wire         l1_req_valid;
  wire [ 25:0] l1_req_addr;
  wire [  1:0] l1_req_kind;
  wire         l1_cmd_ready;
  wire         l1_cmd_done;
  wire [  1:0] err_valid;
  wire [  1:0] err_uncorr;
  wire [ 15:0] err_synd;
  wire [ 63:0] err_addr;

  rdn_l1i #(
      .SET_W(SET_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lk_valid     (lk_valid),
      .lk_addr      (lk_addr),
      .lk_flush     (lk_flush),
      .lk_ready     (lk_ready),
      .lk_fault     (lk_fault),
      .f2_data      (f2_data),
      .f2_rewind    (f2_rewind),
      .l1_req_valid (l1_req_valid),
      .l1_req_ready (l1_req_ready),
      .l1_req_addr  (l1_req_addr),
      .l1_req_kind  (l1_req_kind),
      .l1_rsp_valid (l1_rsp_valid),
      .l1_rsp_beat  (l1_rsp_beat),
      .l1_rsp_data  (l1_rsp_data),
      .l1_rsp_status(l1_rsp_status),
      .l1_cmd_valid (l1_cmd_valid),
      .l1_cmd_ready (l1_cmd_ready),
      .l1_cmd_op    (l1_cmd_op),
      .l1_cmd_force (l1_cmd_force),
      .l1_cmd_addr  (l1_cmd_addr),
      .l1_cmd_done  (l1_cmd_done),
      .err_valid    (err_valid),
      .err_uncorr   (err_uncorr),
      .err_synd     (err_synd),
      .err_addr     (err_addr)
  );

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @(*) begin
    if (first_reg) assume (!rst_n);
    assume (lk_addr[26:SET_W+1+TAG_FREE_W] == 0);
    assume (l1_cmd_addr[25:SET_W+TAG_FREE_W] == 0);
  end

  // ===========================================================================
  // L2 side: two beats in order for each request taken
  // ===========================================================================
  reg [1:0] l2_state_reg;
  reg [1:0] l2_status_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      l2_state_reg <= L2_IDLE;
    end else begin
      if (l1_req_valid && l1_req_ready) l2_state_reg <= L2_BEAT0;
      if (l1_rsp_valid && !l1_rsp_beat) l2_state_reg <= L2_BEAT1;
      if (l1_rsp_valid && l1_rsp_beat) l2_state_reg <= L2_IDLE;
    end
    if (l1_rsp_valid && !l1_rsp_beat) l2_status_reg <= l1_rsp_status;
  end

  always @(*) begin
    if (!rst_n || (l2_state_reg == L2_IDLE)) assume (!l1_rsp_valid);
    if (l2_state_reg == L2_BEAT0) assume (!l1_rsp_valid || !l1_rsp_beat);
    if (l2_state_reg == L2_BEAT1) begin
      assume (!l1_rsp_valid || (l1_rsp_beat && (l1_rsp_status == l2_status_reg)));
    end
  end

  // L1 keeps one request outstanding
  always @(*) begin
    if (rst_n && !first_reg) one_request : assert (!l1_req_valid || (l2_state_reg == L2_IDLE));
  end

  // ===========================================================================
  // Commands held until taken
  // ===========================================================================
  reg        cmd_wait_reg;
  reg [ 2:0] cmd_op_reg;
  reg        cmd_force_reg;
  reg [25:0] cmd_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) cmd_wait_reg <= 1'b0;
    else cmd_wait_reg <= l1_cmd_valid && !l1_cmd_ready;
    cmd_op_reg    <= l1_cmd_op;
    cmd_force_reg <= l1_cmd_force;
    cmd_addr_reg  <= l1_cmd_addr;
  end

  always @(*) begin
    if (l1_cmd_valid) assume (l1_cmd_op <= `RDN_L1_CMD_UNLOCK_ALL);
    if (rst_n && cmd_wait_reg) begin
      assume (l1_cmd_valid);
      assume (l1_cmd_op == cmd_op_reg);
      assume (l1_cmd_force == cmd_force_reg);
      assume (l1_cmd_addr == cmd_addr_reg);
    end
  end

  // ===========================================================================
  // Invariants for induction
  // ===========================================================================
  // Every tag that a present way or a fill relies on carries its check bits,
  // a line is held once per set, and fills, claims and repairs keep the tags
  // of their own lines.
  localparam TAG_W = 26 - SET_W;

  wire [TAG_W+7:0] tag_word[0:1][0:1];
  wire [7:0] tag_code[0:1][0:1];
  wire [TAG_W-1:0] tag_of[0:1][0:1];
  wire coded[0:1][0:1];
  wire valid_of[0:1][0:1];
  wire lock_of[0:1][0:1];

  genvar way_index;
  genvar set_index;
  generate
    for (way_index = 0; way_index < 2; way_index = way_index + 1) begin : g_way
      for (set_index = 0; set_index < 2; set_index = set_index + 1) begin : g_set
        assign tag_word[way_index][set_index] = dut.u_tags.mem[set_index][way_index*(TAG_W+8)+:TAG_W+8];
        assign tag_of[way_index][set_index] = tag_word[way_index][set_index][TAG_W-1:0];
        assign valid_of[way_index][set_index] = dut.valid_reg[way_index][set_index];
        assign lock_of[way_index][set_index] = dut.lock_reg[way_index][set_index];
        rdn_secded_enc u_enc (
            .data ({{(64 - TAG_W) {1'b0}}, tag_of[way_index][set_index]}),
            .check(tag_code[way_index][set_index])
        );
        assign coded[way_index][set_index] = tag_word[way_index][set_index][TAG_W+7:TAG_W] ==
                                             tag_code[way_index][set_index];

        wire other_same = (valid_of[!way_index][set_index] || lock_of[!way_index][set_index]) &&
                          (tag_of[!way_index][set_index] == tag_of[way_index][set_index]);

        always @(*) begin
          if (rst_n && !first_reg) begin
            if (way_index == 0) set_one_lock : assert (!(lock_of[0][set_index] && lock_of[1][set_index]));
            present_coded : assert (!(valid_of[way_index][set_index] || lock_of[way_index][set_index]) ||
                                    coded[way_index][set_index]);
            present_once : assert (!(valid_of[way_index][set_index] || lock_of[way_index][set_index]) ||
                                    !other_same);
            present_narrow : assert (!(valid_of[way_index][set_index] || lock_of[way_index][set_index]) ||
                                      (tag_of[way_index][set_index][TAG_W-1:TAG_FREE_W] == 0));
          end
        end
      end
    end
  endgenerate

  wire [SET_W-1:0] fill_set = dut.u_fill.fill_set_reg;
  wire fill_way = dut.u_fill.fill_way_reg;
  wire [TAG_W-1:0] fill_tag = dut.u_fill.fill_line_reg[25:SET_W];
  wire claim_pending = dut.u_fill.claim_valid_reg;
  wire [SET_W-1:0] repair_set = dut.u_fill.repair_line_reg[SET_W-1:0];
  wire [TAG_W-1:0] repair_tag = dut.u_fill.repair_line_reg[25:SET_W];
  wire repair_way = dut.u_fill.repair_way_reg;

  // A repair claim writes no tag, so its way holds the fill's tag already.
  wire fill_tagged = dut.u_fill.fill_active_reg && (!claim_pending || dut.u_fill.claim_repair_reg);

  always @(*) begin
    if (rst_n && !first_reg) begin
      // fill in flight
      fill_way_tag : assert (!fill_tagged || (tag_of[fill_way][fill_set] == fill_tag));
      fill_way_coded : assert (!fill_tagged || coded[fill_way][fill_set]);
      fill_other_absent :
      assert (!fill_tagged ||
              !((valid_of[!fill_way][fill_set] || lock_of[!fill_way][fill_set]) &&
                (tag_of[!fill_way][fill_set] == fill_tag)));
      fill_line_set : assert (!dut.u_fill.fill_active_reg || (dut.u_fill.fill_line_reg[SET_W-1:0] == fill_set));
      fill_way_empty : assert (!(dut.u_fill.fill_active_reg && !claim_pending) || !valid_of[fill_way][fill_set]);

      // lines held by the fill, the repair, F2 and a command use the low tag
      // bits only, as the addresses do
      fill_narrow : assert (!dut.u_fill.fill_active_reg || (fill_tag[TAG_W-1:TAG_FREE_W] == 0));
      repair_narrow : assert (!dut.u_fill.repair_valid_reg || (repair_tag[TAG_W-1:TAG_FREE_W] == 0));
      f2_narrow : assert (!dut.f2_valid_reg || (dut.f2_addr_reg[26:SET_W+1+TAG_FREE_W] == 0));
      cmd_narrow :
      assert ((dut.u_cmd.state_reg == 3'd0) || (dut.u_cmd.addr_reg[25:SET_W+TAG_FREE_W] == 0));

      // set and way of the properties chosen
      picked : assert (dut.u_l1i_props.picked_reg);

      // way claimed in this cycle
      claim_locked_tag :
      assert (!(claim_pending && !dut.u_fill.claim_drop_reg && !dut.u_fill.claim_repair_reg && lock_of[fill_way][fill_set]) ||
              (tag_of[fill_way][fill_set] == fill_tag));
      claim_other_absent :
      assert (!(claim_pending && !dut.u_fill.claim_drop_reg) ||
              !((valid_of[!fill_way][fill_set] || lock_of[!fill_way][fill_set]) &&
                (tag_of[!fill_way][fill_set] == fill_tag)));
      claim_fill : assert (!claim_pending || dut.u_fill.fill_active_reg);
      claim_locked_empty :
      assert (!(claim_pending && !dut.u_fill.claim_drop_reg && lock_of[fill_way][fill_set]) ||
              !valid_of[fill_way][fill_set]);
      claim_kind : assert (!(dut.u_fill.claim_drop_reg && dut.u_fill.claim_repair_reg));
      claim_request : assert (!claim_pending || dut.u_fill.req_valid_reg);

      // repair waiting for the request port
      repair_tag_kept : assert (!dut.u_fill.repair_valid_reg || (tag_of[repair_way][repair_set] == repair_tag));
      repair_coded : assert (!dut.u_fill.repair_valid_reg || coded[repair_way][repair_set]);
      repair_other_absent :
      assert (!dut.u_fill.repair_valid_reg ||
              !((valid_of[!repair_way][repair_set] || lock_of[!repair_way][repair_set]) &&
                (tag_of[!repair_way][repair_set] == repair_tag)));
      repair_way_empty : assert (!dut.u_fill.repair_valid_reg || !valid_of[repair_way][repair_set]);
      repair_way_free :
      assert (!(dut.u_fill.repair_valid_reg && dut.u_fill.fill_active_reg) ||
              (fill_set != repair_set) || (fill_way != repair_way));
      repair_not_filling :
      assert (!(dut.u_fill.repair_valid_reg && dut.u_fill.fill_active_reg) || (dut.u_fill.fill_line_reg != dut.u_fill.repair_line_reg));

      // The words used by F2, by a command and by a claim are the stored
      // word of their set
      f2_set_addr : assert (!dut.f2_valid_reg || (dut.f2_set_reg == dut.f2_addr_reg[SET_W:1]));
      f2_word : assert (!dut.f2_valid_reg || (dut.tag_word == dut.u_tags.mem[dut.f2_set_reg]));
      cmd_word :
      assert (!((dut.u_cmd.state_reg == 3'd2) || (dut.u_cmd.state_reg == 3'd3) || (dut.u_cmd.state_reg == 3'd4)) ||
              (dut.cmd_word == dut.u_tags.mem[dut.cmd_set]));
      claim_word :
      assert (!(claim_pending && !dut.u_fill.claim_repair_reg) || (dut.u_fill.claim_word_reg == dut.u_tags.mem[fill_set]));
      cmd_idle_f2 : assert (!(dut.u_cmd.state_reg == 3'd2) || !dut.f2_valid_reg);

      // beats belong to the fill in flight, after its request was taken
      request_fill : assert (!dut.u_fill.req_valid_reg || dut.u_fill.fill_active_reg);
      answer_fill : assert ((l2_state_reg == L2_IDLE) || (dut.u_fill.fill_active_reg && !dut.u_fill.req_valid_reg));
      pending_fill : assert ((dut.u_fill.pend_valid_reg == 2'b00) || (dut.u_fill.fill_active_reg && !dut.u_fill.req_valid_reg));
      beat1_after_beat0 : assert (!dut.u_fill.pend_valid_reg[1] || (l2_state_reg == L2_IDLE));
      beat0_waits : assert (!dut.u_fill.pend_valid_reg[0] || (l2_state_reg != L2_BEAT0));
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  wire repair_locked = dut.lock_reg[dut.u_fill.repair_way_reg][dut.u_fill.repair_line_reg[SET_W-1:0]];

  always @(*) begin
    if (rst_n && !first_reg) begin
      lock_filled : cover (dut.fill_complete && dut.u_fill.fill_lock_reg && dut.fill_good);
      locked_refetch : cover (dut.u_fill.issue_repair && repair_locked);
    end
  end

endmodule
