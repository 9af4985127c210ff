// =============================================================================
// tb_system_rstalone.svh : rst_n alone while a master port moves frames
// =============================================================================

  localparam int          LOOP_PORT    = 2;
  localparam int          LOOP_RX_CH   = 5;
  localparam int          LOOP_TX_CH   = 6;
  localparam int          LOOP_WIDTH   = 2;      // samples per frame
  localparam int          LOOP_LEN     = 16;     // frames per descriptor
  localparam int          LOOP_DESCS   = 2;
  localparam int          LOOP_FRAME   = 469;    // 32 bits at 24.576 MHz
  localparam int          RESETS       = 8;
  localparam logic [31:0] LOOP_RX_RING = 32'h0000_5200;
  localparam logic [31:0] LOOP_TX_RING = 32'h0000_5240;
  localparam logic [31:0] LOOP_RX_BUF  = 32'h0000_7000;
  localparam logic [31:0] LOOP_TX_BUF  = 32'h0000_7400;

  // two 16-bit slots, both directions
  localparam logic [31:0] LOOP_FORMAT  = 32'h1 | (32'h1 << 6) | (32'(`RDN_TDM_SLOT_W16) << 10) |
                                         (32'h1 << `RDN_TDM_CFG_FS_DELAY) | (32'(LOOP_WIDTH - 1) << 12) |
                                         (32'(LOOP_WIDTH - 1) << 16);

  int seed;

  // a 16-bit slot carries bits 31:16 of its sample
  function automatic logic [31:0] loop_sample(input int serial, input int position);
    return {position == 0 ? 8'hA3 : 8'h5C, 8'(serial), 16'h0};
  endfunction

  // ===========================================================================
  // Frame FIFO occupancy of the port, seen from either side
  // ===========================================================================
  // The TDM checkers are not bound into this testbench, because their core
  // side checks start on the synchronized rst_n, which some random start
  // states hold high in the first cycle. The occupancy is watched here on
  // the same terms as the bound checker: each side from the first reset
  // seen on its own clock, and never above four frames.
  int unsigned occupancy_faults;

  function automatic logic [2:0] gray_to_bin(input logic [2:0] gray);
    return {gray[2], gray[2] ^ gray[1], gray[2] ^ gray[1] ^ gray[0]};
  endfunction

  task automatic occupancy_fault(input string fifo, input string side, input logic [2:0] frames);
    if (occupancy_faults < 8) begin
      fail($sformatf("port %0d %s FIFO holds %0d frames seen from its %s side, cycle %0d", LOOP_PORT, fifo, frames,
                     side, cycle));
    end
    occupancy_faults++;
  endtask

  if (1) begin : g_tx_fifo
    bit wr_seen;
    bit rd_seen;
    always @(posedge dut.g_tdm[LOOP_PORT].u_tdm.u_tx_fifo.wr_clk) if (on) begin
      logic [2:0] frames;
      frames = dut.g_tdm[LOOP_PORT].u_tdm.u_tx_fifo.wr_bin_reg -
               gray_to_bin(dut.g_tdm[LOOP_PORT].u_tdm.u_tx_fifo.rd_gray_wclk);
      if (dut.g_tdm[LOOP_PORT].u_tdm.u_tx_fifo.wr_rst_n === 1'b0) wr_seen = 1;
      else if (wr_seen && dut.g_tdm[LOOP_PORT].u_tdm.u_tx_fifo.wr_rst_n === 1'b1 && !(frames <= 4))
        occupancy_fault("TX", "write", frames);
    end
    always @(posedge dut.g_tdm[LOOP_PORT].u_tdm.u_tx_fifo.rd_clk) if (on) begin
      logic [2:0] frames;
      frames = gray_to_bin(dut.g_tdm[LOOP_PORT].u_tdm.u_tx_fifo.wr_gray_rclk) -
               dut.g_tdm[LOOP_PORT].u_tdm.u_tx_fifo.rd_bin_reg;
      if (dut.g_tdm[LOOP_PORT].u_tdm.u_tx_fifo.rd_rst_n === 1'b0) rd_seen = 1;
      else if (rd_seen && dut.g_tdm[LOOP_PORT].u_tdm.u_tx_fifo.rd_rst_n === 1'b1 && !(frames <= 4))
        occupancy_fault("TX", "read", frames);
    end
  end

  if (1) begin : g_rx_fifo
    bit wr_seen;
    bit rd_seen;
    always @(posedge dut.g_tdm[LOOP_PORT].u_tdm.u_rx_fifo.wr_clk) if (on) begin
      logic [2:0] frames;
      frames = dut.g_tdm[LOOP_PORT].u_tdm.u_rx_fifo.wr_bin_reg -
               gray_to_bin(dut.g_tdm[LOOP_PORT].u_tdm.u_rx_fifo.rd_gray_wclk);
      if (dut.g_tdm[LOOP_PORT].u_tdm.u_rx_fifo.wr_rst_n === 1'b0) wr_seen = 1;
      else if (wr_seen && dut.g_tdm[LOOP_PORT].u_tdm.u_rx_fifo.wr_rst_n === 1'b1 && !(frames <= 4))
        occupancy_fault("RX", "write", frames);
    end
    always @(posedge dut.g_tdm[LOOP_PORT].u_tdm.u_rx_fifo.rd_clk) if (on) begin
      logic [2:0] frames;
      frames = gray_to_bin(dut.g_tdm[LOOP_PORT].u_tdm.u_rx_fifo.wr_gray_rclk) -
               dut.g_tdm[LOOP_PORT].u_tdm.u_rx_fifo.rd_bin_reg;
      if (dut.g_tdm[LOOP_PORT].u_tdm.u_rx_fifo.rd_rst_n === 1'b0) rd_seen = 1;
      else if (rd_seen && dut.g_tdm[LOOP_PORT].u_tdm.u_rx_fifo.rd_rst_n === 1'b1 && !(frames <= 4))
        occupancy_fault("RX", "read", frames);
    end
  end

  // SDOUT of the port is looped back to its SDIN
  initial if (on) force tdm_sdin[LOOP_PORT] = tdm_sdout_oe[LOOP_PORT] === 1'b1 && tdm_sdout[LOOP_PORT] === 1'b1;

  // ===========================================================================
  // Port, rings and channels from the state after rst_n
  // ===========================================================================
  task automatic start_loop();
    logic [31:0] value;
    int          tries;
    tries = 0;
    do begin
      wait_cycles(64);
      apb_read(dmem_csr(`RDN_DMEM_REG_INIT_CTRL), value);
      tries++;
    end while (!value[`RDN_DMEM_INIT_CTRL_DONE] && tries < 200);
    check(value[`RDN_DMEM_INIT_CTRL_DONE], "initialization walk never finished");

    for (int d = 0; d < LOOP_DESCS; d++) begin
      logic [31:0] word1;
      word1 = LOOP_LEN | (32'(LOOP_WIDTH - 1) << 16) | (32'h1 << `RDN_DMA_DESC_OWN) |
              (d == LOOP_DESCS - 1 ? 32'h1 << `RDN_DMA_DESC_WRAP : 32'h0);
      for (int f = 0; f < LOOP_LEN; f++) begin
        for (int s = 0; s < LOOP_WIDTH; s++) begin
          dmem_write(LOOP_TX_BUF + 32'h100 * d + 4 * (f * LOOP_WIDTH + s), loop_sample(d * LOOP_LEN + f, s));
        end
      end
      dmem_write(LOOP_TX_RING + 16 * d, LOOP_TX_BUF + 32'h100 * d);
      dmem_write(LOOP_TX_RING + 16 * d + 8, 32'h0);
      dmem_write(LOOP_TX_RING + 16 * d + 12, 32'h0);
      dmem_write(LOOP_TX_RING + 16 * d + 4, word1);
      dmem_write(LOOP_RX_RING + 16 * d, LOOP_RX_BUF + 32'h100 * d);
      dmem_write(LOOP_RX_RING + 16 * d + 8, 32'h0);
      dmem_write(LOOP_RX_RING + 16 * d + 12, 32'h0);
      dmem_write(LOOP_RX_RING + 16 * d + 4, word1);
    end

    wait_serial_reset(LOOP_PORT);
    apb_write(tdm_reg(LOOP_PORT, `RDN_TDM_CFG), LOOP_FORMAT);
    apb_write(tdm_reg(LOOP_PORT, `RDN_TDM_DIV), 32'h0);
    apb_write(tdm_reg(LOOP_PORT, `RDN_TDM_RX_EN), 32'h3);
    apb_write(tdm_reg(LOOP_PORT, `RDN_TDM_TX_EN), 32'h3);
    apb_write(tdm_reg(LOOP_PORT, `RDN_TDM_RX_MAP0), 32'h7654_3210);
    apb_write(tdm_reg(LOOP_PORT, `RDN_TDM_TX_MAP0), 32'h7654_3210);
    apb_write(dma_reg(LOOP_RX_CH, `RDN_DMA_CH_RING), LOOP_RX_RING);
    apb_write(dma_reg(LOOP_TX_CH, `RDN_DMA_CH_RING), LOOP_TX_RING);
    apb_write(dma_reg(LOOP_RX_CH, `RDN_DMA_CH_CTRL), 32'h1 | (32'(`RDN_DMA_KIND_RX) << 2) | (32'(LOOP_PORT) << 4) |
                                                       (32'(LOOP_WIDTH - 1) << 8));
    apb_write(dma_reg(LOOP_TX_CH, `RDN_DMA_CH_CTRL), 32'h1 | (32'(`RDN_DMA_KIND_TX) << 2) | (32'(LOOP_PORT) << 4) |
                                                       (32'(LOOP_WIDTH - 1) << 8));
    leave_port_reset(LOOP_PORT);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial if (on) begin
    logic [31:0] value;
    int          tries;
    int          next_serial;
    int          data_frames;
    int          silent_lead;
    int          hold_cycles[RESETS];
    int          run_frames[RESETS];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fork
      begin
        wait (cycle > 300_000);
        fail("watchdog: test still running after 300,000 cycles");
        $finish;
      end
    join_none

    reset_and_init();

    // rst_n alone at a random moment of the traffic, for 8 to 60 cycles
    for (int r = 0; r < RESETS; r++) begin
      start_loop();
      run_frames[r]  = $urandom_range(3, 12);
      hold_cycles[r] = $urandom_range(8, 60);
      wait_cycles(run_frames[r] * LOOP_FRAME + $urandom_range(0, LOOP_FRAME - 1));
      #($urandom_range(1, 2 * CLK_HALF_PS - 1));
      check(mclk_rst_n === 1'b1, "mclk_rst_n low during the test");
      rst_n = 1'b0;
      wait_cycles(hold_cycles[r]);
      #($urandom_range(1, 2 * CLK_HALF_PS - 1));
      rst_n = 1'b1;
      wait_cycles(4);
    end

    // traffic after the last reset: SDIN carries the frames sent, in order
    start_loop();
    tries = 0;
    do begin
      wait_cycles(LOOP_FRAME);
      dmem_read(LOOP_RX_RING + 16 * (LOOP_DESCS - 1) + 4, value);
      tries++;
    end while (value[`RDN_DMA_DESC_OWN] && tries < 3 * LOOP_DESCS * LOOP_LEN);
    check(!value[`RDN_DMA_DESC_OWN], "RX ring never completed after the resets");
    next_serial = 0;
    data_frames = 0;
    silent_lead = 0;
    for (int f = 0; f < LOOP_DESCS * LOOP_LEN; f++) begin
      logic [31:0] samples[LOOP_WIDTH];
      for (int s = 0; s < LOOP_WIDTH; s++) dmem_read(LOOP_RX_BUF + 32'h100 * (f / LOOP_LEN) + 4 * ((f % LOOP_LEN) *
                                                      LOOP_WIDTH + s), samples[s]);
      if (samples[0] == 0 && samples[1] == 0 && data_frames == 0) begin
        silent_lead++;
      end else begin
        for (int s = 0; s < LOOP_WIDTH; s++) begin
          check(samples[s] === loop_sample(next_serial, s), $sformatf("RX frame %0d sample %0d %08h, expected %08h", f,
                                                                      s, samples[s], loop_sample(next_serial, s)));
        end
        next_serial++;
        data_frames++;
      end
    end
    check(data_frames >= LOOP_LEN, $sformatf("%0d frames looped back after %0d silent ones", data_frames, silent_lead));
    for (int d = 0; d < LOOP_DESCS; d++) begin
      dmem_read(LOOP_RX_RING + 16 * d + 12, value);
      check(value[`RDN_DMA_DSTAT_DONE] && value[27:0] == 0 && !value[`RDN_DMA_DSTAT_DATA_ERR],
            $sformatf("RX descriptor %0d status %08h", d, value));
    end
    apb_read(tdm_reg(LOOP_PORT, `RDN_TDM_STATUS), value);
    check(!value[`RDN_TDM_ST_RX_OVF] && !value[`RDN_TDM_ST_RX_PAR] && !value[`RDN_TDM_ST_TX_PAR] &&
          !value[`RDN_TDM_ST_TX_FRAME], $sformatf("port %0d STATUS %08h after the resets", LOOP_PORT, value));

    check(occupancy_faults == 0, $sformatf("frame FIFO occupancy above four frames at %0d edges", occupancy_faults));
    for (int r = 0; r < RESETS; r++) begin
      $display("tb_system_rstalone: reset %0d after %0d frames, held %0d cycles", r, run_frames[r], hold_cycles[r]);
    end
    $display("tb_system_rstalone: %0d frames looped back after %0d silent ones", data_frames, silent_lead);
    $display("tb_system_rstalone: %0d checks, %0d cycles", checks, cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end
