// =============================================================================
// tb_l1_race.sv : L1 syllable repair meeting a lock preload
// =============================================================================

`include "rdn_defs.vh"

module tb_l1_race;

  localparam L2_HIT_LATENCY = 6;
  localparam REPAIR_LIMIT = 40;
  // the bundle leaves fetch from F3, one cycle after its packet is in F2
  localparam L1_REPAIR_LIMIT = REPAIR_LIMIT - 1;
  localparam OFFSETS = 6;
  localparam WAIT_LIMIT = 200;

  // three lines of set 5
  localparam [25:0] LINE_X = (26'd1 << 7) | 26'd5;
  localparam [25:0] LINE_Y = (26'd2 << 7) | 26'd5;
  localparam [25:0] LINE_Z = (26'd3 << 7) | 26'd5;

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
  // Monitors
  // ===========================================================================
  integer parity_events = 0;
  integer race_hits = 0;

  always @(posedge clk) begin
    if (rst_n && err_valid[0]) parity_events = parity_events + 1;
    if (rst_n && dut.f2_check_err && dut.issue && !dut.u_fill.issue_repair &&
        (dut.issue_set == dut.f2_set_reg) && (dut.issue_way == dut.f2_way))
      race_hits = race_hits + 1;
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

  task automatic send_cmd(input [2:0] op, input [25:0] line);
    begin
      @(negedge clk);
      l1_cmd_valid = 1'b1;
      l1_cmd_op    = op;
      l1_cmd_addr  = line;
      @(posedge clk);
      while (!l1_cmd_ready) @(posedge clk);
      @(negedge clk);
      l1_cmd_valid = 1'b0;
    end
  endtask

  task automatic wait_done();
    integer waited;
    begin
      waited = 0;
      while (!l1_cmd_done && (waited < WAIT_LIMIT)) begin
        @(negedge clk);
        waited++;
      end
      if (!l1_cmd_done) fail("command never finished");
    end
  endtask

  // F1 model: the first packet of the line is looked up until it comes back
  // from F2 without a rewind. While it is in F2, F1 reads the next packet,
  // as sequential fetch does, so a rewind restarts the lookup a cycle later.
  integer rewind_cycle = -1;

  task automatic fetch_packet(input [25:0] line, output [255:0] data, output integer done_cycle);
    bit     in_f2;
    bit     fired;
    integer waited;
    begin
      data       = 256'd0;
      done_cycle = -1;
      in_f2      = 0;
      waited     = 0;
      while ((done_cycle < 0) && (waited < WAIT_LIMIT)) begin
        lk_valid = 1'b1;
        lk_addr  = {line, in_f2};
        #1;
        fired = !in_f2 && lk_ready;

        // F2 result of the lookup sent in the previous cycle
        if (in_f2 && dut.f2_check_err && (rewind_cycle < 0)) rewind_cycle = cycle;
        if (in_f2 && !f2_rewind) begin
          data       = f2_data;
          done_cycle = cycle;
        end

        @(negedge clk);
        lk_valid = 1'b0;
        in_f2    = fired;
        waited++;
      end
      if (done_cycle < 0) fail($sformatf("line %h never fetched", line));
    end
  endtask

  task automatic check_packet(input string what, input [25:0] line);
    reg     [255:0] data;
    integer         done_cycle;
    begin
      fetch_packet(line, data, done_cycle);
      if (data !== packet_of(line, 1'b0))
        fail($sformatf("%s: line %h read back as line %h", what, line, data[29:4]));
    end
  endtask

  // ===========================================================================
  // Race cases
  // ===========================================================================
  // X locked in way 0, Y in way 1 with one bad check bit
  task automatic prepare_set();
    begin
      reset_dut();

      send_cmd(`RDN_L1_CMD_LOCK_LINE, LINE_X);
      wait_done();
      check_packet("fill of Y", LINE_Y);
      if (!dut.lock_reg[0][5] || !dut.valid_reg[0][5] || !dut.valid_reg[1][5])
        fail("set 5 not holding X locked in way 0 and Y in way 1");
      repeat (4) @(negedge clk);

      dut.g_way[1].u_check.flip_bit({7'd5, 1'b0}, 0);
    end
  endtask

  // A lock preload of Z chooses way 1, and F1 looks up Y from `offset`
  // cycles after the preload command until Y comes back. Offset 0 finds the error before the preload
  // leaves its command cycle, offset 1 finds it in the first request cycle
  // of the preload, offset 2 during its fill, and later offsets miss.
  task automatic run_case(input integer offset);
    reg     [255:0] data;
    integer         done_cycle;
    integer         events;
    integer         events_before;
    integer         races_before;
    begin
      prepare_set();
      events_before = parity_events;
      races_before  = race_hits;
      rewind_cycle  = -1;

      fork
        begin
          send_cmd(`RDN_L1_CMD_LOCK_LINE, LINE_Z);
          wait_done();
        end
        begin
          @(negedge clk);
          repeat (offset) @(negedge clk);
          fetch_packet(LINE_Y, data, done_cycle);
        end
      join

      // Y comes back whether it was repaired or fetched again after a miss
      events = parity_events - events_before;
      if (data !== packet_of(LINE_Y, 1'b0))
        fail($sformatf("offset %0d: Y read back as line %h", offset, data[29:4]));
      if (events > 1)
        fail($sformatf("offset %0d: %0d check events for one error", offset, events));
      if ((events == 1) && (rewind_cycle < 0))
        fail($sformatf("offset %0d: check error without a rewind", offset));
      if (rewind_cycle >= 0) begin
        if (done_cycle - rewind_cycle > L1_REPAIR_LIMIT)
          fail($sformatf(
               "offset %0d: Y back in F2 %0d cycles after the error",
               offset,
               done_cycle - rewind_cycle
               ));
        $display("offset %0d: race %0d, Y back in F2 %0d cycles after the error", offset,
                 race_hits - races_before, done_cycle - rewind_cycle);
      end else begin
        $display("offset %0d: Y missed before its error was read", offset);
      end

      repeat (10) @(negedge clk);
      check_packet("Z after the race", LINE_Z);
      check_packet("Y after the race", LINE_Y);
      check_packet("X after the race", LINE_X);
      if (!dut.lock_reg[0][5] || dut.lock_reg[1][5]) fail("lock of X moved or lost");
    end
  endtask

  // The same race with fetch sent elsewhere after the one lookup of Y, so
  // nothing fetches Y again. Z must still read back as Z.
  task automatic run_leave_case(input integer offset);
    begin
      prepare_set();
      fork
        begin
          send_cmd(`RDN_L1_CMD_LOCK_LINE, LINE_Z);
          wait_done();
        end
        begin
          @(negedge clk);
          repeat (offset) @(negedge clk);
          lk_valid = 1'b1;
          lk_addr  = {LINE_Y, 1'b0};
          @(negedge clk);
          lk_valid = 1'b0;
        end
      join

      repeat (REPAIR_LIMIT) @(negedge clk);
      check_packet($sformatf("offset %0d, Y left: Z", offset), LINE_Z);
      check_packet($sformatf("offset %0d, Y left: Y", offset), LINE_Y);
      check_packet($sformatf("offset %0d, Y left: X", offset), LINE_X);
      if (!dut.lock_reg[0][5] || dut.lock_reg[1][5]) fail("lock of X moved or lost");
    end
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    for (int offset = 0; offset < OFFSETS; offset++) run_case(offset);
    for (int offset = 0; offset < OFFSETS; offset++) run_leave_case(offset);

    // the sweep must have produced the race at least once
    if (race_hits == 0) fail("no offset put the check error on the preload request");
    $display("race reached %0d times, %0d L2 requests", race_hits, l2_requests);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
