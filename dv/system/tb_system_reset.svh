// =============================================================================
// tb_system_reset.svh : channel, port and mclk resets under audio traffic
// =============================================================================

  int seed;

  // ===========================================================================
  // APB access with the cycle of its PREADY
  // ===========================================================================

  task automatic apb_try(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output bit err);
    apb_access(write, addr, wdata, rdata, err);
  endtask

  task automatic wait_frames_flowing(input string what);
    int unsigned rx_before;
    int unsigned tx_before;
    int          waited;
    rx_before = rx_dma_frames;
    tx_before = tx_frames_checked;
    waited    = 0;
    while ((rx_dma_frames < rx_before + 6 || tx_frames_checked < tx_before + 6) && waited < 60 * FRAME_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(rx_dma_frames >= rx_before + 6 && tx_frames_checked >= tx_before + 6,
          $sformatf("%s: audio did not flow (%0d RX, %0d TX frames)", what, rx_dma_frames - rx_before,
                    tx_frames_checked - tx_before));
  endtask

  // ===========================================================================
  // DMA channel reset of the RX channel in the middle of a frame
  // ===========================================================================
  task automatic reset_rx_channel();
    logic [31:0] value;
    logic [31:0] ctrl;
    bit          err;
    int unsigned writes_at_request;
    int unsigned errors_seen;
    int unsigned overflows;
    int          tries;
    int unsigned gap_before;

    apb_write(tdm_reg(RX_PORT, `RDN_TDM_OVF_CNT), 32'h0);

    // a DMA write of sample 1 marks the middle of a frame
    do @(posedge clk);
    while (!(dma_req_valid === 1'b1 && dma_req_ready === 1'b1 && dma_req_write === 1'b1 &&
             {dma_req_addr, 3'b000} >= RX_BUF && {dma_req_addr, 3'b000} < RX_BUF + DESCS * BUF_STRIDE &&
             dma_req_mask == 8'hF0 && (({dma_req_addr, 3'b000} - RX_BUF) % (4 * WIDTH)) == 0));
    apb_write(dma_reg(RX_CH, `RDN_DMA_CH_CTRL), channel_ctrl(RX_CH) | (32'h1 << `RDN_DMA_CTRL_RESET));
    writes_at_request = rx_channel_writes;
    rx_dma_checking   = 0;

    // RESET reads 1 while anything of the channel is in flight
    errors_seen = 0;
    tries       = 0;
    do begin
      apb_read(dma_reg(RX_CH, `RDN_DMA_CH_CTRL), ctrl);
      if (ctrl[`RDN_DMA_CTRL_RESET]) begin
        apb_try(1'b0, dma_reg(RX_CH, `RDN_DMA_CH_STATUS), 32'h0, value, err);
        if (err) errors_seen++;
      end
      tries++;
    end while (ctrl[`RDN_DMA_CTRL_RESET] && tries < 200);
    check(!ctrl[`RDN_DMA_CTRL_RESET] && !ctrl[`RDN_DMA_CTRL_ENABLE],
          $sformatf("CH_CTRL %08h after the channel reset", ctrl));

    // first accesses after it: served, cleared
    apb_try(1'b0, dma_reg(RX_CH, `RDN_DMA_CH_STATUS), 32'h0, value, err);
    check(!err && value == 0, $sformatf("CH_STATUS first read after the reset: %08h, error %0d", value, err));
    apb_try(1'b0, dma_reg(RX_CH, `RDN_DMA_CH_FRAMES), 32'h0, value, err);
    check(!err && value == 0, $sformatf("CH_FRAMES after the reset: %08h, error %0d", value, err));
    apb_try(1'b0, dma_reg(RX_CH, `RDN_DMA_CH_SUBST), 32'h0, value, err);
    check(!err && value == 0, $sformatf("CH_SUBST after the reset: %08h, error %0d", value, err));
    apb_try(1'b0, dma_reg(RX_CH, `RDN_DMA_CH_DESC), 32'h0, value, err);
    check(!err, "CH_DESC after the reset answered with PSLVERR");

    // at most one write of the channel after the request, none afterwards;
    // seven frames fill the port's four and overflow it
    wait_cycles(7 * FRAME_CYCLES);
    check(rx_channel_writes - writes_at_request <= 1,
          $sformatf("%0d data memory writes of the RX channel after its reset request",
                    rx_channel_writes - writes_at_request));
    $display("tb_system_reset: RX channel reset: %0d writes after the request, %0d PSLVERR while resetting",
             rx_channel_writes - writes_at_request, errors_seen);

    // the port keeps four frames and drops the rest while nobody reads
    apb_read(tdm_reg(RX_PORT, `RDN_TDM_OVF_CNT), value);
    check(value != 0, "RX port never overflowed while its channel was reset");

    // restart from the first descriptor; the jump in the frames at the
    // endpoint must equal the port's overflow count
    restart_models(1, 0);
    gap_before = rx_gap_dropped;
    for (int d = 0; d < DESCS; d++) arm_descriptor(RX_RING, d, RX_BUF + BUF_STRIDE * d);
    rx_gaps_ok = 1;
    rx_dma_checking = 1;
    start_channel(RX_CH);
    wait_frames_flowing("after the RX channel reset");
    rx_gaps_ok = 0;
    apb_read(tdm_reg(RX_PORT, `RDN_TDM_OVF_CNT), overflows);
    check(rx_gap_dropped - gap_before == overflows,
          $sformatf("RX frames missing after the channel reset %0d, port overflows %0d", rx_gap_dropped - gap_before,
                    overflows));
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_OVF_CNT), 32'h0);
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
  endtask

  // ===========================================================================
  // DMA channel reset of the TX channel while it feeds the port
  // ===========================================================================
  int unsigned tx_resets_mid_frame;
  longint      tx_reset_cycle;

  // sink offers around a TX channel reset, for the log
  always @(posedge clk) if (on) begin
    if (tx_reset_cycle != 0 && cycle < tx_reset_cycle + 60 && ep_tx_valid === 1'b1 && ep_tx_ready !== 1'b1) begin
      $display("tb_system_reset: TX sample %08h offered and waiting %0d cycles after the reset write began",
               dut.u_dma.m_ep_data[31:0], cycle - tx_reset_cycle);
    end
    if (tx_reset_cycle != 0 && cycle < tx_reset_cycle + 60 && ep_tx_valid === 1'b1 && ep_tx_ready === 1'b1) begin
      $display("tb_system_reset: TX sample %08h last %0d taken %0d cycles after the reset write began",
               dut.u_dma.m_ep_data[31:0], dut.u_dma.m_ep_last[TX_PORT], cycle - tx_reset_cycle);
    end
  end

  task automatic reset_tx_channel(input int offset);
    logic [31:0] value;
    logic [31:0] ctrl;
    bit          err;
    int          tries;
    int unsigned silent_before;
    int unsigned partial_before;
    bit          mid_frame;
    longint      push_cycle;
    logic [31:0] unf_before;
    logic [31:0] unf_after;

    // The channel pushes one frame a frame period, a few cycles after the
    // port frees a FIFO entry. The request is aimed at the next push, offset
    // by a few cycles each trial to cross its four cycles.
    tx_partial_ok = 1;
    tx_skip_ok    = 1;
    do @(posedge clk);
    while (ep_tx_valid !== 1'b1);
    push_cycle = cycle;
    while (cycle < push_cycle + FRAME_CYCLES + offset) @(posedge clk);
    mid_frame = 0;
    tx_reset_cycle = cycle;
    fork
      begin
        apb_write(dma_reg(TX_CH, `RDN_DMA_CH_CTRL), channel_ctrl(TX_CH) | (32'h1 << `RDN_DMA_CTRL_RESET));
      end
      begin
        while (!(s_apb_psel === 1'b1 && s_apb_penable === 1'b1 && s_apb_pready === 1'b1)) begin
          if (ep_tx_valid === 1'b1 && ep_tx_ready === 1'b1) mid_frame = 1;
          @(posedge clk);
        end
      end
    join
    if (mid_frame) tx_resets_mid_frame++;
    $display("tb_system_reset: TX channel reset request answered %0d cycles after the write began",
             last_ready_cycle - tx_reset_cycle);
    silent_before  = tx_silent;
    partial_before = tx_partial;
    apb_read(tdm_reg(TX_PORT, `RDN_TDM_UNF_CNT), unf_before);

    tries = 0;
    do begin
      apb_read(dma_reg(TX_CH, `RDN_DMA_CH_CTRL), ctrl);
      tries++;
    end while (ctrl[`RDN_DMA_CTRL_RESET] && tries < 200);
    check(!ctrl[`RDN_DMA_CTRL_RESET] && !ctrl[`RDN_DMA_CTRL_ENABLE],
          $sformatf("TX CH_CTRL %08h after the channel reset", ctrl));
    apb_try(1'b0, dma_reg(TX_CH, `RDN_DMA_CH_STATUS), 32'h0, value, err);
    check(!err && value == 0, $sformatf("TX CH_STATUS first read after the reset: %08h, error %0d", value, err));

    // the port plays what it holds, then underflows; nothing of the channel
    // reaches the sink after the reset
    wait_cycles(6 * FRAME_CYCLES);
    check(ep_tx_valid !== 1'b1, "TX channel still offers samples after its reset");

    // fresh ring; frames handed over before the reset and never sent are
    // passed over once the new ring plays
    for (int i = completions.size() - 1; i >= 0; i--) if (completions[i].channel == TX_CH) completions.delete(i);
    held_tx.delete();
    for (int d = 0; d < DESCS; d++) fill_tx(d);
    start_channel(TX_CH);
    wait_frames_flowing("after the TX channel reset");
    apb_read(tdm_reg(TX_PORT, `RDN_TDM_UNF_CNT), unf_after);
    $display("tb_system_reset: TX channel reset at offset %0d: sink busy %0d, %0d frames cut, %0d silent, %0d underflows",
             offset, mid_frame, tx_partial - partial_before, tx_silent - silent_before, unf_after - unf_before);

    // every silent frame on the wire is a counted underflow; a frame of the
    // channel not started before the reset must not reach the sink
    check(tx_silent - silent_before == unf_after - unf_before,
          $sformatf("TX channel reset at offset %0d: %0d silent frames, %0d underflows", offset,
                    tx_silent - silent_before, unf_after - unf_before));
    tx_partial_ok = 0;
    tx_skip_ok    = 0;
    apb_write(tdm_reg(TX_PORT, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
  endtask

  // ===========================================================================
  // DMA channel reset of a copy channel with AXI reads in flight
  // ===========================================================================
  localparam int          COPY_CH    = 4;
  localparam int          COPY_WORDS = 16;
  localparam int          COPY_JOBS  = 16;
  localparam logic [31:0] COPY_RING  = 32'h0000_1200;
  localparam logic [31:0] COPY_SRC   = 32'h2000_0000;
  localparam logic [31:0] COPY_DST   = 32'h0000_9000;

  int unsigned copy_writes;

  always @(posedge clk) if (on) begin
    if (rst_n && dma_req_valid === 1'b1 && dma_req_ready === 1'b1 && dma_req_write === 1'b1 &&
        {dma_req_addr, 3'b000} >= COPY_DST && {dma_req_addr, 3'b000} < COPY_DST + 4 * COPY_WORDS * COPY_JOBS) begin
      copy_writes++;
    end
  end

  task automatic reset_copy_channel();
    logic [31:0] ctrl;
    logic [31:0] value;
    bit          err;
    int unsigned errors_seen;
    int unsigned writes_at_request;
    int          tries;
    int          waited;

    for (int i = 0; i < COPY_WORDS * COPY_JOBS; i++) u_memory.write_word(COPY_SRC + 4 * i, 32'h7700_0000 + i);
    u_memory.latency_min = 60;
    u_memory.latency_max = 100;
    dmem_write(COPY_RING, COPY_SRC);
    dmem_write(COPY_RING + 8, COPY_DST);
    dmem_write(COPY_RING + 12, 32'h0);
    dmem_write(COPY_RING + 4, COPY_JOBS | (32'(COPY_WORDS - 1) << 16) | (32'h1 << `RDN_DMA_DESC_WRAP) |
                              (32'h1 << `RDN_DMA_DESC_OWN));
    apb_write(dma_reg(COPY_CH, `RDN_DMA_CH_RING), COPY_RING);
    apb_write(dma_reg(COPY_CH, `RDN_DMA_CH_CTRL), 32'h1 | (32'(`RDN_DMA_KIND_M2M) << 2) |
                                                    (32'(COPY_WORDS - 1) << 8) | (32'h1 << `RDN_DMA_CTRL_SRC_AXI));

    // reset once some jobs have landed and reads are outstanding
    waited = 0;
    while ((copy_writes < 2 * COPY_WORDS || u_memory.outstanding == 0) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(u_memory.outstanding != 0, "copy channel had no AXI read outstanding");
    apb_write(dma_reg(COPY_CH, `RDN_DMA_CH_CTRL), 32'h1 << `RDN_DMA_CTRL_RESET);
    writes_at_request = copy_writes;

    errors_seen = 0;
    tries       = 0;
    do begin
      apb_read(dma_reg(COPY_CH, `RDN_DMA_CH_CTRL), ctrl);
      if (ctrl[`RDN_DMA_CTRL_RESET]) begin
        apb_access(1'b0, dma_reg(COPY_CH, `RDN_DMA_CH_STATUS), 32'h0, value, err);
        if (err) errors_seen++;
        apb_access(1'b0, dma_reg(COPY_CH, `RDN_DMA_CH_FRAMES), 32'h0, value, err);
        if (err) errors_seen++;
      end
      tries++;
    end while (ctrl[`RDN_DMA_CTRL_RESET] && tries < 400);
    check(!ctrl[`RDN_DMA_CTRL_RESET] && !ctrl[`RDN_DMA_CTRL_ENABLE],
          $sformatf("copy CH_CTRL %08h after the channel reset", ctrl));
    check(errors_seen > 0, "no PSLVERR seen while the copy channel reset waited on AXI reads");
    apb_access(1'b0, dma_reg(COPY_CH, `RDN_DMA_CH_STATUS), 32'h0, value, err);
    check(!err && value == 0, $sformatf("copy CH_STATUS first read after the reset: %08h, error %0d", value, err));
    apb_access(1'b0, dma_reg(COPY_CH, `RDN_DMA_CH_FRAMES), 32'h0, value, err);
    check(!err && value == 0, $sformatf("copy CH_FRAMES after the reset: %08h, error %0d", value, err));

    // nothing of the channel is left on the bus or lands later
    check(u_memory.outstanding == 0, $sformatf("%0d AXI transactions left after the copy channel reset",
                                               u_memory.outstanding));
    wait_cycles(2000);
    check(copy_writes - writes_at_request <= 1, $sformatf("%0d copy writes after the reset request",
                                                          copy_writes - writes_at_request));
    for (int i = 0; i < copy_writes / 2 && i < COPY_WORDS * COPY_JOBS; i++) begin
      if (i % 7 == 0) begin
        dmem_read(COPY_DST + 4 * i, value);
        check(value == 32'h7700_0000 + i, $sformatf("copied word %0d reads %08h", i, value));
      end
    end
    $display("tb_system_reset: copy channel reset: %0d PSLVERR while resetting, %0d writes after the request",
             errors_seen, copy_writes - writes_at_request);
    u_memory.latency_min = 4;
    u_memory.latency_max = 40;
  endtask

  // ===========================================================================
  // Port reset of the slave port in the middle of a frame
  // ===========================================================================
  bit port_in_reset;

  always @(posedge clk) if (on) begin
    if (port_in_reset && cycle > last_ready_cycle + 1 && ep_rx_valid === 1'b1) begin
      fail("RX endpoint valid while its port is in reset");
    end
  end

  task automatic reset_port();
    logic [31:0] value;
    logic [31:0] ctrl;
    bit          err;
    int unsigned frame_low;
    int unsigned frame_high;
    int unsigned silent_before;
    int unsigned undriven_before;
    int          tries;

    silent_before   = tx_silent;
    undriven_before = tx_undriven;
    while (!(u_codec.bit_count >= 40 && u_codec.bit_count < 60)) @(negedge clk);
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_CTRL), 32'h1);
    port_in_reset = 1;

    // data path answers with errors, configuration only after SERIAL_RESET
    apb_try(1'b0, tdm_reg(RX_PORT, `RDN_TDM_STATUS), 32'h0, value, err);
    check(err, "STATUS of a port in reset answered without PSLVERR");
    apb_try(1'b0, tdm_reg(RX_PORT, `RDN_TDM_RX_FRAMES), 32'h0, value, err);
    check(err, "RX_FRAMES of a port in reset answered without PSLVERR");
    apb_read(tdm_reg(RX_PORT, `RDN_TDM_CTRL), ctrl);
    if (!ctrl[`RDN_TDM_CTRL_SERIAL_RESET]) begin
      apb_try(1'b1, tdm_reg(RX_PORT, `RDN_TDM_CFG), PORT_FORMAT, value, err);
      apb_read(tdm_reg(RX_PORT, `RDN_TDM_CTRL), ctrl);
      check(err || ctrl[`RDN_TDM_CTRL_SERIAL_RESET], "CFG write accepted before SERIAL_RESET");
    end
    wait_serial_reset(RX_PORT);
    configure_port(RX_PORT, 1'b0);

    // leave reset, then the first access after IN_RESET clears
    frame_low = u_codec.frames;
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_CTRL), 32'h0);
    tries = 0;
    do begin
      apb_read(tdm_reg(RX_PORT, `RDN_TDM_CTRL), ctrl);
      tries++;
    end while (ctrl[`RDN_TDM_CTRL_IN_RESET] && tries < 4000);
    port_in_reset = 0;
    frame_high = u_codec.frames;
    apb_try(1'b0, tdm_reg(RX_PORT, `RDN_TDM_STATUS), 32'h0, value, err);
    check(!err && value[`RDN_TDM_EVENTS] == 0,
          $sformatf("STATUS first read after the port reset: %08h, error %0d", value, err));
    apb_try(1'b0, tdm_reg(RX_PORT, `RDN_TDM_RX_FRAMES), 32'h0, value, err);
    check(!err && value == 0, $sformatf("RX_FRAMES after the port reset: %08h, error %0d", value, err));
    apb_try(1'b0, tdm_reg(RX_PORT, `RDN_TDM_PAR_CNT), 32'h0, value, err);
    check(!err && value == 0, $sformatf("PAR_CNT after the port reset: %08h, error %0d", value, err));

    // the serial side leaves reset between the two reads of the codec's
    // frame, and the two frames after the first FSYNC it sees are dropped
    rx_window(frame_low + 3, frame_high + 3);
    wait_frames_flowing("after the port reset");
    check(!rx_window_on, "no RX frame delivered after the port reset");
    check(tx_silent == silent_before && tx_undriven == undriven_before,
          "TX port disturbed by the reset of another port");
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_SYNC_CNT), 32'h0);
  endtask

  // ===========================================================================
  // mclk reset with audio flowing
  // ===========================================================================
  task automatic reset_mclk();
    logic [31:0] value;
    logic [31:0] status;
    bit          err;
    int unsigned frame_low;
    int unsigned frame_high;
    int unsigned silent_before;
    int unsigned undriven_before;
    int unsigned tx_edges;

    silent_before   = tx_silent;
    undriven_before = tx_undriven;
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_SYNC_CNT), 32'h0);
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
    while (!(u_codec.bit_count >= 40 && u_codec.bit_count < 60)) @(negedge clk);
    @(posedge mclk);
    mclk_rst_n <= 1'b0;
    repeat (8) @(posedge mclk);
    tx_edges = u_sink.bclk_edges;

    // registers kept and reachable while the serial sides have no clock
    apb_try(1'b0, tdm_reg(RX_PORT, `RDN_TDM_CFG), 32'h0, value, err);
    check(!err && value == PORT_FORMAT, $sformatf("CFG during mclk reset: %08h, error %0d", value, err));
    repeat (300) @(posedge mclk);
    check(u_sink.bclk_edges == tx_edges, "master port BCLK ran during mclk reset");

    // first access in the cycle the reset ends
    frame_low = u_codec.frames;
    @(posedge clk);
    mclk_rst_n <= 1'b1;
    apb_try(1'b0, tdm_reg(TX_PORT, `RDN_TDM_CFG), 32'h0, value, err);
    check(!err && value == (PORT_FORMAT | 32'h1), $sformatf("CFG after mclk reset: %08h, error %0d", value, err));
    wait_cycles(400);
    frame_high = u_codec.frames;

    // the slave port missed bits and resynchronizes; the master goes on
    rx_window(frame_low + 3, frame_high + 3);
    wait_frames_flowing("after mclk reset");
    check(!rx_window_on, "no RX frame delivered after mclk reset");
    check(tx_silent == silent_before && tx_undriven == undriven_before,
          $sformatf("master port lost its stream over mclk reset (%0d silent, %0d undriven frames)",
                    tx_silent - silent_before, tx_undriven - undriven_before));
    apb_read(tdm_reg(RX_PORT, `RDN_TDM_STATUS), status);
    check(status[`RDN_TDM_ST_SYNC_ERR] && !status[`RDN_TDM_ST_SYNC_LOST] && !status[`RDN_TDM_ST_CLK_LOST],
          $sformatf("slave STATUS %08h after a short mclk reset", status));
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_SYNC_CNT), 32'h0);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial if (on) begin
    logic [31:0] value;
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
    wait_frames_flowing("at start");

    reset_rx_channel();
    reset_copy_channel();
    reset_port();
    reset_mclk();
    for (int t = 0; t < 8; t++) reset_tx_channel(2 * t - 14);
    wait_frames_flowing("at the end");

    check(rx_samples_checked > 0 && tx_samples_checked > 0, "no sample was checked");
    $display("tb_system_reset: TX channel resets: %0d of 8 requested while the sink took samples, %0d frames cut short",
             tx_resets_mid_frame, tx_partial);
    $display("tb_system_reset: RX: %0d frames at the endpoint, %0d samples checked, %0d dropped by resync and reset",
             rx_frames_seen, rx_samples_checked, rx_frames_dropped + rx_gap_dropped);
    $display("tb_system_reset: TX: %0d frames, %0d samples checked, %0d passed over after channel resets, %0d silent",
             tx_frames_checked, tx_samples_checked, tx_skipped, tx_silent);
    $display("tb_system_reset: %0d checks, %0d cycles", checks, cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end
