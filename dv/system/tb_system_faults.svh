// =============================================================================
// tb_system_faults.svh : audio path under stored-bit faults and frame faults
// =============================================================================

  // ===========================================================================
  // Injection results, per array and class
  // ===========================================================================
  localparam int ARRAYS      = 6;
  localparam int A_RX_FIFO   = 0;
  localparam int A_TX_FIFO   = 1;
  localparam int A_MOVER_RX  = 2;
  localparam int A_MOVER_TX  = 3;
  localparam int A_DMEM_DMA  = 4;
  localparam int A_DMEM_SCRUB = 5;

  string       array_name[ARRAYS] = '{"TDM RX FIFO", "TDM TX FIFO", "DMA buffer RX", "DMA buffer TX",
                                      "DMEM read by DMA", "DMEM read by scrubber"};
  int unsigned injected[ARRAYS][2];
  int unsigned detected[ARRAYS][2];
  int unsigned recovered[ARRAYS][2];
  int unsigned muted[ARRAYS][2];

  int          seed;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task automatic wait_until(input string what, input int limit, ref bit flag);
    int waited;
    waited = 0;
    while (!flag && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(flag, $sformatf("%s did not happen within %0d cycles", what, limit));
  endtask

  task automatic expect_valid(input logic [15:0] mask, input string what);
    logic [15:0] valid;
    read_valid(valid);
    check(valid === mask, $sformatf("%s: logs %04h valid, expected %04h", what, valid, mask));
  endtask

  task automatic expect_pending(input logic [31:0] mask, input string what);
    logic [31:0] value;
    apb_read(ctrl_reg(`RDN_CTRL_IRQ_PENDING), value);
    check((value & mask) === mask, $sformatf("%s: IRQ_PENDING %08h lacks %08h", what, value, mask));
  endtask

  task automatic read_and_clear(input logic [19:0] addr, output logic [31:0] value);
    apb_read(addr, value);
    apb_write(addr, 32'hFFFF_FFFF);
  endtask

  // both fault pins follow the FAULT register
  task automatic expect_fault_pins(input bit corr, input bit uncorr, input string what);
    check(fault_correctable === corr && fault_uncorrectable === uncorr,
          $sformatf("%s: fault pins %b%b, expected %b%b", what, fault_correctable, fault_uncorrectable, corr,
                    uncorr));
  endtask

  task automatic quiet_check(input string what);
    logic [15:0] valid;
    wait_cycles(2 * FRAME_CYCLES);
    read_valid(valid);
    if (valid != 0) dump_logs();
    check(valid == 0, $sformatf("%s: unexpected logs %04h", what, valid));
    expect_fault_pins(0, 0, what);
  endtask

  function automatic int unsigned serial_at(input int index);
    return tx_expected[index].serial;
  endfunction

  // DMEM byte address of TX frame serial, from the fill order
  function automatic logic [31:0] tx_frame_addr(input int unsigned serial);
    int unsigned descriptor;
    descriptor = (serial / DESC_LEN) % DESCS;
    return TX_BUF + BUF_STRIDE * descriptor + 4 * WIDTH * (serial % DESC_LEN);
  endfunction

  // ===========================================================================
  // TDM RX FIFO: flip bits of sample 0 of the frame being written
  // ===========================================================================
  // One flip is corrected, two are an uncorrectable error that mutes the frame.
  task automatic inject_rx_fifo(input int bits);
    int unsigned frame;
    logic [1:0]  index;
    int          cls;
    int          first;
    bit          seen;
    logic [31:0] value;
    cls   = bits - 1;
    first = $urandom_range(38);
    while (!(u_codec.bit_count >= 70 && u_codec.bit_count < 90)) @(negedge clk);
    frame = u_codec.frames;
    index = dut.g_tdm[RX_PORT].u_tdm.u_rx_fifo.wr_bin_reg[1:0];
    for (int b = 0; b < bits; b++) begin
      int bit_index;
      bit_index = b == 0 ? first : (first + 1 + $urandom_range(37)) % 39;
      dut.g_tdm[RX_PORT].u_tdm.u_rx_fifo.store_reg[{index, 4'd0}][bit_index] =
          ~dut.g_tdm[RX_PORT].u_tdm.u_rx_fifo.store_reg[{index, 4'd0}][bit_index];
    end
    if (bits == 2) rx_mute[frame] = 1;
    injected[A_RX_FIFO][cls]++;

    wait_logs(16'h1 << `RDN_ERR_TDM0, 6 * FRAME_CYCLES, seen);
    check(seen, $sformatf("RX FIFO error in frame %0d never logged", frame));
    wait_cycles(FRAME_CYCLES);
    if (seen) detected[A_RX_FIFO][cls]++;
    if (bits == 1) begin
      check(rx_next > frame, $sformatf("corrected RX frame %0d never came out", frame));
      if (rx_next > frame) recovered[A_RX_FIFO][cls]++;
      expect_log(`RDN_ERR_TDM0, 0, `RDN_TDM_SYND_RX_CORR, 0, 0, 1, 1);
      expect_valid(16'h1 << `RDN_ERR_TDM0, "RX FIFO single-bit error");
      expect_fault_pins(1, 0, "RX FIFO single-bit error");
      expect_pending(32'h1 << `RDN_IRQ_ERR_CORR, "RX FIFO single-bit error");
      read_and_clear(tdm_reg(RX_PORT, `RDN_TDM_PAR_CNT), value);
      check(value == 1, $sformatf("RX port PAR_CNT %0d after one corrected frame", value));
      read_and_clear(tdm_reg(RX_PORT, `RDN_TDM_STATUS), value);
      check(value[`RDN_TDM_EVENTS] == 0, $sformatf("RX port STATUS %08h after a corrected frame", value));
      clear_errors();
      quiet_check("after RX FIFO single-bit error");
      return;
    end
    check(!rx_mute.exists(frame) && rx_next > frame, $sformatf("RX frame %0d never came out muted", frame));
    if (!rx_mute.exists(frame)) muted[A_RX_FIFO][cls]++;
    expect_log(`RDN_ERR_TDM0, 1, `RDN_TDM_SYND_RX_PAR, 0, 0, 1, 1);
    expect_valid(16'h1 << `RDN_ERR_TDM0, "RX FIFO error");
    expect_fault_pins(0, 1, "RX FIFO error");
    expect_pending((32'h1 << (`RDN_IRQ_TDM_LO + RX_PORT)) | (32'h1 << `RDN_IRQ_ERR_UNCORR), "RX FIFO error");
    read_and_clear(tdm_reg(RX_PORT, `RDN_TDM_PAR_CNT), value);
    check(value == 1, $sformatf("RX port PAR_CNT %0d after one error", value));
    read_and_clear(tdm_reg(RX_PORT, `RDN_TDM_STATUS), value);
    check(value[`RDN_TDM_ST_RX_PAR] && value[`RDN_TDM_EVENTS] == (8'h1 << (`RDN_TDM_ST_RX_PAR - 8)),
          $sformatf("RX port STATUS %08h after a parity error", value));
    clear_errors();
    quiet_check("after RX FIFO error");
  endtask

  // ===========================================================================
  // TDM TX FIFO: flip bits of sample 0 of the frame queued behind the one on
  // the wire
  // ===========================================================================
  task automatic inject_tx_fifo(input int bits);
    logic [2:0]  write_ptr;
    logic [2:0]  read_ptr;
    logic [1:0]  index;
    logic [31:0] sample0;
    int unsigned serial;
    int unsigned checked;
    int          cls;
    int          first;
    bit          found;
    bit          seen;
    logic [31:0] value;
    cls   = bits - 1;
    first = $urandom_range(38);
    found = 0;
    while (!found) begin
      while (!(u_sink.bit_position >= 40 && u_sink.bit_position < 90)) @(negedge clk);
      write_ptr = dut.g_tdm[TX_PORT].u_tdm.u_tx_fifo.wr_bin_reg;
      read_ptr  = dut.g_tdm[TX_PORT].u_tdm.u_tx_fifo.rd_bin_reg;
      if (3'(write_ptr - read_ptr) >= 2) found = 1;
      else wait_cycles(FRAME_CYCLES);
    end
    index   = 2'(read_ptr + 1);
    sample0 = dut.g_tdm[TX_PORT].u_tdm.u_tx_fifo.store_reg[{index, 4'd0}][31:0];
    found   = 0;
    foreach (tx_expected[i]) begin
      if (!found && tx_expected[i].samples[0] == sample0) begin
        serial = tx_expected[i].serial;
        found  = 1;
      end
    end
    check(found, $sformatf("TX FIFO frame holds %08h, not a frame handed over", sample0));
    if (!found) return;
    for (int b = 0; b < bits; b++) begin
      int bit_index;
      bit_index = b == 0 ? first : (first + 1 + $urandom_range(37)) % 39;
      dut.g_tdm[TX_PORT].u_tdm.u_tx_fifo.store_reg[{index, 4'd0}][bit_index] =
          ~dut.g_tdm[TX_PORT].u_tdm.u_tx_fifo.store_reg[{index, 4'd0}][bit_index];
    end
    if (bits == 2) tx_mute[serial] = 1;
    injected[A_TX_FIFO][cls]++;
    checked = tx_frames_checked;

    wait_logs(16'h1 << (`RDN_ERR_TDM0 + TX_PORT), 6 * FRAME_CYCLES, seen);
    check(seen, $sformatf("TX FIFO error in frame %0d never logged", serial));
    if (seen) detected[A_TX_FIFO][cls]++;
    wait_cycles(2 * FRAME_CYCLES);
    if (bits == 1) begin
      check(tx_frames_checked > checked, $sformatf("no TX frame checked after corrected frame %0d", serial));
      if (tx_frames_checked > checked) recovered[A_TX_FIFO][cls]++;
      expect_log(`RDN_ERR_TDM0 + TX_PORT, 0, `RDN_TDM_SYND_TX_CORR, 0, 0, 1, 1);
      expect_valid(16'h1 << (`RDN_ERR_TDM0 + TX_PORT), "TX FIFO single-bit error");
      expect_fault_pins(1, 0, "TX FIFO single-bit error");
      expect_pending(32'h1 << `RDN_IRQ_ERR_CORR, "TX FIFO single-bit error");
      read_and_clear(tdm_reg(TX_PORT, `RDN_TDM_PAR_CNT), value);
      check(value == 1, $sformatf("TX port PAR_CNT %0d after one corrected frame", value));
      read_and_clear(tdm_reg(TX_PORT, `RDN_TDM_STATUS), value);
      check(value[`RDN_TDM_EVENTS] == 0, $sformatf("TX port STATUS %08h after a corrected frame", value));
      clear_errors();
      quiet_check("after TX FIFO single-bit error");
      return;
    end
    check(!tx_mute.exists(serial), $sformatf("TX frame %0d never came out muted", serial));
    if (!tx_mute.exists(serial)) muted[A_TX_FIFO][cls]++;
    expect_log(`RDN_ERR_TDM0 + TX_PORT, 1, `RDN_TDM_SYND_TX_PAR, 0, 0, 1, 1);
    expect_valid(16'h1 << (`RDN_ERR_TDM0 + TX_PORT), "TX FIFO error");
    expect_fault_pins(0, 1, "TX FIFO error");
    expect_pending((32'h1 << (`RDN_IRQ_TDM_LO + TX_PORT)) | (32'h1 << `RDN_IRQ_ERR_UNCORR), "TX FIFO error");
    read_and_clear(tdm_reg(TX_PORT, `RDN_TDM_PAR_CNT), value);
    check(value == 1, $sformatf("TX port PAR_CNT %0d after one error", value));
    read_and_clear(tdm_reg(TX_PORT, `RDN_TDM_STATUS), value);
    check(value[`RDN_TDM_ST_TX_PAR] && value[`RDN_TDM_EVENTS] == (8'h1 << (`RDN_TDM_ST_TX_PAR - 8)),
          $sformatf("TX port STATUS %08h after a parity error", value));
    clear_errors();
    quiet_check("after TX FIFO error");
  endtask

  // ===========================================================================
  // DMA frame buffer: flip bits of an entry while it fills
  // ===========================================================================
  // The entry is found by the sample it holds, so no mover state is read.
  // It is searched only after a cycle in which a source handed the DMA a
  // sample or the data memory returned one.
  bit mover_filling;

  always @(posedge clk) if (on) begin
    mover_filling <= (ep_rx_valid === 1'b1 && ep_rx_ready === 1'b1) || dut.u_dma.dma_rsp_valid === 1'b1;
  end

  task automatic flip_mover(input logic [31:0] samples[WIDTH], input int bits, output bit done);
    int entry;
    int waited;
    entry  = -1;
    waited = 0;
    done   = 0;
    while (entry < 0 && waited < 40 * FRAME_CYCLES) begin
      @(negedge clk);
      waited++;
      if (!mover_filling) continue;
      for (int i = 0; i + WIDTH <= 4 * 16; i++) begin
        if (dut.u_dma.u_mover.u_buf.buf_reg[i][31:0] == samples[0] &&
            dut.u_dma.u_mover.u_buf.buf_reg[i+WIDTH-1][31:0] != samples[WIDTH-1]) begin
          entry = i;
        end
      end
    end
    if (entry < 0) return;
    // a data bit, and for a double-bit error a check bit, of sample 0
    dut.u_dma.u_mover.u_buf.buf_reg[entry][5] = ~dut.u_dma.u_mover.u_buf.buf_reg[entry][5];
    if (bits == 2) dut.u_dma.u_mover.u_buf.buf_reg[entry][36] = ~dut.u_dma.u_mover.u_buf.buf_reg[entry][36];
    done = 1;
  endtask

  task automatic inject_mover_rx(input int bits);
    int unsigned frame;
    logic [31:0] samples[WIDTH];
    logic [31:0] status;
    bit          done;
    bit          seen;
    int          cls;
    cls   = bits - 1;
    frame = u_codec.frames + 2;
    for (int s = 0; s < WIDTH; s++) samples[s] = rx_sample(frame, s);
    if (bits == 2) rx_dma_mute[frame] = 1;
    rx_muted_slot_seen = 0;
    flip_mover(samples, bits, done);
    check(done, $sformatf("RX frame %0d never seen filling a DMA buffer entry", frame));
    if (!done) return;
    injected[A_MOVER_RX][cls]++;

    wait_logs(16'h1 << `RDN_ERR_DMA, 4 * FRAME_CYCLES, seen);
    check(seen, $sformatf("DMA buffer error in RX frame %0d never logged", frame));
    if (seen) detected[A_MOVER_RX][cls]++;
    wait_cycles(FRAME_CYCLES);
    if (bits == 1) begin
      check(!rx_muted_slot_seen, "corrected RX frame written to memory muted");
      if (!rx_muted_slot_seen) recovered[A_MOVER_RX][cls]++;
      expect_log(`RDN_ERR_DMA, 0, `RDN_DMA_SYND_CORR, 0, 0, 1, 1);
      expect_valid(16'h1 << `RDN_ERR_DMA, "DMA buffer single-bit error, RX");
      expect_fault_pins(1, 0, "DMA buffer single-bit error, RX");
      expect_pending(32'h1 << `RDN_IRQ_ERR_CORR, "DMA buffer single-bit error, RX");
      apb_read(dma_reg(RX_CH, `RDN_DMA_CH_STATUS), status);
      check(!status[`RDN_DMA_ST_DATA_ERR], $sformatf("RX CH_STATUS %08h has DATA_ERR after a corrected frame", status));
      clear_errors();
      quiet_check("after DMA buffer single-bit error, RX");
      return;
    end
    check(!rx_dma_mute.exists(frame), $sformatf("RX frame %0d never reached memory muted", frame));
    if (!rx_dma_mute.exists(frame)) muted[A_MOVER_RX][cls]++;
    check(rx_muted_slot_seen, "muted RX frame never written to memory");
    expect_log(`RDN_ERR_DMA, 1, `RDN_DMA_SYND_DATA, rx_muted_slot_seen,
               RX_BUF + rx_muted_slot / DESC_LEN * BUF_STRIDE + (rx_muted_slot % DESC_LEN) * WIDTH * 4, 1, 1);
    expect_valid(16'h1 << `RDN_ERR_DMA, "DMA buffer error, RX");
    expect_fault_pins(0, 1, "DMA buffer error, RX");
    expect_pending((32'h1 << RX_CH) | (32'h1 << `RDN_IRQ_ERR_UNCORR), "DMA buffer error, RX");
    apb_read(dma_reg(RX_CH, `RDN_DMA_CH_STATUS), status);
    check(status[`RDN_DMA_ST_DATA_ERR], $sformatf("RX CH_STATUS %08h lacks DATA_ERR", status));
    apb_write(dma_reg(RX_CH, `RDN_DMA_CH_STATUS), 32'h1 << `RDN_DMA_ST_DATA_ERR);
    clear_errors();
    quiet_check("after DMA buffer error, RX");
  endtask

  task automatic inject_mover_tx(input int bits);
    int unsigned serial;
    int unsigned checked;
    logic [31:0] status;
    bit          done;
    bit          seen;
    int          cls;
    cls    = bits - 1;
    serial = serial_at(8);
    if (bits == 2) tx_mute[serial] = 1;
    checked = tx_frames_checked;
    flip_mover(tx_expected[8].samples, bits, done);
    check(done, $sformatf("TX frame %0d never seen filling a DMA buffer entry", serial));
    if (!done) return;
    injected[A_MOVER_TX][cls]++;

    wait_logs(16'h1 << `RDN_ERR_DMA, 4 * FRAME_CYCLES, seen);
    check(seen, $sformatf("DMA buffer error in TX frame %0d never logged", serial));
    if (seen) detected[A_MOVER_TX][cls]++;
    wait_cycles(8 * FRAME_CYCLES);
    if (bits == 1) begin
      check(tx_frames_checked > checked + 8, $sformatf("TX frame %0d not checked after its correction", serial));
      if (tx_frames_checked > checked + 8) recovered[A_MOVER_TX][cls]++;
      expect_log(`RDN_ERR_DMA, 0, `RDN_DMA_SYND_CORR, 0, 0, 1, 1);
      expect_valid(16'h1 << `RDN_ERR_DMA, "DMA buffer single-bit error, TX");
      expect_fault_pins(1, 0, "DMA buffer single-bit error, TX");
      expect_pending(32'h1 << `RDN_IRQ_ERR_CORR, "DMA buffer single-bit error, TX");
      apb_read(dma_reg(TX_CH, `RDN_DMA_CH_STATUS), status);
      check(!status[`RDN_DMA_ST_DATA_ERR], $sformatf("TX CH_STATUS %08h has DATA_ERR after a corrected frame", status));
      apb_write(dma_reg(RX_CH, `RDN_DMA_CH_STATUS), 32'hFFFF_FFFF);
      apb_write(dma_reg(TX_CH, `RDN_DMA_CH_STATUS), 32'hFFFF_FFFF);
      clear_errors();
      return;
    end
    check(!tx_mute.exists(serial), $sformatf("TX frame %0d never came out muted", serial));
    if (!tx_mute.exists(serial)) muted[A_MOVER_TX][cls]++;
    expect_log(`RDN_ERR_DMA, 1, `RDN_DMA_SYND_DATA, 0, 0, 1, 1);
    expect_valid(16'h1 << `RDN_ERR_DMA, "DMA buffer error, TX");
    expect_fault_pins(0, 1, "DMA buffer error, TX");
    expect_pending((32'h1 << TX_CH) | (32'h1 << `RDN_IRQ_ERR_UNCORR), "DMA buffer error, TX");
    apb_read(dma_reg(TX_CH, `RDN_DMA_CH_STATUS), status);
    check(status[`RDN_DMA_ST_DATA_ERR], $sformatf("TX CH_STATUS %08h lacks DATA_ERR", status));
    apb_write(dma_reg(TX_CH, `RDN_DMA_CH_STATUS), 32'h1 << `RDN_DMA_ST_DATA_ERR);
    clear_errors();
    quiet_check("after DMA buffer error, TX");
  endtask

  // ===========================================================================
  // DMEM word under a TX frame, read by the DMA
  // ===========================================================================
  int unsigned reads_of_word;
  logic [14:0] watched_word;

  always @(posedge clk) if (on) begin
    if (rst_n && dma_req_valid === 1'b1 && dma_req_ready === 1'b1 && dma_req_write === 1'b0 &&
        dma_req_addr == watched_word) begin
      reads_of_word++;
    end
  end

  task automatic pick_bits(input int bits, output int first, output int second);
    logic [7:0] syndrome;
    first  = $urandom_range(71);
    second = first;
    if (bits == 2) begin
      do begin
        second   = $urandom_range(71);
        syndrome = secded_column(first) ^ secded_column(second);
      end while (second == first || syndrome == `RDN_POISON_MASK);
    end
  endtask

  task automatic read_counter(input logic [11:0] offset, output logic [31:0] value);
    apb_read(dmem_csr(offset), value);
  endtask

  task automatic inject_dmem_dma(input int bits);
    int unsigned serial;
    logic [31:0] addr;
    logic [31:0] word_addr;
    logic [31:0] fixed_before;
    logic [31:0] fixed_after;
    logic [31:0] corr_count;
    logic [31:0] uncorr_count;
    logic [31:0] status;
    logic [31:0] log_status;
    logic [7:0]  syndrome;
    int          first;
    int          second;
    bit          seen;
    int          cls;
    int          waited;
    cls = bits - 1;
    pick_bits(bits, first, second);
    syndrome = bits == 2 ? secded_column(first) ^ secded_column(second) : secded_column(first);
    read_counter(`RDN_DMEM_REG_FIXED_COUNT, fixed_before);
    apb_write(dmem_csr(`RDN_DMEM_REG_CORR_COUNT), 32'h0);
    apb_write(dmem_csr(`RDN_DMEM_REG_UNCORR_COUNT), 32'h0);

    serial    = serial_at(8);
    addr      = tx_frame_addr(serial);
    word_addr = {addr[31:3], 3'b000};
    check(tx_expected[8].samples[0] == tx_sample(serial, 0), "TX frame list out of step with the fill order");
    watched_word  = addr[17:3];
    reads_of_word = 0;
    dmem_flip(word_addr, first);
    if (bits == 2) dmem_flip(word_addr, second);
    if (bits == 2) tx_mute[serial] = 1;
    injected[A_DMEM_DMA][cls]++;

    // both halves of the word are read, then a double error is repaired
    // before software refills the buffer
    waited = 0;
    while (reads_of_word < 2 && waited < 20 * FRAME_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(reads_of_word >= 2, $sformatf("DMA never read the word of TX frame %0d", serial));
    if (bits == 2) begin
      dmem_flip(word_addr, first);
      dmem_flip(word_addr, second);
    end

    wait_logs(bits == 2 ? (16'h1 << `RDN_ERR_DMEM_DMA) | (16'h1 << `RDN_ERR_DMA) : 16'h1 << `RDN_ERR_DMEM_DMA,
              4 * FRAME_CYCLES, seen);
    check(seen, $sformatf("DMEM %0d-bit error under TX frame %0d never logged", bits, serial));
    if (seen) detected[A_DMEM_DMA][cls]++;
    wait_cycles(8 * FRAME_CYCLES);
    apb_read(err_reg(`RDN_ERR_DMEM_DMA, `RDN_ERR_LOG_STATUS), log_status);
    expect_log(`RDN_ERR_DMEM_DMA, bits == 2, syndrome, 1, word_addr, 1, 2);
    read_counter(`RDN_DMEM_REG_CORR_COUNT, corr_count);
    read_counter(`RDN_DMEM_REG_UNCORR_COUNT, uncorr_count);
    read_counter(`RDN_DMEM_REG_FIXED_COUNT, fixed_after);
    if (bits == 1) begin
      check(tx_frames_checked > 0 && !tx_mute.exists(serial), "corrected TX frame not checked");
      check(corr_count == log_status[`RDN_ERR_LOG_COUNT_F] && uncorr_count == 0,
            $sformatf("ECC counters %0d/%0d after a single-bit error read %0d times", corr_count, uncorr_count,
                      log_status[`RDN_ERR_LOG_COUNT_F]));
      check(fixed_after == fixed_before + 1, $sformatf("FIXED_COUNT went from %0d to %0d, one write-back expected",
                                                       fixed_before, fixed_after));
      expect_valid(16'h1 << `RDN_ERR_DMEM_DMA, "DMEM single-bit error read by the DMA");
      expect_fault_pins(1, 0, "DMEM single-bit error read by the DMA");
      expect_pending(32'h1 << `RDN_IRQ_ERR_CORR, "DMEM single-bit error read by the DMA");
      recovered[A_DMEM_DMA][cls]++;
    end else begin
      check(!tx_mute.exists(serial), $sformatf("TX frame %0d over a double-bit error never came out muted",
                                                serial));
      if (!tx_mute.exists(serial)) muted[A_DMEM_DMA][cls]++;
      check(uncorr_count == log_status[`RDN_ERR_LOG_COUNT_F] && corr_count == 0,
            $sformatf("ECC counters %0d/%0d after a double-bit error read %0d times", corr_count, uncorr_count,
                      log_status[`RDN_ERR_LOG_COUNT_F]));
      check(fixed_after == fixed_before, "a double-bit error was written back");
      expect_log(`RDN_ERR_DMA, 1, `RDN_DMA_SYND_DATA, 0, 0, 1, 1);
      expect_valid((16'h1 << `RDN_ERR_DMEM_DMA) | (16'h1 << `RDN_ERR_DMA), "DMEM double-bit error read by the DMA");
      expect_fault_pins(0, 1, "DMEM double-bit error read by the DMA");
      expect_pending((32'h1 << TX_CH) | (32'h1 << `RDN_IRQ_ERR_UNCORR), "DMEM double-bit error read by the DMA");
      apb_read(dma_reg(TX_CH, `RDN_DMA_CH_STATUS), status);
      check(status[`RDN_DMA_ST_DATA_ERR], $sformatf("TX CH_STATUS %08h lacks DATA_ERR", status));
      apb_write(dma_reg(TX_CH, `RDN_DMA_CH_STATUS), 32'h1 << `RDN_DMA_ST_DATA_ERR);
    end
    watched_word = '1;
    clear_errors();
    quiet_check("after DMEM error read by the DMA");
  endtask

  // ===========================================================================
  // DMEM word found by the scrubber walk
  // ===========================================================================
  task automatic inject_scrub(input int bits, input int index);
    logic [31:0] addr;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] value;
    logic [31:0] fixed_before;
    logic [31:0] fixed_after;
    logic [7:0]  syndrome;
    logic [31:0] unused;
    int          first;
    int          second;
    bit          seen;
    bit          err;
    int          cls;
    cls  = bits - 1;
    addr = SPARE_AREA + 8 * 32'(index);
    low  = $urandom;
    high = $urandom;
    dmem_write(addr, low);
    dmem_write(addr + 4, high);
    pick_bits(bits, first, second);
    syndrome = bits == 2 ? secded_column(first) ^ secded_column(second) : secded_column(first);
    read_counter(`RDN_DMEM_REG_FIXED_COUNT, fixed_before);
    dmem_flip(addr, first);
    if (bits == 2) dmem_flip(addr, second);
    injected[A_DMEM_SCRUB][cls]++;

    apb_write(dmem_csr(`RDN_DMEM_REG_SCRUB_INTERVAL), 32'd2);
    apb_write(dmem_csr(`RDN_DMEM_REG_SCRUB_POS), 32'(addr[17:3]) - 4);
    apb_write(dmem_csr(`RDN_DMEM_REG_SCRUB_CTRL), 32'h1);
    wait_logs(16'h1 << `RDN_ERR_DMEM_SCRUB, 2000, seen);
    apb_write(dmem_csr(`RDN_DMEM_REG_SCRUB_CTRL), 32'h0);
    check(seen, $sformatf("scrubber never logged the %0d-bit error at %05h", bits, addr));
    if (seen) detected[A_DMEM_SCRUB][cls]++;
    wait_cycles(200);
    expect_log(`RDN_ERR_DMEM_SCRUB, bits == 2, syndrome, 1, addr, 1, 1);
    read_counter(`RDN_DMEM_REG_FIXED_COUNT, fixed_after);
    read_counter(`RDN_DMEM_REG_LAST_INFO, value);
    check(value[`RDN_DMEM_INFO_SOURCE] == `RDN_DMEM_SOURCE_SCRUB && value[`RDN_DMEM_INFO_SYND] == syndrome,
          $sformatf("LAST_INFO %08h after a scrubber event", value));
    expect_valid(16'h1 << `RDN_ERR_DMEM_SCRUB, "DMEM error found by the scrubber");
    if (bits == 1) begin
      check(fixed_after == fixed_before + 1, "scrubber did not write the corrected word back");
      expect_fault_pins(1, 0, "DMEM single-bit error found by the scrubber");
      clear_errors();

      // the word now reads clean
      apb_read(DMEM_WINDOW + 20'(addr), value);
      check(value == low, $sformatf("corrected word reads %08h, expected %08h", value, low));
      apb_read(DMEM_WINDOW + 20'(addr + 4), value);
      check(value == high, $sformatf("corrected word reads %08h, expected %08h", value, high));
      if (value == high) recovered[A_DMEM_SCRUB][cls]++;
    end else begin
      check(fixed_after == fixed_before, "scrubber wrote back a double-bit error");
      expect_fault_pins(0, 1, "DMEM double-bit error found by the scrubber");
      expect_pending(32'h1 << `RDN_IRQ_ERR_UNCORR, "DMEM double-bit error found by the scrubber");
      clear_errors();

      // left as it is: the window answers with an error, then repaired
      apb_access(1'b0, DMEM_WINDOW + 20'(addr), 32'h0, unused, err);
      check(err && unused == 0, "window read of a double-bit error was not answered with PSLVERR and zero");
      wait_cycles(32);
      dmem_flip(addr, first);
      dmem_flip(addr, second);
    end
    clear_errors();
    quiet_check("after DMEM error found by the scrubber");
  endtask

  // ===========================================================================
  // Scrubber correction racing DMA writes to the same word
  // ===========================================================================
  int unsigned race_trials;
  int unsigned race_events;
  int unsigned race_walk_first;

  task automatic race_scrub_dma(input int trials);
    for (int t = 0; t < trials; t++) begin
      int unsigned slot;
      logic [31:0] addr;
      logic [31:0] value;
      logic [31:0] count6;
      logic [31:0] count7;
      logic [15:0] valid;
      int          delay;
      longint      due;
      int unsigned frames_before;

      // right after a frame lands, the frame after the next one is aimed at
      frames_before = rx_dma_frames;
      while (rx_dma_frames == frames_before) @(posedge clk);
      slot  = (rx_next_slot + 1) % (DESCS * DESC_LEN);
      addr  = RX_BUF + slot / DESC_LEN * BUF_STRIDE + (slot % DESC_LEN) * WIDTH * 4;
      dmem_flip(addr, $urandom_range(71));
      apb_write(dmem_csr(`RDN_DMEM_REG_SCRUB_INTERVAL), 32'd0);
      apb_write(dmem_csr(`RDN_DMEM_REG_SCRUB_POS), 32'(addr[17:3]));

      // The walk is started at offsets from 18 cycles before the frame is
      // due at the endpoint to 3 after, one frame period after the previous
      // frame, so that its read and correction meet the DMA writes.
      while (ep_rx_valid !== 1'b1) @(posedge clk);
      due   = cycle + FRAME_CYCLES;
      delay = 3 * t - 18;
      while (cycle < due + delay) @(posedge clk);
      apb_write(dmem_csr(`RDN_DMEM_REG_SCRUB_CTRL), 32'h1);
      while (rx_dma_frames < frames_before + 3) @(posedge clk);
      apb_write(dmem_csr(`RDN_DMEM_REG_SCRUB_CTRL), 32'h0);
      wait_cycles(100);

      read_valid(valid);
      check((valid & ~((16'h1 << `RDN_ERR_DMEM_DMA) | (16'h1 << `RDN_ERR_DMEM_SCRUB))) == 0 && valid != 0,
            $sformatf("race trial %0d: logs %04h", t, valid));
      apb_read(err_reg(`RDN_ERR_DMEM_DMA, `RDN_ERR_LOG_STATUS), count6);
      apb_read(err_reg(`RDN_ERR_DMEM_SCRUB, `RDN_ERR_LOG_STATUS), count7);
      check(!count6[`RDN_ERR_LOG_UNCORR] && !count7[`RDN_ERR_LOG_UNCORR],
            $sformatf("race trial %0d: an uncorrectable event", t));
      race_events += count6[`RDN_ERR_LOG_COUNT_F] + count7[`RDN_ERR_LOG_COUNT_F];
      if (count7[`RDN_ERR_LOG_VALID]) race_walk_first++;
      clear_errors();

      // memory holds what the DMA wrote, and reads clean
      for (int s = 0; s < 2; s++) begin
        dmem_read(addr + 4 * s, value);
        check(value === rx_buffer_words[addr+4*s], $sformatf("race trial %0d: word %05h reads %08h, DMA wrote %08h",
                                                              t, addr + 4 * s, value, rx_buffer_words[addr+4*s]));
      end
      read_valid(valid);
      check(valid == 0, $sformatf("race trial %0d: the word still held an error (logs %04h)", t, valid));
      race_trials++;
      clear_errors();
    end
    apb_write(dmem_csr(`RDN_DMEM_REG_SCRUB_INTERVAL), 32'd1024);
    quiet_check("after the scrubber race");
  endtask

  // ===========================================================================
  // Frame faults on the slave port
  // ===========================================================================
  task automatic late_fsync();
    int unsigned taken;
    int unsigned frame;
    int          waited;
    logic [31:0] value;
    bit          seen;
    taken = u_codec.faults_taken;
    u_codec.late_fsync = 1;
    while (u_codec.faults_taken == taken) @(posedge clk);
    frame = u_codec.fault_frame;
    for (int f = 0; f < 3; f++) rx_drop[frame+f] = 1;
    waited = 0;
    while (rx_next <= frame + 3 && waited < 12 * FRAME_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(rx_next > frame + 3, $sformatf("RX frame %0d after a late FSYNC never delivered", frame + 3));
    wait_logs(16'h1 << `RDN_ERR_TDM0, 100, seen);
    expect_log(`RDN_ERR_TDM0, 0, `RDN_TDM_SYND_SYNC_ERR, 0, 0, 1, 1);
    expect_valid(16'h1 << `RDN_ERR_TDM0, "late FSYNC");
    expect_fault_pins(1, 0, "late FSYNC");
    read_and_clear(tdm_reg(RX_PORT, `RDN_TDM_SYNC_CNT), value);
    check(value == 1, $sformatf("SYNC_CNT %0d after one late FSYNC", value));
    read_and_clear(tdm_reg(RX_PORT, `RDN_TDM_STATUS), value);
    check(value[`RDN_TDM_EVENTS] == (8'h1 << (`RDN_TDM_ST_SYNC_ERR - 8)),
          $sformatf("STATUS %08h after a late FSYNC", value));
    clear_errors();
    quiet_check("after a late FSYNC");
  endtask

  // BCLK held for longer than TIMEOUT with no bit lost
  task automatic bclk_gap();
    int unsigned frame;
    int          waited;
    logic [31:0] value;
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_TIMEOUT), 32'd5000);
    while (!(u_codec.bit_count >= 40 && u_codec.bit_count < 60)) @(negedge clk);
    frame = u_codec.frames;
    u_codec.stop_bclk = 1;
    wait_cycles(16000);
    apb_read(tdm_reg(RX_PORT, `RDN_TDM_STATUS), value);
    check(value[`RDN_TDM_ST_SYNC_LOST] && value[`RDN_TDM_ST_CLK_LOST],
          $sformatf("STATUS %08h after BCLK stopped for 16000 cycles", value));
    expect_log(`RDN_ERR_TDM0, 0, `RDN_TDM_SYND_SYNC_LOST, 0, 0, 2, 2);
    expect_fault_pins(1, 0, "BCLK stopped");

    // whether the frame across the gap is kept is not specified
    rx_window(frame, frame + 3);
    u_codec.stop_bclk = 0;
    waited = 0;
    while (rx_next <= frame + 3 && waited < 12 * FRAME_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(rx_next > frame + 3, "RX frames never came back after BCLK returned");
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_TIMEOUT), 32'h10000);
    read_and_clear(tdm_reg(RX_PORT, `RDN_TDM_STATUS), value);
    read_and_clear(tdm_reg(RX_PORT, `RDN_TDM_SYNC_CNT), value);
    clear_errors();
    quiet_check("after BCLK returned");
  endtask

  // BCLK held while the codec's frame moves on by 40 bits: FSYNC comes early
  task automatic bclk_skip();
    int unsigned frame;
    int          waited;
    logic [31:0] value;
    bit          seen;
    while (!(u_codec.bit_count >= 40 && u_codec.bit_count < 60)) @(negedge clk);
    frame = u_codec.frames;
    u_codec.stop_bclk = 1;
    wait_cycles(600);
    u_codec.skip_bits(40);
    for (int f = 0; f < 3; f++) rx_drop[frame+f] = 1;
    u_codec.stop_bclk = 0;
    waited = 0;
    while (rx_next <= frame + 3 && waited < 12 * FRAME_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(rx_next > frame + 3, $sformatf("RX frame %0d after an early FSYNC never delivered", frame + 3));
    wait_logs(16'h1 << `RDN_ERR_TDM0, 100, seen);
    expect_log(`RDN_ERR_TDM0, 0, `RDN_TDM_SYND_SYNC_ERR, 0, 0, 1, 1);
    read_and_clear(tdm_reg(RX_PORT, `RDN_TDM_SYNC_CNT), value);
    check(value == 1, $sformatf("SYNC_CNT %0d after one early FSYNC", value));
    read_and_clear(tdm_reg(RX_PORT, `RDN_TDM_STATUS), value);
    clear_errors();
    quiet_check("after BCLK returned with bits missed");
  endtask

  // ===========================================================================
  // DMA overrun and underrun, then recovery
  // ===========================================================================
  task automatic starve_channels();
    logic [31:0] status;
    logic [31:0] pending;
    int unsigned dropped_before;
    int unsigned silent_before;
    int          waited;
    dropped_before = rx_dma_dropped;
    silent_before  = tx_silent;
    hold_rx = 1;
    hold_tx = 1;

    // every owned descriptor runs out, then frames are dropped and sent silent
    waited = 0;
    while ((rx_frames_seen < rx_dma_frames + rx_dma_dropped + 5 || tx_silent < silent_before + 4) &&
           waited < 40 * FRAME_CYCLES) begin
      @(posedge clk);
      waited++;
      if (held_rx.size() < DESCS || held_tx.size() < DESCS) waited = 0;
    end
    check(tx_silent >= silent_before + 4, "TX channel never sent substitute frames");
    apb_read(dma_reg(RX_CH, `RDN_DMA_CH_STATUS), status);
    check(status[`RDN_DMA_ST_STARVED] && status[`RDN_DMA_ST_SLIP],
          $sformatf("RX CH_STATUS %08h while starved", status));
    apb_read(dma_reg(TX_CH, `RDN_DMA_CH_STATUS), status);
    check(status[`RDN_DMA_ST_STARVED] && status[`RDN_DMA_ST_SLIP],
          $sformatf("TX CH_STATUS %08h while starved", status));
    apb_write(ctrl_reg(`RDN_CTRL_IRQ_PENDING), (32'h1 << RX_CH) | (32'h1 << TX_CH));
    wait_cycles(2 * FRAME_CYCLES);
    apb_read(ctrl_reg(`RDN_CTRL_IRQ_PENDING), pending);
    check(pending[RX_CH] && pending[TX_CH], $sformatf("IRQ_PENDING %08h: no interrupt per slipped frame",
                                                       pending));

    // descriptors back: both channels resume at a frame boundary
    hold_rx = 0;
    hold_tx = 0;
    release_held();
    waited = 0;
    while ((rx_completions < 1 || held_rx.size() != 0) && waited < 40 * FRAME_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(24 * FRAME_CYCLES);
    check(rx_dma_dropped > dropped_before, "RX channel never dropped a frame while starved");
    apb_write(dma_reg(RX_CH, `RDN_DMA_CH_STATUS), 32'hFFFF_FFFF);
    apb_write(dma_reg(TX_CH, `RDN_DMA_CH_STATUS), 32'hFFFF_FFFF);
    clear_errors();
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial if (on) begin
    logic [31:0] value;
    logic [31:0] unf;
    logic [31:0] rx_ch_subst;
    logic [31:0] tx_ch_subst;
    int          waited;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    watched_word = '1;
    fork
      begin
        // cycle watchdog
        wait (cycle > 3_000_000);
        fail("watchdog: test still running after 3,000,000 cycles");
        $finish;
      end
    join_none

    start_audio();
    waited = 0;
    while ((tx_frames_checked < 4 || rx_dma_frames < 4) && waited < 40 * FRAME_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(tx_frames_checked >= 4 && rx_dma_frames >= 4, "audio never flowed");
    wait_cycles(2 * FRAME_CYCLES);
    clear_errors();
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
    apb_write(tdm_reg(TX_PORT, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
    quiet_check("steady audio");

    // stored-bit faults, single and double, in every protected array
    for (int bits = 1; bits <= 2; bits++) begin
      $display("tb_system_faults: %0d-bit injections from cycle %0d", bits, cycle);
      inject_rx_fifo(bits);
      inject_tx_fifo(bits);
      inject_mover_rx(bits);
      inject_mover_tx(bits);
      inject_dmem_dma(bits);
      inject_dmem_dma(bits);
      inject_scrub(bits, 3 * bits);
      inject_scrub(bits, 3 * bits + 1);
    end
    inject_rx_fifo(1);
    inject_tx_fifo(2);

    // corner cases
    $display("tb_system_faults: scrubber race from cycle %0d", cycle);
    race_scrub_dma(8);
    $display("tb_system_faults: late FSYNC from cycle %0d", cycle);
    late_fsync();
    $display("tb_system_faults: BCLK held with bits missed from cycle %0d", cycle);
    bclk_skip();
    $display("tb_system_faults: BCLK held past TIMEOUT from cycle %0d", cycle);
    bclk_gap();
    $display("tb_system_faults: overrun and underrun from cycle %0d", cycle);
    starve_channels();

    // totals against the counters
    wait_cycles(4 * FRAME_CYCLES);
    apb_read(tdm_reg(TX_PORT, `RDN_TDM_UNF_CNT), unf);
    apb_read(dma_reg(RX_CH, `RDN_DMA_CH_SUBST), rx_ch_subst);
    apb_read(dma_reg(TX_CH, `RDN_DMA_CH_SUBST), tx_ch_subst);
    check(rx_dma_dropped == rx_subst_total && rx_ch_subst == rx_subst_total,
          $sformatf("RX frames dropped by the DMA %0d, descriptors report %0d, CH_SUBST %0d", rx_dma_dropped,
                    rx_subst_total, rx_ch_subst));
    check(tx_silent == tx_subst_total + unf && tx_ch_subst == tx_subst_total,
          $sformatf("silent TX frames %0d, descriptors report %0d substituted, CH_SUBST %0d, UNF_CNT %0d", tx_silent,
                    tx_subst_total, tx_ch_subst, unf));
    check(rx_drop.size() == 0 && rx_mute.size() == 0 && rx_dma_mute.size() == 0 && tx_mute.size() == 0, "a muted frame never came out");
    check(rx_samples_checked > 0 && tx_samples_checked > 0, "no sample was checked");
    check(u_sink.sync_errors == 0, $sformatf("%0d FSYNC off the frame grid on the TX port", u_sink.sync_errors));

    for (int a = 0; a < ARRAYS; a++) begin
      for (int c = 0; c < 2; c++) begin
        $display("tb_system_faults: %-22s %0d-bit: %0d injected, %0d logged, %0d corrected, %0d frames muted",
                 array_name[a], c + 1, injected[a][c], detected[a][c], recovered[a][c], muted[a][c]);
        check(injected[a][c] > 0 && detected[a][c] == injected[a][c],
              $sformatf("%s %0d-bit: %0d of %0d injections logged", array_name[a], c + 1, detected[a][c],
                        injected[a][c]));
      end
    end
    $display("tb_system_faults: scrubber race: %0d trials, %0d correctable events, %0d found by the walk, data kept",
             race_trials, race_events, race_walk_first);
    $display("tb_system_faults: RX: %0d frames at the endpoint, %0d samples checked, %0d muted, %0d dropped by resync",
             rx_frames_seen, rx_samples_checked, rx_frames_muted, rx_frames_dropped);
    $display("tb_system_faults: RX DMA: %0d frames written, %0d muted, %0d dropped (descriptors %0d, CH_SUBST %0d)",
             rx_dma_frames, rx_dma_muted, rx_dma_dropped, rx_subst_total, rx_ch_subst);
    $display("tb_system_faults: TX: %0d frames, %0d samples checked, %0d muted, %0d silent (descriptors %0d, CH_SUBST %0d, UNF %0d)",
             tx_frames_checked, tx_samples_checked, tx_muted, tx_silent, tx_subst_total, tx_ch_subst, unf);
    $display("tb_system_faults: %0d checks, %0d cycles", checks, cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end
