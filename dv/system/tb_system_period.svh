// =============================================================================
// tb_system_period.svh : TDM PERIOD after port resets of a master port
// =============================================================================

  // ===========================================================================
  // Port and formats
  // ===========================================================================
  localparam int PERIOD_PORT = 3;
  localparam int FORMATS     = 4;
  localparam int FRAMES_READ = 3;
  // cycles between a frame event at the converter's input and the PERIOD
  // value a read can see, either way
  localparam int READ_SLACK  = 3;

  int seed;

  // frame events of the port, as the converter receives them
  longint events[$];

  always @(posedge clk) if (on && rst_n) begin
    if (dut.u_asrc.frame_event[PERIOD_PORT] === 1'b1) events.push_back(cycle);
  end

  int unsigned reads_zero_between;
  int unsigned faults_printed;

  // the first faults are printed, the rest only counted
  function automatic void period_fault(input string text);
    if (faults_printed < 10) begin
      fail(text);
    end else begin
      test_failed = 1;
      fail_count++;
    end
    faults_printed++;
  endfunction

  int unsigned reads_total;
  int unsigned reads_period;

  // ===========================================================================
  // Expected PERIOD
  // ===========================================================================
  // The events counted are those after the release of the data path, which
  // lies between the last refused read and the first accepted one. A read
  // at cycle c may see the events up to c - READ_SLACK or up to
  // c + READ_SLACK. PERIOD is 0 until two events have been counted, and the
  // distance of the last two after that.
  function automatic bit period_allowed(input logic [31:0] value, input longint at, input longint release_lo,
                                        input longint release_hi);
    longint bounds[2];
    bounds[0] = release_lo;
    bounds[1] = release_hi;
    for (int b = 0; b < 2; b++) begin
      for (longint seen = at - READ_SLACK; seen <= at + READ_SLACK; seen++) begin
        longint counted[$];
        foreach (events[i]) if (events[i] > bounds[b] && events[i] <= seen) counted.push_back(events[i]);
        if (counted.size() < 2) begin
          if (value == 0) return 1;
        end else if (value == 32'(counted[counted.size()-1] - counted[counted.size()-2])) begin
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // reads well between the first and the second counted event, where the
  // value is 0 whichever bound holds
  function automatic bit before_second(input longint at, input longint release_hi);
    longint counted[$];
    foreach (events[i]) if (events[i] > release_hi) counted.push_back(events[i]);
    return counted.size() >= 2 && at > counted[0] + READ_SLACK && at < counted[1] - READ_SLACK;
  endfunction

  // ===========================================================================
  // One port reset and the reads after it
  // ===========================================================================
  // frame length in core cycles from the divider and the frame bits
  real frame_real;

  task automatic reset_and_read(input int format, input int reset, input logic [31:0] config_word, input int div,
                                input bit write_config);
    logic [31:0] value;
    bit          err;
    longint      release_lo;
    longint      release_hi;
    longint      stop_at;
    int          tries;
    int          low;
    int          high;
    longint      stamps[$];
    int unsigned faults_before;
    string       what;
    what = $sformatf("format %0d reset %0d", format, reset);

    faults_before = faults_printed;
    apb_write(tdm_reg(PERIOD_PORT, `RDN_TDM_CTRL), 32'h1);
    wait_serial_reset(PERIOD_PORT);
    if (write_config) begin
      apb_write(tdm_reg(PERIOD_PORT, `RDN_TDM_CFG), config_word);
      apb_write(tdm_reg(PERIOD_PORT, `RDN_TDM_DIV), 32'(div));
      apb_write(tdm_reg(PERIOD_PORT, `RDN_TDM_RX_EN), 32'h0);
      apb_write(tdm_reg(PERIOD_PORT, `RDN_TDM_TX_EN), 32'h0);
    end
    apb_write(tdm_reg(PERIOD_PORT, `RDN_TDM_CTRL), 32'h0);
    release_lo = last_ready_cycle;

    // PERIOD is refused until the data path leaves reset
    tries = 0;
    do begin
      wait_cycles($urandom_range(5, 40));
      apb_access(1'b0, tdm_reg(PERIOD_PORT, `RDN_TDM_PERIOD), 32'h0, value, err);
      if (err) release_lo = last_ready_cycle;
      tries++;
    end while (err && tries < 400);
    check(!err, $sformatf("%s: PERIOD still refused after %0d reads", what, tries));
    release_hi = last_ready_cycle;

    // reads every 5 to 40 cycles for three frames
    low     = int'(frame_real) - 1;
    high    = int'(frame_real + 0.999) + 1;
    stop_at = release_hi + FRAMES_READ * high + 40;
    while (1) begin
      reads_total++;
      if (err) period_fault($sformatf("%s: PERIOD refused at cycle %0d after the release", what, last_ready_cycle));
      stamps.push_back(last_ready_cycle);
      checks++;
      if (!err && !period_allowed(value, last_ready_cycle, release_lo, release_hi)) begin
        period_fault($sformatf("%s: PERIOD %0d at cycle %0d, %0d cycles after the release; events after the \
release at%s", what, value, last_ready_cycle, last_ready_cycle - release_hi, event_list(release_lo)));
      end else if (!err && value != 0) begin
        reads_period++;
        check(value >= low && value <= high, $sformatf("%s: PERIOD %0d, the frame is %.2f cycles", what, value,
                                                       frame_real));
      end
      if (last_ready_cycle > stop_at) break;
      wait_cycles($urandom_range(5, 40));
      apb_access(1'b0, tdm_reg(PERIOD_PORT, `RDN_TDM_PERIOD), 32'h0, value, err);
    end
    foreach (stamps[i]) if (before_second(stamps[i], release_hi)) reads_zero_between++;

    // the events themselves are one frame apart
    for (int i = 1; i < events.size(); i++) begin
      if (events[i-1] > release_hi) begin
        check(events[i] - events[i-1] >= low && events[i] - events[i-1] <= high,
              $sformatf("%s: frame events %0d cycles apart, the frame is %.2f cycles", what,
                        events[i] - events[i-1], frame_real));
      end
    end
    $display("tb_system_period: %s: release between cycles %0d and %0d, events%s, %0d reads, %0d failed", what,
             release_lo, release_hi, event_list(release_lo), stamps.size(), faults_printed - faults_before);
  endtask

  function automatic string event_list(input longint after);
    string text;
    int    listed;
    text   = "";
    listed = 0;
    foreach (events[i]) begin
      if (events[i] > after && listed < 5) begin
        text = {text, $sformatf(" %0d", events[i])};
        listed++;
      end
    end
    return text;
  endfunction

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial if (on) begin
    int slots_order[FORMATS];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fork
      begin
        wait (cycle > 150_000);
        fail("watchdog: test still running after 150,000 cycles");
        $finish;
      end
    join_none

    reset_and_init();
    for (int f = 0; f < FORMATS; f++) slots_order[f] = f + 1;
    slots_order.shuffle();

    // each format: the port reset that configures it, then a second reset
    // of the running port with the configuration kept
    for (int f = 0; f < FORMATS; f++) begin
      int          slots;
      int          width_code;
      int          width;
      int          div;
      bit          delay;
      logic [31:0] config_word;
      slots      = slots_order[f];
      width_code = $urandom_range(0, 2);
      width      = width_code == 0 ? 16 : width_code == 1 ? 24 : 32;
      div        = $urandom_range(0, 1);
      delay      = $urandom_range(0, 1);
      config_word = 32'h1 | (32'(delay) << `RDN_TDM_CFG_FS_DELAY) | (32'(slots - 1) << 6) | (32'(width_code) << 10);
      frame_real  = real'(slots * width * 2 * (div + 1)) * real'(2 * MCLK_HALF_PS) / real'(2 * CLK_HALF_PS);
      $display("tb_system_period: format %0d: %0d slots of %0d bits, DIV %0d, FS_DELAY %0d, frame %.2f cycles", f,
               slots, width, div, delay, frame_real);
      reset_and_read(f, 1, config_word, div, 1);
      reset_and_read(f, 2, config_word, div, 0);
    end

    check(reads_zero_between >= 2 * FORMATS, $sformatf("only %0d reads fell between the first two events",
                                                        reads_zero_between));
    check(reads_period >= 2 * FORMATS, $sformatf("only %0d reads saw a period", reads_period));
    $display("tb_system_period: %0d reads, %0d between the first two events, %0d with a period, %0d failed",
             reads_total, reads_zero_between, reads_period, faults_printed);
    $display("tb_system_period: %0d checks, %0d cycles", checks, cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end
