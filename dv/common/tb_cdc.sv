// =============================================================================
// tb_cdc.sv : synchronizers and clock mux under random clock ratios
// =============================================================================

module tb_cdc;

  localparam PHASES = 12;
  localparam WATCHDOG_TIME = 4000000;

  integer seed = 1;
  integer errors = 0;

  // ===========================================================================
  // Clocks
  // ===========================================================================
  // Half periods of 10 to 99 time units are drawn again in every phase. clk_b can be stopped high or
  // low to model a lost bit clock.
  integer half_a = 50;
  integer half_b = 70;
  reg     clk_a = 1'b0;
  reg     clk_b = 1'b0;
  reg     stop_b = 1'b0;

  always begin
    #(half_a) clk_a = !clk_a;
  end

  always begin
    #(half_b);
    if (!stop_b) clk_b = !clk_b;
  end

  initial begin
    #(WATCHDOG_TIME);
    $error("watchdog expired");
    $finish;
  end

  // ===========================================================================
  // Resets
  // ===========================================================================
  reg  rst_a_in_n = 1'b0;
  reg  rst_b_in_n = 1'b0;
  wire rst_a_n;
  wire rst_b_n;

  rdn_reset_sync dut (
      .clk      (clk_a),
      .rst_in_n (rst_a_in_n),
      .rst_out_n(rst_a_n)
  );

  rdn_reset_sync u_reset_b (
      .clk      (clk_b),
      .rst_in_n (rst_b_in_n),
      .rst_out_n(rst_b_n)
  );

  // The synchronized reset follows its input after exactly two rising edges.
  reg [1:0] rst_a_history = 2'b00;
  integer rst_a_edges = 0;
  always @(posedge clk_a) begin
    #1;
    if ((rst_a_edges >= 2) && (rst_a_n !== rst_a_history[1])) begin
      $error("reset sync: out %b, input two edges ago %b", rst_a_n, rst_a_history[1]);
      errors = errors + 1;
    end
  end
  always @(posedge clk_a) begin
    rst_a_history <= {rst_a_history[0], rst_a_in_n};
    rst_a_edges   <= rst_a_edges + 1;
  end

  // ===========================================================================
  // Level synchronizer
  // ===========================================================================
  localparam SYNC_W = 4;

  reg     [SYNC_W-1:0] level_a = {SYNC_W{1'b0}};
  wire    [SYNC_W-1:0] level_b;
  integer              level_stable_edges = 0;
  reg     [SYNC_W-1:0] level_seen;

  rdn_sync #(
      .WIDTH (SYNC_W),
      .STAGES(2)
  ) u_sync (
      .clk  (clk_b),
      .rst_n(rst_b_n),
      .d    (level_a),
      .q    (level_b)
  );

  // A value held for three destination edges has arrived, and the output
  // never shows a value the input did not have.
  reg rst_b_before;
  always @(posedge clk_b) begin
    rst_b_before = rst_b_n;
    #1;
    if (!rst_b_before) begin
      level_stable_edges = 0;
      if (level_b !== {SYNC_W{1'b0}}) begin
        $error("sync: output %h in reset", level_b);
        errors = errors + 1;
      end
    end else begin
      if (level_a === level_seen) level_stable_edges = level_stable_edges + 1;
      else level_stable_edges = 0;
      level_seen = level_a;
      if ((level_stable_edges >= 3) && (level_b !== level_a)) begin
        $error("sync: output %h, input %h held", level_b, level_a);
        errors = errors + 1;
      end
    end
  end

  // ===========================================================================
  // Pulse synchronizer
  // ===========================================================================
  reg     pulse_a = 1'b0;
  wire    pulse_b;
  integer pulses_sent = 0;
  integer pulses_seen = 0;

  rdn_pulse_sync u_pulse (
      .src_clk  (clk_a),
      .src_rst_n(rst_a_n),
      .src_pulse(pulse_a),
      .dst_clk  (clk_b),
      .dst_rst_n(rst_b_n),
      .dst_pulse(pulse_b)
  );

  always @(posedge clk_b) begin
    if (rst_b_n && pulse_b) pulses_seen = pulses_seen + 1;
  end

  // ===========================================================================
  // Clock mux
  // ===========================================================================
  reg mux_sel = 1'b0;
  reg mux_force = 1'b0;
  wire clk_out;
  integer last_rise_a = -1;
  integer last_rise_b = -1;
  integer last_fall_a = -1;
  integer last_fall_b = -1;
  integer out_rise = 0;
  integer out_fall = 0;
  reg out_seen = 1'b0;
  reg check_source = 1'b0;
  reg check_width = 1'b0;
  integer out_edges = 0;

  rdn_clk_mux u_mux (
      .clk0      (clk_a),
      .clk1      (clk_b),
      .rst0_n    (rst_a_n),
      .rst1_n    (rst_b_n),
      .sel       (mux_sel),
      .clear     (1'b0),
      .force_clk0(mux_force),
      .clk_out   (clk_out)
  );

  always @(posedge clk_a) last_rise_a = $time;
  always @(posedge clk_b) last_rise_b = $time;
  always @(negedge clk_a) last_fall_a = $time;
  always @(negedge clk_b) last_fall_b = $time;

  function integer shortest_half;
    input integer unused;
    begin
      shortest_half = (half_a < half_b) ? half_a : half_b;
    end
  endfunction

  // Every output edge must coincide with an edge of the selected clock once
  // the select has settled, and no pulse may be shorter than the shorter half
  // period of the two clocks.
  always @(posedge clk_out) begin
    out_rise  = $time;
    out_edges = out_edges + 1;
    #1;
    if (check_source && ((mux_sel && !mux_force) ? (last_rise_b != out_rise) :
                                                   (last_rise_a != out_rise))) begin
      $error("clock mux: rising edge at %0t not from clk%0d", out_rise, mux_sel);
      errors = errors + 1;
    end
    if (check_width && out_seen && ((out_rise - out_fall) < shortest_half(0))) begin
      $error("clock mux: low pulse of %0d at %0t", out_rise - out_fall, out_rise);
      errors = errors + 1;
    end
  end

  always @(negedge clk_out) begin
    out_fall = $time;
    out_seen = 1'b1;
    #1;
    if (check_width && ((out_fall - out_rise) < shortest_half(0))) begin
      $error("clock mux: high pulse of %0d at %0t", out_fall - out_rise, out_fall);
      errors = errors + 1;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task wait_a;
    input integer count;
    begin
      repeat (count) @(posedge clk_a);
    end
  endtask

  task wait_b;
    input integer count;
    begin
      repeat (count) @(posedge clk_b);
    end
  endtask

  // Select a clock and wait until both sides of the handshake have settled.
  task select;
    input value;
    begin
      check_source = 1'b0;
      @(negedge clk_a);
      mux_sel = value;
      wait_a(8);
      wait_b(8);
      wait_a(2);
      check_source = 1'b1;
    end
  endtask

  task send_pulses;
    input integer count;
    integer index;
    begin
      for (index = 0; index < count; index = index + 1) begin
        @(negedge clk_a);
        pulse_a = 1'b1;
        pulses_sent = pulses_sent + 1;
        @(negedge clk_a);
        pulse_a = 1'b0;
        // space the pulses by four destination edges
        wait_b(4);
        if (($urandom % 3) == 0) begin
          @(negedge clk_a);
          level_a = $urandom;
        end
      end
      wait_b(4);
    end
  endtask

  task check_pulses;
    begin
      if (pulses_seen != pulses_sent) begin
        $error("pulse sync: %0d sent, %0d seen", pulses_sent, pulses_seen);
        errors = errors + 1;
      end
    end
  endtask

  integer phase;
  integer edges_before;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // both domains out of reset
    rst_a_in_n = 1'b0;
    rst_b_in_n = 1'b0;
    #1000;
    rst_a_in_n = 1'b1;
    rst_b_in_n = 1'b1;
    wait_a(4);
    wait_b(4);
    select(1'b0);
    check_width = 1'b1;

    for (phase = 0; phase < PHASES; phase = phase + 1) begin
      // new clock ratio, between 1:5 and 5:1
      check_width  = 1'b0;
      check_source = 1'b0;
      wait_b(1);
      half_a = 10 + $urandom % 90;
      half_b = 10 + $urandom % 90;
      wait_a(3);
      wait_b(3);
      check_width = 1'b1;

      // traffic through both selections
      select(1'b0);
      send_pulses(10);
      check_pulses;
      select(1'b1);
      send_pulses(10);
      check_pulses;

      // reset both domains in mid-traffic
      fork
        send_pulses(6);
        begin
          wait_a(1 + $urandom % 12);
          @(negedge clk_a);
          rst_a_in_n = 1'b0;
          @(negedge clk_b);
          rst_b_in_n = 1'b0;
        end
      join
      check_source = 1'b0;
      wait_a(4);
      wait_b(4);
      @(negedge clk_a);
      rst_a_in_n = 1'b1;
      @(negedge clk_b);
      rst_b_in_n  = 1'b1;
      pulses_sent = 0;
      pulses_seen = 0;
      wait_a(3);
      wait_b(3);
      select(mux_sel);
      // a pulse in the first cycle after reset
      send_pulses(3);
      check_pulses;

      // clk_b stops while selected, then clk0 is forced
      select(1'b1);
      check_width  = 1'b0;
      check_source = 1'b0;
      @(posedge clk_b);
      #(half_b / 2);
      stop_b = 1'b1;
      wait_a(3);
      @(negedge clk_a);
      mux_force = 1'b1;
      mux_sel   = 1'b0;
      wait_a(1);
      edges_before = out_edges;
      check_width  = 1'b1;
      wait_a(6);
      check_source = 1'b1;
      wait_a(10);
      if (out_edges - edges_before < 10) begin
        $error("clock mux: clk_out did not move to clk0 under force (%0d edges)",
               out_edges - edges_before);
        errors = errors + 1;
      end

      // release the force with clk_b still stopped, then restart it
      @(negedge clk_a);
      mux_force = 1'b0;
      wait_a(10);
      stop_b = 1'b0;
      wait_b(6);
      wait_a(6);

      // back to clk_b through the normal handshake
      select(1'b1);
      wait_b(20);
      select(1'b0);
      wait_a(20);
    end

    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
