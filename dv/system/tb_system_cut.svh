// =============================================================================
// tb_system_cut.svh : RX port reset in the middle of a DMA frame
// =============================================================================

  int seed;

  // ===========================================================================
  // RX endpoint: samples taken of the frame on offer, and cut frames
  // ===========================================================================
  // The source keeps valid until its last sample is taken, except when its
  // port is reset. A fall of valid without the last sample is a cut.
  int     rx_taken;
  bit     rx_offered;
  bit     cut_seen;
  int     cut_taken;
  longint rx_offer_start;
  longint rx_first_take;
  int     take_delay;

  always @(posedge clk) if (on) begin
    if (!rst_n) begin
      rx_taken   = 0;
      rx_offered = 0;
    end else begin
      if (rx_offered && ep_rx_valid !== 1'b1) begin
        cut_seen  = 1;
        cut_taken = rx_taken;
        rx_taken  = 0;
        // the endpoint model of the environment starts its next frame afresh
        rx_position = 0;
      end
      if (!rx_offered && ep_rx_valid === 1'b1) rx_offer_start = cycle;
      rx_offered = ep_rx_valid === 1'b1;
      if (ep_rx_valid === 1'b1 && ep_rx_ready === 1'b1) begin
        if (rx_taken == 0) rx_first_take = cycle;
        if (ep_rx_last === 1'b1) begin
          take_delay = int'(rx_first_take - rx_offer_start);
          rx_taken   = 0;
          rx_offered = 0;
        end else begin
          rx_taken++;
        end
      end
    end
  end

  // ===========================================================================
  // Frames stored by the DMA against the codec's frames
  // ===========================================================================
  // Every frame stored is the codec frame after the previous one, or, once
  // after a port reset, a frame inside the window of the first frame the
  // port may deliver. A frame of zeros is a cut frame and is allowed only
  // while a cut is expected.
  int unsigned stored_seen;
  int unsigned last_frame;
  bit          have_frame;
  bit          gap_open;
  int unsigned gap_lo;
  int unsigned gap_hi;
  bit          cut_allowed;
  int unsigned cut_stored;
  int unsigned data_stored;
  int unsigned samples_stored;

  function automatic void store_check(input int unsigned slot);
    logic [31:0] samples[WIDTH];
    bit          zero;
    int unsigned frame;
    for (int s = 0; s < WIDTH; s++) begin
      samples[s] = rx_buffer_words[RX_BUF + slot / DESC_LEN * BUF_STRIDE + (slot % DESC_LEN) * WIDTH * 4 + 4 * s];
    end
    zero = 1;
    for (int s = 0; s < WIDTH; s++) if (samples[s] !== 32'h0) zero = 0;
    if (zero) begin
      check(cut_allowed, $sformatf("frame of zeros stored in slot %0d with no cut frame", slot));
      cut_allowed = 0;
      cut_stored++;
      return;
    end
    frame = have_frame ? last_frame + 32'(8'(samples[0][23:16] - 8'(last_frame))) : 32'(samples[0][23:16]);
    if (have_frame && !gap_open) begin
      check(frame == last_frame + 1, $sformatf("frame %0d stored in slot %0d after frame %0d", frame, slot,
                                               last_frame));
    end else if (gap_open) begin
      check(frame >= gap_lo && frame <= gap_hi, $sformatf("first frame stored after the port reset is %0d, expected %0d to %0d",
                                                          frame, gap_lo, gap_hi));
      gap_open = 0;
    end
    for (int s = 0; s < WIDTH; s++) begin
      check(samples[s] === rx_sample(frame, s), $sformatf("slot %0d sample %0d: stored %08h, codec sent %08h", slot,
                                                          s, samples[s], rx_sample(frame, s)));
      samples_stored++;
    end
    have_frame = 1;
    last_frame = frame;
    data_stored++;
  endfunction

  always @(posedge clk) if (on) begin
    if (rx_dma_frames != stored_seen) begin
      check(rx_dma_frames == stored_seen + 1, "two RX frames stored in one cycle");
      stored_seen = rx_dma_frames;
      store_check((rx_next_slot + DESCS * DESC_LEN - 1) % (DESCS * DESC_LEN));
    end
  end

  // ===========================================================================
  // Aim at a frame being taken
  // ===========================================================================
  // The offer of an RX frame moves by up to four cycles against the frame
  // before, while its first sample follows the offer by a steady delay, so
  // a reset aimed inside a frame is timed from the offer of that frame. The
  // write latency leaves no room to cut a frame before its first take this
  // way, and such resets are still aimed from the offer before. The
  // earliest write may also come after the first sample aimed at.
  localparam int AIM_STEP     = 12;
  localparam int AIMED_TRIALS = 24;

  int     write_latency;
  int     aim_bias;
  longint aim_offer;

  // Samples taken against those aimed at, where no cut means the whole
  // frame. A write acknowledged later than aimed could not be sooner, so it
  // teaches nothing.
  function automatic void learn_aim(input int taken, input longint ack_at);
    int error;
    if (last_ready_cycle > ack_at) return;
    error = (cut_seen ? cut_taken : WIDTH) - taken;
    if (error > AIM_STEP) error = AIM_STEP;
    if (error < -AIM_STEP) error = -AIM_STEP;
    aim_bias -= error;
  endfunction

  // ===========================================================================
  // One trial: port reset after offset samples of the next RX frame
  // ===========================================================================
  localparam int AFTER_FRAMES = 3;

  int unsigned trials;
  int unsigned aimed_trials;
  int unsigned aimed_mid;
  int unsigned cuts_mid;
  int unsigned cuts_offered;
  int unsigned cuts_none;

  task automatic wait_stored(input int frames, input string what);
    int unsigned start_count;
    int          waited;
    start_count = data_stored;
    waited = 0;
    while (data_stored < start_count + frames && waited < (frames + 8) * FRAME_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(data_stored >= start_count + frames, $sformatf("%s: %0d RX frames stored, %0d expected", what,
                                                   data_stored - start_count, frames));
  endtask

  // registers are read well clear of a frame store
  task automatic wait_clear_of_store();
    int unsigned start_count;
    start_count = rx_dma_frames;
    while (rx_dma_frames == start_count) @(posedge clk);
    wait_cycles(200);
  endtask

  task automatic trial(input int offset, input bit aimed);
    logic [31:0] value;
    logic [31:0] ctrl;
    logic [15:0] valid;
    int unsigned subst_before;
    int unsigned data_before;
    int unsigned cut_before;
    int unsigned data_err_before;
    int unsigned silent_before;
    int unsigned undriven_before;
    int unsigned frame_low;
    int unsigned frame_high;
    int          tries;
    longint      ack_at;
    string       kind;

    wait_clear_of_store();
    apb_write(dma_reg(RX_CH, `RDN_DMA_CH_FRAMES), 32'h0);
    apb_write(dma_reg(RX_CH, `RDN_DMA_CH_SUBST), 32'h0);
    apb_write(dma_reg(RX_CH, `RDN_DMA_CH_STATUS), 32'hFFFF_FFFF);
    subst_before = rx_subst_total;
    data_before  = data_stored;
    cut_before   = cut_stored;
    data_err_before = rx_data_err_desc;
    silent_before   = tx_silent;
    undriven_before = tx_undriven;

    // timed from the offer of the frame to cut, or of the frame before
    apb_reserve();
    do @(posedge clk);
    while (!(ep_rx_valid === 1'b1 && rx_taken == 0));
    aim_offer   = cycle;
    cut_seen    = 0;
    cut_allowed = 1;
    if (aimed && offset > 0) begin
      ack_at = aim_offer + take_delay + offset + aim_bias;
      apb_write_at(tdm_reg(RX_PORT, `RDN_TDM_CTRL), 32'h1, ack_at, write_latency);
    end else begin
      apb_write_at(tdm_reg(RX_PORT, `RDN_TDM_CTRL), 32'h1,
                   aim_offer + FRAME_CYCLES + (aimed ? take_delay / 2 : offset), write_latency);
    end
    wait_serial_reset(RX_PORT);
    if (aimed && offset > 0) learn_aim(offset, ack_at);
    frame_low = u_codec.frames;
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_CTRL), 32'h0);
    tries = 0;
    do begin
      apb_read(tdm_reg(RX_PORT, `RDN_TDM_CTRL), ctrl);
      tries++;
    end while (ctrl[`RDN_TDM_CTRL_IN_RESET] && tries < 4000);
    check(!ctrl[`RDN_TDM_CTRL_IN_RESET], "RX port never left reset");
    frame_high = u_codec.frames;

    // the serial side leaves reset between the two reads of the codec's
    // frame, and the two frames after the first FSYNC it sees are dropped
    rx_window(frame_low + 3, frame_high + 3);
    gap_open = 1;
    gap_lo   = frame_low + 3;
    gap_hi   = frame_high + 3;
    wait_stored(AFTER_FRAMES, $sformatf("offset %0d, after the port reset", offset));
    check(!rx_window_on, "no RX frame delivered after the port reset");

    // a frame cut after some of its samples is stored as zeros; a frame
    // withdrawn before its first sample may be taken as a cut or not at all
    if (!cut_seen) begin
      kind = "between frames";
      cuts_none++;
      check(cut_stored == cut_before, $sformatf("offset %0d: cut frame stored with no frame on offer", offset));
    end else if (cut_taken == 0) begin
      kind = "on an offered frame, no sample taken";
      cuts_offered++;
      check(cut_stored - cut_before <= 1, $sformatf("offset %0d: %0d cut frames stored", offset,
                                                    cut_stored - cut_before));
    end else begin
      kind = $sformatf("after %0d samples of a frame", cut_taken);
      cuts_mid++;
      if (aimed) aimed_mid++;
      check(cut_stored - cut_before == 1, $sformatf("offset %0d: cut after %0d samples, %0d frames of zeros stored",
                                                    offset, cut_taken, cut_stored - cut_before));
    end
    cut_allowed = 0;
    $display("tb_system_cut: trial %0d at offset %0d%s: reset %s, %0d cut frames stored", trials, offset,
             aimed ? $sformatf(" and correction %0d", aim_bias) : "", kind, cut_stored - cut_before);
    if (aimed && offset > 0) aimed_trials++;

    // the report: SUBST and SLIP, neither DATA_ERR nor a log
    wait_clear_of_store();
    apb_read(dma_reg(RX_CH, `RDN_DMA_CH_SUBST), value);
    check(value == cut_stored - cut_before, $sformatf("offset %0d: CH_SUBST %0d, %0d cut frames stored", offset,
                                                      value, cut_stored - cut_before));
    apb_read(dma_reg(RX_CH, `RDN_DMA_CH_FRAMES), value);
    check(value == data_stored - data_before, $sformatf("offset %0d: CH_FRAMES %0d, %0d frames stored with data",
                                                        offset, value, data_stored - data_before));
    apb_read(dma_reg(RX_CH, `RDN_DMA_CH_STATUS), value);
    check(value[`RDN_DMA_ST_SLIP] == (cut_stored != cut_before) && !value[`RDN_DMA_ST_DATA_ERR],
          $sformatf("offset %0d: CH_STATUS %08h after %0d cut frames", offset, value, cut_stored - cut_before));
    check(rx_subst_total - subst_before == cut_stored - cut_before,
          $sformatf("offset %0d: descriptors report %0d substituted frames, %0d cut frames stored", offset,
                    rx_subst_total - subst_before, cut_stored - cut_before));
    check(rx_data_err_desc == data_err_before, $sformatf("offset %0d: descriptor written back with DATA_ERR", offset));
    read_valid(valid);
    check(!valid[`RDN_ERR_DMA] && !valid[`RDN_ERR_DMEM_DMA], $sformatf("offset %0d: logs %04h valid", offset, valid));
    check(fault_uncorrectable === 1'b0, $sformatf("offset %0d: uncorrectable fault raised", offset));
    check(tx_silent == silent_before && tx_undriven == undriven_before,
          $sformatf("offset %0d: TX port disturbed by the reset of the RX port (%0d silent, %0d undriven frames)",
                    offset, tx_silent - silent_before, tx_undriven - undriven_before));
    clear_errors();
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_SYNC_CNT), 32'h0);
    trials++;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial if (on) begin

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
    rx_dma_checking = 0;
    wait_stored(6, "at start");
    clear_errors();
    apb_write_latency(tdm_reg(RX_PORT, `RDN_TDM_STATUS), 32'h0, write_latency);

    // Aimed at one to three samples taken, with every fourth aim at the
    // first sample on offer. A few coarse steps before the offer reset the
    // port between frames.
    for (int index = 0; index < AIMED_TRIALS; index++) trial(index % 4 == 3 ? 0 : 1 + index % 4, 1);
    for (int step = 1; step <= 3; step++) trial(-step * FRAME_CYCLES / 4, 0);

    check(aimed_mid * 2 >= aimed_trials, $sformatf("%0d of %0d resets aimed inside a frame cut it in the middle",
                                                   aimed_mid, aimed_trials));
    check(samples_stored > 0 && tx_samples_checked > 0, "no sample was checked");
    $display("tb_system_cut: %0d trials: %0d cut in the middle, %0d on an offered frame, %0d between frames",
             trials, cuts_mid, cuts_offered, cuts_none);
    $display("tb_system_cut: %0d frames stored with data (%0d samples checked), %0d cut frames stored",
             data_stored, samples_stored, cut_stored);
    $display("tb_system_cut: %0d checks, %0d cycles", checks, cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end
