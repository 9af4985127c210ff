// =============================================================================
// tb_system_hang.svh : TDM port resets with a TX sample on offer
// =============================================================================

  int seed;

  // ===========================================================================
  // Copy channel that runs beside the audio channels
  // ===========================================================================
  localparam int          COPY_CH    = 4;
  localparam int          COPY_WORDS = 4;
  localparam int          COPY_JOBS  = 16;
  localparam logic [31:0] COPY_RING  = 32'h0000_1200;
  localparam logic [31:0] COPY_SRC   = 32'h0000_9000;
  localparam logic [31:0] COPY_DST   = 32'h2000_0000;

  int unsigned copy_rounds;
  bit          copy_done;
  bit          copy_on;

  function automatic logic [31:0] copy_word(input int index);
    return 32'h3C00_0000 | 32'(index);
  endfunction

  always @(posedge clk) if (on) begin
    if (rst_n && dma_req_valid === 1'b1 && dma_req_ready === 1'b1 && dma_req_write === 1'b1 &&
        {14'h0, dma_req_addr, 3'b000} == COPY_RING && dma_req_mask[7:4] != 0 &&
        !dma_req_wdata[32+`RDN_DMA_DESC_OWN]) begin
      copy_done = 1;
    end
  end

  // One descriptor without WRAP, started afresh every round, because the
  // ring then ends at an empty descriptor and the channel waits there.
  task automatic run_copy();
    logic [31:0] ctrl;
    int          tries;
    apb_write(dma_reg(COPY_CH, `RDN_DMA_CH_CTRL), 32'h1 << `RDN_DMA_CTRL_RESET);
    tries = 0;
    do begin
      apb_read(dma_reg(COPY_CH, `RDN_DMA_CH_CTRL), ctrl);
      tries++;
    end while (ctrl[`RDN_DMA_CTRL_RESET] && tries < 400);
    check(!ctrl[`RDN_DMA_CTRL_RESET], "copy channel reset never completed");
    dmem_write(COPY_RING, COPY_SRC);
    dmem_write(COPY_RING + 8, COPY_DST);
    dmem_write(COPY_RING + 12, 32'h0);
    dmem_write(COPY_RING + 4, 32'(COPY_JOBS) | (32'(COPY_WORDS - 1) << 16) | (32'h1 << `RDN_DMA_DESC_OWN));
    apb_write(dma_reg(COPY_CH, `RDN_DMA_CH_RING), COPY_RING);
    apb_write(dma_reg(COPY_CH, `RDN_DMA_CH_CTRL), 32'h1 | (32'(`RDN_DMA_KIND_M2M) << 2) | (32'(COPY_WORDS - 1) << 8));
  endtask

  // every round: the copy lands whole, then the destination is cleared
  task automatic copy_software();
    forever begin
      @(posedge clk);
      if (copy_on && copy_done) begin
        copy_done = 0;
        for (int i = 0; i < COPY_WORDS * COPY_JOBS; i++) begin
          check(u_memory.read_word(COPY_DST + 4 * i) == copy_word(i),
                $sformatf("copy round %0d word %0d: %08h, expected %08h", copy_rounds, i,
                          u_memory.read_word(COPY_DST + 4 * i), copy_word(i)));
          u_memory.write_word(COPY_DST + 4 * i, 32'h0);
        end
        copy_rounds++;
        run_copy();
      end
    end
  endtask

  task automatic start_copy();
    for (int i = 0; i < COPY_WORDS * COPY_JOBS; i++) dmem_write(COPY_SRC + 4 * i, copy_word(i));
    for (int w = 4; w < 8; w++) dmem_write(COPY_RING + 4 * w, 32'h0);
    run_copy();
    copy_on = 1;
    fork
      copy_software();
    join_none
  endtask

  // ===========================================================================
  // Progress watchdog of the RX channel
  // ===========================================================================
  // The RX channel stores one frame a frame period, also while the TX port
  // is held in reset.
  localparam int STALL_LIMIT = 6 * FRAME_CYCLES;

  bit          progress_watch;
  longint      last_store_cycle;
  int unsigned last_store_count;

  always @(posedge clk) if (on) begin
    if (rx_dma_frames != last_store_count || !progress_watch) begin
      last_store_count = rx_dma_frames;
      last_store_cycle = cycle;
    end else if (cycle > last_store_cycle + STALL_LIMIT) begin
      fail($sformatf("watchdog: no RX frame stored by the DMA for %0d cycles, the DMA stopped", STALL_LIMIT));
      $display("tb_system_hang: stalled at cycle %0d, TX sink valid %b ready %b", cycle, ep_tx_valid, ep_tx_ready);
      $finish;
    end
  end

  // ===========================================================================
  // TX sink offers while the port is held
  // ===========================================================================
  // A frame withdrawn from the closed sink starts the count afresh.
  int     tx_taken;
  bit     tx_offered;
  bit     watch_held;
  bit     held_seen;
  int     held_taken;
  longint tx_offer_start;

  always @(posedge clk) if (on) begin
    if (!rst_n) begin
      tx_taken   = 0;
      tx_offered = 0;
    end else begin
      if (watch_held && ep_tx_valid === 1'b1 && ep_tx_ready !== 1'b1 && !held_seen) begin
        held_seen  = 1;
        held_taken = tx_taken;
      end
      if (tx_offered && ep_tx_valid !== 1'b1) tx_taken = 0;
      if (!tx_offered && ep_tx_valid === 1'b1) tx_offer_start = cycle;
      tx_offered = ep_tx_valid === 1'b1;
      if (ep_tx_valid === 1'b1 && ep_tx_ready === 1'b1) begin
        if (dut.u_dma.m_ep_last[TX_PORT] === 1'b1) begin
          tx_taken   = 0;
          tx_offered = 0;
        end else begin
          tx_taken++;
        end
      end
    end
  end

  // ===========================================================================
  // Aim at a TX frame on the sink
  // ===========================================================================
  // The reset is acknowledged position cycles after the first TX sample of
  // the next frame period is offered, so one of the samples 0 to 3 is on
  // offer. Each aimed trial moves the aim by the error seen at its own
  // frame, which takes up the constant delays and the drift of the push.
  localparam int AIM_STEP     = 6;
  localparam int AIMED_TRIALS = 20;
  localparam int AIMED_TX_ON  = 12;

  int     write_latency;
  int     aim_bias;
  longint aim_push;

  task automatic aim_reset(input int position, input bit aimed, output longint ack);
    apb_reserve();
    do @(posedge clk);
    while (!(ep_tx_valid === 1'b1 && tx_taken == 0));
    aim_push = cycle;
    do @(posedge clk);
    while (cycle < aim_push + FRAME_CYCLES + position + (aimed ? aim_bias : 0) - write_latency);
    held_seen    = 0;
    held_taken   = 0;
    watch_held   = 1;
    tx_stream_on = 0;
    apb_busy     = 0;
    apb_write(tdm_reg(TX_PORT, `RDN_TDM_CTRL), 32'h1);
    ack = last_ready_cycle;
  endtask

  // an offer that starts before the acknowledge gives the error; none at
  // all means the reset came first and closed the sink
  task automatic learn_aim(input int position, input longint ack);
    int error;
    if (tx_offer_start > aim_push + FRAME_CYCLES / 2 && tx_offer_start <= ack) begin
      error = int'(ack - tx_offer_start) - position;
      if (error > AIM_STEP) error = AIM_STEP;
      aim_bias -= error;
    end else begin
      aim_bias += 2;
    end
  endtask

  // ===========================================================================
  // One trial
  // ===========================================================================
  localparam int WINDOW_FRAMES = 8;

  int unsigned trials;
  int unsigned held_at_start;
  int unsigned held_mid_frame;
  int unsigned aimed_trials;
  int unsigned aimed_held;

  task automatic wait_frames(input int frames, input string what);
    int unsigned rx_before;
    int          waited;
    rx_before = rx_dma_frames;
    waited    = 0;
    while (rx_dma_frames < rx_before + frames && waited < 4 * frames * FRAME_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(rx_dma_frames >= rx_before + frames, $sformatf("%s: %0d RX frames stored, %0d expected", what,
                                                         rx_dma_frames - rx_before, frames));
  endtask

  task automatic wait_tx_flowing(input string what, input int frames = 6);
    int unsigned tx_before;
    int          waited;
    tx_before = tx_frames_checked;
    waited    = 0;
    while (tx_frames_checked < tx_before + frames && waited < 40 * FRAME_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(tx_frames_checked >= tx_before + frames, $sformatf("%s: TX frames did not flow", what));
  endtask

  task automatic reset_tx_channel();
    logic [31:0] ctrl;
    int          tries;
    apb_write(dma_reg(TX_CH, `RDN_DMA_CH_CTRL), 32'h1 << `RDN_DMA_CTRL_RESET);
    tries = 0;
    do begin
      apb_read(dma_reg(TX_CH, `RDN_DMA_CH_CTRL), ctrl);
      tries++;
    end while (ctrl[`RDN_DMA_CTRL_RESET] && tries < 400);
    check(!ctrl[`RDN_DMA_CTRL_RESET], "TX channel reset never completed");
  endtask

  // The request is aimed offset cycles after the TX push of the next frame
  // period, with the channel one frame period into a steady stream. The
  // port is then held in reset for hold frame periods.
  task automatic trial(input int offset, input int hold, input bit aimed);
    logic [31:0] value;
    logic [31:0] ovf_before;
    logic [31:0] subst_before;
    logic [31:0] tx_subst_before;
    logic [31:0] tx_moved_before;
    logic [31:0] tx_moved;
    int unsigned dropped_before;
    int unsigned rounds_before;
    longint      ack;

    // every trial ends on six TX frames checked, so only the first waits for
    // six here
    wait_tx_flowing("before the trial", trials == 0 ? 6 : 2);
    apb_read(tdm_reg(RX_PORT, `RDN_TDM_OVF_CNT), ovf_before);
    apb_read(dma_reg(RX_CH, `RDN_DMA_CH_SUBST), subst_before);
    apb_read(dma_reg(TX_CH, `RDN_DMA_CH_SUBST), tx_subst_before);
    dropped_before = rx_dma_dropped;
    rounds_before  = copy_rounds;

    aim_reset(offset, aimed, ack);
    if (aimed) learn_aim(offset, ack);
    if (aimed) aimed_trials++;

    // port left without TX slots; the TX channel keeps its ring
    hold_tx = 1;
    wait_serial_reset(TX_PORT);
    apb_write(tdm_reg(TX_PORT, `RDN_TDM_CFG), PORT_FORMAT | 32'h1);
    apb_write(tdm_reg(TX_PORT, `RDN_TDM_RX_EN), 32'h0);
    apb_write(tdm_reg(TX_PORT, `RDN_TDM_TX_EN), 32'h0);
    wait_cycles(hold * FRAME_CYCLES);
    watch_held = 0;

    // a frame offered to the closed sink is dropped and counted, and no
    // other frame of the channel moves while the sink is closed
    apb_read(dma_reg(TX_CH, `RDN_DMA_CH_FRAMES), tx_moved_before);
    apb_read(dma_reg(TX_CH, `RDN_DMA_CH_SUBST), value);
    check(held_seen ? value == tx_subst_before + 1 : value - tx_subst_before <= 1,
          $sformatf("offset %0d: TX channel SUBST went from %0d to %0d over the port reset", offset, tx_subst_before,
                    value));
    tx_moved_before += value;
    leave_port_reset(TX_PORT);
    if (held_seen && held_taken == 0) held_at_start++;
    if (held_seen && held_taken != 0) held_mid_frame++;
    if (held_seen && aimed) aimed_held++;
    $display("tb_system_hang: trial %0d at offset %0d, held %0d frames: %s", trials, offset, hold,
             !held_seen ? "no TX sample offered at the reset" :
             held_taken == 0 ? "first TX sample of a frame offered at the reset" :
             $sformatf("TX sample offered at the reset after %0d of the frame taken", held_taken));

    // every other channel goes on: no RX frame lost, copies land
    wait_frames(WINDOW_FRAMES, $sformatf("offset %0d, port without TX", offset));
    check(ep_tx_valid !== 1'b1 || ep_tx_ready === 1'b1, "TX sample still offered to a port without TX");
    apb_read(tdm_reg(RX_PORT, `RDN_TDM_OVF_CNT), value);
    check(value == ovf_before, $sformatf("offset %0d: RX port overflowed %0d times", offset, value - ovf_before));
    apb_read(dma_reg(RX_CH, `RDN_DMA_CH_SUBST), value);
    check(value == subst_before, $sformatf("offset %0d: RX channel dropped %0d frames", offset,
                                           value - subst_before));
    check(rx_dma_dropped == dropped_before, $sformatf("offset %0d: %0d RX frames missing in memory", offset,
                                                      rx_dma_dropped - dropped_before));
    check(copy_rounds > rounds_before, $sformatf("offset %0d: no copy completed", offset));

    // the TX channel never waits on the port without TX
    apb_read(dma_reg(TX_CH, `RDN_DMA_CH_FRAMES), tx_moved);
    apb_read(dma_reg(TX_CH, `RDN_DMA_CH_SUBST), value);
    tx_moved += value;
    check(tx_moved >= tx_moved_before + WINDOW_FRAMES - 2,
          $sformatf("offset %0d: TX channel moved %0d frames to the port without TX in %0d frame periods", offset,
                    tx_moved - tx_moved_before, WINDOW_FRAMES));

    // the port without TX reports nothing for the frame it discarded
    apb_read(tdm_reg(TX_PORT, `RDN_TDM_STATUS), value);
    check(value[`RDN_TDM_EVENTS] == 0, $sformatf("offset %0d: port without TX STATUS %08h", offset, value));
    apb_read(tdm_reg(TX_PORT, `RDN_TDM_UNF_CNT), value);
    check(value == 0, $sformatf("offset %0d: port without TX UNF_CNT %0d", offset, value));

    // back to TX: fresh ring on a fresh port
    reset_tx_channel();
    apb_write(tdm_reg(TX_PORT, `RDN_TDM_CTRL), 32'h1);
    wait_serial_reset(TX_PORT);
    configure_port(TX_PORT, 1'b1);
    restart_models(0, 1);
    hold_tx = 0;
    for (int d = 0; d < DESCS; d++) fill_tx(d);
    start_channel(TX_CH);
    leave_port_reset(TX_PORT);
    wait_tx_flowing($sformatf("offset %0d, TX back", offset));
    apb_write(tdm_reg(TX_PORT, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
    apb_write(tdm_reg(TX_PORT, `RDN_TDM_UNF_CNT), 32'h0);
    apb_write(dma_reg(TX_CH, `RDN_DMA_CH_STATUS), 32'hFFFF_FFFF);
    trials++;
  endtask

  // ===========================================================================
  // One trial with TX kept: the stream resumes at a frame boundary
  // ===========================================================================
  // The dropped frame and the frames flushed with the TX FIFO are passed
  // over by the TX model; every frame on the wire must still be whole.
  int unsigned trials_tx_on;
  int unsigned held_tx_on;

  task automatic trial_with_tx(input int offset);
    logic [31:0] value;
    logic [31:0] tx_subst_before;
    longint      ack;

    wait_tx_flowing("before the trial with TX kept", 2);
    apb_write(tdm_reg(TX_PORT, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
    apb_write(tdm_reg(TX_PORT, `RDN_TDM_UNF_CNT), 32'h0);
    apb_read(dma_reg(TX_CH, `RDN_DMA_CH_SUBST), tx_subst_before);

    tx_skip_ok = 1;
    aim_reset(offset, 1, ack);
    learn_aim(offset, ack);
    wait_serial_reset(TX_PORT);
    watch_held = 0;
    apb_read(dma_reg(TX_CH, `RDN_DMA_CH_SUBST), value);
    check(held_seen ? value == tx_subst_before + 1 : value - tx_subst_before <= 1,
          $sformatf("offset %0d, TX kept: TX channel SUBST went from %0d to %0d over the port reset", offset,
                    tx_subst_before, value));
    leave_port_reset(TX_PORT);
    if (held_seen) held_tx_on++;
    $display("tb_system_hang: trial with TX kept at offset %0d: %s", offset,
             !held_seen ? "no TX sample offered at the reset" :
             $sformatf("TX sample offered at the reset after %0d of the frame taken", held_taken));

    // no rest of a frame reaches the port after the reset
    wait_tx_flowing($sformatf("offset %0d, TX kept", offset));
    apb_read(tdm_reg(TX_PORT, `RDN_TDM_STATUS), value);
    check(!value[`RDN_TDM_ST_TX_FRAME], $sformatf("offset %0d, TX kept: STATUS %08h after the port reset", offset,
                                                  value));
    tx_skip_ok = 0;
    apb_write(tdm_reg(TX_PORT, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
    apb_write(tdm_reg(TX_PORT, `RDN_TDM_UNF_CNT), 32'h0);
    apb_write(dma_reg(TX_CH, `RDN_DMA_CH_STATUS), 32'hFFFF_FFFF);
    trials_tx_on++;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial if (on) begin
    logic [15:0] valid;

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
    start_copy();
    wait_frames(6, "at start");
    clear_errors();
    apb_write_latency(tdm_reg(TX_PORT, `RDN_TDM_STATUS), 32'h0, write_latency);
    progress_watch = 1;

    // aimed at samples 0 to 3 of a frame, then coarse steps over the rest
    // of the frame period; every third aimed trial holds the port in reset
    // for longer than the RX port can buffer
    for (int index = 0; index < AIMED_TRIALS; index++) trial(index % WIDTH, index % 3 == 0 ? 6 : 0, 1);
    for (int step = 1; step < 5; step++) trial(step * FRAME_CYCLES / 5, 6, 0);
    for (int index = 0; index < AIMED_TX_ON; index++) trial_with_tx(index % WIDTH);

    progress_watch = 0;
    check(aimed_held * 2 >= aimed_trials, $sformatf("%0d of %0d aimed trials held a TX sample at the port reset",
                                                        aimed_held, aimed_trials));
    check(held_tx_on * 2 >= trials_tx_on, $sformatf("%0d of %0d trials with TX kept held a TX sample at the port reset",
                                                        held_tx_on, trials_tx_on));
    read_valid(valid);
    check((valid & ~(16'h1 << (`RDN_ERR_TDM0 + TX_PORT))) == 0, $sformatf("logs %04h valid after the trials", valid));
    check(rx_samples_checked > 0 && tx_samples_checked > 0, "no sample was checked");
    $display("tb_system_hang: %0d trials, TX sample held at the reset in %0d (first sample) and %0d (mid-frame)",
             trials, held_at_start, held_mid_frame);
    $display("tb_system_hang: %0d of %0d aimed trials held a TX sample, write latency %0d, final aim correction %0d",
             aimed_held, aimed_trials, write_latency, aim_bias);
    $display("tb_system_hang: %0d trials with TX kept, TX sample held at the reset in %0d", trials_tx_on,
             held_tx_on);
    $display("tb_system_hang: RX: %0d frames stored, %0d samples checked; %0d copies of %0d words checked",
             rx_dma_frames, rx_samples_checked, copy_rounds, COPY_WORDS * COPY_JOBS);
    $display("tb_system_hang: %0d checks, %0d cycles", checks, cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end
