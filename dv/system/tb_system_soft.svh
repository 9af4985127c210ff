// =============================================================================
// tb_system_soft.svh : core soft reset with stores and audio in flight
// =============================================================================

  localparam int          TRIALS       = 4;
  localparam logic [19:0] TDM3_TIMEOUT = {4'h0, `RDN_WIN_TDM3, `RDN_TDM_TIMEOUT};

  int    seed;
  string program_path;

  // ===========================================================================
  // Commit trace and register-space port of the core
  // ===========================================================================
  wire         trace_valid    = dut.u_core.trace_valid;
  wire [31:0]  trace_pc       = dut.u_core.trace_pc;
  wire [1:0]   trace_st_we    = dut.u_core.trace_st_we;
  wire [63:0]  trace_st_addr  = dut.u_core.trace_st_addr;
  wire [127:0] trace_st_data  = dut.u_core.trace_st_data;
  wire [5:0]   trace_st_size  = dut.u_core.trace_st_size;
  wire         core_reset     = dut.u_core.core_soft_reset;
  wire         mmio_req       = dut.u_core.mmio_req;
  wire         mmio_write     = dut.u_core.mmio_write;
  wire [19:0]  mmio_addr      = dut.u_core.mmio_addr;
  wire [31:0]  mmio_wdata     = dut.u_core.mmio_wdata;
  wire         mmio_ack       = dut.u_core.mmio_ack;

  logic [31:0] committed[logic [31:0]];
  int unsigned stores_committed;
  bit          first_commit_seen;
  logic [31:0] first_commit_pc;
  logic [31:0] last_timeout_write;
  bit          timeout_written;
  bit          req_at_reset;
  logic [31:0] inflight_wdata;
  logic [31:0] mmio_wdata_q;
  bit          ack_after_reset;
  logic        core_reset_q;
  logic        mmio_req_q;

  always @(posedge clk) if (on) begin
    core_reset_q <= core_reset;
    mmio_req_q   <= mmio_req;
    mmio_wdata_q <= mmio_wdata;
    if (rst_n && trace_valid === 1'b1) begin
      if (!first_commit_seen) begin
        first_commit_seen = 1;
        first_commit_pc   = trace_pc;
      end
      for (int i = 0; i < 2; i++) begin
        if (trace_st_we[i] && trace_st_addr[32*i+30] == 1'b0) begin
          check(trace_st_size[3*i+:3] == `RDN_LS_W, "program stored other than words");
          committed[trace_st_addr[32*i+:32]] = trace_st_data[64*i+:32];
          stores_committed++;
        end
      end
    end
    if (rst_n && mmio_ack === 1'b1) begin
      if (mmio_write && mmio_addr == TDM3_TIMEOUT) begin
        last_timeout_write = mmio_wdata;
        timeout_written    = 1;
      end
      if (core_reset === 1'b1) ack_after_reset = 1;
    end
    if (core_reset === 1'b1 && core_reset_q !== 1'b1) begin
      req_at_reset    = mmio_req === 1'b1 || mmio_req_q === 1'b1;
      inflight_wdata  = mmio_req === 1'b1 ? mmio_wdata : mmio_wdata_q;
      ack_after_reset = 0;
    end
  end

  // ===========================================================================
  // One soft reset in the middle of the store stream
  // ===========================================================================
  task automatic soft_reset(input int trial);
    logic [31:0] value;
    int unsigned stores_before;
    int unsigned silent_before;
    int unsigned rx_before;
    int          waited;

    // start at BOOT_ADDR with one write
    first_commit_seen = 0;
    apb_write(ctrl_reg(`RDN_CTRL_CORE_CTRL), 32'h1 << `RDN_CTRL_CORE_RUN);
    waited = 0;
    while (!first_commit_seen && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    check(first_commit_seen && first_commit_pc == 32'h0,
          $sformatf("trial %0d: core started at %08h (seen %0d)", trial, first_commit_pc, first_commit_seen));

    // mid-stream, at a random point of the loop
    stores_before = stores_committed;
    while (stores_committed < stores_before + 200 + 37 * trial) @(posedge clk);
    wait_cycles($urandom_range(30));

    // odd trials aim the soft reset at the next register-space write, so
    // that it waits on the register bus behind the APB write
    if (trial % 2 == 1) begin
      longint first_rise;
      longint second_rise;
      while (mmio_req !== 1'b1) @(posedge clk);
      first_rise = cycle;
      while (mmio_req === 1'b1) @(posedge clk);
      while (mmio_req !== 1'b1) @(posedge clk);
      second_rise = cycle;
      while (cycle < 2 * second_rise - first_rise - 1 - trial) @(posedge clk);
    end
    silent_before = tx_silent;
    rx_before     = rx_frames_muted + rx_frames_dropped;
    apb_write(ctrl_reg(`RDN_CTRL_CORE_CTRL), 32'h1 << `RDN_CTRL_CORE_SOFT_RESET);
    wait_cycles(200);
    apb_read(ctrl_reg(`RDN_CTRL_CORE_CTRL), value);
    check(value == (32'h1 << `RDN_CTRL_CORE_SOFT_RESET), $sformatf("CORE_CTRL %08h during soft reset", value));

    // committed stores reached memory; an access in flight was answered
    foreach (committed[addr]) begin
      dmem_read(addr, value);
      check(value === committed[addr], $sformatf("trial %0d: committed store to %05h lost (%08h, expected %08h)",
                                                 trial, addr, value, committed[addr]));
    end
    // an access in flight completes or is answered
    apb_read(TDM3_TIMEOUT, value);
    if (req_at_reset) begin
      check(ack_after_reset || value == inflight_wdata,
            $sformatf("trial %0d: register-space write of %08h in flight at the soft reset neither made nor answered",
                      trial, inflight_wdata));
    end else if (timeout_written) begin
      check(value == last_timeout_write, $sformatf("trial %0d: TDM3 TIMEOUT %08h, last acknowledged write %08h",
                                                   trial, value, last_timeout_write));
    end

    // audio went on untouched
    check(tx_silent == silent_before && rx_frames_muted + rx_frames_dropped == rx_before,
          $sformatf("trial %0d: audio disturbed by the core soft reset", trial));
    $display("tb_system_soft: trial %0d: %0d stores committed, access in flight %0d, answered %0d", trial,
             stores_committed - stores_before, req_at_reset, ack_after_reset);

    // RUN cannot be set while SOFT_RESET stays set
    apb_write(ctrl_reg(`RDN_CTRL_CORE_CTRL), (32'h1 << `RDN_CTRL_CORE_SOFT_RESET) | (32'h1 << `RDN_CTRL_CORE_RUN));
    apb_read(ctrl_reg(`RDN_CTRL_CORE_CTRL), value);
    check(value == (32'h1 << `RDN_CTRL_CORE_SOFT_RESET), $sformatf("RUN set together with SOFT_RESET: %08h", value));
    committed.delete();
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial if (on) begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("prog=%s", program_path)) program_path = "";
    fork
      begin
        wait (cycle > 3_000_000);
        fail("watchdog: test still running after 3,000,000 cycles");
        $finish;
      end
    join_none
    if (program_path == "" || u_memory.load_hex(program_path) != 0) begin
      fail($sformatf("cannot load program image '%s'", program_path));
      $finish;
    end

    start_audio();
    wait_cycles(12 * FRAME_CYCLES);
    check(rx_dma_frames >= 4 && tx_frames_checked >= 4, "audio never flowed");
    apb_write(ctrl_reg(`RDN_CTRL_BOOT_ADDR), 32'h0);
    for (int t = 0; t < TRIALS; t++) soft_reset(t);
    wait_cycles(4 * FRAME_CYCLES);

    check(rx_samples_checked > 0 && tx_samples_checked > 0, "no sample was checked");
    $display("tb_system_soft: RX %0d samples, TX %0d samples checked; %0d checks, %0d cycles", rx_samples_checked,
             tx_samples_checked, checks, cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end
