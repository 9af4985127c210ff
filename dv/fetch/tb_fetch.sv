// =============================================================================
// tb_fetch.sv : fetch unit and L1 against an ISA program walker
// =============================================================================

`include "rdn_defs.vh"

module tb_fetch;

  `include "tb_fetch_env.svh"

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  int unsigned region;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_fetch: seed %0d", seed);
    show_bundles = $test$plusargs("show");
    full_reset();
    region    = 32'h0010_0000;
    far_count = 0;

    // zero-cost loop back edges at every alignment
    test_loop_shapes(region);
    check_gaps = 1;
    run_trace("loop shapes", region, 100000);
    check_gaps = 0;
    region = region + 32'h0010_0000;

    // BTB-predicted branches, then the misprediction cost
    test_btb(region);
    check_gaps = 1;
    for (int i = 0; i < 16; i++) mis_hist[i] = 0;
    run_trace("btb", region, 100000);
    check_gaps = 0;
    for (int i = 0; i < 16; i++)
    if (mis_hist[i] != 0) $display("  EX1 redirect to bundle: %0d cycles x %0d", i, mis_hist[i]);
    region = region + 32'h0010_0000;
    for (int i = 0; i < 16; i++) mis_hist[i] = 0;
    run_trace("btb warm", region - 32'h0010_0000, 100000);
    for (int i = 0; i < 16; i++) begin
      if (mis_hist[i] != 0)
        $display("  warm EX1 redirect to bundle: %0d cycles x %0d", i, mis_hist[i]);
      if ((mis_hist[i] != 0) && (i < MISPREDICT_FETCH_CYCLES))
        fail("redirect faster than the pipeline allows");
    end
    if (mis_hist[MISPREDICT_FETCH_CYCLES] == 0)
      fail("no EX1 redirect reached decode in three cycles");

    // mispredictions and WB flushes inside loops
    test_loop_flush(region);
    ready_pct = 80;
    run_trace("loop flushes", region, 100000);
    ready_pct = 100;
    region = region + 32'h0010_0000;

    // syllable repair, plain and locked, then a poisoned refetch of a locked
    // line, then two flips in one syllable
    test_repair(region, 0, 0, 1);
    region = region + 32'h0010_0000;
    test_repair(region, 1, 0, 1);
    region = region + 32'h0010_0000;
    test_repair(region, 1, 1, 1);
    region = region + 32'h0010_0000;
    test_repair(region, 0, 0, 2);
    region = region + 32'h0010_0000;
    test_repair(region, 1, 0, 2);
    region = region + 32'h0010_0000;

    test_tag(region);
    region = region + 32'h0010_0000;
    test_bus_error(region);
    region = region + 32'h0010_0000;
    test_commands(region);
    region           = region + 32'h0010_0000;

    // random traffic
    l2_latency_min   = 6;
    l2_latency_max   = 24;
    l2_ready_pct     = 70;
    l2_gap_pct       = 30;
    l2_corrected_pct = 10;
    ready_pct        = 75;
    wb_flush_pct     = 15;
    inject_on        = 1;
    background_on    = 1;
    for (int i = 0; i < 3; i++) begin
      background_base = region;
      test_random(120, region);
      run_trace("random", region, 6000);
      region = region + 32'h0010_0000;
    end
    inject_on     = 0;
    background_on = 0;
    repeat (100) @(posedge clk);
    send_cmd(`RDN_L1_CMD_UNLOCK_ALL, 0, 0);
    $display("random: %0d background commands", background_cmds);
    $display("random: %0d injected errors, %0d syllable and %0d tag reports", injections,
             parity_events, tag_single_events);

    test_resets(region);

    $display(
        "bundles checked %0d, EX1 redirects %0d, WB redirects %0d, machine checks %0d, bus errors %0d",
        bundles_checked, ex_redirects, wb_redirects, machine_checks, bus_errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
