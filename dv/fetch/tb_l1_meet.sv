// =============================================================================
// tb_l1_meet.sv : L1 state writes meeting lookups of the same set
// =============================================================================

`include "rdn_defs.vh"

module tb_l1_meet;

  localparam L2_HIT_LATENCY = 6;
  localparam WAIT_LIMIT = 200;
  localparam LOOK_SPAN = 8;

  // lines of set 5
  localparam [25:0] LINE_X = (26'd1 << 7) | 26'd5;
  localparam [25:0] LINE_A = (26'd2 << 7) | 26'd5;
  localparam [25:0] LINE_Z = (26'd3 << 7) | 26'd5;

  // lookup results by F1 cycle
  localparam RESULT_HIT = 1;
  localparam RESULT_MISS = 2;
  localparam RESULT_WRONG = 3;
  localparam RESULT_DROPPED = 4;

  // ===========================================================================
  // Clock and bookkeeping
  // ===========================================================================
  reg     clk = 1'b0;
  reg     rst_n = 1'b0;
  integer errors = 0;
  integer cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    begin
      errors = errors + 1;
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  // ===========================================================================
  // Design under test
  // ===========================================================================
  reg          lk_valid = 1'b0;
  reg  [ 26:0] lk_addr = 27'd0;
  reg          lk_flush = 1'b0;
  wire         lk_ready;
  wire [  1:0] lk_fault;
  wire [255:0] f2_data;
  wire         f2_rewind;

  wire         l1_req_valid;
  reg          l1_req_ready = 1'b1;
  wire [ 25:0] l1_req_addr;
  wire [  1:0] l1_req_kind;
  reg          l1_rsp_valid = 1'b0;
  reg          l1_rsp_beat = 1'b0;
  reg  [255:0] l1_rsp_data = 256'd0;
  reg  [  1:0] l1_rsp_status = `RDN_FILL_GOOD;

  reg          l1_cmd_valid = 1'b0;
  wire         l1_cmd_ready;
  reg  [  2:0] l1_cmd_op = 3'd0;
  reg          l1_cmd_force = 1'b0;
  reg  [ 25:0] l1_cmd_addr = 26'd0;
  wire         l1_cmd_done;

  wire [  1:0] err_valid;
  wire [  1:0] err_uncorr;
  wire [ 15:0] err_synd;
  wire [ 63:0] err_addr;

  rdn_l1i dut (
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
  // L2 model
  // ===========================================================================
  // Each syllable holds its line, packet and syllable number, so a packet
  // read back names where it came from.
  function automatic [255:0] packet_of(input [25:0] line, input bit half);
    for (int s = 0; s < 8; s++) packet_of[s*32+:32] = {2'b10, line, half, s[2:0]};
  endfunction

  reg     [25:0] l2_line;
  integer        l2_count = -1;
  integer        l2_requests = 0;

  always @(posedge clk) begin
    l1_rsp_valid <= 1'b0;
    if (!rst_n) begin
      l2_count <= -1;
    end else if (l1_req_valid && l1_req_ready) begin
      l2_line  <= l1_req_addr;
      l2_count <= L2_HIT_LATENCY - 1;
      l2_requests = l2_requests + 1;
    end else if (l2_count > 0) begin
      l2_count <= l2_count - 1;
    end else if (l2_count == 0) begin
      l1_rsp_valid <= 1'b1;
      l1_rsp_beat  <= 1'b0;
      l1_rsp_data  <= packet_of(l2_line, 1'b0);
      l2_count     <= -2;
    end else if (l2_count == -2) begin
      l1_rsp_valid <= 1'b1;
      l1_rsp_beat  <= 1'b1;
      l1_rsp_data  <= packet_of(l2_line, 1'b1);
      l2_count     <= -1;
    end
  end

  // ===========================================================================
  // Lookup log
  // ===========================================================================
  // Every lookup taken is logged under its F1 cycle with its F2 result. A
  // lookup taken in the cycle of a rewind has no result of its own.
  integer        result                  [int];
  reg            look_fired_reg = 1'b0;
  reg            look_dropped_reg = 1'b0;
  reg     [25:0] look_line_reg;
  integer        look_cycle_reg;
  integer        tag_reports = 0;
  integer        tag_report_cycle = -1;

  always @(posedge clk) begin
    look_fired_reg   <= rst_n && lk_valid && lk_ready && (lk_fault == `RDN_FILL_GOOD) && !lk_flush;
    look_dropped_reg <= f2_rewind;
    look_line_reg    <= lk_addr[26:1];
    look_cycle_reg   <= cycle;
    if (rst_n && err_valid[1]) begin
      tag_reports      = tag_reports + 1;
      tag_report_cycle = cycle;
    end
  end

  always @(negedge clk) begin
    if (look_fired_reg) begin
      if (look_dropped_reg) result[look_cycle_reg] = RESULT_DROPPED;
      else if (f2_rewind) result[look_cycle_reg] = RESULT_MISS;
      else if (f2_data === packet_of(look_line_reg, 1'b0)) result[look_cycle_reg] = RESULT_HIT;
      else result[look_cycle_reg] = RESULT_WRONG;
    end
  end

  // first cycle of a request to L2, which is the claim cycle
  integer claim_cycle = -1;
  reg     req_seen_reg = 1'b0;

  always @(posedge clk) begin
    req_seen_reg <= l1_req_valid;
    if (l1_req_valid && !req_seen_reg) claim_cycle = cycle;
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  task automatic reset_dut();
    begin
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      repeat (2) @(negedge clk);
    end
  endtask

  // one lookup in this cycle, then on to the next negedge
  task automatic look(input [25:0] line);
    begin
      lk_valid = 1'b1;
      lk_addr  = {line, 1'b0};
      @(negedge clk);
      lk_valid = 1'b0;
    end
  endtask

  task automatic fetch_line(input [25:0] line);
    integer waited;
    integer start;
    begin
      waited = 0;
      while (waited < WAIT_LIMIT) begin
        start = cycle;
        look(line);
        #1;
        if (result.exists(start) && (result[start] == RESULT_HIT)) return;
        @(negedge clk);
        waited = waited + 2;
      end
      fail($sformatf("line %h never fetched", line));
    end
  endtask

  // commands finished, and the count when the last command was sent
  integer done_count = 0;
  integer done_before = 0;

  always @(posedge clk) if (rst_n && l1_cmd_done) done_count = done_count + 1;

  task automatic send_cmd(input [2:0] op, input [25:0] line, output integer taken);
    begin
      done_before  = done_count;
      l1_cmd_valid = 1'b1;
      l1_cmd_op    = op;
      l1_cmd_addr  = line;
      taken        = -1;
      while (taken < 0) begin
        #1;
        if (l1_cmd_ready) taken = cycle;
        @(negedge clk);
      end
      l1_cmd_valid = 1'b0;
    end
  endtask

  task automatic wait_done();
    integer waited;
    begin
      waited = 0;
      while ((done_count == done_before) && (waited < WAIT_LIMIT)) begin
        @(negedge clk);
        waited++;
      end
      if (done_count == done_before) fail("command never finished");
    end
  endtask

  // X locked in way 0 and A valid in way 1 of set 5
  task automatic prepare_set();
    integer taken;
    begin
      reset_dut();
      result.delete();
      send_cmd(`RDN_L1_CMD_LOCK_LINE, LINE_X, taken);
      wait_done();
      fetch_line(LINE_A);
      if (!dut.lock_reg[0][5] || !dut.valid_reg[0][5] || !dut.valid_reg[1][5])
        fail("set 5 not holding X locked in way 0 and A in way 1");
      repeat (4) @(negedge clk);
      result.delete();
      claim_cycle = -1;
    end
  endtask

  // every logged lookup from first to last must give the expected result
  task automatic expect_results(input string what, input integer first, input integer last,
                                input integer expected);
    begin
      for (int c = first; c <= last; c++) begin
        if (result.exists(c) && (result[c] != RESULT_DROPPED) && (result[c] != expected))
          fail($sformatf(
               "%s: lookup with F1 in cycle %0d gave result %0d, expected %0d",
               what,
               c,
               result[c],
               expected
               ));
      end
    end
  endtask

  task automatic expect_taken(input string what, input integer at, input integer expected);
    begin
      if (!result.exists(at) || (result[at] != expected))
        fail($sformatf("%s: no lookup with result %0d in F1 cycle %0d", what, expected, at));
    end
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================
  // A lock preload of Z claims way 1, which holds A. A is looked up in every
  // cycle. Lookups with F1 before the claim cycle hit A, later ones miss.
  // Then Z is looked up in every cycle until its fill is installed, and the
  // first lookup after the second beat hits.
  task automatic claim_and_fill_case();
    integer taken;
    integer last_stall;
    begin
      prepare_set();
      fork
        send_cmd(`RDN_L1_CMD_LOCK_LINE, LINE_Z, taken);
        for (int i = 0; i < LOOK_SPAN; i++) look(LINE_A);
      join
      if (claim_cycle < 0) fail("claim: no request for Z");
      expect_results("claim", 0, claim_cycle - 1, RESULT_HIT);
      expect_results("claim", claim_cycle, cycle, RESULT_MISS);
      expect_taken("claim", claim_cycle - 1, RESULT_HIT);
      expect_taken("claim", claim_cycle, RESULT_MISS);
      $display("claim in cycle %0d: A hit with F1 in %0d, missed with F1 in %0d", claim_cycle,
               claim_cycle - 1, claim_cycle);

      // fill completion: the beats hold F1, and the next lookup hits
      result.delete();
      last_stall = -1;
      for (int i = 0; (i < WAIT_LIMIT) && (last_stall < 0 || cycle <= last_stall + 1); i++) begin
        lk_valid = 1'b1;
        lk_addr  = {LINE_Z, 1'b0};
        #1;
        if (!lk_ready && (cycle > claim_cycle)) last_stall = cycle;
        @(negedge clk);
      end
      lk_valid = 1'b0;
      @(negedge clk);
      if (last_stall < 0) fail("fill: beats never held F1");
      expect_taken("fill", last_stall + 1, RESULT_HIT);
      $display("fill completed in cycle %0d: Z hit with F1 in %0d", last_stall, last_stall + 1);
      wait_done();
    end
  endtask

  // An invalidate of A, taken in cycle c, reads its tags in c + 1 with F1
  // held and runs in c + 2. A is looked up in every cycle.
  task automatic invalidate_case();
    integer taken;
    integer run;
    begin
      prepare_set();
      look(LINE_A);
      look(LINE_A);
      fork
        send_cmd(`RDN_L1_CMD_INV_LINE, LINE_A, taken);
        for (int i = 0; i < LOOK_SPAN; i++) look(LINE_A);
      join
      run = taken + 2;
      if (result.exists(taken + 1)) fail("invalidate: lookup taken in the command read cycle");
      expect_results("invalidate", 0, run - 1, RESULT_HIT);
      expect_results("invalidate", run, cycle, RESULT_MISS);
      expect_taken("invalidate", taken, RESULT_HIT);
      expect_taken("invalidate", run, RESULT_MISS);
      $display("invalidate taken in cycle %0d, run in %0d: A hit with F1 in %0d, missed in %0d",
               taken, run, taken, run);
      wait_done();
    end
  endtask

  // A single-bit error in the tag entry of X is found in F2 in the claim cycle of the
  // preload of Z. The correction gives way to the claim and is not
  // reported. The retry finds the error again, corrects it and reports it
  // once, and X is read back from its locked way.
  task automatic correction_case();
    integer taken;
    begin
      prepare_set();
      // a check bit, so that the lock checkers still see the tag of X
      dut.u_tags.flip_bit(5, 21);
      tag_reports = 0;
      send_cmd(`RDN_L1_CMD_LOCK_LINE, LINE_Z, taken);
      // read, execute, request, then the claim
      repeat (2) @(negedge clk);
      look(LINE_X);
      repeat (2) @(negedge clk);
      if (claim_cycle != taken + 4)
        fail($sformatf("correction: claim in cycle %0d, expected %0d", claim_cycle, taken + 4));
      if (!result.exists(claim_cycle - 1) || (result[claim_cycle-1] != RESULT_MISS))
        fail("correction: X looked up in the claim cycle did not rewind");
      if (tag_reports != 0) fail("correction: error reported in the claim cycle");
      fetch_line(LINE_X);
      repeat (4) @(negedge clk);
      if (tag_reports != 1)
        fail($sformatf("correction: %0d tag error reports, expected 1", tag_reports));
      if (!dut.lock_reg[0][5]) fail("correction: X lost its lock");
      $display("correction met the claim in cycle %0d: reported once in cycle %0d", claim_cycle,
               tag_report_cycle);
      wait_done();
      fetch_line(LINE_Z);
      fetch_line(LINE_X);
    end
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    claim_and_fill_case();
    invalidate_case();
    correction_case();
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #100000;
    fail("time limit");
    $finish;
  end

endmodule
