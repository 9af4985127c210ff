// =============================================================================
// tb_system_bclk.svh : slave ports whose bit clock starts after reset
// =============================================================================

  localparam int BCLK_START   = 200;     // clk cycles after both resets
  localparam int CONFIG_START = 3000;    // clk cycles after the bit clock
  localparam int RUN_FRAMES   = 10;

  int seed;

  // ===========================================================================
  // One codec for all four ports
  // ===========================================================================
  // Ports 1 to 3 follow the codec of port 0 pin for pin, so every port is a
  // slave on the same frames. The codec's clock stays low until it is
  // enabled.
  initial if (on) begin
    force tdm_bclk_i[1]  = u_codec.clock_out;
    force tdm_bclk_i[2]  = u_codec.clock_out;
    force tdm_bclk_i[3]  = u_codec.clock_out;
    force tdm_fsync_i[1] = tdm_fsync_i[0];
    force tdm_fsync_i[2] = tdm_fsync_i[0];
    force tdm_fsync_i[3] = tdm_fsync_i[0];
    force tdm_sdin[1]    = tdm_sdin[0];
    force tdm_sdin[2]    = tdm_sdin[0];
    force tdm_sdin[3]    = tdm_sdin[0];
  end

  // ===========================================================================
  // Edge mux of every port: never both branches open
  // ===========================================================================
  // The clock-mux checker is not bound into this testbench, so the same
  // invariant is watched here on all four ports. A branch enable that is
  // unknown counts as open.
  int unsigned both_open;

  for (genvar p = 0; p < PORTS; p++) begin : g_edge
    wire settled = dut.g_tdm[p].u_tdm.u_edge_mux.rst0_n === 1'b1 && dut.g_tdm[p].u_tdm.u_edge_mux.rst1_n === 1'b1;
    wire shut    = (dut.g_tdm[p].u_tdm.u_edge_mux.enable0_reg && dut.g_tdm[p].u_tdm.u_edge_mux.enable1_reg) === 1'b0;

    always @(posedge dut.g_tdm[p].u_tdm.u_edge_mux.clk0) if (on && settled && !shut) edge_fault(p, 0);
    always @(posedge dut.g_tdm[p].u_tdm.u_edge_mux.clk1) if (on && settled && !shut) edge_fault(p, 1);
  end

  function automatic void edge_fault(input int port, input int branch);
    if (both_open < 4) begin
      fail($sformatf("port %0d: both branches of the edge mux open at a clk%0d edge, cycle %0d", port, branch,
                     cycle));
    end
    both_open++;
  endfunction

  // ===========================================================================
  // RX endpoints of ports 1 to 3
  // ===========================================================================
  // Port 0 is checked by the shared frame model. The others carry the same
  // samples, and every frame they deliver must follow the one before.
  int unsigned follow_frames[PORTS];

  for (genvar p = 1; p < PORTS; p++) begin : g_follow
    logic [31:0] collect[WIDTH];
    int          position;
    int unsigned next;
    bit          started;

    always @(posedge clk) if (on) begin
      if (!rst_n) begin
        position = 0;
      end else if (dut.u_dma.s_ep_valid[p] === 1'b1 && dut.u_dma.s_ep_ready[p] === 1'b1) begin
        if (position < WIDTH) collect[position] = dut.u_dma.s_ep_data[32*p+:32];
        position++;
        if (dut.u_dma.s_ep_last[p] === 1'b1) begin
          int unsigned frame;
          frame = collect[0][23:16];
          check(position == WIDTH, $sformatf("port %0d: RX endpoint frame of %0d samples", p, position));
          if (started) check(frame == 8'(next), $sformatf("port %0d: RX frame %0d, frame %0d was due", p, frame,
                                                          8'(next)));
          for (int s = 0; s < WIDTH; s++) begin
            check(collect[s] === rx_sample(frame, s), $sformatf("port %0d: RX frame %0d sample %0d %08h", p, frame, s,
                                                                collect[s]));
          end
          next     = frame + 1;
          started  = 1;
          position = 0;
          follow_frames[p]++;
        end
      end
    end
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial if (on) begin
    logic [31:0] value;
    int          tries;
    longint      released;
    longint      bclk_started;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fork
      begin
        wait (cycle > 200_000);
        fail("watchdog: test still running after 200,000 cycles");
        $finish;
      end
    join_none

    // both resets with every bit clock stopped
    rst_n         = 1'b0;
    mclk_rst_n    = 1'b0;
    codec_enable  = 1'b0;
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b0;
    s_apb_paddr   = '0;
    s_apb_pwdata  = '0;
    s_apb_pstrb   = '0;
    s_apb_pprot   = '0;
    cycle         = 0;
    repeat (20) @(posedge clk);
    fork
      begin
        repeat (3) @(posedge mclk);
        mclk_rst_n <= 1'b1;
      end
    join_none
    rst_n <= 1'b1;
    wait (mclk_rst_n === 1'b1);
    @(posedge clk);
    released = cycle;

    // the codec starts its bit clock while the ports are held in port reset
    wait_cycles(BCLK_START);
    codec_enable = 1'b1;
    bclk_started = cycle;
    for (int p = 0; p < PORTS; p++) begin
      apb_read(tdm_reg(p, `RDN_TDM_CTRL), value);
      check(value[`RDN_TDM_CTRL_RESET] && value[`RDN_TDM_CTRL_IN_RESET],
            $sformatf("port %0d CTRL %08h when the bit clock starts", p, value));
    end

    while (cycle < bclk_started + CONFIG_START) @(posedge clk);
    tries = 0;
    do begin
      wait_cycles(64);
      apb_read(dmem_csr(`RDN_DMEM_REG_INIT_CTRL), value);
      tries++;
    end while (!value[`RDN_DMEM_INIT_CTRL_DONE] && tries < 200);
    check(value[`RDN_DMEM_INIT_CTRL_DONE], "initialization walk never finished");

    // every port a slave; a channel without descriptors takes its frames
    for (int p = 0; p < PORTS; p++) begin
      wait_serial_reset(p);
      configure_port(p, 1'b0);
      apb_write(dma_reg(p, `RDN_DMA_CH_RING), IDLE_RING);
      apb_write(dma_reg(p, `RDN_DMA_CH_CTRL), 32'h1 | (32'(`RDN_DMA_KIND_RX) << 2) | (32'(p) << 4) |
                                                (32'(WIDTH - 1) << 8));
    end
    for (int p = 0; p < PORTS; p++) leave_port_reset(p);

    // frames on every port
    wait_cycles(RUN_FRAMES * FRAME_CYCLES);
    check(rx_frames_seen >= RUN_FRAMES - 4, $sformatf("port 0: %0d RX frames", rx_frames_seen));
    for (int p = 1; p < PORTS; p++) begin
      check(follow_frames[p] >= RUN_FRAMES - 4, $sformatf("port %0d: %0d RX frames", p, follow_frames[p]));
    end
    for (int p = 0; p < PORTS; p++) begin
      apb_read(tdm_reg(p, `RDN_TDM_STATUS), value);
      check(value[`RDN_TDM_ST_LOCKED], $sformatf("port %0d STATUS %08h", p, value));
      apb_read(tdm_reg(p, `RDN_TDM_RX_FRAMES), value);
      check(value >= RUN_FRAMES - 4, $sformatf("port %0d RX_FRAMES %0d", p, value));
    end

    check(both_open == 0, $sformatf("both edge mux branches seen open at %0d edges", both_open));
    $display("tb_system_bclk: released at cycle %0d, bit clock at %0d; RX frames %0d %0d %0d %0d", released,
             bclk_started, rx_frames_seen, follow_frames[1], follow_frames[2], follow_frames[3]);
    $display("tb_system_bclk: %0d checks, %0d cycles", checks, cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end
