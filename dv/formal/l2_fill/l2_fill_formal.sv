// =============================================================================
// l2_fill_formal.sv : L2 fill delivery proof harness
// =============================================================================

`include "rdn_defs.vh"

module l2_fill_formal (
    input                      clk,
    input                      rst_n,
    input                      l1_req_valid,
    input [              25:0] l1_req_addr,
    input [               1:0] l1_req_kind,
    input                      l1_fault_valid,
    input [              25:0] l1_fault_line,
    input                      l1_cmd_ready,
    input                      l1_cmd_done,
    input                      l2_ar_ready,
    input                      l2_r_valid,
    input [               1:0] l2_r_id,
    input [             127:0] l2_r_data,
    input [               1:0] l2_r_resp,
    input                      l2_r_last,
    input                      rb_req,
    input                      rb_write,
    input [`RDN_RB_ADDR_W-1:0] rb_addr,
    input [              31:0] rb_wdata,
    input [               3:0] rb_wstrb
);

  // Four sets, so that misses, evictions and locks meet in one set.
  localparam SET_W = 2;
  localparam MSHRS = 4;

  localparam L1_IDLE = 2'd0;
  localparam L1_WAIT = 2'd1;
  localparam L1_BEAT1 = 2'd2;

  localparam ID_FREE = 2'd0;
  localparam ID_ALLOC = 2'd1;
  localparam ID_READ = 2'd2;
  localparam ID_DONE = 2'd3;

  wire         l1_req_ready;
  wire         l1_rsp_valid;
  wire         l1_rsp_beat;
  wire [255:0] l1_rsp_data;
  wire [  1:0] l1_rsp_status;
  wire         l1_cmd_valid;
  wire [  2:0] l1_cmd_op;
  wire         l1_cmd_force;
  wire [ 25:0] l1_cmd_addr;
  wire         l2_ar_valid;
  wire [  1:0] l2_ar_id;
  wire [ 31:0] l2_ar_addr;
  wire         l2_r_ready;
  wire         rb_ack;
  wire [ 31:0] rb_rdata;
  wire         rb_err;
  wire [ 15:0] err_valid;
  wire [ 15:0] err_uncorr;
  wire [ 31:0] err_synd;
  wire [127:0] err_addr;

  rdn_l2 #(
      .SET_W(SET_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .l1_req_valid   (l1_req_valid),
      .l1_req_ready   (l1_req_ready),
      .l1_req_addr    (l1_req_addr),
      .l1_req_kind    (l1_req_kind),
      .l1_rsp_valid   (l1_rsp_valid),
      .l1_rsp_beat    (l1_rsp_beat),
      .l1_rsp_data    (l1_rsp_data),
      .l1_rsp_status  (l1_rsp_status),
      .l1_fault_valid (l1_fault_valid),
      .l1_fault_line  (l1_fault_line),
      .l1_cmd_valid   (l1_cmd_valid),
      .l1_cmd_ready   (l1_cmd_ready),
      .l1_cmd_op      (l1_cmd_op),
      .l1_cmd_force   (l1_cmd_force),
      .l1_cmd_addr    (l1_cmd_addr),
      .l1_cmd_done    (l1_cmd_done),
      .l2_ar_valid    (l2_ar_valid),
      .l2_ar_ready    (l2_ar_ready),
      .l2_ar_id       (l2_ar_id),
      .l2_ar_addr     (l2_ar_addr),
      .l2_r_valid     (l2_r_valid),
      .l2_r_ready     (l2_r_ready),
      .l2_r_id        (l2_r_id),
      .l2_r_data      (l2_r_data),
      .l2_r_resp      (l2_r_resp),
      .l2_r_last      (l2_r_last),
      .rb_req         (rb_req),
      .rb_write       (rb_write),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_wstrb       (rb_wstrb),
      .rb_ack         (rb_ack),
      .rb_rdata       (rb_rdata),
      .rb_err         (rb_err),
      .err_data_valid (err_valid[0]),
      .err_data_uncorr(err_uncorr[0]),
      .err_data_synd  (err_synd[7:0]),
      .err_data_addr  (err_addr[31:0]),
      .err_tag_valid  (err_valid[1]),
      .err_tag_uncorr (err_uncorr[1]),
      .err_tag_synd   (err_synd[15:8]),
      .err_tag_addr   (err_addr[63:32]),
      .err_bus_valid  (err_valid[2]),
      .err_bus_uncorr (err_uncorr[2]),
      .err_bus_synd   (err_synd[23:16]),
      .err_bus_addr   (err_addr[95:64]),
      .err_lock_valid (err_valid[3]),
      .err_lock_uncorr(err_uncorr[3]),
      .err_lock_synd  (err_synd[31:24]),
      .err_lock_addr  (err_addr[127:96])
  );

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  reg first_reg = 1'b1;
  reg run_reg = 1'b0;

  always @(posedge clk) begin
    first_reg <= 1'b0;
    run_reg   <= rst_n;
  end

  always @(*) begin
    if (first_reg) assume (!rst_n);
  end

  // ===========================================================================
  // L1: one request at a time, held until taken
  // ===========================================================================
  reg [ 1:0] l1_state_reg;
  reg [ 1:0] l1_status_reg;
  reg [25:0] l1_line_reg;
  reg        l1_hold_reg;
  reg [25:0] l1_addr_prev_reg;
  reg [ 1:0] l1_kind_prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1_state_reg <= L1_IDLE;
      l1_hold_reg  <= 1'b0;
    end else begin
      l1_hold_reg <= l1_req_valid && !l1_req_ready;
      if (l1_req_valid && l1_req_ready) l1_state_reg <= L1_WAIT;
      if (l1_rsp_valid && !l1_rsp_beat) l1_state_reg <= L1_BEAT1;
      if (l1_rsp_valid && l1_rsp_beat) l1_state_reg <= L1_IDLE;
    end
    if (l1_req_valid && l1_req_ready) l1_line_reg <= l1_req_addr;
    if (l1_rsp_valid && !l1_rsp_beat) l1_status_reg <= l1_rsp_status;
    l1_addr_prev_reg <= l1_req_addr;
    l1_kind_prev_reg <= l1_req_kind;
  end

  always @(*) begin
    if (l1_state_reg != L1_IDLE) assume (!l1_req_valid);
    if (l1_req_valid) assume (l1_req_kind != 2'd3);
    if (rst_n && l1_hold_reg) begin
      assume (l1_req_valid);
      assume (l1_req_addr == l1_addr_prev_reg);
      assume (l1_req_kind == l1_kind_prev_reg);
    end
  end

  // L1 commands: done one or more cycles after each command taken
  reg cmd_open_reg;

  always @(posedge clk) begin
    if (!rst_n) cmd_open_reg <= 1'b0;
    else if (l1_cmd_valid && l1_cmd_ready) cmd_open_reg <= 1'b1;
    else if (l1_cmd_done) cmd_open_reg <= 1'b0;
  end

  always @(*) begin
    if (!cmd_open_reg) assume (!l1_cmd_done);
  end

  // ===========================================================================
  // Register bus: request held until acknowledged, then dropped
  // ===========================================================================
  reg                      rb_hold_reg;
  reg                      rb_acked_reg;
  reg                      rb_write_prev_reg;
  reg [`RDN_RB_ADDR_W-1:0] rb_addr_prev_reg;
  reg [              31:0] rb_wdata_prev_reg;
  reg [               3:0] rb_wstrb_prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_hold_reg  <= 1'b0;
      rb_acked_reg <= 1'b0;
    end else begin
      rb_hold_reg  <= rb_req && !rb_ack;
      rb_acked_reg <= rb_ack;
    end
    rb_write_prev_reg <= rb_write;
    rb_addr_prev_reg  <= rb_addr;
    rb_wdata_prev_reg <= rb_wdata;
    rb_wstrb_prev_reg <= rb_wstrb;
  end

  always @(*) begin
    if (rb_acked_reg) assume (!rb_req);
    if (rst_n && rb_hold_reg) begin
      assume (rb_req);
      assume (rb_write == rb_write_prev_reg);
      assume (rb_addr == rb_addr_prev_reg);
      assume (rb_wdata == rb_wdata_prev_reg);
      assume (rb_wstrb == rb_wstrb_prev_reg);
    end
  end

  // ===========================================================================
  // AXI read side: four beats per read address, any order across IDs
  // ===========================================================================
  reg     [MSHRS-1:0] ar_open_reg;
  reg     [      1:0] r_count_reg                          [0:MSHRS-1];
  reg                 r_hold_reg;
  reg     [      1:0] r_id_prev_reg;
  reg     [      1:0] r_resp_prev_reg;
  reg                 r_last_prev_reg;
  reg     [    127:0] r_data_prev_reg;

  wire                ar_take = l2_ar_valid && l2_ar_ready;
  wire                r_take = l2_r_valid && l2_r_ready;

  integer             index;
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_open_reg <= {MSHRS{1'b0}};
      r_hold_reg  <= 1'b0;
      for (index = 0; index < MSHRS; index = index + 1) r_count_reg[index] <= 2'd0;
    end else begin
      r_hold_reg <= l2_r_valid && !l2_r_ready;
      if (ar_take) ar_open_reg[l2_ar_id] <= 1'b1;
      if (r_take) begin
        r_count_reg[l2_r_id] <= r_count_reg[l2_r_id] + 2'd1;
        if (l2_r_last) ar_open_reg[l2_r_id] <= 1'b0;
      end
    end
    r_id_prev_reg   <= l2_r_id;
    r_resp_prev_reg <= l2_r_resp;
    r_last_prev_reg <= l2_r_last;
    r_data_prev_reg <= l2_r_data;
  end

  always @(*) begin
    if (l2_r_valid) begin
      assume (ar_open_reg[l2_r_id]);
      assume (l2_r_last == (r_count_reg[l2_r_id] == 2'd3));
    end
    if (rst_n && r_hold_reg) begin
      assume (l2_r_valid);
      assume (l2_r_id == r_id_prev_reg);
      assume (l2_r_resp == r_resp_prev_reg);
      assume (l2_r_last == r_last_prev_reg);
      assume (l2_r_data == r_data_prev_reg);
    end
  end

  // ===========================================================================
  // MSHR life: allocated, read address, beats, completion, free
  // ===========================================================================
  reg [1:0] id_state_reg[0:MSHRS-1];
  reg [MSHRS-1:0] cpl_granted_reg;

  wire fire_alloc = dut.u_lookup.fire_alloc;
  wire [1:0] alloc_index = dut.u_lookup.free_index;
  wire grant_cpl = dut.u_lookup.grant_cpl;
  wire [1:0] grant_index = dut.u_lookup.cpl_pick;
  wire fire_cpl = dut.fire_cpl;
  wire [1:0] cpl_index = dut.u_lookup.c_mshr_reg;
  wire [MSHRS-1:0] mshr_busy = dut.mshr_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < MSHRS; index = index + 1) id_state_reg[index] <= ID_FREE;
      cpl_granted_reg <= {MSHRS{1'b0}};
    end else begin
      if (fire_alloc) id_state_reg[alloc_index] <= ID_ALLOC;
      if (ar_take) id_state_reg[l2_ar_id] <= ID_READ;
      if (r_take && l2_r_last) id_state_reg[l2_r_id] <= ID_DONE;
      if (grant_cpl) cpl_granted_reg[grant_index] <= 1'b1;
      // a failed prefetch with joined requesters reads its line again
      if (fire_cpl) begin
        id_state_reg[cpl_index]    <= dut.u_lookup.do_again ? ID_ALLOC : ID_FREE;
        cpl_granted_reg[cpl_index] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  genvar id;
  generate
    for (id = 0; id < MSHRS; id = id + 1) begin : g_id
      always @(*) begin
        if (rst_n && run_reg) begin
          // an MSHR is busy from allocation to the end of its completion
          id_busy : assert (mshr_busy[id] == (id_state_reg[id] != ID_FREE));

          // each beat of its read is counted once
          id_beats :
          assert ((id_state_reg[id] != ID_READ) || (dut.u_lookup.u_mshr.beat_reg[id] == r_count_reg[id]));
        end
      end
    end
  endgenerate

  always @(*) begin
    if (rst_n && run_reg) begin
      // one read address per allocation, one read per ID in flight
      alloc_free : assert (!fire_alloc || (id_state_reg[alloc_index] == ID_FREE));
      ar_once : assert (!l2_ar_valid || (id_state_reg[l2_ar_id] == ID_ALLOC));

      // every completed read enters the pipeline once and leaves it once
      cpl_after_read : assert (!grant_cpl || (id_state_reg[grant_index] == ID_DONE));
      cpl_grant_once : assert (!grant_cpl || !cpl_granted_reg[grant_index]);
      cpl_leave_once : assert (!fire_cpl || cpl_granted_reg[cpl_index]);

      // one two-beat answer per L1 request, for its own line
      rsp_requested : assert (!l1_rsp_valid || (l1_state_reg != L1_IDLE));
      rsp_first : assert (!(l1_rsp_valid && (l1_state_reg == L1_WAIT)) || !l1_rsp_beat);
      rsp_second :
      assert ((l1_state_reg != L1_BEAT1) ||
                           (l1_rsp_valid && l1_rsp_beat && (l1_rsp_status == l1_status_reg)));
      rsp_line : assert (!l1_rsp_valid || (dut.u_read.e_line_reg == l1_line_reg));
      req_ready_idle : assert (!l1_req_ready || (l1_state_reg == L1_IDLE));
    end
  end

  // ===========================================================================
  // Invariants for induction
  // ===========================================================================
  // A granted completion is taken in its MSHR until the MSHR is freed.
  generate
    for (id = 0; id < MSHRS; id = id + 1) begin : g_taken
      always @(*) begin
        if (rst_n && run_reg) begin
          granted_taken :
          assert (!cpl_granted_reg[id] || (dut.u_lookup.u_mshr.taken_reg[id] && dut.u_lookup.u_mshr.busy_reg[id]));

          // an ID reads only between its read address and its last beat,
          // and its beat count starts at zero
          read_open : assert (ar_open_reg[id] == (id_state_reg[id] == ID_READ));
          count_clear : assert ((id_state_reg[id] == ID_READ) || (r_count_reg[id] == 2'd0));
          alloc_beat : assert ((id_state_reg[id] != ID_ALLOC) || (dut.u_lookup.u_mshr.beat_reg[id] == 2'd0));
          pend_alloc : assert (!dut.u_lookup.u_mshr.ar_pend_reg[id] || (id_state_reg[id] == ID_ALLOC));
          granted_done : assert (!cpl_granted_reg[id] || (id_state_reg[id] == ID_DONE));
          read_done :
          assert (!(dut.u_lookup.u_mshr.busy_reg[id] && dut.u_lookup.u_mshr.done_reg[id]) || (id_state_reg[id] == ID_DONE));
          alloc_pending :
          assert ((id_state_reg[id] != ID_ALLOC) || dut.u_lookup.u_mshr.ar_pend_reg[id] ||
                  (dut.u_lookup.u_mshr.ar_valid_reg && (dut.u_lookup.u_mshr.ar_id_reg == id)));
        end
      end
    end
  endgenerate

  always @(*) begin
    if (rst_n && run_reg) begin
      // a completion in the pipeline was granted
      b_granted : assert (!(dut.u_lookup.b_valid_reg && dut.u_lookup.b_src_reg[0]) || cpl_granted_reg[dut.u_lookup.b_mshr_reg]);
      c_granted : assert (!(dut.u_lookup.c_valid_reg && dut.u_lookup.c_src_reg[0]) || cpl_granted_reg[dut.u_lookup.c_mshr_reg]);
      bc_distinct :
      assert (!(dut.u_lookup.b_valid_reg && dut.u_lookup.b_src_reg[0] && dut.u_lookup.c_valid_reg && dut.u_lookup.c_src_reg[0]) ||
              (dut.u_lookup.b_mshr_reg != dut.u_lookup.c_mshr_reg));
      ar_sent_once :
      assert (!dut.u_lookup.u_mshr.ar_valid_reg || ((id_state_reg[dut.u_lookup.u_mshr.ar_id_reg] == ID_ALLOC) &&
                                           !dut.u_lookup.u_mshr.ar_pend_reg[dut.u_lookup.u_mshr.ar_id_reg]));
    end
  end

  // ===========================================================================
  // Invariants for the L1 answer
  // ===========================================================================
  // The one outstanding L1 request is in exactly one place: held for
  // arbitration or in stage B or C, joined to one busy MSHR, or answered from
  // stage D or E.
  localparam SRC_L1 = 1;

  wire             answer_in_b = dut.u_lookup.b_valid_reg && dut.u_lookup.b_src_reg[SRC_L1];
  wire             answer_in_c = dut.u_lookup.c_valid_reg && dut.u_lookup.c_src_reg[SRC_L1];
  wire             answer_in_d = dut.u_read.d_valid_reg && dut.u_read.d_rsp_reg;
  wire             answer_in_e = dut.u_read.e_valid_reg && dut.u_read.e_rsp_reg;
  wire [MSHRS-1:0] answer_in_mshr;
  wire             l1_hold = dut.u_lookup.u_front.l1_hold_reg;
  wire             l1_inflight = dut.u_lookup.u_front.l1_inflight_reg;
  wire             l1_sleep = dut.u_lookup.u_front.l1_sleep_reg;

  generate
    for (id = 0; id < MSHRS; id = id + 1) begin : g_answer
      assign answer_in_mshr[id] = dut.u_lookup.u_mshr.busy_reg[id] && dut.u_lookup.u_mshr.l1_reg[id];

      always @(*) begin
        if (rst_n && run_reg && answer_in_mshr[id]) begin
          answer_mshr_alone :
          assert ((l1_state_reg == L1_WAIT) && !l1_hold && !answer_in_d && !answer_in_e &&
                  ((answer_in_mshr & ~(4'd1 << id)) == 4'd0));
          answer_mshr_line : assert (dut.u_lookup.u_mshr.line_reg[id] == l1_line_reg);
        end
      end
    end
  endgenerate

  always @(*) begin
    if (rst_n && run_reg) begin
      answer_state : assert (l1_state_reg != 2'd3);
      answer_busy : assert (dut.u_lookup.u_front.l1_busy_reg == (l1_state_reg != L1_IDLE));
      answer_none_idle :
      assert ((l1_state_reg != L1_IDLE) ||
              (!l1_hold && (answer_in_mshr == 4'd0) && !answer_in_d && !answer_in_e));
      answer_somewhere :
      assert ((l1_state_reg != L1_WAIT) || l1_hold || (answer_in_mshr != 4'd0) || answer_in_d ||
              (answer_in_e && !dut.u_read.e_phase_reg));
      answer_held_line : assert ((l1_state_reg == L1_IDLE) || (dut.u_lookup.u_front.l1_line_reg == l1_line_reg));
      answer_hold_alone : assert (!l1_hold || (!answer_in_d && !answer_in_e));
      answer_inflight : assert (l1_inflight == (answer_in_b || answer_in_c));
      answer_one_stage : assert (!(answer_in_b && answer_in_c));
      answer_inflight_held : assert (!l1_inflight || l1_hold);
      answer_sleep : assert (!l1_sleep || (l1_hold && !l1_inflight));
      answer_b_line : assert (!answer_in_b || (dut.u_lookup.b_line_reg == l1_line_reg));
      answer_c_line : assert (!answer_in_c || (dut.u_lookup.c_line_reg == l1_line_reg));
      answer_d : assert (!answer_in_d || ((l1_state_reg == L1_WAIT) && !answer_in_e &&
                                          (dut.u_read.d_line_reg == l1_line_reg)));
      answer_e_first :
      assert (!(answer_in_e && !dut.u_read.e_phase_reg) || ((l1_state_reg == L1_WAIT) &&
                                                     (dut.u_read.e_line_reg == l1_line_reg)));
      answer_e_second :
      assert (!(answer_in_e && dut.u_read.e_phase_reg) || ((l1_state_reg == L1_BEAT1) &&
                                                    (dut.u_read.e_line_reg == l1_line_reg)));
      answer_phase : assert (!dut.u_read.e_phase_reg || answer_in_e);
      answer_b_source : assert (!dut.u_lookup.b_valid_reg || ($countones(dut.u_lookup.b_src_reg) == 1));
      answer_c_source : assert (!dut.u_lookup.c_valid_reg || ($countones(dut.u_lookup.c_src_reg) == 1));
    end
  end

  // The cycle after reset starts empty.
  always @(*) begin
    if (rst_n && !run_reg) begin
      answer_reset :
      assert (!dut.run_reg && (l1_state_reg == L1_IDLE) && !dut.u_lookup.u_front.l1_busy_reg && !l1_hold && !l1_inflight &&
              !l1_sleep && !dut.u_lookup.b_valid_reg && !dut.u_lookup.c_valid_reg && !dut.u_read.d_valid_reg && !dut.u_read.e_valid_reg &&
              !dut.u_read.e_phase_reg && (dut.mshr_busy == 4'd0));
    end
  end

  // ===========================================================================
  // Bounded progress
  // ===========================================================================
  // While a finished read waits, a completion is granted within
  // PROGRESS_LIMIT cycles, and stage C never holds a request longer than
  // that. Neither depends on the AXI or L1
  // inputs, because completions take the arbiter ahead of every other source
  // and stage C stalls only for the second beat of an answer and for the
  // write-back of a corrected line. The invalidate walk holds stage C and
  // stage A for at most WALK_LIMIT cycles, which are counted apart.
  localparam PROGRESS_LIMIT = 6;
  localparam WALK_LIMIT = (1 << SET_W) + 3;

  reg [2:0] grant_wait_reg;
  reg [2:0] stage_c_wait_reg;
  reg [3:0] walk_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_wait_reg   <= 3'd0;
      stage_c_wait_reg <= 3'd0;
      walk_wait_reg    <= 4'd0;
    end else begin
      if (dut.u_lookup.c_walk_hold) begin
        if (walk_wait_reg != 4'd15) walk_wait_reg <= walk_wait_reg + 4'd1;
      end else begin
        walk_wait_reg <= 4'd0;
      end
      if (dut.u_lookup.cpl_found && !grant_cpl && !dut.walk_busy) begin
        if (grant_wait_reg != 3'd7) grant_wait_reg <= grant_wait_reg + 3'd1;
      end else begin
        grant_wait_reg <= 3'd0;
      end
      if (dut.u_lookup.c_valid_reg && !dut.c_go && !dut.u_lookup.c_walk_hold) begin
        if (stage_c_wait_reg != 3'd7) stage_c_wait_reg <= stage_c_wait_reg + 3'd1;
      end else begin
        stage_c_wait_reg <= 3'd0;
      end
    end
  end

  always @(*) begin
    if (rst_n && run_reg) begin
      progress_grant : assert (grant_wait_reg < PROGRESS_LIMIT);
      progress_stage_c : assert (stage_c_wait_reg < PROGRESS_LIMIT);
      progress_walk : assert (walk_wait_reg < WALK_LIMIT);
    end
  end

  // Lower IDs win the arbiter, so the read of a higher ID may wait while
  // several of them are granted.
  localparam READ_LIMIT = 16;

  reg [4:0] read_wait_reg[0:MSHRS-1];

  always @(posedge clk) begin
    for (index = 0; index < MSHRS; index = index + 1) begin
      if (!rst_n || !dut.u_lookup.mshr_done[index] || (grant_cpl && (grant_index == index)) || dut.walk_busy) begin
        read_wait_reg[index] <= 5'd0;
      end else if (read_wait_reg[index] != 5'd31) begin
        read_wait_reg[index] <= read_wait_reg[index] + 5'd1;
      end
    end
  end

  generate
    for (id = 0; id < MSHRS; id = id + 1) begin : g_read
      always @(*) begin
        if (rst_n && run_reg) progress_read : assert (read_wait_reg[id] < READ_LIMIT);
      end
    end
  endgenerate

  // ===========================================================================
  // Reachability
  // ===========================================================================
  always @(*) begin
    if (rst_n && run_reg) begin
      four_misses : cover (mshr_busy == 4'hF);
      miss_answered : cover (fire_cpl && dut.cpl_l1_wait);
      miss_answered_bus_error :
      cover (l1_rsp_valid && l1_rsp_beat && (l1_rsp_status == `RDN_FILL_BUS_ERROR));
    end
  end

endmodule
