// =============================================================================
// tb_system_parity.svh : frame FIFO errors on every port, DMA frame errors
// =============================================================================

  // channels without descriptors drain the RX side and feed the TX side of
  // each port, so no port logs an overflow or an underflow
  localparam int          FIRST_CH  = 8;
  localparam logic [31:0] NONE_RING = 32'h0000_1400;

  int seed;

  // Port 0 runs TX only here, because its RX side is checked by the frame
  // model of the environment. Its RX endpoint carries silent frames, and
  // the model is told to expect them.
  always @(posedge clk) if (on) begin
    if (!rx_mute.exists(rx_next)) rx_mute[rx_next] = 1;
  end

  // ===========================================================================
  // Ports in both directions, masters looped back on their own pads
  // ===========================================================================
  task automatic start_port(input int port);
    int rx_ch;
    int tx_ch;
    rx_ch = FIRST_CH + 2 * port;
    tx_ch = rx_ch + 1;
    wait_serial_reset(port);
    apb_write(tdm_reg(port, `RDN_TDM_CFG), PORT_FORMAT | 32'h1);
    apb_write(tdm_reg(port, `RDN_TDM_DIV), 32'h0);
    apb_write(tdm_reg(port, `RDN_TDM_RX_EN), port == RX_PORT ? 32'h0 : 32'((1 << WIDTH) - 1));
    apb_write(tdm_reg(port, `RDN_TDM_TX_EN), 32'((1 << WIDTH) - 1));
    apb_write(tdm_reg(port, `RDN_TDM_RX_MAP0), 32'h7654_3210);
    apb_write(tdm_reg(port, `RDN_TDM_TX_MAP0), 32'h7654_3210);
    apb_write(dma_reg(rx_ch, `RDN_DMA_CH_RING), NONE_RING + 32'h40 * rx_ch);
    apb_write(dma_reg(rx_ch, `RDN_DMA_CH_CTRL), 32'h1 | (32'(`RDN_DMA_KIND_RX) << 2) | (32'(port) << 4) |
                                                  (32'(WIDTH - 1) << 8));
    apb_write(dma_reg(tx_ch, `RDN_DMA_CH_RING), NONE_RING + 32'h40 * tx_ch);
    apb_write(dma_reg(tx_ch, `RDN_DMA_CH_CTRL), 32'h1 | (32'(`RDN_DMA_KIND_TX) << 2) | (32'(port) << 4) |
                                                  (32'(WIDTH - 1) << 8));
    leave_port_reset(port);
  endtask

  // ===========================================================================
  // Injection
  // ===========================================================================
  // RX: bits of the frame being written, once slots 0 and 1 are in.
  // TX: bits of the frame queued behind the one on the wire, mid-frame.
  // All flips go into slot 0, so one flip is corrected and two are an
  // uncorrectable error of one sample.
  task automatic flip(input int port, input bit tx, input int bits);
    logic [2:0] write_ptr;
    logic [2:0] read_ptr;
    logic [1:0] index;
    int         first;
    bit         found;
    found = 0;
    while (!found) begin
      @(negedge clk);
      case (port)
        0: begin
          write_ptr = tx ? dut.g_tdm[0].u_tdm.u_tx_fifo.wr_bin_reg : dut.g_tdm[0].u_tdm.u_rx_fifo.wr_bin_reg;
          read_ptr  = tx ? dut.g_tdm[0].u_tdm.u_tx_fifo.rd_bin_reg : dut.g_tdm[0].u_tdm.u_rx_fifo.rd_bin_reg;
          found     = dut.g_tdm[0].u_tdm.u_serial.slot_reg inside {[2 : 3]};
        end
        1: begin
          write_ptr = tx ? dut.g_tdm[1].u_tdm.u_tx_fifo.wr_bin_reg : dut.g_tdm[1].u_tdm.u_rx_fifo.wr_bin_reg;
          read_ptr  = tx ? dut.g_tdm[1].u_tdm.u_tx_fifo.rd_bin_reg : dut.g_tdm[1].u_tdm.u_rx_fifo.rd_bin_reg;
          found     = dut.g_tdm[1].u_tdm.u_serial.slot_reg inside {[2 : 3]};
        end
        2: begin
          write_ptr = tx ? dut.g_tdm[2].u_tdm.u_tx_fifo.wr_bin_reg : dut.g_tdm[2].u_tdm.u_rx_fifo.wr_bin_reg;
          read_ptr  = tx ? dut.g_tdm[2].u_tdm.u_tx_fifo.rd_bin_reg : dut.g_tdm[2].u_tdm.u_rx_fifo.rd_bin_reg;
          found     = dut.g_tdm[2].u_tdm.u_serial.slot_reg inside {[2 : 3]};
        end
        default: begin
          write_ptr = tx ? dut.g_tdm[3].u_tdm.u_tx_fifo.wr_bin_reg : dut.g_tdm[3].u_tdm.u_rx_fifo.wr_bin_reg;
          read_ptr  = tx ? dut.g_tdm[3].u_tdm.u_tx_fifo.rd_bin_reg : dut.g_tdm[3].u_tdm.u_rx_fifo.rd_bin_reg;
          found     = dut.g_tdm[3].u_tdm.u_serial.slot_reg inside {[2 : 3]};
        end
      endcase
      if (tx) found = found && 3'(write_ptr - read_ptr) >= 2;
    end
    index = tx ? 2'(read_ptr + 1) : write_ptr[1:0];
    first = $urandom_range(38);
    for (int b = 0; b < bits; b++) begin
      int bit_index;
      bit_index = b == 0 ? first : (first + 1 + $urandom_range(37)) % 39;
      case (port)
        0: if (tx) dut.g_tdm[0].u_tdm.u_tx_fifo.store_reg[{index, 4'd0}][bit_index] =
                       ~dut.g_tdm[0].u_tdm.u_tx_fifo.store_reg[{index, 4'd0}][bit_index];
           else dut.g_tdm[0].u_tdm.u_rx_fifo.store_reg[{index, 4'd0}][bit_index] =
                    ~dut.g_tdm[0].u_tdm.u_rx_fifo.store_reg[{index, 4'd0}][bit_index];
        1: if (tx) dut.g_tdm[1].u_tdm.u_tx_fifo.store_reg[{index, 4'd0}][bit_index] =
                       ~dut.g_tdm[1].u_tdm.u_tx_fifo.store_reg[{index, 4'd0}][bit_index];
           else dut.g_tdm[1].u_tdm.u_rx_fifo.store_reg[{index, 4'd0}][bit_index] =
                    ~dut.g_tdm[1].u_tdm.u_rx_fifo.store_reg[{index, 4'd0}][bit_index];
        2: if (tx) dut.g_tdm[2].u_tdm.u_tx_fifo.store_reg[{index, 4'd0}][bit_index] =
                       ~dut.g_tdm[2].u_tdm.u_tx_fifo.store_reg[{index, 4'd0}][bit_index];
           else dut.g_tdm[2].u_tdm.u_rx_fifo.store_reg[{index, 4'd0}][bit_index] =
                    ~dut.g_tdm[2].u_tdm.u_rx_fifo.store_reg[{index, 4'd0}][bit_index];
        default: if (tx) dut.g_tdm[3].u_tdm.u_tx_fifo.store_reg[{index, 4'd0}][bit_index] =
                             ~dut.g_tdm[3].u_tdm.u_tx_fifo.store_reg[{index, 4'd0}][bit_index];
                 else dut.g_tdm[3].u_tdm.u_rx_fifo.store_reg[{index, 4'd0}][bit_index] =
                          ~dut.g_tdm[3].u_tdm.u_rx_fifo.store_reg[{index, 4'd0}][bit_index];
      endcase
    end
  endtask

  // one error, its log, counter and status, then quiet frames
  task automatic inject(input int port, input bit tx, input int bits);
    logic [31:0] value;
    logic [15:0] valid;
    bit          seen;
    int          source;
    string       what;
    source = `RDN_ERR_TDM0 + port;
    what   = $sformatf("port %0d %s FIFO, %0d bit(s)", port, tx ? "TX" : "RX", bits);
    flip(port, tx, bits);
    wait_logs(16'h1 << source, 6 * FRAME_CYCLES, seen);
    check(seen, $sformatf("%s: never logged", what));
    if (bits == 1) expect_log(source, 0, tx ? `RDN_TDM_SYND_TX_CORR : `RDN_TDM_SYND_RX_CORR, 0, 0, 1, 1);
    else expect_log(source, 1, tx ? `RDN_TDM_SYND_TX_PAR : `RDN_TDM_SYND_RX_PAR, 0, 0, 1, 1);
    read_valid(valid);
    check(valid == 16'h1 << source, $sformatf("%s: logs %04h valid", what, valid));
    apb_read(tdm_reg(port, `RDN_TDM_PAR_CNT), value);
    check(value == 1, $sformatf("%s: PAR_CNT %0d", what, value));
    apb_write(tdm_reg(port, `RDN_TDM_PAR_CNT), 32'hFFFF_FFFF);
    apb_read(tdm_reg(port, `RDN_TDM_STATUS), value);
    if (bits == 1) check(value[`RDN_TDM_EVENTS] == 0, $sformatf("%s: STATUS %08h after a corrected frame", what, value));
    else check(value[tx ? `RDN_TDM_ST_TX_PAR : `RDN_TDM_ST_RX_PAR], $sformatf("%s: STATUS %08h", what, value));
    apb_write(tdm_reg(port, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
    clear_errors();
    wait_cycles(3 * FRAME_CYCLES);
    read_valid(valid);
    check(valid == 0, $sformatf("%s: logs %04h valid in the quiet frames after it", what, valid));
    checks++;
  endtask

  // ===========================================================================
  // DMA frame errors
  // ===========================================================================
  localparam int          SHORT_CH    = FIRST_CH + 4;  // drains port 2
  localparam int          COPY_CH     = 4;
  localparam logic [31:0] SHORT_RING  = 32'h0000_1800;
  localparam logic [31:0] SHORT_BUF   = 32'h0000_6000;
  localparam logic [31:0] COPY_RING   = 32'h0000_1900;
  localparam logic [31:0] COPY_DST    = 32'h0000_7000;
  localparam logic [31:0] COPY_SRC    = 32'h2000_0000;
  localparam int          COPY_WORDS  = 4;
  localparam int          COPY_JOBS   = 4;

  task automatic reset_channel(input int channel);
    logic [31:0] value;
    int          tries;
    apb_write(dma_reg(channel, `RDN_DMA_CH_CTRL), 32'h1 << `RDN_DMA_CTRL_RESET);
    tries = 0;
    do begin
      apb_read(dma_reg(channel, `RDN_DMA_CH_CTRL), value);
      tries++;
    end while (value[`RDN_DMA_CTRL_RESET] && tries < 1000);
    check(!value[`RDN_DMA_CTRL_RESET], $sformatf("channel %0d never left reset", channel));
  endtask

  // An RX channel whose descriptor and width name three samples, on a port
  // that sends four, mutes every frame for its last flag.
  task automatic short_frames();
    logic [31:0] value;
    logic [15:0] valid;
    bit          seen;
    reset_channel(SHORT_CH);
    dmem_write(SHORT_RING, SHORT_BUF);
    dmem_write(SHORT_RING + 8, 32'h0);
    dmem_write(SHORT_RING + 12, 32'h0);
    dmem_write(SHORT_RING + 4, 32'd2 | (32'd2 << 16) | (32'h1 << `RDN_DMA_DESC_WRAP) | (32'h1 << `RDN_DMA_DESC_OWN));
    apb_write(dma_reg(SHORT_CH, `RDN_DMA_CH_RING), SHORT_RING);
    apb_write(dma_reg(SHORT_CH, `RDN_DMA_CH_CTRL), 32'h1 | (32'(`RDN_DMA_KIND_RX) << 2) | (32'd2 << 4) |
                                                     (32'd2 << 8));
    wait_logs(16'h1 << `RDN_ERR_DMA, 6 * FRAME_CYCLES, seen);
    check(seen, "frame of the wrong width never logged");
    expect_log(`RDN_ERR_DMA, 1, 8'h01, 0, 0, 1, 255);
    apb_read(dma_reg(SHORT_CH, `RDN_DMA_CH_STATUS), value);
    check(value[`RDN_DMA_ST_DATA_ERR], $sformatf("channel %0d CH_STATUS %08h after frames of the wrong width",
                                                SHORT_CH, value));

    // back to draining the port without a descriptor
    reset_channel(SHORT_CH);
    apb_write(dma_reg(SHORT_CH, `RDN_DMA_CH_RING), NONE_RING + 32'h40 * SHORT_CH);
    apb_write(dma_reg(SHORT_CH, `RDN_DMA_CH_CTRL), 32'h1 | (32'(`RDN_DMA_KIND_RX) << 2) | (32'd2 << 4) |
                                                     (32'(WIDTH - 1) << 8));
    wait_cycles(FRAME_CYCLES);
    clear_errors();
    wait_cycles(3 * FRAME_CYCLES);
    read_valid(valid);
    check(valid == 0, $sformatf("logs %04h valid after frames of the wrong width", valid));
    checks++;
  endtask

  // A copy from system memory whose second read answers SLVERR stops the
  // channel and writes the descriptor back without DONE.
  task automatic copy_read_error();
    logic [31:0] value;
    logic [15:0] valid;
    bit          seen;
    int          tries;
    for (int i = 0; i < COPY_WORDS * COPY_JOBS; i++) begin
      u_memory.write_word(COPY_SRC + 4 * i, 32'hC0DE_0000 | 32'(i));
      dmem_write(COPY_DST + 4 * i, 32'hFFFF_FFFF);
    end
    u_memory.error_addr  = COPY_SRC + 4 * COPY_WORDS;
    u_memory.error_count = 1;
    dmem_write(COPY_RING, COPY_SRC);
    dmem_write(COPY_RING + 8, COPY_DST);
    dmem_write(COPY_RING + 12, 32'h0);
    dmem_write(COPY_RING + 4, 32'(COPY_JOBS) | (32'(COPY_WORDS - 1) << 16) | (32'h1 << `RDN_DMA_DESC_WRAP) |
                              (32'h1 << `RDN_DMA_DESC_OWN));
    apb_write(dma_reg(COPY_CH, `RDN_DMA_CH_RING), COPY_RING);
    apb_write(dma_reg(COPY_CH, `RDN_DMA_CH_CTRL), 32'h1 | (32'(`RDN_DMA_KIND_M2M) << 2) |
                                                    (32'(COPY_WORDS - 1) << 8) | (32'h1 << `RDN_DMA_CTRL_SRC_AXI));
    wait_logs(16'h1 << `RDN_ERR_DMA, 20000, seen);
    check(seen, "AXI read error of a copy never logged");
    check(u_memory.errors_sent == 1, $sformatf("%0d SLVERR answers sent", u_memory.errors_sent));
    expect_log(`RDN_ERR_DMA, 1, 8'h02, 1, 32'(COPY_CH), 1, 1);
    apb_read(dma_reg(COPY_CH, `RDN_DMA_CH_STATUS), value);
    check(value[`RDN_DMA_ST_AXI_ERR], $sformatf("copy channel CH_STATUS %08h after an AXI read error", value));
    tries = 0;
    do begin
      wait_cycles(100);
      dmem_read(COPY_RING + 12, value);
      tries++;
    end while (!value[`RDN_DMA_DSTAT_AXI_ERR] && tries < 100);
    check(value[`RDN_DMA_DSTAT_AXI_ERR] && !value[`RDN_DMA_DSTAT_DONE],
          $sformatf("copy descriptor status %08h after an AXI read error", value));

    // the first job lands whole, the one read with the error as zeros
    for (int i = 0; i < 2 * COPY_WORDS; i++) begin
      logic [31:0] expected;
      expected = i < COPY_WORDS ? 32'hC0DE_0000 | 32'(i) : 32'h0;
      dmem_read(COPY_DST + 4 * i, value);
      check(value == expected, $sformatf("copied word %0d: %08h, expected %08h", i, value, expected));
    end
    reset_channel(COPY_CH);
    clear_errors();
    wait_cycles(2 * FRAME_CYCLES);
    read_valid(valid);
    check(valid == 0, $sformatf("logs %04h valid after the AXI read error", valid));
    checks++;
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
        wait (cycle > 2_000_000);
        fail("watchdog: test still running after 2,000,000 cycles");
        $finish;
      end
    join_none

    reset_and_init();
    rx_started = 1;
    for (int p = 0; p < PORTS; p++) start_port(p);
    wait_cycles(6 * FRAME_CYCLES);
    clear_errors();
    for (int p = 0; p < PORTS; p++) apb_write(tdm_reg(p, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
    wait_cycles(2 * FRAME_CYCLES);
    read_valid(valid);
    check(valid == 0, $sformatf("logs %04h valid with every port running", valid));

    for (int p = 0; p < PORTS; p++) begin
      for (int bits = 1; bits <= 2; bits++) begin
        if (p != RX_PORT) inject(p, 1'b0, bits);
        inject(p, 1'b1, bits);
      end
    end

    short_frames();
    copy_read_error();

    $display("tb_system_parity: %0d checks, %0d cycles", checks, cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end
