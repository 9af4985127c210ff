// =============================================================================
// tb_l2_walk.sv : L2 invalidate walk, its length and what meets it
// =============================================================================

`include "rdn_defs.vh"
`include "rdn_l2_regs.vh"

module tb_l2_walk;

  localparam int CYCLE_LIMIT = 400000;
  localparam int SETS = 512;
  // stage C holds an INV_ALL for every set and three more cycles
  localparam int WALK_CYCLES = SETS + 3;
  // a hit answers three cycles after its stage C
  localparam int HIT_AFTER_C = 3;
  // the walk writes its last set in cycle SETS + 1, and the command's
  // decision and the first grant follow in the next cycle
  localparam int WALK_LAST = SETS + 1;

  `include "tb_l2_bench.svh"

  // ===========================================================================
  // Lines
  // ===========================================================================
  // plain lines early and late in the walk, a locked and a pinned line, and
  // a line whose fill is in flight across the walk
  bit [25:0] plain_early;
  bit [25:0] plain_late;
  bit [25:0] locked_line;
  bit [25:0] pinned_line;
  bit [25:0] fill_line;
  int        measured_min = 1 << 30;
  int        measured_max = 0;

  function automatic bit [25:0] plain(int round, bit late);
    return line_of(late ? 500 - round : 3 + round, 1 + round);
  endfunction

  // the line is read from AXI `reads` times by one fetch
  task automatic expect_fetch(bit [25:0] line, int reads, string what);
    int reads_before;
    reads_before = reads_of(line);
    fetch(line);
    if (reads_of(line) - reads_before != reads)
      `TB_FAIL(("%s: line %h read %0d times, expected %0d", what, line, reads_of(line) - reads_before,
                reads))
  endtask

  task automatic fill_lines(int round);
    bit [31:0] status;
    plain_early = plain(round, 1'b0);
    plain_late  = plain(round, 1'b1);
    locked_line = line_of(40 + round, 2);
    pinned_line = line_of(460 - round, 3);
    fill_line   = line_of(200 + 2 * round, 4);
    expect_fetch(plain_early, 1, "fill before the walk");
    expect_fetch(plain_late, 1, "fill before the walk");
    expect_fetch(fill_line - 1, 1, "fill before the walk");
    cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, locked_line, locked_line, status);
    cache_cmd(`RDN_L2_OP_LOCK_L1, 1'b0, pinned_line, pinned_line, status);
    if (status[`RDN_L2_STATUS_REFUSED] || status[`RDN_L2_STATUS_FAILED])
      `TB_FAIL(("pin refused or failed, status %h", status))
    quiesce();
  endtask

  // ===========================================================================
  // One walk
  // ===========================================================================
  // A non-forced INV_ALL with a hit on the locked line taken in its middle.
  // The plain line of `early_or_late` is requested at `access_at` cycles
  // from the start of stage C, and the fill of `fill_line` ends its last
  // beat at `fill_at`. Every check follows from the walk rules.
  task automatic walk(int round, bit force_bit, int access_at, bit late, int fill_at);
    longint entry;
    longint started;
    longint stage_c;
    longint fill_taken;
    longint access_taken;
    int     reads_fill;
    int     reads_access;
    int     lost_before;
    int     cmd_before;
    string  what;
    bit [25:0] access_line;

    what = $sformatf("walk %0d (%s, access at %0d, fill at %0d)", round,
                     force_bit ? "forced" : "plain", access_at, fill_at);
    fill_lines(round);
    access_line = late ? plain_late : plain_early;

    // a prefetch whose last beat waits for the test; an L1 demand would
    // hold the request port
    line_hold[fill_line] = 1'b1;
    reads_fill = reads_of(fill_line);
    set_prefetch(1'b1);
    l1_request_at(fill_line - 1, `RDN_L1_REQ_DEMAND, 0, fill_taken);
    wait_response();
    set_prefetch(1'b0);
    if (reads_of(fill_line) != reads_fill + 1) `TB_FAIL(("%s: no prefetch of %h", what, fill_line))
    repeat (AXI_LATENCY + 6) @(negedge clk);

    lost_before  = ev_lock_lost;
    cmd_before   = cmd_log.size();
    reads_access = reads_of(access_line);
    entry        = cycle + 20;
    stage_c      = entry + lead_i + 2;
    fork
      cmd_start_at(`RDN_L2_OP_INV_ALL, force_bit, 0, 0, entry, started);
      begin
        l1_request_at(access_line, `RDN_L1_REQ_DEMAND, stage_c + access_at, access_taken);
        wait_response();
        if (access_taken != stage_c + access_at)
          `TB_FAIL(("%s: access taken %0d cycles late", what,
                    access_taken - (stage_c + access_at)))
      end
      begin
        line_release[fill_line] = stage_c + fill_at;
      end
    join
    wait_response();
    quiesce();

    stage_c = started + lead_i + 2;
    if (started != entry) `TB_FAIL(("%s: command started %0d cycles late", what, started - entry))

    // An access taken during the walk is granted in the command's decision
    // cycle, or in the next one behind a completion whose last beat came
    // during the walk, and leaves for AXI as a demand taken in the cycle
    // before its grant.
    if (access_at < WALK_CYCLES) begin
      longint as_taken;
      as_taken = stage_c + WALK_LAST + 1;
      if (line_last_at[fill_line] - stage_c <= WALK_LAST) as_taken++;
      if (line_ar_at[access_line] != as_taken + miss_ar)
        `TB_FAIL(("%s: access read at %0d, expected at %0d", what, line_ar_at[access_line] - stage_c,
                  as_taken + miss_ar - stage_c))
    end

    // the fill in flight was cancelled unless the line got in after the walk
    if (reads_of(fill_line) - reads_fill != 1)
      `TB_FAIL(("%s: fill line %h read %0d times", what, fill_line, reads_of(fill_line) - reads_fill))
    if (reads_of(access_line) - reads_access != 1)
      `TB_FAIL(("%s: plain line %h accessed at %0d read %0d times, expected a miss", what,
                access_line, access_at, reads_of(access_line) - reads_access))

    // one L1 INV_ALL with the command's force
    begin
      int count;
      count = 0;
      for (int index = cmd_before; index < cmd_log.size(); index++) begin
        if (cmd_log[index].op == `RDN_L1_CMD_INV_ALL) begin
          count++;
          if (cmd_log[index].force_bit != force_bit)
            `TB_FAIL(("%s: L1 INV_ALL with force %0d", what, cmd_log[index].force_bit))
        end
      end
      if (count != 1) `TB_FAIL(("%s: %0d L1 INV_ALL commands", what, count))
    end

    // after the walk: a fill that ended in it or after it was not installed
    expect_fetch(fill_line, 1, {what, ", fill after the walk"});
    expect_fetch(plain_early, (access_line == plain_early) ? 0 : 1, {what, ", plain line"});
    expect_fetch(plain_late, (access_line == plain_late) ? 0 : 1, {what, ", plain line"});
    expect_fetch(locked_line, force_bit ? 1 : 0, {what, ", locked line"});
    expect_fetch(pinned_line, force_bit ? 1 : 0, {what, ", pinned line"});
    if (ev_lock_lost != lost_before) `TB_FAIL(("%s: lock reported lost", what))
  endtask

  // ===========================================================================
  // Walk length
  // ===========================================================================
  // The L1 INV_ALL is queued in the last cycle of the command in stage C,
  // and leaves for L1 as an eviction invalidate does after its decision.
  // A hit taken in the middle of the walk waits in its source register, is
  // granted in the command's decision cycle and returns beat 0 four cycles
  // later, which places it in stage C one cycle after the command's 515.
  task automatic walk_length(int taken_at);
    bit [31:0] status;
    longint    entry;
    longint    started;
    longint    taken;
    longint    stage_c;
    bit [25:0] line;
    int        length;
    int        behind;
    int        cmd_before;
    int        reads_before;

    line = line_of(60, 9);
    fetch(line);
    cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, line, line, status);
    quiesce();
    reads_before = reads_of(line);
    entry = cycle + 20;
    cmd_before = cmd_log.size();
    fork
      cmd_start_at(`RDN_L2_OP_INV_ALL, 1'b0, 0, 0, entry, started);
      begin
        l1_request_at(line, `RDN_L1_REQ_DEMAND, entry + lead_i + 2 + taken_at, taken);
        wait_response();
      end
    join
    quiesce();
    stage_c = started + lead_i + 2;
    length  = -1;
    for (int index = cmd_before; index < cmd_log.size(); index++)
    if (cmd_log[index].op == `RDN_L1_CMD_INV_ALL)
      length = int'(cmd_log[index].at - (evict_cmd - 2) - stage_c + 1);
    behind = int'(l1_beat0_at - HIT_AFTER_C - stage_c);
    if (length < measured_min) measured_min = length;
    if (length > measured_max) measured_max = length;
    $display("walk with a hit taken %0d cycles into it: %0d cycles, the hit in stage C %0d cycles after the walk began",
             taken_at, length, behind);
    if (length != WALK_CYCLES)
      `TB_FAIL(("walk held stage C %0d cycles, expected %0d", length, WALK_CYCLES))
    if (behind != WALK_CYCLES + 1)
      `TB_FAIL(("request behind the walk entered stage C %0d cycles after it began, expected %0d",
                behind, WALK_CYCLES + 1))
    if (reads_of(line) != reads_before) `TB_FAIL(("locked line %h read again after the walk", line))
    cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    bit [31:0] status;
    longint    released;
    longint    taken;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    released = cycle;

    // the clearing walk after reset: a request to the last set cleared,
    // taken at once, is read from AXI only after the walk
    l1_request_at(line_of(SETS - 1, 9), `RDN_L1_REQ_DEMAND, 0, taken);
    wait_response();
    $display("reset walk: first request taken at %0d, its address at %0d", taken - released,
             line_ar_at[line_of(SETS - 1, 9)] - released);
    if (reads_of(line_of(SETS - 1, 9)) != 1) `TB_FAIL(("first request after reset hit"))
    else if (line_ar_at[line_of(SETS - 1, 9)] - released < SETS)
      `TB_FAIL(("request served %0d cycles after reset, inside the clearing walk",
                line_ar_at[line_of(SETS - 1, 9)] - released))

    calibrate();

    // length, with the waiting hit taken at several points of the walk
    walk_length(1);
    walk_length(100);
    walk_length(300);
    walk_length(510);

    // accesses and fills in the middle and around the end of the walk
    begin
      int round;
      round = 0;
      for (int offset = -2; offset <= 3; offset++) begin
        int edge_at;
        edge_at = WALK_CYCLES + offset;
        walk(round++, 1'b0, edge_at, 1'b0, 250);
        walk(round++, 1'b0, 250, 1'b1, edge_at);
        walk(round++, 1'b1, edge_at, 1'b1, edge_at);
      end
      walk(round++, 1'b0, 100, 1'b0, 100);
      walk(round++, 1'b1, 400, 1'b1, 20);
    end

    $display("walk length %0d to %0d cycles", measured_min, measured_max);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
