// =============================================================================
// tb_system_group.svh : DMA TX channel on a converter group sink
// =============================================================================

  int seed;

  // ===========================================================================
  // Group, channels and ring
  // ===========================================================================
  localparam int          GROUP        = 1;
  localparam int          GROUP_EP     = 4 + GROUP;
  localparam int          GROUP_CH     = 5;      // DMA TX channel on the group sink
  localparam int          FIRST_ASRC   = 4 * GROUP;
  localparam int          GEN_CYCLES   = 2000;   // input events of rate generator 0
  localparam int          GROUP_FRAMES = 512;
  localparam logic [31:0] GROUP_RING   = 32'h0000_1400;
  localparam logic [31:0] GROUP_BUF    = 32'h0001_0000;
  localparam int          CLOSED_WAIT  = 40_000;
  localparam int          QUIET_WAIT   = 3 * GEN_CYCLES;
  localparam int          ATTEMPTS     = 16;

  function automatic logic [31:0] group_sample(input int frame, input int position);
    return {4'hE, 12'(frame), 8'(position), 8'h3C};
  endfunction

  function automatic logic [19:0] asrc_reg(input logic [11:0] offset);
    return {4'h0, `RDN_WIN_ASRC, offset};
  endfunction

  function automatic logic [19:0] asrc_ch_reg(input int channel, input logic [4:0] offset);
    return asrc_reg(12'(`RDN_ASRC_CH_BASE + `RDN_ASRC_CH_STRIDE * channel + 12'(offset)));
  endfunction

  // ===========================================================================
  // Group sink monitor
  // ===========================================================================
  // Every sample taken must be the next of its buffer frame. A frame left
  // before its last sample is a dropped frame, and so is a buffer frame
  // passed over; both count against SUBST.
  wire        group_valid = dut.u_dma.m_ep_valid[GROUP_EP];
  wire        group_ready = dut.u_dma.m_ep_ready[GROUP_EP];
  wire [31:0] group_data  = dut.u_dma.m_ep_data[32*GROUP_EP+:32];

  int          frame_now;
  int          position_now;
  int          next_frame;
  int unsigned whole_frames;
  int unsigned cut_frames;
  int unsigned passed_frames;
  int unsigned taken_total;
  int unsigned offers;
  longint      last_take_cycle;
  longint      last_offer_cycle;
  bit          last_cut;
  bit          fault_seen;
  bit          sink_closed;

  always @(posedge clk) if (on) begin
    if (!rst_n) begin
      frame_now    = -1;
      position_now = 0;
      next_frame   = 0;
    end else begin
      if (group_valid === 1'b1) begin
        offers++;
        last_offer_cycle = cycle;
      end
      if (group_valid === 1'b1 && group_ready === 1'b1) begin
        int frame;
        int position;
        frame    = int'(group_data[27:16]);
        position = int'(group_data[15:8]);
        taken_total++;
        last_take_cycle = cycle;
        if (sink_closed && taken_total == 1) begin
          fail($sformatf("closed group sink took %08h at cycle %0d", group_data, cycle));
        end
        if (position == 0) begin
          int skip;
          if (frame_now >= 0) begin
            cut_frames++;
            last_cut = 1;
          end
          // the ring is one descriptor with WRAP
          skip = (frame - next_frame % GROUP_FRAMES + GROUP_FRAMES) % GROUP_FRAMES;
          check(group_data == group_sample(frame, 0) && skip < 4,
                $sformatf("group sink took %08h, buffer frame %0d was due", group_data, next_frame % GROUP_FRAMES));
          passed_frames += skip;
          frame_now    = frame;
          position_now = 0;
          next_frame   = next_frame + skip + 1;
        end else begin
          check(frame_now >= 0 && group_data == group_sample(frame_now, position_now + 1),
                $sformatf("group sink took %08h inside frame %0d after position %0d", group_data, frame_now,
                          position_now));
          position_now = position;
        end
        if (position_now == WIDTH - 1) begin
          whole_frames++;
          frame_now = -1;
        end
      end
      if (fault_correctable === 1'b1 || fault_uncorrectable === 1'b1) fault_seen = 1;
    end
  end

  // a frame left unfinished counts as cut once the sink has closed behind it
  function automatic void close_frame();
    if (frame_now >= 0) begin
      cut_frames++;
      last_cut  = 1;
      frame_now = -1;
    end
  endfunction

  // ===========================================================================
  // Set-up
  // ===========================================================================
  task automatic fill_group_ring();
    logic [31:0] word1;
    for (int f = 0; f < GROUP_FRAMES; f++) begin
      for (int s = 0; s < WIDTH; s++) dmem_write(GROUP_BUF + 4 * (WIDTH * f + s), group_sample(f, s));
    end
    word1 = GROUP_FRAMES | (32'(WIDTH - 1) << 16) | (32'h1 << `RDN_DMA_DESC_WRAP) | (32'h1 << `RDN_DMA_DESC_IRQ) |
            (32'h1 << `RDN_DMA_DESC_OWN);
    dmem_write(GROUP_RING, GROUP_BUF);
    dmem_write(GROUP_RING + 8, 32'h0);
    dmem_write(GROUP_RING + 12, 32'h0);
    dmem_write(GROUP_RING + 4, word1);
  endtask

  task automatic start_group_channel();
    apb_write(dma_reg(GROUP_CH, `RDN_DMA_CH_RING), GROUP_RING);
    apb_write(dma_reg(GROUP_CH, `RDN_DMA_CH_CTRL), 32'h1 | (32'(`RDN_DMA_KIND_TX) << 2) | (32'(GROUP_EP) << 4) |
                                                     (32'(WIDTH - 1) << 8));
  endtask

  task automatic converter_channel(input bit enable);
    apb_write(asrc_ch_reg(FIRST_ASRC, `RDN_ASRC_CH_CTRL), 32'(enable) | (32'h4 << 4) | (32'h4 << 8));
  endtask

  // ===========================================================================
  // Channel counters
  // ===========================================================================
  task automatic read_channel(output logic [31:0] subst, output logic [31:0] frames, output logic [31:0] status);
    apb_read(dma_reg(GROUP_CH, `RDN_DMA_CH_SUBST), subst);
    apb_read(dma_reg(GROUP_CH, `RDN_DMA_CH_FRAMES), frames);
    apb_read(dma_reg(GROUP_CH, `RDN_DMA_CH_STATUS), status);
  endtask

  task automatic channel_irq(output bit pending);
    logic [31:0] value;
    apb_read(ctrl_reg(`RDN_CTRL_IRQ_PENDING), value);
    pending = value[`RDN_IRQ_DMA_LO + GROUP_CH];
  endtask

  task automatic clear_channel_irq();
    apb_write(dma_reg(GROUP_CH, `RDN_DMA_CH_STATUS), 32'hFFFF_FFFF);
    apb_write(ctrl_reg(`RDN_CTRL_IRQ_PENDING), 32'h1 << (`RDN_IRQ_DMA_LO + GROUP_CH));
  endtask

  task automatic expect_no_logs(input string what);
    logic [15:0] valid;
    read_valid(valid);
    if (valid != 0) dump_logs();
    check(valid == 0, $sformatf("%s: logs %04h valid", what, valid));
    check(!fault_seen, $sformatf("%s: a fault pin rose", what));
  endtask

  // ===========================================================================
  // Closed sink: no job, nothing counted, nothing consumed
  // ===========================================================================
  task automatic closed_phase();
    logic [31:0] subst;
    logic [31:0] frames;
    logic [31:0] status;
    logic [31:0] word;
    bit          pending;

    sink_closed = 1;
    wait_cycles(CLOSED_WAIT);
    sink_closed = 0;
    read_channel(subst, frames, status);
    check(offers == 0 && taken_total == 0, $sformatf("closed group sink: %0d offer cycles, %0d samples taken",
                                                     offers, taken_total));
    check(subst == 0 && frames == 0, $sformatf("closed group sink: CH_SUBST %0d, CH_FRAMES %0d", subst, frames));
    check(!status[`RDN_DMA_ST_SLIP] && !status[`RDN_DMA_ST_DONE] && !status[`RDN_DMA_ST_DATA_ERR],
          $sformatf("closed group sink: CH_STATUS %08h", status));
    channel_irq(pending);
    check(!pending, "closed group sink: channel interrupt pending");
    apb_read(dma_reg(GROUP_CH, `RDN_DMA_CH_DESC), word);
    check(word[17:4] == GROUP_RING[17:4], $sformatf("closed group sink: CH_DESC %08h", word));
    dmem_read(GROUP_RING + 4, word);
    check(word[`RDN_DMA_DESC_OWN], $sformatf("closed group sink: descriptor word 1 %08h, OWN cleared", word));
    dmem_read(GROUP_RING + 12, word);
    check(word == 0, $sformatf("closed group sink: descriptor status %08h written", word));
    expect_no_logs("closed group sink");
  endtask

  // ===========================================================================
  // Open sink: frames flow at the converter's input rate
  // ===========================================================================
  task automatic open_phase();
    logic [31:0] subst;
    logic [31:0] frames;
    logic [31:0] status;
    int unsigned whole_before;

    whole_before = whole_frames;
    converter_channel(1'b1);
    wait_cycles(8 * GEN_CYCLES);
    read_channel(subst, frames, status);
    check(whole_frames >= whole_before + 8, $sformatf("open group sink: %0d frames taken in %0d cycles",
                                                      whole_frames - whole_before, 8 * GEN_CYCLES));
    check(subst == 0 && frames == whole_frames, $sformatf("open group sink: CH_SUBST %0d, CH_FRAMES %0d, %0d taken",
                                                          subst, frames, whole_frames));
    check(!status[`RDN_DMA_ST_SLIP], $sformatf("open group sink: CH_STATUS %08h", status));
    expect_no_logs("open group sink");
  endtask

  // ===========================================================================
  // Sink closing under a running channel
  // ===========================================================================
  // The converter channel is disabled a random time after it is enabled,
  // mostly inside the burst of frames that fills its empty FIFO. A frame on
  // the sink at that moment is dropped as for a TDM port in reset.
  int unsigned attempts_cut;
  int unsigned attempts_between;

  task automatic close_attempt(input int attempt);
    logic [31:0] subst_before;
    logic [31:0] subst;
    logic [31:0] frames;
    logic [31:0] status;
    logic [31:0] unused;
    int unsigned cut_before;
    int unsigned passed_before;
    int unsigned dropped;
    longint      ack;
    bit          pending;
    string       what;

    what = $sformatf("close attempt %0d", attempt);
    read_channel(subst_before, frames, status);
    clear_channel_irq();
    cut_before    = cut_frames;
    passed_before = passed_frames;
    last_cut      = 0;

    converter_channel(1'b1);
    wait_cycles($urandom_range(4 * WIDTH + 60));
    converter_channel(1'b0);
    ack = last_ready_cycle;
    wait_cycles(16);
    close_frame();
    wait_cycles(QUIET_WAIT);

    check(last_offer_cycle <= ack + 4, $sformatf("%s: the sink was offered a sample at cycle %0d, closed at %0d",
                                                 what, last_offer_cycle, ack));
    check(last_take_cycle <= ack + 2, $sformatf("%s: sample taken at cycle %0d, closed at %0d", what,
                                                last_take_cycle, ack));
    read_channel(subst, frames, status);
    dropped = (cut_frames - cut_before) + (passed_frames - passed_before);
    check(frames == whole_frames, $sformatf("%s: CH_FRAMES %0d, %0d frames taken whole", what, frames,
                                            whole_frames));
    if (cut_frames > cut_before) attempts_cut++;
    else attempts_between++;

    // a job still in the mover when the sink closes is dropped whole
    if (cut_frames > cut_before) begin
      check(subst == subst_before + 1 || subst == subst_before + 2,
            $sformatf("%s: frame cut on the sink, CH_SUBST %0d to %0d", what, subst_before, subst));
    end else begin
      check(subst <= subst_before + 1, $sformatf("%s: CH_SUBST %0d to %0d", what, subst_before, subst));
    end
    channel_irq(pending);
    check(status[`RDN_DMA_ST_SLIP] == (subst != subst_before) && pending == (subst != subst_before),
          $sformatf("%s: CH_SUBST %0d to %0d, CH_STATUS %08h, interrupt %0d", what, subst_before, subst, status,
                    pending));
    check(!status[`RDN_DMA_ST_DATA_ERR], $sformatf("%s: CH_STATUS %08h", what, status));
    expect_no_logs(what);

    // nothing more once closed
    clear_channel_irq();
    wait_cycles(QUIET_WAIT);
    apb_read(dma_reg(GROUP_CH, `RDN_DMA_CH_SUBST), unused);
    check(unused == subst, $sformatf("%s: CH_SUBST went on from %0d to %0d while closed", what, subst, unused));
    channel_irq(pending);
    check(!pending, $sformatf("%s: channel interrupt again while closed", what));
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial if (on) begin
    logic [31:0] subst;
    logic [31:0] frames;
    logic [31:0] status;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fork
      begin
        wait (cycle > 1_500_000);
        fail("watchdog: test still running after 1,500,000 cycles");
        $finish;
      end
    join_none

    reset_and_init();
    apb_write(ctrl_reg(`RDN_CTRL_IRQ_ENABLE), 32'hFFFF_FFFF);
    fill_group_ring();
    apb_write(asrc_reg(12'(`RDN_ASRC_GEN_PERIOD)), 32'(GEN_CYCLES) << 8);
    apb_write(asrc_reg(`RDN_ASRC_CTRL), 32'h1);
    clear_errors();
    fault_seen = 0;

    $display("tb_system_group: TX channel on the closed sink of group %0d from cycle %0d", GROUP, cycle);
    start_group_channel();
    closed_phase();

    $display("tb_system_group: converter channel %0d enabled from cycle %0d", FIRST_ASRC, cycle);
    open_phase();

    converter_channel(1'b0);
    wait_cycles(QUIET_WAIT);
    close_frame();
    clear_channel_irq();
    for (int attempt = 0; attempt < ATTEMPTS; attempt++) close_attempt(attempt);

    // open once more, so that a job dropped whole by the last close shows
    // as a frame passed over
    converter_channel(1'b1);
    wait_cycles(4 * GEN_CYCLES);
    read_channel(subst, frames, status);
    check(subst == cut_frames + passed_frames, $sformatf("CH_SUBST %0d, %0d frames cut and %0d passed over",
                                                         subst, cut_frames, passed_frames));
    check(attempts_cut >= 1, $sformatf("no close attempt cut a frame on the sink (%0d attempts)", ATTEMPTS));
    $display("tb_system_group: %0d frames whole, %0d cut, %0d passed over; attempts: %0d cut a frame, %0d did not",
             whole_frames, cut_frames, passed_frames, attempts_cut, attempts_between);
    $display("tb_system_group: %0d checks, %0d cycles", checks, cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end
