// =============================================================================
// tb_system_rst.svh : rst_n with AXI bursts and audio in flight
// =============================================================================

  localparam int          COPY_CH    = 4;
  localparam int          COPY_WORDS = 16;
  localparam int          COPY_JOBS  = 16;
  localparam logic [31:0] COPY_RING  = 32'h0000_1200;
  localparam logic [31:0] COPY_SRC   = 32'h0000_4000;
  localparam logic [31:0] COPY_DST   = 32'h1000_0000;

  int seed;

  // ===========================================================================
  // Interfaces held off during rst_n and in the cycle after it
  // ===========================================================================
  longint fall_cycle;
  longint rise_cycle;
  bit     pin_low;
  int unsigned axi_outstanding_at_reset;

  always @(posedge clk) if (on) begin
    if (pin_low || (rise_cycle != 0 && cycle <= rise_cycle + 2)) begin
      if (cycle >= fall_cycle + 3) begin
        if ({m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready} !== 5'b0) begin
          fail($sformatf("AXI valid or ready high %0d cycles after rst_n fell (%b)", cycle - fall_cycle,
                         {m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready}));
        end
        if (s_apb_pready !== 1'b0 && (pin_low || cycle <= rise_cycle + 1)) begin
          fail($sformatf("PREADY high %0d cycles after rst_n fell", cycle - fall_cycle));
        end
      end
    end
  end

  // ===========================================================================
  // Copy channel: data memory to system memory
  // ===========================================================================
  function automatic logic [31:0] copy_word(input int pass, input int index);
    return {8'(pass), 8'h3C, 16'(index)};
  endfunction

  // The first pass only makes AXI traffic: its source is not filled, and it
  // runs on four channels, because a channel has one job in flight.
  task automatic start_copy(input int pass);
    logic [31:0] word1;
    int          channels;
    if (pass > 1) begin
      for (int i = 0; i < COPY_WORDS * COPY_JOBS; i++) dmem_write(COPY_SRC + 4 * i, copy_word(pass, i));
    end
    channels = pass > 1 ? 1 : 4;
    word1    = (pass > 1 ? COPY_JOBS : 4 * COPY_JOBS) | (32'(COPY_WORDS - 1) << 16) | (32'h1 << `RDN_DMA_DESC_OWN);
    for (int c = 0; c < channels; c++) begin
      logic [31:0] ring;
      ring = COPY_RING + 32'h40 * c;
      for (int d = 0; d < 2; d++) begin
        dmem_write(ring + 16 * d, COPY_SRC);
        dmem_write(ring + 16 * d + 8, COPY_DST + 32'h1000 * d + 32'h1_0000 * c);
        dmem_write(ring + 16 * d + 12, 32'h0);
        dmem_write(ring + 16 * d + 4, word1 | (d == 1 ? 32'h1 << `RDN_DMA_DESC_WRAP : 32'h0));
      end
      apb_write(dma_reg(COPY_CH + c, `RDN_DMA_CH_RING), ring);
      apb_write(dma_reg(COPY_CH + c, `RDN_DMA_CH_CTRL), 32'h1 | (32'(`RDN_DMA_KIND_M2M) << 2) |
                                                          (32'(COPY_WORDS - 1) << 8));
    end
  endtask

  task automatic check_copy(input int pass);
    logic [31:0] word1;
    int          tries;
    tries = 0;
    do begin
      wait_cycles(200);
      dmem_read(COPY_RING + 16 + 4, word1);
      tries++;
    end while (word1[`RDN_DMA_DESC_OWN] && tries < 200);
    check(!word1[`RDN_DMA_DESC_OWN], "copy after rst_n never completed");
    for (int d = 0; d < 2; d++) begin
      for (int i = 0; i < COPY_WORDS * COPY_JOBS; i++) begin
        check(u_memory.read_word(COPY_DST + 32'h1000 * d + 4 * i) === copy_word(pass, i),
              $sformatf("copied word %0d of descriptor %0d: %08h, expected %08h", i, d,
                        u_memory.read_word(COPY_DST + 32'h1000 * d + 4 * i), copy_word(pass, i)));
      end
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial if (on) begin
    logic [31:0] value;
    logic [31:0] id;
    bit          err;
    bit          id_err;
    bit          id_done;
    int          tries;
    int          waited;
    int          idle_edges;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fork
      begin
        wait (cycle > 3_000_000);
        fail("watchdog: test still running after 3,000,000 cycles");
        $finish;
      end
    join_none

    start_audio();
    waited = 0;
    while ((rx_dma_frames < 4 || tx_frames_checked < 4) && waited < 40 * FRAME_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(rx_dma_frames >= 4 && tx_frames_checked >= 4, "audio never flowed");
    u_memory.latency_min = 30;
    u_memory.latency_max = 80;
    start_copy(1);

    // Software stops re-arming and finishes the descriptor it is writing
    // before the reset, because the data window refuses every write until
    // the walk after rst_n is done. Left running, it could re-arm across the
    // reset, and whether it did would depend on the order in which the
    // simulator resumes the two APB tasks.
    // A task that waits for the bus takes it at the next rising edge, so the
    // bus counts as idle only after two falling edges without an owner.
    software_on = 0;
    idle_edges  = 0;
    while (idle_edges < 2) begin
      @(negedge clk);
      idle_edges = apb_busy ? 0 : idle_edges + 1;
    end

    // rst_n falls while bursts are outstanding and an APB read waits
    waited = 0;
    while (u_memory.outstanding < 3 && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    while (u_memory.outstanding < 1 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(u_memory.outstanding >= 1, "no AXI burst outstanding to reset over");
    id_done = 0;
    fork
      begin
        apb_access(1'b0, ctrl_reg(`RDN_CTRL_ID), 32'h0, id, id_err);
        id_done = 1;
      end
    join_none
    while (!(s_apb_penable === 1'b1 && s_apb_paddr === ctrl_reg(`RDN_CTRL_ID))) @(negedge clk);
    axi_outstanding_at_reset = u_memory.outstanding;
    rx_dma_checking = 0;
    fall_cycle      = cycle;
    pin_low         = 1;
    rst_n           = 1'b0;
    wait_cycles(24);
    @(negedge clk);
    rise_cycle = cycle;
    pin_low    = 0;
    rst_n      = 1'b1;

    // the waiting read is served after the reset
    waited = 0;
    while (!id_done && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    check(id_done && !id_err && id[`RDN_CTRL_ID_BLOCK_F] == `RDN_CTRL_ID_BLOCK,
          $sformatf("APB read across rst_n: done %0d, error %0d, %08h", id_done, id_err, id));

    // every register back to its reset value, ports in reset
    apb_read(ctrl_reg(`RDN_CTRL_CORE_CTRL), value);
    check(value == 0, $sformatf("CORE_CTRL %08h after rst_n", value));
    apb_read(ctrl_reg(`RDN_CTRL_IRQ_ENABLE), value);
    check(value == 0, $sformatf("IRQ_ENABLE %08h after rst_n", value));
    apb_read({4'h0, `RDN_WIN_ERR, `RDN_ERR_FAULT}, value);
    check(value == 0, $sformatf("FAULT %08h after rst_n", value));
    for (int c = 0; c < COPY_CH + 4; c++) begin
      apb_read(dma_reg(c, `RDN_DMA_CH_CTRL), value);
      check(value == 0, $sformatf("channel %0d CH_CTRL %08h after rst_n", c, value));
    end
    for (int p = 0; p < 2; p++) begin
      apb_read(tdm_reg(p, `RDN_TDM_CTRL), value);
      check(value == 32'h3, $sformatf("port %0d CTRL %08h after rst_n", p, value));
      apb_access(1'b1, tdm_reg(p, `RDN_TDM_CFG), PORT_FORMAT, value, err);
      check(err, $sformatf("port %0d CFG write accepted in the first cycles after rst_n", p));
      apb_access(1'b0, tdm_reg(p, `RDN_TDM_STATUS), 32'h0, value, err);
      check(err, $sformatf("port %0d STATUS answered without PSLVERR after rst_n", p));
    end
    $display("tb_system_rst: rst_n with %0d AXI transactions outstanding", axi_outstanding_at_reset);

    // the data memory is walked to zero from rst_n and its window refuses
    // reads and writes until the walk ends
    apb_read(dmem_csr(`RDN_DMEM_REG_INIT_CTRL), value);
    check(value[`RDN_DMEM_INIT_CTRL_BUSY], $sformatf("INIT_CTRL %08h: no walk after rst_n", value));
    apb_access(1'b0, DMEM_WINDOW + 20'(RX_BUF), 32'h0, value, err);
    check(err && value == 0, $sformatf("data window read during the walk after rst_n: %08h, error %0d",
                                       value, err));
    apb_access(1'b1, DMEM_WINDOW + 20'(RX_BUF + 4), 32'hDEAD_BEEF, value, err);
    check(err, "data window write accepted during the walk after rst_n");
    apb_read(dmem_csr(`RDN_DMEM_REG_INIT_CTRL), value);
    check(value[`RDN_DMEM_INIT_CTRL_BUSY], $sformatf("INIT_CTRL %08h: walk ended before the window checks", value));
    tries = 0;
    do begin
      wait_cycles(500);
      apb_read(dmem_csr(`RDN_DMEM_REG_INIT_CTRL), value);
      tries++;
    end while (!value[`RDN_DMEM_INIT_CTRL_DONE] && tries < 100);
    check(value[`RDN_DMEM_INIT_CTRL_DONE], $sformatf("INIT_CTRL %08h: walk after rst_n never finished", value));
    for (int i = 0; i < 8; i++) begin
      apb_access(1'b0, DMEM_WINDOW + 20'(RX_BUF + 4 * i), 32'h0, value, err);
      check(!err && value == 0, $sformatf("RX buffer word %0d after rst_n: %08h, error %0d", i, value, err));
      apb_access(1'b0, DMEM_WINDOW + 20'(TX_BUF + 4 * i), 32'h0, value, err);
      check(!err && value == 0, $sformatf("TX buffer word %0d after rst_n: %08h, error %0d", i, value, err));
    end
    check(m_axi_arvalid === 1'b0 && m_axi_awvalid === 1'b0, "AXI request after rst_n with nothing enabled");

    // recovery: audio and a copy run again
    if (!value[`RDN_DMEM_INIT_CTRL_DONE]) init_dmem();
    restart_models(1, 1);
    rx_started   = 0;
    rx_window_on = 0;
    tx_stream_on = 0;
    tx_mute.delete();
    rx_mute.delete();
    u_memory.latency_min = 4;
    u_memory.latency_max = 40;
    setup_audio();
    waited = 0;
    while ((rx_dma_frames < 12 || tx_frames_checked < 12) && waited < 60 * FRAME_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    start_copy(2);
    check_copy(2);
    check(rx_samples_checked > 0 && tx_samples_checked > 0, "no sample was checked after rst_n");

    $display("tb_system_rst: RX: %0d frames at the endpoint, %0d samples checked; TX: %0d frames, %0d samples",
             rx_frames_seen, rx_samples_checked, tx_frames_checked, tx_samples_checked);
    $display("tb_system_rst: %0d checks, %0d cycles", checks, cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end
