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
  wire         lk_hit;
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
      .lk_hit       (lk_hit),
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
  // Reachability
  // ===========================================================================
  wire repair_locked = dut.lock_reg[dut.repair_way_reg][dut.repair_line_reg[SET_W-1:0]];

  always @(*) begin
    if (rst_n && !first_reg) begin
      lock_filled : cover (dut.fill_complete && dut.fill_lock_reg && dut.fill_good);
      locked_refetch : cover (dut.issue_repair && repair_locked);
    end
  end

endmodule
