// =============================================================================
// tb_system_ring.svh : RX, TX and copy rings of one descriptor
// =============================================================================

  // ===========================================================================
  // Rings
  // ===========================================================================
  localparam int          KIND_RX      = 0;
  localparam int          KIND_TX      = 1;
  localparam int          KIND_COPY    = 2;
  localparam int          COPY_CH      = 4;
  localparam int          IDLE_FRAMES  = 8;
  localparam logic [31:0] DESC_BASE    = 32'h0000_5000;
  localparam logic [31:0] BUF_BASE     = 32'h0000_6000;
  localparam logic [31:0] BUF_BYTES    = 32'h0000_0040;
  localparam logic [31:0] COPY_DST     = 32'h1000_2000;

  int seed;

  function automatic logic [31:0] desc_addr(input int kind);
    return DESC_BASE + 32'h40 * kind;
  endfunction

  function automatic logic [31:0] buf_addr(input int kind);
    return BUF_BASE + 32'h100 * kind;
  endfunction

  function automatic int ring_channel(input int kind);
    return kind == KIND_RX ? RX_CH : kind == KIND_TX ? TX_CH : COPY_CH;
  endfunction

  function automatic string kind_name(input int kind);
    return kind == KIND_RX ? "RX" : kind == KIND_TX ? "TX" : "copy";
  endfunction

  function automatic logic [31:0] marker(input int kind, input int round, input int index);
    return {8'hB0 + 8'(kind), 8'(round), 16'(index)};
  endfunction

  function automatic logic [31:0] copy_word(input int round, input int index);
    return {8'hC0, 8'(round), 16'(index)};
  endfunction

  // ===========================================================================
  // DMA port: write-back order and use of a released buffer
  // ===========================================================================
  // The test sets dma_owns just before it writes OWN. The DMA gives the
  // descriptor back with its write of word 1, and from then on it must
  // neither read nor write the buffer until OWN is set again.
  bit          dma_owns[3];
  bit          status_seen[3];
  logic [31:0] status_word[3];
  int unsigned write_backs[3];
  int unsigned misuses[3];

  always @(posedge clk) if (on && rst_n) begin
    if (dma_req_valid === 1'b1 && dma_req_ready === 1'b1) begin
      for (int half = 0; half < 2; half++) begin
        if (dma_req_mask[4*half+:4] != 0 || (dma_req_write !== 1'b1 && dma_req_mask == 0)) begin
          logic [31:0] addr;
          logic [31:0] value;
          addr  = {14'h0, dma_req_addr, 3'b000} + 4 * half;
          value = dma_req_wdata[32*half+:32];
          for (int k = 0; k < 3; k++) begin
            if (dma_req_write === 1'b1 && addr == desc_addr(k) + 12) begin
              status_seen[k] = 1;
              status_word[k] = value;
            end
            if (dma_req_write === 1'b1 && addr == desc_addr(k) + 4 && !value[`RDN_DMA_DESC_OWN]) begin
              check(status_seen[k], $sformatf("%s descriptor: word 1 written back before word 3", kind_name(k)));
              check(dma_owns[k], $sformatf("%s descriptor written back again with OWN clear", kind_name(k)));
              status_seen[k] = 0;
              dma_owns[k]    = 0;
              write_backs[k]++;
            end
            if (!dma_owns[k] && addr >= buf_addr(k) && addr < buf_addr(k) + BUF_BYTES) begin
              if (misuses[k] == 0) begin
                string access;
                access = dma_req_write === 1'b1 ? "wrote" : "read";
                fail($sformatf("%s channel %s buffer word %08h after OWN was written clear", kind_name(k), access,
                               addr));
              end
              misuses[k]++;
            end
          end
        end
      end
    end
  end

  // silent TX frames seen at the sink up to each frame with data
  int unsigned silent_at[int unsigned];
  int unsigned frames_noted;

  always @(negedge clk) if (on) begin
    while (frames_noted < tx_frames_checked) begin
      frames_noted++;
      silent_at[frames_noted] = tx_silent;
    end
  end

  // ===========================================================================
  // Software side of one descriptor
  // ===========================================================================
  function automatic logic [31:0] word1(input int len);
    return 32'(len) | (32'(WIDTH - 1) << 16) | (32'h1 << `RDN_DMA_DESC_WRAP) | (32'h1 << `RDN_DMA_DESC_OWN);
  endfunction

  // buffer (and for TX the expected frames) first, then words 0, 2 and 3,
  // OWN last
  task automatic arm(input int kind, input int round, input int len);
    logic [31:0] buffer;
    buffer = buf_addr(kind);
    if (kind == KIND_TX) begin
      for (int f = 0; f < len; f++) begin
        tx_frame_t frame;
        frame.serial = tx_serial++;
        for (int s = 0; s < WIDTH; s++) begin
          frame.samples[s] = tx_sample(frame.serial, s);
          dmem_write(buffer + 4 * (f * WIDTH + s), frame.samples[s]);
        end
        tx_expected.push_back(frame);
      end
    end else if (kind == KIND_COPY) begin
      for (int i = 0; i < len * WIDTH; i++) dmem_write(buffer + 4 * i, copy_word(round, i));
    end
    dmem_write(desc_addr(kind), buffer);
    dmem_write(desc_addr(kind) + 8, kind == KIND_COPY ? COPY_DST : 32'h0);
    dmem_write(desc_addr(kind) + 12, 32'h0);
    dma_owns[kind] = 1;
    dmem_write(desc_addr(kind) + 4, word1(len));
  endtask

  task automatic wait_released(input int kind, output logic [31:0] value);
    int tries;
    tries = 0;
    do begin
      wait_cycles(200);
      dmem_read(desc_addr(kind) + 4, value);
      tries++;
    end while (value[`RDN_DMA_DESC_OWN] && tries < 200);
    check(!value[`RDN_DMA_DESC_OWN], $sformatf("%s descriptor never completed", kind_name(kind)));
  endtask

  task automatic read_channel(input int kind, output logic [31:0] status, output logic [31:0] subst,
                              output logic [31:0] frames);
    apb_read(dma_reg(ring_channel(kind), `RDN_DMA_CH_STATUS), status);
    apb_read(dma_reg(ring_channel(kind), `RDN_DMA_CH_SUBST), subst);
    apb_read(dma_reg(ring_channel(kind), `RDN_DMA_CH_FRAMES), frames);
  endtask

  // ===========================================================================
  // One round: arm, completion, buffer reused by software, idle frames
  // ===========================================================================
  int unsigned rx_last_frame;
  int unsigned frames_total[3];

  // the first round is armed before the channels start
  task automatic ring_round(input int kind, input int round, input int len);
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] subst;
    logic [31:0] subst_after;
    logic [31:0] frames;
    logic [31:0] pending;
    int unsigned checked_before;
    int unsigned silent_before;
    string       what;
    what = $sformatf("%s round %0d (LEN %0d)", kind_name(kind), round, len);

    checked_before = round == 1 ? 0 : tx_frames_checked;
    if (round > 1) arm(kind, round, len);
    if (kind == KIND_COPY && round > 1) begin
      apb_write(dma_reg(COPY_CH, `RDN_DMA_CH_CTRL), 32'h0);
      apb_write(dma_reg(COPY_CH, `RDN_DMA_CH_CTRL), 32'h1 | (32'(`RDN_DMA_KIND_M2M) << 2) | (32'(WIDTH - 1) << 8));
    end
    wait_released(kind, value);
    frames_total[kind] += len;

    // the status of this descriptor
    dmem_read(desc_addr(kind) + 12, status);
    check(status[`RDN_DMA_DSTAT_DONE] && !status[`RDN_DMA_DSTAT_DATA_ERR] && !status[`RDN_DMA_DSTAT_AXI_ERR],
          $sformatf("%s: descriptor status %08h", what, status));
    check(status[`RDN_DMA_DSTAT_SLIP] == (status[`RDN_DMA_DSTAT_SUBST] != 0),
          $sformatf("%s: SLIP and SUBST disagree in %08h", what, status));
    case (kind)
      KIND_RX: begin
        for (int f = 0; f < len; f++) begin
          logic [31:0] sample;
          int unsigned frame;
          dmem_read(buf_addr(kind) + 4 * f * WIDTH, sample);
          frame = sample[23:16];
          if (f == 0 && round > 1) begin
            check(status[`RDN_DMA_DSTAT_SUBST] == 16'(8'(frame - rx_last_frame - 1)),
                  $sformatf("%s: SUBST %0d, frames %0d to %0d were dropped", what, status[`RDN_DMA_DSTAT_SUBST],
                            rx_last_frame + 1, frame - 1));
          end
          if (f > 0) check(frame == 8'(rx_last_frame + 1), $sformatf("%s: frame %0d after frame %0d", what, frame,
                                                                      rx_last_frame));
          for (int s = 0; s < WIDTH; s++) begin
            dmem_read(buf_addr(kind) + 4 * (f * WIDTH + s), sample);
            check(sample === rx_sample(frame, s), $sformatf("%s: buffer frame %0d sample %0d %08h, expected %08h",
                                                            what, f, s, sample, rx_sample(frame, s)));
          end
          rx_last_frame = frame;
        end
      end
      KIND_TX: begin
        int waited;
        waited = 0;
        while (tx_frames_checked < checked_before + len && waited < 8 * FRAME_CYCLES) begin
          @(posedge clk);
          waited++;
        end
        check(tx_frames_checked >= checked_before + len, $sformatf("%s: %0d of its frames seen at the sink", what,
                                                                   tx_frames_checked - checked_before));
        if (round > 1) begin
          check(status[`RDN_DMA_DSTAT_SUBST] == silent_at[checked_before + 1] - silent_at[checked_before],
                $sformatf("%s: SUBST %0d, %0d silent frames sent between the descriptors", what,
                          status[`RDN_DMA_DSTAT_SUBST], silent_at[checked_before + 1] - silent_at[checked_before]));
        end
      end
      default: begin
        check(status[`RDN_DMA_DSTAT_SUBST] == 0, $sformatf("%s: SUBST in %08h", what, status));
        for (int i = 0; i < len * WIDTH; i++) begin
          check(u_memory.read_word(COPY_DST + 4 * i) === copy_word(round, i),
                $sformatf("%s: copied word %0d %08h, expected %08h", what, i, u_memory.read_word(COPY_DST + 4 * i),
                          copy_word(round, i)));
        end
      end
    endcase

    // software takes the buffer back at once
    for (int i = 0; i < 2 * WIDTH; i++) dmem_write(buf_addr(kind) + 4 * i, marker(kind, round, i));
    apb_write(dma_reg(ring_channel(kind), `RDN_DMA_CH_STATUS), 32'h1 << `RDN_DMA_ST_SLIP);
    apb_write(ctrl_reg(`RDN_CTRL_IRQ_PENDING), 32'h1 << ring_channel(kind));
    read_channel(kind, value, subst, frames);
    silent_before = tx_silent;

    // idle frames: dropped or sent silent, never into the buffer
    wait_cycles(IDLE_FRAMES * FRAME_CYCLES);
    check(write_backs[kind] == round, $sformatf("%s: %0d write-backs", what, write_backs[kind]));
    read_channel(kind, status, subst_after, frames);
    check(frames == frames_total[kind], $sformatf("%s: CH_FRAMES %0d, %0d frames owned", what, frames,
                                                  frames_total[kind]));
    check(status[`RDN_DMA_ST_STARVED], $sformatf("%s: CH_STATUS %08h with no owned descriptor", what, status));
    apb_read(ctrl_reg(`RDN_CTRL_IRQ_PENDING), pending);
    for (int i = 0; i < 2 * WIDTH; i++) begin
      dmem_read(buf_addr(kind) + 4 * i, value);
      check(value === marker(kind, round, i), $sformatf("%s: buffer word %0d %08h after the release, written %08h",
                                                        what, i, value, marker(kind, round, i)));
    end
    if (kind == KIND_COPY) begin
      for (int i = 0; i < 2 * WIDTH; i++) begin
        if (i < len * WIDTH) begin
          check(u_memory.read_word(COPY_DST + 4 * i) === copy_word(round, i),
                $sformatf("%s: destination word %0d %08h after the release", what, i,
                          u_memory.read_word(COPY_DST + 4 * i)));
        end
      end
      check(subst_after == subst, $sformatf("%s: CH_SUBST %0d to %0d while starved", what, subst, subst_after));
    end else begin
      check(subst_after >= subst + IDLE_FRAMES - 2,
            $sformatf("%s: CH_SUBST %0d to %0d over %0d idle frames", what, subst, subst_after, IDLE_FRAMES));
      check(status[`RDN_DMA_ST_SLIP], $sformatf("%s: CH_STATUS %08h after idle frames", what, status));
      check(pending[ring_channel(kind)], $sformatf("%s: IRQ_PENDING %08h after idle frames", what, pending));
      if (kind == KIND_TX) begin
        check(tx_silent >= silent_before + IDLE_FRAMES - 2,
              $sformatf("%s: %0d silent frames over %0d idle frames", what, tx_silent - silent_before, IDLE_FRAMES));
      end
    end
    $display("tb_system_ring: %s: status %08h, CH_SUBST %0d, CH_FRAMES %0d", what, status, subst_after, frames);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial if (on) begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fork
      begin
        wait (cycle > 400_000);
        fail("watchdog: test still running after 400,000 cycles");
        $finish;
      end
    join_none

    reset_and_init();
    apb_write(ctrl_reg(`RDN_CTRL_IRQ_ENABLE), 32'hFFFF_FFFF);
    apb_write(ctrl_reg(`RDN_CTRL_IRQ_HOST_MASK), 32'hFFFF_FFFF);
    wait_serial_reset(RX_PORT);
    wait_serial_reset(TX_PORT);
    configure_port(RX_PORT, 1'b0);
    configure_port(TX_PORT, 1'b1);
    u_sink.configured = 1;

    // first descriptors owned before the channels start
    arm(KIND_RX, 1, 2);
    arm(KIND_TX, 1, 1);
    arm(KIND_COPY, 1, 2);
    for (int k = 0; k < 3; k++) apb_write(dma_reg(ring_channel(k), `RDN_DMA_CH_RING), desc_addr(k));
    apb_write(dma_reg(RX_CH, `RDN_DMA_CH_CTRL), channel_ctrl(RX_CH));
    apb_write(dma_reg(TX_CH, `RDN_DMA_CH_CTRL), channel_ctrl(TX_CH));
    apb_write(dma_reg(COPY_CH, `RDN_DMA_CH_CTRL), 32'h1 | (32'(`RDN_DMA_KIND_M2M) << 2) | (32'(WIDTH - 1) << 8));
    leave_port_reset(TX_PORT);
    leave_port_reset(RX_PORT);

    // the second round resumes each ring with the other LEN
    fork
      begin
        ring_round(KIND_RX, 1, 2);
        ring_round(KIND_RX, 2, 1);
      end
      begin
        ring_round(KIND_TX, 1, 1);
        ring_round(KIND_TX, 2, 2);
      end
      begin
        ring_round(KIND_COPY, 1, 2);
        ring_round(KIND_COPY, 2, 1);
      end
    join

    for (int k = 0; k < 3; k++) begin
      check(misuses[k] == 0, $sformatf("%s channel used its buffer %0d times with OWN clear", kind_name(k),
                                       misuses[k]));
    end
    check(rx_samples_checked > 0 && tx_frames_checked == 3, $sformatf("%0d RX samples checked, %0d TX frames sent",
                                                                      rx_samples_checked, tx_frames_checked));
    $display("tb_system_ring: RX endpoint %0d frames, TX %0d frames and %0d silent", rx_frames_seen,
             tx_frames_checked, tx_silent);
    $display("tb_system_ring: %0d checks, %0d cycles", checks, cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end
