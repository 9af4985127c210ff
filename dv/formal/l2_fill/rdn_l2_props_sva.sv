// =============================================================================
// rdn_l2_props_sva.sv : L2 fill delivery properties as bound assertions
// =============================================================================

module rdn_l2_props_sva #(
    parameter SETS = 512
) (
    input        clk,
    input        rst_n,
    input        l1_req_valid,
    input        l1_req_ready,
    input [25:0] l1_req_addr,
    input        l1_rsp_valid,
    input        l1_rsp_beat,
    input [ 1:0] l1_rsp_status,
    input [25:0] rsp_line,
    input        l2_ar_valid,
    input        l2_ar_ready,
    input [ 1:0] l2_ar_id,
    input        l2_r_valid,
    input        l2_r_ready,
    input [ 1:0] l2_r_id,
    input        l2_r_last,
    input [ 3:0] mshr_busy,
    input [ 7:0] mshr_beat,
    input        fire_alloc,
    input [ 1:0] alloc_index,
    input        grant_cpl,
    input [ 1:0] grant_index,
    input        fire_cpl,
    input        fire_again,
    input [ 1:0] cpl_index,
    input        cpl_found,
    input [ 3:0] mshr_done,
    input        c_valid,
    input        c_go,
    input        walk_busy,
    input        walk_hold
);

  localparam MSHRS = 4;

  localparam L1_IDLE = 2'd0;
  localparam L1_WAIT = 2'd1;
  localparam L1_BEAT1 = 2'd2;

  localparam ID_FREE = 2'd0;
  localparam ID_ALLOC = 2'd1;
  localparam ID_READ = 2'd2;
  localparam ID_DONE = 2'd3;

  // ===========================================================================
  // L1 request state
  // ===========================================================================
  reg [ 1:0] l1_state_reg;
  reg [25:0] l1_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1_state_reg <= L1_IDLE;
    end else begin
      if (l1_req_valid && l1_req_ready) l1_state_reg <= L1_WAIT;
      if (l1_rsp_valid && !l1_rsp_beat) l1_state_reg <= L1_BEAT1;
      if (l1_rsp_valid && l1_rsp_beat) l1_state_reg <= L1_IDLE;
    end
    if (l1_req_valid && l1_req_ready) l1_line_reg <= l1_req_addr;
  end

  // ===========================================================================
  // MSHR life and read beats per ID
  // ===========================================================================
  reg [1:0] id_state_reg[0:MSHRS-1];
  reg [1:0] r_count_reg[0:MSHRS-1];
  reg [MSHRS-1:0] cpl_granted_reg;

  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < MSHRS; index = index + 1) begin
        id_state_reg[index] <= ID_FREE;
        r_count_reg[index]  <= 2'd0;
      end
      cpl_granted_reg <= {MSHRS{1'b0}};
    end else begin
      if (fire_alloc) id_state_reg[alloc_index] <= ID_ALLOC;
      if (l2_ar_valid && l2_ar_ready) id_state_reg[l2_ar_id] <= ID_READ;
      if (l2_r_valid && l2_r_ready) begin
        r_count_reg[l2_r_id] <= r_count_reg[l2_r_id] + 2'd1;
        if (l2_r_last) id_state_reg[l2_r_id] <= ID_DONE;
      end
      if (grant_cpl) cpl_granted_reg[grant_index] <= 1'b1;
      // a failed prefetch with joined requesters reads its line again
      if (fire_cpl) begin
        id_state_reg[cpl_index]    <= fire_again ? ID_ALLOC : ID_FREE;
        cpl_granted_reg[cpl_index] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // MSHR and AXI properties
  // ===========================================================================
  genvar id;
  generate
    for (id = 0; id < MSHRS; id = id + 1) begin : g_id
      id_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
          mshr_busy[id] == (id_state_reg[id] != ID_FREE));

      id_beats :
      assert property (@(posedge clk) disable iff (!rst_n)
          id_state_reg[id] == ID_READ |-> mshr_beat[id*2+:2] == r_count_reg[id]);
    end
  endgenerate

  alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_alloc |-> id_state_reg[alloc_index] == ID_FREE);

  ar_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2_ar_valid |-> id_state_reg[l2_ar_id] == ID_ALLOC);

  cpl_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_cpl |-> id_state_reg[grant_index] == ID_DONE);

  cpl_grant_once :
  assert property (@(posedge clk) disable iff (!rst_n) grant_cpl |-> !cpl_granted_reg[grant_index]);

  cpl_leave_once :
  assert property (@(posedge clk) disable iff (!rst_n) fire_cpl |-> cpl_granted_reg[cpl_index]);

  // ===========================================================================
  // L1 answer properties
  // ===========================================================================
  rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) l1_rsp_valid |-> l1_state_reg != L1_IDLE);

  rsp_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_rsp_valid && (l1_state_reg == L1_WAIT) |-> !l1_rsp_beat);

  rsp_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_rsp_valid && !l1_rsp_beat |=> l1_rsp_valid && l1_rsp_beat && $stable(
      l1_rsp_status
  ));

  rsp_line_match :
  assert property (@(posedge clk) disable iff (!rst_n) l1_rsp_valid |-> rsp_line == l1_line_reg);

  req_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) l1_req_ready |-> l1_state_reg == L1_IDLE);

  // ===========================================================================
  // Bounded progress
  // ===========================================================================
  localparam PROGRESS_LIMIT = 6;

  // The invalidate walk holds stage C and stage A for its own bounded
  // length, so the other waits are counted outside it.
  localparam WALK_LIMIT = SETS + 3;

  reg [ 2:0] grant_wait_reg;
  reg [ 2:0] stage_c_wait_reg;
  reg [10:0] walk_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_wait_reg   <= 3'd0;
      stage_c_wait_reg <= 3'd0;
      walk_wait_reg    <= 11'd0;
    end else begin
      if (walk_hold) begin
        if (walk_wait_reg != 11'd2047) walk_wait_reg <= walk_wait_reg + 11'd1;
      end else begin
        walk_wait_reg <= 11'd0;
      end
      if (cpl_found && !grant_cpl && !walk_busy) begin
        if (grant_wait_reg != 3'd7) grant_wait_reg <= grant_wait_reg + 3'd1;
      end else begin
        grant_wait_reg <= 3'd0;
      end
      if (c_valid && !c_go && !walk_hold) begin
        if (stage_c_wait_reg != 3'd7) stage_c_wait_reg <= stage_c_wait_reg + 3'd1;
      end else begin
        stage_c_wait_reg <= 3'd0;
      end
    end
  end

  progress_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant_wait_reg < PROGRESS_LIMIT);

  progress_stage_c :
  assert property (@(posedge clk) disable iff (!rst_n) stage_c_wait_reg < PROGRESS_LIMIT);

  progress_walk :
  assert property (@(posedge clk) disable iff (!rst_n) walk_wait_reg < WALK_LIMIT);

  localparam READ_LIMIT = 16;

  reg [4:0] read_wait_reg[0:MSHRS-1];

  always @(posedge clk) begin
    for (index = 0; index < MSHRS; index = index + 1) begin
      if (!rst_n || !mshr_done[index] || (grant_cpl && (grant_index == index)) || walk_busy) begin
        read_wait_reg[index] <= 5'd0;
      end else if (read_wait_reg[index] != 5'd31) begin
        read_wait_reg[index] <= read_wait_reg[index] + 5'd1;
      end
    end
  end

  generate
    for (id = 0; id < MSHRS; id = id + 1) begin : g_read
      progress_read :
      assert property (@(posedge clk) disable iff (!rst_n) read_wait_reg[id] < READ_LIMIT);
    end
  endgenerate

endmodule

bind rdn_l2 rdn_l2_props_sva #(
    .SETS(SETS)
) u_l2_props_sva (
    .clk(clk),
    .rst_n(rst_n),
    .l1_req_valid(l1_req_valid),
    .l1_req_ready(l1_req_ready),
    .l1_req_addr(l1_req_addr),
    .l1_rsp_valid(l1_rsp_valid),
    .l1_rsp_beat(l1_rsp_beat),
    .l1_rsp_status(l1_rsp_status),
    .rsp_line(u_read.e_line_reg),
    .l2_ar_valid(l2_ar_valid),
    .l2_ar_ready(l2_ar_ready),
    .l2_ar_id(l2_ar_id),
    .l2_r_valid(l2_r_valid),
    .l2_r_ready(l2_r_ready),
    .l2_r_id(l2_r_id),
    .l2_r_last(l2_r_last),
    .mshr_busy(mshr_busy),
    .mshr_beat({u_lookup.u_mshr.beat_reg[3], u_lookup.u_mshr.beat_reg[2], u_lookup.u_mshr.beat_reg[1], u_lookup.u_mshr.beat_reg[0]}),
    .fire_alloc(u_lookup.fire_alloc),
    .alloc_index(u_lookup.free_index),
    .grant_cpl(u_lookup.grant_cpl),
    .grant_index(u_lookup.cpl_pick),
    .fire_cpl(fire_cpl),
    .fire_again(fire_cpl && u_lookup.do_again),
    .cpl_index(u_lookup.c_mshr_reg),
    .cpl_found(u_lookup.cpl_found),
    .mshr_done(u_lookup.mshr_done),
    .c_valid(u_lookup.c_valid_reg),
    .c_go(c_go),
    .walk_busy(walk_busy),
    .walk_hold(u_lookup.c_walk_hold)
);
