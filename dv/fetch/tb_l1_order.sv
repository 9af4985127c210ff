// =============================================================================
// tb_l1_order.sv : L1 state writes met by lookups, by cycle
// =============================================================================

`include "rdn_defs.vh"

module tb_l1_order;

  localparam int L2_LATENCY = 6;
  localparam int WAIT_LIMIT = 300;
  localparam int CYCLE_LIMIT = 200000;

  // three lines of set 5, and a packet of each
  localparam bit [25:0] LINE_A = (26'd1 << 7) | 26'd5;
  localparam bit [25:0] LINE_B = (26'd2 << 7) | 26'd5;
  localparam bit [25:0] LINE_C = (26'd3 << 7) | 26'd5;

  // ===========================================================================
  // Clock and bookkeeping
  // ===========================================================================
  // Cycle n ends at the posedge that samples it. At a negedge `cycle`
  // already holds n, so signals driven there are seen in cycle n.
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  int     errors = 0;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $error("watchdog expired at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic         lk_valid = 1'b0;
  logic [ 26:0] lk_addr = 27'd0;
  logic         lk_flush = 1'b0;
  wire          lk_ready;
  wire  [  1:0] lk_fault;
  wire  [255:0] f2_data;
  wire          f2_rewind;

  wire          l1_req_valid;
  logic         l1_req_ready = 1'b1;
  wire  [ 25:0] l1_req_addr;
  wire  [  1:0] l1_req_kind;
  logic         l1_rsp_valid = 1'b0;
  logic         l1_rsp_beat = 1'b0;
  logic [255:0] l1_rsp_data = 256'd0;
  logic [  1:0] l1_rsp_status = `RDN_FILL_GOOD;

  logic         l1_cmd_valid = 1'b0;
  wire          l1_cmd_ready;
  logic [  2:0] l1_cmd_op = 3'd0;
  logic         l1_cmd_force = 1'b0;
  logic [ 25:0] l1_cmd_addr = 26'd0;
  wire          l1_cmd_done;

  wire  [  1:0] err_valid;
  wire  [  1:0] err_uncorr;
  wire  [ 15:0] err_synd;
  wire  [ 63:0] err_addr;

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
  // Each syllable names its line, packet and syllable. A request is answered
  // L2_LATENCY cycles after it is taken, or when the test releases it.
  function automatic bit [255:0] packet_of(bit [25:0] line, bit half);
    for (int s = 0; s < 8; s++) packet_of[s*32+:32] = {2'b10, line, half, s[2:0]};
  endfunction

  bit     [25:0] req_line;
  bit     [ 1:0] req_kind;
  longint        req_first_at;
  longint        rsp_at = -1;
  bit            rsp_hold;
  bit     [25:0] req_log_line[$];
  bit     [ 1:0] req_log_kind[$];
  longint        req_log_at  [$];
  longint        claim_at;
  bit            req_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_seen = 1'b0;
    end else begin
      if (l1_req_valid && !req_seen) begin
        req_seen = 1'b1;
        claim_at = cycle;
      end
      if (l1_req_valid && l1_req_ready) begin
        req_line = l1_req_addr;
        req_kind = l1_req_kind;
        req_log_line.push_back(l1_req_addr);
        req_log_kind.push_back(l1_req_kind);
        req_log_at.push_back(claim_at);
        req_seen = 1'b0;
        if (!rsp_hold) rsp_at = cycle + L2_LATENCY;
      end
    end
  end

  always @(negedge clk) begin
    l1_rsp_valid = 1'b0;
    if (rst_n && (rsp_at >= 0)) begin
      if (cycle == rsp_at) begin
        l1_rsp_valid = 1'b1;
        l1_rsp_beat  = 1'b0;
        l1_rsp_data  = packet_of(req_line, 1'b0);
      end else if (cycle == rsp_at + 1) begin
        l1_rsp_valid = 1'b1;
        l1_rsp_beat  = 1'b1;
        l1_rsp_data  = packet_of(req_line, 1'b1);
        rsp_at       = -1;
      end
    end
  end

  function automatic int requests_of(bit [25:0] line, bit [1:0] kind);
    int count;
    count = 0;
    foreach (req_log_line[index])
    if ((req_log_line[index] == line) && (req_log_kind[index] == kind)) count++;
    return count;
  endfunction

  // ===========================================================================
  // Lookup driver and monitor
  // ===========================================================================
  // Lookups are planned by cycle. Each planned lookup ends as not taken
  // (lk_ready low), dropped (a rewind in its F1 cycle), a rewind, or a hit
  // with its packet.
  typedef enum int {
    NOT_TAKEN,
    DROPPED,
    REWIND,
    HIT
  } outcome_t;

  bit     [26:0] plan_addr  [longint];
  outcome_t      result     [longint];
  bit    [255:0] result_data[longint];
  bit            f1_taken;
  bit            f1_dropped;
  longint        f1_cycle;
  bit     [26:0] f1_addr;
  longint        ready_low  [$];
  int            check_events;
  int            tag_events;
  int            tag_uncorr;

  always @(negedge clk) begin
    lk_valid = plan_addr.exists(cycle);
    lk_addr  = lk_valid ? plan_addr[cycle] : 27'd0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // F2 of the lookup taken in the cycle before
      if (f1_taken) begin
        if (f1_dropped) begin
          result[f1_cycle] = DROPPED;
          if (f2_rewind) fail("rewind for a dropped lookup");
        end else if (f2_rewind) begin
          result[f1_cycle] = REWIND;
        end else begin
          result[f1_cycle]      = HIT;
          result_data[f1_cycle] = f2_data;
        end
      end
      f1_taken = 1'b0;
      if (lk_valid) begin
        if (lk_ready) begin
          f1_taken   = 1'b1;
          f1_dropped = f2_rewind;
          f1_cycle   = cycle;
          f1_addr    = lk_addr;
        end else begin
          result[cycle] = NOT_TAKEN;
        end
      end
      if (!lk_ready) ready_low.push_back(cycle);
      if (err_valid[0]) check_events++;
      if (err_valid[1]) begin
        tag_events++;
        if (err_uncorr[1]) tag_uncorr++;
      end
    end else begin
      f1_taken = 1'b0;
    end
  end

  function automatic string outcome_name(outcome_t outcome);
    case (outcome)
      NOT_TAKEN: return "not taken";
      DROPPED:   return "dropped";
      REWIND:    return "rewind";
      default:   return "hit";
    endcase
  endfunction

  // one lookup at cycle `at`
  task automatic plan(bit [25:0] line, bit packet, longint at);
    plan_addr[at] = {line, packet};
  endtask

  // the packet is looked up every second cycle until it hits, as fetch
  // retries after a rewind; returns the cycle of the hit
  task automatic fetch_line(bit [25:0] line, bit packet, output longint hit_at);
    longint at;
    hit_at = -1;
    @(negedge clk);
    at = cycle;
    for (int tries = 0; (tries < WAIT_LIMIT) && (hit_at < 0); tries++) begin
      plan(line, packet, at);
      while (cycle <= at + 1) @(negedge clk);
      if (result.exists(at) && (result[at] == HIT)) hit_at = at;
      at = cycle;
    end
    if (hit_at < 0) fail($sformatf("line %h never fetched", line));
    else if (result_data[hit_at] !== packet_of(line, packet))
      fail($sformatf("line %h packet %0d read back as %h", line, packet, result_data[hit_at][29:4]));
  endtask

  task automatic fetch(bit [25:0] line);
    longint hit_at;
    fetch_line(line, 1'b0, hit_at);
  endtask

  // ===========================================================================
  // Commands
  // ===========================================================================
  longint cmd_taken_at;

  task automatic send_cmd_at(bit [2:0] op, bit force_bit, bit [25:0] line, longint at);
    @(negedge clk);
    while (cycle < at) @(negedge clk);
    l1_cmd_valid = 1'b1;
    l1_cmd_op    = op;
    l1_cmd_force = force_bit;
    l1_cmd_addr  = line;
    @(posedge clk);
    while (!l1_cmd_ready) @(posedge clk);
    cmd_taken_at = cycle;
    @(negedge clk);
    l1_cmd_valid = 1'b0;
  endtask

  task automatic wait_done();
    int waited;
    waited = 0;
    while (!l1_cmd_done && (waited < WAIT_LIMIT)) begin
      @(posedge clk);
      waited++;
    end
    if (!l1_cmd_done) fail("command never finished");
    @(negedge clk);
  endtask

  // ===========================================================================
  // Set-up
  // ===========================================================================
  // A, then B, fill the two ways of set 5, so the LRU bit points at A's way
  task automatic reset_and_fill();
    @(negedge clk);
    rst_n = 1'b0;
    plan_addr.delete();
    result.delete();
    result_data.delete();
    rsp_at   = -1;
    rsp_hold = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    req_log_line.delete();
    req_log_kind.delete();
    req_log_at.delete();
    ready_low.delete();
    check_events = 0;
    tag_events   = 0;
    tag_uncorr   = 0;
    fetch(LINE_A);
    fetch(LINE_B);
    repeat (4) @(negedge clk);
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================
  // The outcome of the lookup planned at `at`, against the one allowed, or
  // either of two.
  task automatic expect_at(string what, longint at, bit [25:0] line, bit packet, outcome_t want,
                           outcome_t also = NOT_TAKEN, bit also_valid = 1'b0);
    outcome_t seen;
    if (!result.exists(at)) begin
      fail($sformatf("%s: lookup at %0d has no outcome", what, at));
      return;
    end
    seen = result[at];
    if ((seen != want) && !(also_valid && (seen == also)))
      fail($sformatf("%s: lookup of %h at %0d: %s, expected %s", what, line, at,
                     outcome_name(seen), outcome_name(want)));
    if ((seen == HIT) && (result_data[at] !== packet_of(line, packet)))
      fail($sformatf("%s: lookup of %h at %0d read %h", what, line, at, result_data[at][29:4]));
  endtask

  // one more fetch of the line: `want` requests of it reach L2
  task automatic expect_requests(string what, bit [25:0] line, bit [1:0] kind, int want);
    if (requests_of(line, kind) != want)
      fail($sformatf("%s: %0d requests of %h of kind %0d, expected %0d", what,
                     requests_of(line, kind), line, kind, want));
  endtask

  // A is locked when a plain invalidate-all leaves it and C then fills the
  // other way
  task automatic expect_locked(string what, bit [25:0] line, bit [25:0] other);
    int requests_before;
    send_cmd_at(`RDN_L1_CMD_INV_ALL, 1'b0, 26'd0, 0);
    wait_done();
    requests_before = req_log_line.size();
    fetch(line);
    if (req_log_line.size() != requests_before) fail($sformatf("%s: locked line %h missed", what, line));
    fetch(other);
    fetch(line);
    if (req_log_line.size() != requests_before + 1)
      fail($sformatf("%s: %0d requests after the invalidate, expected 1", what,
                     req_log_line.size() - requests_before));
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================
  // t is the cycle of the state write, and the lookup is made with F1 in
  // t + offset, of the written line or of the line in the other way.
  int offsets_seen[string];

  function automatic void seen(string what);
    offsets_seen[what] = 1;
  endfunction

  // invalidate of A: executed two cycles after it is taken, with the tag
  // read between them holding the lookup port
  task automatic case_invalidate(int offset, bit other);
    longint    t;
    longint    at;
    bit [25:0] line;
    string     what;
    reset_and_fill();
    line = other ? LINE_B : LINE_A;
    what = $sformatf("invalidate, %s at %0d", other ? "other way" : "same line", offset);
    at   = cycle + 10;
    t    = at + 2;
    plan(line, 1'b1, t + offset);
    send_cmd_at(`RDN_L1_CMD_INV_LINE, 1'b0, LINE_A, at);
    if (cmd_taken_at != at) fail($sformatf("%s: command taken %0d cycles late", what, cmd_taken_at - at));
    wait_done();
    repeat (4) @(negedge clk);
    if (offset == -1) expect_at(what, t + offset, line, 1'b1, NOT_TAKEN);
    else if (other || (offset < -1)) expect_at(what, t + offset, line, 1'b1, HIT);
    else expect_at(what, t + offset, line, 1'b1, REWIND);
    seen(what);
    fetch(LINE_A);
    fetch(LINE_B);
    expect_requests(what, LINE_A, `RDN_L1_REQ_DEMAND, 2);
    expect_requests(what, LINE_B, `RDN_L1_REQ_DEMAND, 1);
  endtask

  // lock of A by hit: no effect on any lookup, and A stays locked
  task automatic case_lock(int offset, bit other);
    longint    t;
    longint    at;
    bit [25:0] line;
    string     what;
    reset_and_fill();
    line = other ? LINE_B : LINE_A;
    what = $sformatf("lock, %s at %0d", other ? "other way" : "same line", offset);
    at   = cycle + 10;
    t    = at + 2;
    plan(line, 1'b1, t + offset);
    send_cmd_at(`RDN_L1_CMD_LOCK_LINE, 1'b0, LINE_A, at);
    wait_done();
    repeat (4) @(negedge clk);
    if (offset == -1) expect_at(what, t + offset, line, 1'b1, NOT_TAKEN);
    else expect_at(what, t + offset, line, 1'b1, HIT);
    seen(what);
    expect_requests(what, LINE_A, `RDN_L1_REQ_LOCK, 0);
    expect_locked(what, LINE_A, LINE_C);
  endtask

  // a miss of C claims A's way in t, the cycle its request is first offered
  task automatic case_claim(int offset, bit other);
    longint    at;
    longint    t;
    bit [25:0] line;
    string     what;
    reset_and_fill();
    line = other ? LINE_B : LINE_A;
    what = $sformatf("claim, %s at %0d", other ? "other way" : "same line", offset);
    rsp_hold = 1'b1;
    at = cycle + 10;
    plan(LINE_C, 1'b0, at);
    // F2 of C in at + 1, its request and claim in at + 2
    t = at + 2;
    plan(line, 1'b1, t + offset);
    while (cycle < t + 8) @(negedge clk);
    if (claim_at != t) fail($sformatf("%s: C claimed its way in %0d, not %0d", what, claim_at, t));
    expect_at(what, at, LINE_C, 1'b0, REWIND);
    if (offset == -1) expect_at(what, t + offset, line, 1'b1, DROPPED);
    else if (other) expect_at(what, t + offset, line, 1'b1, HIT);
    else expect_at(what, t + offset, line, 1'b1, REWIND);
    seen(what);
    rsp_hold = 1'b0;
    rsp_at   = cycle + 2;
    repeat (6) @(negedge clk);
    fetch(LINE_C);
    fetch(other ? LINE_B : LINE_A);
    expect_requests(what, LINE_C, `RDN_L1_REQ_DEMAND, 1);
    expect_requests(what, LINE_A, `RDN_L1_REQ_DEMAND, other ? 1 : 2);
  endtask

  // the fill of C writes its second beat in t, and C or B is looked up
  // around it
  task automatic case_fill(int offset, bit other);
    longint    at;
    longint    t;
    longint    beat;
    bit [25:0] line;
    string     what;
    reset_and_fill();
    line = other ? LINE_B : LINE_C;
    what = $sformatf("fill, %s at %0d", other ? "other way" : "same line", offset);
    rsp_hold = 1'b1;
    at = cycle + 10;
    plan(LINE_C, 1'b0, at);
    while (cycle < at + 8) @(negedge clk);
    // the beats arrive in beat and beat + 1 and hold the RAM port after it
    beat     = cycle + 10;
    rsp_hold = 1'b0;
    rsp_at   = beat;
    ready_low.delete();
    // the second beat is written in beat + 2 when nothing else holds the
    // port; the written cycle is found from lk_ready below
    plan(line, 1'b1, beat + 2 + offset);
    while (cycle < beat + 12) @(negedge clk);
    t = -1;
    foreach (ready_low[index]) if ((ready_low[index] > beat) && (ready_low[index] <= beat + 4)) t = ready_low[index];
    if (t < 0) begin
      fail($sformatf("%s: no cycle with the port held for the fill", what));
      return;
    end
    if (t != beat + 2) $display("%s: second beat written in %0d, beats in %0d", what, t, beat);
    offset = int'(beat + 2 + offset - t);
    if (offset == 0) expect_at(what, t, line, 1'b1, NOT_TAKEN);
    else if (offset > 0) expect_at(what, t + offset, line, 1'b1, HIT);
    else if (other) expect_at(what, t + offset, line, 1'b1, HIT, NOT_TAKEN, 1'b1);
    else expect_at(what, t + offset, line, 1'b1, REWIND, NOT_TAKEN, 1'b1);
    seen($sformatf("fill, %s at %0d", other ? "other way" : "same line", offset));
    fetch(LINE_C);
    fetch(LINE_B);
    expect_requests(what, LINE_C, `RDN_L1_REQ_DEMAND, 1);
    expect_requests(what, LINE_B, `RDN_L1_REQ_DEMAND, 1);
  endtask

  // a check error in A's first packet is found in F2 in t; the repair
  // claims the way in the cycle after its request
  task automatic case_repair(int offset, bit other);
    longint    at;
    longint    t;
    bit [25:0] line;
    string     what;
    reset_and_fill();
    line = other ? LINE_B : LINE_A;
    what = $sformatf("repair, %s at %0d", other ? "other way" : "same line", offset);
    // row of A's first packet in both ways; B's first packet is not read
    dut.g_way[0].u_check.flip_bit({7'd5, 1'b0}, 3);
    dut.g_way[1].u_check.flip_bit({7'd5, 1'b0}, 3);
    repeat (2) @(negedge clk);
    at = cycle + 10;
    plan(LINE_A, 1'b0, at);
    t = at + 1;
    plan(line, 1'b1, t + offset);
    while (cycle < t + offset + 3) @(negedge clk);
    expect_at(what, at, LINE_A, 1'b0, REWIND);
    if (offset == 0) expect_at(what, t, line, 1'b1, DROPPED);
    else if (other) expect_at(what, t + offset, line, 1'b1, HIT);
    else expect_at(what, t + offset, line, 1'b1, REWIND);
    seen(what);
    repeat (30) @(negedge clk);
    fetch(LINE_A);
    fetch_line(LINE_B, 1'b1, t);
    if (check_events != 1) fail($sformatf("%s: %0d check events", what, check_events));
    expect_requests(what, LINE_A, `RDN_L1_REQ_REFETCH, 1);
    expect_requests(what, LINE_A, `RDN_L1_REQ_DEMAND, 1);
  endtask

  // one or two flipped bits in the tag of way 0, found by a lookup of A in
  // F2 in t, whichever line way 0 holds
  task automatic case_tag(int offset, bit other, bit two);
    longint    at;
    longint    t;
    longint    hit_at;
    bit [25:0] line;
    string     what;
    int        requests_before;
    reset_and_fill();
    line = other ? LINE_B : LINE_A;
    what = $sformatf("tag %s, %s at %0d", two ? "double" : "single", other ? "other way" : "same line",
                     offset);
    requests_before = req_log_line.size();
    dut.u_tags.flip_bit(5, 4);
    if (two) dut.u_tags.flip_bit(5, 9);
    repeat (2) @(negedge clk);
    at = cycle + 10;
    plan(LINE_A, 1'b0, at);
    t = at + 1;
    plan(line, 1'b1, t + offset);
    while (cycle < t + offset + 3) @(negedge clk);
    expect_at(what, at, LINE_A, 1'b0, REWIND);
    if (offset == 0) expect_at(what, t, line, 1'b1, DROPPED);
    else if (!two) expect_at(what, t + offset, line, 1'b1, HIT);
    seen(what);
    repeat (4) @(negedge clk);
    fetch_line(LINE_A, 1'b1, hit_at);
    fetch_line(LINE_B, 1'b1, hit_at);
    if (tag_events != 1) fail($sformatf("%s: %0d tag events", what, tag_events));
    if (tag_uncorr != (two ? 1 : 0)) fail($sformatf("%s: %0d uncorrectable tag events", what, tag_uncorr));
    // a corrected tag keeps both lines, a lost one loses exactly one
    if (req_log_line.size() - requests_before != (two ? 1 : 0))
      fail($sformatf("%s: %0d requests after the error", what, req_log_line.size() - requests_before));
  endtask

  // C claims A's way in t while B is looked up with F1 in t. One tag bit of
  // `flip_way` is flipped after C's tag read, so B's lookup reads a word
  // with an error that the claim's word, forwarded to it, no longer has.
  // A correction from the stale word would put A's tag back over C's.
  task automatic case_claim_tag(int flip_way);
    longint    at;
    longint    t;
    longint    hit_at;
    string     what;
    reset_and_fill();
    what = $sformatf("claim meeting a tag error in way %0d", flip_way);
    rsp_hold = 1'b1;
    at = cycle + 10;
    plan(LINE_C, 1'b0, at);
    t = at + 2;
    plan(LINE_B, 1'b1, t);
    plan(LINE_B, 1'b1, t + 2);
    while (cycle < at + 1) @(negedge clk);
    dut.u_tags.flip_bit(5, 27 * flip_way + 4);
    while (cycle < t + 8) @(negedge clk);
    expect_at(what, t, LINE_B, 1'b1, HIT);
    expect_at(what, t + 2, LINE_B, 1'b1, HIT);
    seen(what);
    if (requests_of(LINE_C, `RDN_L1_REQ_DEMAND) != 1) begin
      fail($sformatf("%s: C not requested", what));
      return;
    end
    rsp_hold = 1'b0;
    rsp_at   = cycle + 2;
    repeat (6) @(negedge clk);
    fetch(LINE_C);
    fetch_line(LINE_B, 1'b1, hit_at);
    if (tag_events != 0) fail($sformatf("%s: %0d tag events", what, tag_events));
    expect_requests(what, LINE_C, `RDN_L1_REQ_DEMAND, 1);
    expect_requests(what, LINE_B, `RDN_L1_REQ_DEMAND, 1);
  endtask

  // a lock of A and a miss of C whose victim is A's way, with C looked up
  // `offset` cycles after the command is taken
  task automatic case_lock_miss(int offset);
    longint    at;
    string     what;
    reset_and_fill();
    what = $sformatf("lock against a miss at %0d", offset);
    at = cycle + 10;
    plan(LINE_C, 1'b0, at + offset);
    send_cmd_at(`RDN_L1_CMD_LOCK_LINE, 1'b0, LINE_A, at);
    wait_done();
    repeat (20) @(negedge clk);
    seen(what);
    fetch(LINE_C);
    fetch(LINE_A);
    expect_requests(what, LINE_C, `RDN_L1_REQ_DEMAND, 1);
    if (requests_of(LINE_A, `RDN_L1_REQ_LOCK) > 1) fail($sformatf("%s: A preloaded twice", what));
    expect_locked(what, LINE_A, LINE_B);
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  string events[7] = '{"invalidate", "lock", "claim", "fill", "repair", "tag single", "tag double"};
  string sides[2] = '{"same line", "other way"};

  initial begin
    for (int other = 0; other < 2; other++) begin
      for (int offset = -3; offset <= 3; offset++) case_invalidate(offset, other);
      for (int offset = -3; offset <= 3; offset++) case_lock(offset, other);
      for (int offset = -1; offset <= 3; offset++) case_claim(offset, other);
      for (int offset = -3; offset <= 3; offset++) case_fill(offset, other);
      for (int offset = 0; offset <= 3; offset++) case_repair(offset, other);
      for (int offset = 0; offset <= 3; offset++) case_tag(offset, other, 1'b0);
      for (int offset = 0; offset <= 3; offset++) case_tag(offset, other, 1'b1);
    end
    for (int offset = -3; offset <= 3; offset++) case_lock_miss(offset);
    case_claim_tag(0);
    case_claim_tag(1);

    // the lookup in the cycle after each write, for both lines
    foreach (events[index]) begin
      foreach (sides[side]) begin
        string key;
        key = $sformatf("%s, %s at 1", events[index], sides[side]);
        if (!offsets_seen.exists(key)) fail($sformatf("no case %s", key));
      end
    end
    $display("%0d cases", offsets_seen.size());
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
