// =============================================================================
// tb_fetch_loop_end.sv : nested loops that share one end address
// =============================================================================

`include "rdn_defs.vh"

module tb_fetch_loop_end;

  `include "tb_fetch_env.svh"

  // ===========================================================================
  // Programs
  // ===========================================================================
  // Loop 1 holds loop 0, and both bodies end on the same bundle. The walker
  // applies the loop end rule of the instruction set, under which the last
  // pass of loop 0 leaves loop 1 untouched.
  task automatic build_shared_end(input int unsigned base);
    int unsigned outer;
    int unsigned inner;
    begin
      clear_program();
      build_word = base / 4;
      emit_plain(2);
      for (int shape = 0; shape < 4; shape++) begin
        pad_to($urandom_range(0, 15), 16);
        outer = emit_loop(random_size(), 1, 3);
        emit_plain(1 + shape % 2);
        inner = emit_loop(random_size(), 0, 2 + shape / 2);
        emit_plain(1 + shape);
        ctl_loop_end[inner] = build_word * 4;
        ctl_loop_end[outer] = build_word * 4;
        emit_plain(2);
      end
      emit_end();
    end
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_fetch_loop_end: seed %0d", seed);
    show_bundles = $test$plusargs("show");
    far_count    = 0;
    full_reset();

    build_shared_end(32'h0010_0000);
    run_trace("shared loop end", 32'h0010_0000, 2000);

    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
