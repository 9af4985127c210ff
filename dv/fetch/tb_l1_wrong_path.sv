// =============================================================================
// tb_l1_wrong_path.sv : failed fills met by a redirect
// =============================================================================

`include "rdn_defs.vh"

module tb_l1_wrong_path;

  localparam L2_HIT_LATENCY = 6;
  localparam WAIT_LIMIT = 200;
  localparam FLUSH_FIRST = 2;
  localparam FLUSH_LAST = 16;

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
  // Each syllable names its line, packet and syllable. A request takes the
  // next status of the queue, or good when it is empty.
  function automatic [255:0] packet_of(input [25:0] line, input bit half);
    for (int s = 0; s < 8; s++) packet_of[s*32+:32] = {2'b10, line, half, s[2:0]};
  endfunction

  reg     [25:0] l2_line;
  reg     [ 1:0] l2_status;
  integer        l2_count = -1;
  integer        l2_requests = 0;
  reg     [ 1:0] status_q    [$];

  always @(posedge clk) begin
    l1_rsp_valid <= 1'b0;
    if (!rst_n) begin
      l2_count <= -1;
    end else if (l1_req_valid && l1_req_ready) begin
      l2_line   <= l1_req_addr;
      l2_status <= (status_q.size() != 0) ? status_q.pop_front() : `RDN_FILL_GOOD;
      l2_count  <= L2_HIT_LATENCY - 1;
      l2_requests = l2_requests + 1;
      if (l1_req_kind != `RDN_L1_REQ_DEMAND) fail("request of a kind other than demand");
    end else if (l2_count > 0) begin
      l2_count <= l2_count - 1;
    end else if (l2_count == 0) begin
      l1_rsp_valid  <= 1'b1;
      l1_rsp_beat   <= 1'b0;
      l1_rsp_data   <= packet_of(l2_line, 1'b0);
      l1_rsp_status <= l2_status;
      l2_count      <= -2;
    end else if (l2_count == -2) begin
      l1_rsp_valid  <= 1'b1;
      l1_rsp_beat   <= 1'b1;
      l1_rsp_data   <= packet_of(l2_line, 1'b1);
      l1_rsp_status <= l2_status;
      l2_count      <= -1;
    end
  end

  // a redirect in the cycle that the failed fill completes
  integer flush_at_fill = 0;

  always @(posedge clk) begin
    if (lk_flush && dut.u_fill.fill_complete) flush_at_fill = flush_at_fill + 1;
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  // F1 model: the first packet of the line is looked up, and its data is
  // taken from F2 in the next cycle. After a rewind the lookup is sent again
  // one cycle later, as fetch does. A faulted lookup ends the fetch.
  task automatic fetch_packet(input [25:0] line, output [1:0] fault);
    bit     fired;
    bit     done;
    integer waited;
    begin
      done   = 0;
      waited = 0;
      fault  = `RDN_FILL_GOOD;
      while (!done && (waited < WAIT_LIMIT)) begin
        lk_valid = 1'b1;
        lk_addr  = {line, 1'b0};
        #1;
        if (lk_fault != `RDN_FILL_GOOD) begin
          fault = lk_fault;
          done  = 1;
        end
        fired = lk_ready && !done;
        @(negedge clk);
        lk_valid = 1'b0;
        waited++;
        if (fired && !f2_rewind) begin
          done = 1;
        end else if (fired) begin
          @(negedge clk);
          waited++;
        end
      end
      if (!done) fail($sformatf("line %h never fetched", line));
      else if ((fault == `RDN_FILL_GOOD) && (f2_data !== packet_of(line, 1'b0)))
        fail($sformatf("line %h read back as line %h", line, f2_data[29:4]));
    end
  endtask

  task automatic redirect();
    lk_flush = 1'b1;
    @(negedge clk);
    lk_flush = 1'b0;
  endtask

  // A miss of the flushed path gets a failed fill. The redirect comes a
  // number of cycles after the lookup, or never for the reference case. The
  // line is then looked up again with no request in between.
  task automatic run_case(input [25:0] line, input [1:0] status, input integer delay);
    integer   requests_before;
    reg [1:0] fault;
    begin
      requests_before = l2_requests;
      status_q.push_back(status);
      while (!lk_ready) @(negedge clk);
      lk_valid = 1'b1;
      lk_addr  = {line, 1'b0};
      @(negedge clk);
      lk_valid = 1'b0;
      if (delay > 0) begin
        repeat (delay - 1) @(negedge clk);
        redirect();
      end
      repeat (30) @(negedge clk);

      fetch_packet(line, fault);
      if (delay == 0) begin
        if (fault != status)
          fail($sformatf("status %0d not kept without a redirect (lookup fault %0d)", status, fault));
        if (l2_requests != requests_before + 1) fail("a kept failed fill was requested again");
        redirect();
      end else begin
        if (fault != `RDN_FILL_GOOD)
          fail($sformatf("redirect %0d cycles after the miss: status %0d kept for line %h", delay,
                         fault, line));
        if (l2_requests != requests_before + 2)
          fail($sformatf("redirect %0d cycles after the miss: %0d requests, expected 2", delay,
                         l2_requests - requests_before));
      end
      repeat (4) @(negedge clk);
    end
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  integer case_index = 0;
  integer fill_cases;

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int kind = 0; kind < 2; kind++) begin
      reg [1:0] status;
      status = (kind == 0) ? `RDN_FILL_POISONED : `RDN_FILL_BUS_ERROR;
      fill_cases = flush_at_fill;
      for (int delay = 0; delay <= FLUSH_LAST; delay++) begin
        if ((delay == 0) || (delay >= FLUSH_FIRST)) begin
          run_case({19'(100 + case_index), 7'(case_index)}, status, delay);
          case_index++;
        end
      end
      if (flush_at_fill == fill_cases) fail($sformatf("no redirect met the fill of status %0d", status));
    end
    $display("%0d cases, %0d with the redirect in the fill cycle, %0d requests", case_index,
             flush_at_fill, l2_requests);

    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
