// =============================================================================
// tb_l1_replace.sv : L1 replacement order and dropped misses
// =============================================================================

`include "rdn_defs.vh"

module tb_l1_replace;

  localparam L2_HIT_LATENCY = 6;
  localparam WAIT_LIMIT = 200;
  localparam ROUNDS = 4;

  // three lines of set 9
  localparam [25:0] LINE_A = (26'd1 << 7) | 26'd9;
  localparam [25:0] LINE_B = (26'd2 << 7) | 26'd9;
  localparam [25:0] LINE_C = (26'd3 << 7) | 26'd9;
  localparam [25:0] LINE_D = (26'd4 << 7) | 26'd9;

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
  // Each syllable names its line, packet and syllable.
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
      if (l1_req_kind != `RDN_L1_REQ_DEMAND) fail("request of a kind other than demand");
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
  // Stimulus helpers
  // ===========================================================================
  // F1 model: the first packet of the line is looked up, and its data is
  // taken from F2 in the next cycle. After a rewind the lookup is sent again
  // one cycle later, as fetch does.
  task automatic fetch_packet(input [25:0] line);
    bit     fired;
    bit     done;
    integer waited;
    begin
      done   = 0;
      waited = 0;
      while (!done && (waited < WAIT_LIMIT)) begin
        lk_valid = 1'b1;
        lk_addr  = {line, 1'b0};
        #1;
        fired = lk_ready;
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
      else if (f2_data !== packet_of(line, 1'b0))
        fail($sformatf("line %h read back as line %h", line, f2_data[29:4]));
    end
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  integer requests_before;

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // A and C alternate with B in the set: once A and B are in, only the
    // first C misses, because every hit on A leaves B as the victim
    fetch_packet(LINE_A);
    fetch_packet(LINE_B);
    for (int round = 0; round < ROUNDS; round++) begin
      fetch_packet(LINE_A);
      fetch_packet(LINE_C);
    end
    repeat (4) @(negedge clk);
    $display("two-line conflict: %0d misses for A, B and %0d rounds of A, C", l2_requests,
             ROUNDS);
    if (l2_requests != 3) fail($sformatf("%0d misses, expected 3", l2_requests));

    // A miss redirected in its F2 cycle never leaves L1 and evicts nothing
    requests_before = l2_requests;
    lk_valid = 1'b1;
    lk_addr  = {LINE_D, 1'b0};
    @(negedge clk);
    lk_valid = 1'b0;
    lk_flush = 1'b1;
    @(negedge clk);
    lk_flush = 1'b0;
    repeat (20) @(negedge clk);
    if (l2_requests != requests_before) fail("a miss redirected in F2 reached L2");
    fetch_packet(LINE_A);
    fetch_packet(LINE_C);
    if (l2_requests != requests_before) fail("a miss redirected in F2 evicted a line");

    // the same miss without the redirect is requested, once
    fetch_packet(LINE_D);
    if (l2_requests != requests_before + 1)
      fail($sformatf("%0d requests for one miss", l2_requests - requests_before));

    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
