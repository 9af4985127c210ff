// =============================================================================
// tb_system_secded.svh : stored-sample errors corrected or muted at the top
// =============================================================================

// storage of a TDM frame FIFO (frame index and position) and of the DMA
// frame buffer (entry x 16 + position), each word a sample with its check
// bits above it
`define SECDED_RX_FIFO dut.g_tdm[RX_PORT].u_tdm.u_rx_fifo
`define SECDED_TX_FIFO dut.g_tdm[TX_PORT].u_tdm.u_tx_fifo
`define SECDED_BUFFER  dut.u_dma.u_mover.u_buf.buf_reg

  int seed;

  // ===========================================================================
  // Storage code and its events
  // ===========================================================================
  localparam int         CHECK_LSB    = 32;
  localparam int         CHECK_BITS   = 7;
  localparam logic [7:0] SYND_RX_CORR = 8'h03;
  localparam logic [7:0] SYND_TX_CORR = 8'h04;
  localparam logic [7:0] SYND_CORR    = 8'h04;

  // Each case is a list of flips: a sample position and a bit, where bits
  // 32 and up are check bits. Two flips in one sample are uncorrectable.
  typedef enum int {
    DATA_BIT,
    CHECK_BIT,
    TWO_SAMPLES,
    TWO_DATA_BITS,
    DATA_AND_CHECK
  } case_t;

  localparam int CASES = 5;

  string case_name[CASES] = '{"one data bit", "one check bit", "one bit in each of two samples",
                              "two data bits of one sample", "a data bit and a check bit of one sample"};

  function automatic bit uncorrectable(input case_t kind);
    return kind == TWO_DATA_BITS || kind == DATA_AND_CHECK;
  endfunction

  // positions and bits of the flips of one case
  function automatic void pick(input case_t kind, output int position[2], output int bit_index[2],
                               output int flips);
    int first;
    first = $urandom_range(31);
    position = '{0, 0};
    flips    = 2;
    case (kind)
      DATA_BIT: begin
        bit_index = '{first, 0};
        flips     = 1;
      end
      CHECK_BIT: begin
        bit_index = '{CHECK_LSB + $urandom_range(CHECK_BITS - 1), 0};
        flips     = 1;
      end
      TWO_SAMPLES: begin
        bit_index = '{first, $urandom_range(31)};
        position  = '{0, 1};
      end
      TWO_DATA_BITS: bit_index = '{first, (first + 1 + $urandom_range(30)) % 32};
      default: bit_index = '{first, CHECK_LSB + $urandom_range(CHECK_BITS - 1)};
    endcase
  endfunction

  // ===========================================================================
  // Results
  // ===========================================================================
  localparam int ARRAYS     = 4;
  localparam int A_RX_FIFO  = 0;
  localparam int A_TX_FIFO  = 1;
  localparam int A_BUF_RX   = 2;
  localparam int A_BUF_TX   = 3;

  string       array_name[ARRAYS] = '{"TDM RX FIFO", "TDM TX FIFO", "DMA buffer, RX", "DMA buffer, TX"};
  int unsigned injected[ARRAYS][CASES];
  int unsigned passed[ARRAYS][CASES];

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task automatic read_and_clear(input logic [19:0] addr, output logic [31:0] value);
    apb_read(addr, value);
    apb_write(addr, 32'hFFFF_FFFF);
  endtask

  task automatic expect_valid(input logic [15:0] mask, input string what);
    logic [15:0] valid;
    read_valid(valid);
    if (valid !== mask) dump_logs();
    check(valid === mask, $sformatf("%s: logs %04h valid, expected %04h", what, valid, mask));
  endtask

  task automatic expect_fault_pins(input bit corr, input bit uncorr, input string what);
    check(fault_correctable === corr && fault_uncorrectable === uncorr,
          $sformatf("%s: fault pins %b%b, expected %b%b", what, fault_correctable, fault_uncorrectable, corr,
                    uncorr));
  endtask

  task automatic expect_pending(input logic [31:0] set_mask, input logic [31:0] clear_mask, input string what);
    logic [31:0] value;
    apb_read(ctrl_reg(`RDN_CTRL_IRQ_PENDING), value);
    check((value & set_mask) === set_mask && (value & clear_mask) === 32'h0,
          $sformatf("%s: IRQ_PENDING %08h, expected %08h set and %08h clear", what, value, set_mask, clear_mask));
  endtask

  task automatic quiet_check(input string what);
    logic [15:0] valid;
    wait_cycles(2 * FRAME_CYCLES);
    read_valid(valid);
    if (valid != 0) dump_logs();
    check(valid == 0, $sformatf("%s: logs %04h valid in the quiet frames after it", what, valid));
    expect_fault_pins(0, 0, what);
  endtask

  // ===========================================================================
  // TDM RX FIFO: flips in the frame being written
  // ===========================================================================
  task automatic inject_rx_fifo(input case_t kind);
    int unsigned frame;
    logic [1:0]  index;
    int          position[2];
    int          bit_index[2];
    int          flips;
    bit          seen;
    bit          bad;
    logic [31:0] value;
    string       what;
    int unsigned failed_before;

    what = $sformatf("RX FIFO, %s", case_name[kind]);
    failed_before = fail_count;
    pick(kind, position, bit_index, flips);
    while (!(u_codec.bit_count >= 70 && u_codec.bit_count < 90)) @(negedge clk);
    frame = u_codec.frames;
    index = `SECDED_RX_FIFO.wr_bin_reg[1:0];
    for (int f = 0; f < flips; f++) begin
      `SECDED_RX_FIFO.store_reg[{index, 4'(position[f])}][bit_index[f]] =
          ~`SECDED_RX_FIFO.store_reg[{index, 4'(position[f])}][bit_index[f]];
    end
    bad = uncorrectable(kind);
    if (bad) rx_mute[frame] = 1;
    injected[A_RX_FIFO][kind]++;

    wait_logs(16'h1 << `RDN_ERR_TDM0, 6 * FRAME_CYCLES, seen);
    check(seen, $sformatf("%s: frame %0d never logged", what, frame));
    wait_cycles(FRAME_CYCLES);
    check(rx_next > frame, $sformatf("%s: frame %0d never delivered", what, frame));
    check(!rx_mute.exists(frame), $sformatf("%s: frame %0d not muted", what, frame));
    expect_log(`RDN_ERR_TDM0, bad, bad ? `RDN_TDM_SYND_RX_PAR : SYND_RX_CORR, 0, 0, 1, 1);
    expect_valid(16'h1 << `RDN_ERR_TDM0, what);
    expect_fault_pins(!bad, bad, what);
    if (bad) expect_pending((32'h1 << (`RDN_IRQ_TDM_LO + RX_PORT)) | (32'h1 << `RDN_IRQ_ERR_UNCORR), 0, what);
    else expect_pending(32'h1 << `RDN_IRQ_ERR_CORR, 32'h1 << (`RDN_IRQ_TDM_LO + RX_PORT), what);
    read_and_clear(tdm_reg(RX_PORT, `RDN_TDM_PAR_CNT), value);
    check(value == 1, $sformatf("%s: PAR_CNT %0d", what, value));
    read_and_clear(tdm_reg(RX_PORT, `RDN_TDM_STATUS), value);
    check(value[`RDN_TDM_EVENTS] == (bad ? 8'h1 << (`RDN_TDM_ST_RX_PAR - 8) : 8'h0),
          $sformatf("%s: STATUS %08h", what, value));
    clear_errors();
    quiet_check($sformatf("after %s", what));
    if (fail_count == failed_before) passed[A_RX_FIFO][kind]++;
  endtask

  // ===========================================================================
  // TDM TX FIFO: flips in the frame queued behind the one on the wire
  // ===========================================================================
  task automatic inject_tx_fifo(input case_t kind);
    logic [2:0]  write_ptr;
    logic [2:0]  read_ptr;
    logic [1:0]  index;
    logic [31:0] sample0;
    int unsigned serial;
    int unsigned checked;
    int          position[2];
    int          bit_index[2];
    int          flips;
    bit          found;
    bit          seen;
    bit          bad;
    logic [31:0] value;
    string       what;
    int unsigned failed_before;

    what = $sformatf("TX FIFO, %s", case_name[kind]);
    failed_before = fail_count;
    pick(kind, position, bit_index, flips);
    found = 0;
    while (!found) begin
      while (!(u_sink.bit_position >= 40 && u_sink.bit_position < 90)) @(negedge clk);
      write_ptr = `SECDED_TX_FIFO.wr_bin_reg;
      read_ptr  = `SECDED_TX_FIFO.rd_bin_reg;
      if (3'(write_ptr - read_ptr) >= 2) found = 1;
      else wait_cycles(FRAME_CYCLES);
    end
    index   = 2'(read_ptr + 1);
    sample0 = `SECDED_TX_FIFO.store_reg[{index, 4'd0}][31:0];
    found   = 0;
    foreach (tx_expected[i]) begin
      if (!found && tx_expected[i].samples[0] == sample0) begin
        serial = tx_expected[i].serial;
        found  = 1;
      end
    end
    check(found, $sformatf("%s: FIFO frame holds %08h, not a frame handed over", what, sample0));
    if (!found) return;
    for (int f = 0; f < flips; f++) begin
      `SECDED_TX_FIFO.store_reg[{index, 4'(position[f])}][bit_index[f]] =
          ~`SECDED_TX_FIFO.store_reg[{index, 4'(position[f])}][bit_index[f]];
    end
    bad = uncorrectable(kind);
    if (bad) tx_mute[serial] = 1;
    checked = tx_frames_checked;
    injected[A_TX_FIFO][kind]++;

    wait_logs(16'h1 << (`RDN_ERR_TDM0 + TX_PORT), 6 * FRAME_CYCLES, seen);
    check(seen, $sformatf("%s: frame %0d never logged", what, serial));
    wait_cycles(2 * FRAME_CYCLES);
    check(!tx_mute.exists(serial), $sformatf("%s: frame %0d never came out muted", what, serial));
    if (!bad) check(tx_frames_checked > checked + 1, $sformatf("%s: frame %0d not checked on the wire", what, serial));
    expect_log(`RDN_ERR_TDM0 + TX_PORT, bad, bad ? `RDN_TDM_SYND_TX_PAR : SYND_TX_CORR, 0, 0, 1, 1);
    expect_valid(16'h1 << (`RDN_ERR_TDM0 + TX_PORT), what);
    expect_fault_pins(!bad, bad, what);
    if (bad) expect_pending((32'h1 << (`RDN_IRQ_TDM_LO + TX_PORT)) | (32'h1 << `RDN_IRQ_ERR_UNCORR), 0, what);
    else expect_pending(32'h1 << `RDN_IRQ_ERR_CORR, 32'h1 << (`RDN_IRQ_TDM_LO + TX_PORT), what);
    read_and_clear(tdm_reg(TX_PORT, `RDN_TDM_PAR_CNT), value);
    check(value == 1, $sformatf("%s: PAR_CNT %0d", what, value));
    read_and_clear(tdm_reg(TX_PORT, `RDN_TDM_STATUS), value);
    check(value[`RDN_TDM_EVENTS] == (bad ? 8'h1 << (`RDN_TDM_ST_TX_PAR - 8) : 8'h0),
          $sformatf("%s: STATUS %08h", what, value));
    clear_errors();
    quiet_check($sformatf("after %s", what));
    if (fail_count == failed_before) passed[A_TX_FIFO][kind]++;
  endtask

  // ===========================================================================
  // DMA frame buffer: flips in an entry while it fills
  // ===========================================================================
  // The entry is found by the sample it holds, after a cycle in which a
  // source handed the DMA a sample or the data memory returned one.
  localparam int BUFFER_WORDS = `RDN_DMA_ENTRIES * 16;

  bit buffer_filling;

  always @(posedge clk) if (on) begin
    buffer_filling <= (ep_rx_valid === 1'b1 && ep_rx_ready === 1'b1) || dut.u_dma.dma_rsp_valid === 1'b1;
  end

  task automatic flip_buffer(input logic [31:0] samples[WIDTH], input case_t kind, output bit done);
    int entry;
    int waited;
    int position[2];
    int bit_index[2];
    int flips;
    pick(kind, position, bit_index, flips);
    entry  = -1;
    waited = 0;
    done   = 0;
    while (entry < 0 && waited < 40 * FRAME_CYCLES) begin
      @(negedge clk);
      waited++;
      if (!buffer_filling) continue;
      for (int i = 0; i + WIDTH <= BUFFER_WORDS; i++) begin
        if (i % 16 == 0 && `SECDED_BUFFER[i][31:0] == samples[0] &&
            `SECDED_BUFFER[i+WIDTH-1][31:0] != samples[WIDTH-1]) begin
          entry = i;
        end
      end
    end
    if (entry < 0) return;
    for (int f = 0; f < flips; f++) begin
      // a flip in sample 1 waits until that sample has landed
      waited = 0;
      while (position[f] != 0 && `SECDED_BUFFER[entry+position[f]][31:0] != samples[position[f]] && waited < 8) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= 8) return;
      `SECDED_BUFFER[entry+position[f]][bit_index[f]] = ~`SECDED_BUFFER[entry+position[f]][bit_index[f]];
    end
    done = 1;
  endtask

  // byte address of the buffer frame that holds frame, or all ones
  function automatic logic [31:0] stored_at(input int unsigned frame);
    for (int slot = 0; slot < DESCS * DESC_LEN; slot++) begin
      logic [31:0] addr;
      addr = RX_BUF + slot / DESC_LEN * BUF_STRIDE + (slot % DESC_LEN) * WIDTH * 4;
      if (rx_buffer_words.exists(addr) && rx_buffer_words[addr] == rx_sample(frame, 0)) return addr;
    end
    return 32'hFFFF_FFFF;
  endfunction

  task automatic inject_buffer_rx(input case_t kind);
    int unsigned frame;
    int unsigned stored_before;
    logic [31:0] samples[WIDTH];
    logic [31:0] status;
    logic [31:0] addr;
    bit          done;
    bit          seen;
    bit          bad;
    string       what;
    int unsigned failed_before;

    what = $sformatf("DMA buffer RX, %s", case_name[kind]);
    failed_before = fail_count;
    bad   = uncorrectable(kind);
    frame = u_codec.frames + 2;
    for (int s = 0; s < WIDTH; s++) samples[s] = rx_sample(frame, s);
    if (bad) rx_dma_mute[frame] = 1;
    rx_muted_slot_seen = 0;
    stored_before = rx_dma_frames;
    flip_buffer(samples, kind, done);
    check(done, $sformatf("%s: frame %0d never seen filling a buffer entry", what, frame));
    if (!done) return;
    injected[A_BUF_RX][kind]++;

    wait_logs(16'h1 << `RDN_ERR_DMA, 4 * FRAME_CYCLES, seen);
    check(seen, $sformatf("%s: frame %0d never logged", what, frame));
    wait_cycles(FRAME_CYCLES);
    if (bad) begin
      check(!rx_dma_mute.exists(frame) && rx_muted_slot_seen, $sformatf("%s: frame %0d never stored muted", what,
                                                                         frame));
      addr = RX_BUF + rx_muted_slot / DESC_LEN * BUF_STRIDE + (rx_muted_slot % DESC_LEN) * WIDTH * 4;
    end else begin
      check(!rx_muted_slot_seen, $sformatf("%s: corrected frame %0d stored muted", what, frame));
      addr = stored_at(frame);
      check(addr != 32'hFFFF_FFFF, $sformatf("%s: frame %0d not found in memory", what, frame));
    end
    expect_log(`RDN_ERR_DMA, bad, bad ? `RDN_DMA_SYND_DATA : SYND_CORR, 1, addr, 1, 1);
    expect_valid(16'h1 << `RDN_ERR_DMA, what);
    expect_fault_pins(!bad, bad, what);
    expect_pending(32'h1 << (bad ? `RDN_IRQ_ERR_UNCORR : `RDN_IRQ_ERR_CORR), 0, what);
    apb_read(dma_reg(RX_CH, `RDN_DMA_CH_STATUS), status);
    check(status[`RDN_DMA_ST_DATA_ERR] == bad, $sformatf("%s: CH_STATUS %08h", what, status));
    apb_write(dma_reg(RX_CH, `RDN_DMA_CH_STATUS), 32'hFFFF_FFFF);
    clear_errors();
    quiet_check($sformatf("after %s", what));
    if (fail_count == failed_before) passed[A_BUF_RX][kind]++;
  endtask

  task automatic inject_buffer_tx(input case_t kind);
    int unsigned serial;
    int unsigned checked;
    logic [31:0] status;
    bit          done;
    bit          seen;
    bit          bad;
    string       what;
    int unsigned failed_before;

    what = $sformatf("DMA buffer TX, %s", case_name[kind]);
    failed_before = fail_count;
    bad    = uncorrectable(kind);
    serial = tx_expected[8].serial;
    if (bad) tx_mute[serial] = 1;
    checked = tx_frames_checked;
    flip_buffer(tx_expected[8].samples, kind, done);
    check(done, $sformatf("%s: frame %0d never seen filling a buffer entry", what, serial));
    if (!done) return;
    injected[A_BUF_TX][kind]++;

    wait_logs(16'h1 << `RDN_ERR_DMA, 4 * FRAME_CYCLES, seen);
    check(seen, $sformatf("%s: frame %0d never logged", what, serial));
    wait_cycles(8 * FRAME_CYCLES);
    check(!tx_mute.exists(serial), $sformatf("%s: frame %0d never came out muted", what, serial));
    check(tx_frames_checked > checked + 8, $sformatf("%s: TX frames not checked after frame %0d", what, serial));
    expect_log(`RDN_ERR_DMA, bad, bad ? `RDN_DMA_SYND_DATA : SYND_CORR, 0, 0, 1, 1);
    expect_valid(16'h1 << `RDN_ERR_DMA, what);
    expect_fault_pins(!bad, bad, what);
    expect_pending(32'h1 << (bad ? `RDN_IRQ_ERR_UNCORR : `RDN_IRQ_ERR_CORR), 0, what);
    apb_read(dma_reg(TX_CH, `RDN_DMA_CH_STATUS), status);
    check(status[`RDN_DMA_ST_DATA_ERR] == bad, $sformatf("%s: CH_STATUS %08h", what, status));
    apb_write(dma_reg(TX_CH, `RDN_DMA_CH_STATUS), 32'hFFFF_FFFF);
    clear_errors();
    quiet_check($sformatf("after %s", what));
    if (fail_count == failed_before) passed[A_BUF_TX][kind]++;
  endtask

  // ===========================================================================
  // Two flips in the last sample of a frame after its judgement
  // ===========================================================================
  // RX: the sample leaves the port with bad parity, the DMA buffer marks it
  // and the frame reaches memory muted, logged by the DMA only.
  int unsigned late_injected[2];
  int unsigned late_passed[2];

  task automatic late_rx_fifo();
    int unsigned frame;
    logic [1:0]  index;
    int          first;
    int          second;
    bit          seen;
    string       what;
    int unsigned failed_before;

    what          = "RX FIFO, two bits of the last sample after the judgement";
    failed_before = fail_count;
    first         = $urandom_range(31);
    second        = (first + 1 + $urandom_range(30)) % 32;
    do @(posedge clk);
    while (!(ep_rx_valid === 1'b1 && ep_rx_ready === 1'b1 && ep_rx_data[15:8] == 8'd0));
    frame = rx_next + 32'(8'(ep_rx_data[23:16] - 8'(rx_next)));
    index = `SECDED_RX_FIFO.rd_bin_reg[1:0];
    @(negedge clk);
    `SECDED_RX_FIFO.store_reg[{index, 4'(WIDTH - 1)}][first] =
        ~`SECDED_RX_FIFO.store_reg[{index, 4'(WIDTH - 1)}][first];
    `SECDED_RX_FIFO.store_reg[{index, 4'(WIDTH - 1)}][second] =
        ~`SECDED_RX_FIFO.store_reg[{index, 4'(WIDTH - 1)}][second];
    rx_damaged[frame]  = 1;
    rx_dma_mute[frame] = 1;
    rx_muted_slot_seen = 0;
    late_injected[0]++;

    wait_logs(16'h1 << `RDN_ERR_DMA, 4 * FRAME_CYCLES, seen);
    check(seen, $sformatf("%s: frame %0d never logged", what, frame));
    wait_cycles(FRAME_CYCLES);
    check(!rx_dma_mute.exists(frame) && rx_muted_slot_seen, $sformatf("%s: frame %0d never stored muted", what,
                                                                       frame));
    expect_log(`RDN_ERR_DMA, 1, `RDN_DMA_SYND_DATA, 1,
               RX_BUF + rx_muted_slot / DESC_LEN * BUF_STRIDE + (rx_muted_slot % DESC_LEN) * WIDTH * 4, 1, 1);
    expect_valid(16'h1 << `RDN_ERR_DMA, what);
    expect_fault_pins(0, 1, what);
    apb_write(dma_reg(RX_CH, `RDN_DMA_CH_STATUS), 32'hFFFF_FFFF);
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_PAR_CNT), 32'hFFFF_FFFF);
    clear_errors();
    quiet_check($sformatf("after %s", what));
    if (fail_count == failed_before) late_passed[0]++;
  endtask

  // TX: the serial side sends the sample and the rest of the frame as zeros
  // and reports TX_PAR.
  task automatic late_tx_fifo();
    logic [1:0]  index;
    int          first;
    int          second;
    int unsigned partial_before;
    bit          seen;
    logic [31:0] value;
    string       what;
    int unsigned failed_before;

    what           = "TX FIFO, two bits of the last sample after the judgement";
    failed_before  = fail_count;
    first          = $urandom_range(31);
    second         = (first + 1 + $urandom_range(30)) % 32;
    partial_before = tx_partial;
    while (!(u_sink.bit_position >= 40 && u_sink.bit_position < 60)) @(negedge clk);
    index = `SECDED_TX_FIFO.rd_bin_reg[1:0];
    `SECDED_TX_FIFO.store_reg[{index, 4'(WIDTH - 1)}][first] =
        ~`SECDED_TX_FIFO.store_reg[{index, 4'(WIDTH - 1)}][first];
    `SECDED_TX_FIFO.store_reg[{index, 4'(WIDTH - 1)}][second] =
        ~`SECDED_TX_FIFO.store_reg[{index, 4'(WIDTH - 1)}][second];
    tx_partial_ok = 1;
    late_injected[1]++;

    wait_logs(16'h1 << (`RDN_ERR_TDM0 + TX_PORT), 4 * FRAME_CYCLES, seen);
    check(seen, $sformatf("%s: never logged", what));
    wait_cycles(2 * FRAME_CYCLES);
    check(tx_partial == partial_before + 1, $sformatf("%s: frame not sent with its last sample as zero", what));
    tx_partial_ok = 0;
    expect_log(`RDN_ERR_TDM0 + TX_PORT, 1, `RDN_TDM_SYND_TX_PAR, 0, 0, 1, 1);
    expect_valid(16'h1 << (`RDN_ERR_TDM0 + TX_PORT), what);
    expect_fault_pins(0, 1, what);
    read_and_clear(tdm_reg(TX_PORT, `RDN_TDM_STATUS), value);
    check(value[`RDN_TDM_ST_TX_PAR], $sformatf("%s: STATUS %08h", what, value));
    apb_write(tdm_reg(TX_PORT, `RDN_TDM_PAR_CNT), 32'hFFFF_FFFF);
    clear_errors();
    quiet_check($sformatf("after %s", what));
    if (fail_count == failed_before) late_passed[1]++;
  endtask

  // ===========================================================================
  // One flip in the last sample of a frame after its judgement
  // ===========================================================================
  // The frame was judged clean, so the flipped sample is corrected as it is
  // read and the frame is logged once as corrected when it is released.
  localparam int LATE_SINGLE = 4;

  string       late_single_name[LATE_SINGLE] = '{"RX FIFO", "TX FIFO", "DMA buffer, RX", "DMA buffer, TX"};
  int unsigned late_single_injected[LATE_SINGLE];
  int unsigned late_single_passed[LATE_SINGLE];

  wire        ep_tx_offer = dut.u_dma.m_ep_valid[TX_PORT];
  wire [31:0] ep_tx_data  = dut.u_dma.m_ep_data[32*TX_PORT+:32];
  logic       ep_tx_offer_q;

  always @(posedge clk) if (on) ep_tx_offer_q <= ep_tx_offer;

  function automatic int late_bit();
    return $urandom_range(CHECK_LSB + CHECK_BITS - 1);
  endfunction

  // entry of the mover holding a frame, by its first and last samples
  function automatic int buffer_entry(input logic [31:0] first, input logic [31:0] last);
    for (int i = 0; i + WIDTH <= BUFFER_WORDS; i += 16) begin
      if (`SECDED_BUFFER[i][31:0] == first && `SECDED_BUFFER[i+WIDTH-1][31:0] == last) return i;
    end
    return -1;
  endfunction

  task automatic late_single_check(input int source, input logic [7:0] synd, input bit check_addr,
                                   input logic [31:0] addr, input string what);
    bit seen;
    wait_logs(16'h1 << source, 4 * FRAME_CYCLES, seen);
    check(seen, $sformatf("%s: never logged", what));
    wait_cycles(2 * FRAME_CYCLES);
    expect_log(source, 0, synd, check_addr, addr, 1, 1);
    expect_valid(16'h1 << source, what);
    expect_fault_pins(1, 0, what);
    expect_pending(32'h1 << `RDN_IRQ_ERR_CORR, 32'h1 << `RDN_IRQ_ERR_UNCORR, what);
  endtask

  task automatic late_single_rx_fifo();
    int unsigned frame;
    int unsigned delivered;
    logic [1:0]  index;
    int          bit_index;
    logic [31:0] value;
    string       what;
    int unsigned failed_before;

    what          = "RX FIFO, one bit of the last sample after the judgement";
    failed_before = fail_count;
    bit_index     = late_bit();
    do @(posedge clk);
    while (!(ep_rx_valid === 1'b1 && ep_rx_ready === 1'b1 && ep_rx_data[15:8] == 8'd0));
    frame = rx_next + 32'(8'(ep_rx_data[23:16] - 8'(rx_next)));
    index = `SECDED_RX_FIFO.rd_bin_reg[1:0];
    delivered = rx_samples_checked;
    rx_muted_slot_seen = 0;
    @(negedge clk);
    `SECDED_RX_FIFO.store_reg[{index, 4'(WIDTH - 1)}][bit_index] =
        ~`SECDED_RX_FIFO.store_reg[{index, 4'(WIDTH - 1)}][bit_index];
    late_single_injected[0]++;

    late_single_check(`RDN_ERR_TDM0 + RX_PORT, SYND_RX_CORR, 0, 0, what);
    check(rx_next > frame && rx_samples_checked > delivered + WIDTH,
          $sformatf("%s: frame %0d not delivered whole", what, frame));
    check(!rx_muted_slot_seen, $sformatf("%s: frame %0d stored muted", what, frame));
    read_and_clear(tdm_reg(RX_PORT, `RDN_TDM_PAR_CNT), value);
    check(value == 1, $sformatf("%s: PAR_CNT %0d", what, value));
    read_and_clear(tdm_reg(RX_PORT, `RDN_TDM_STATUS), value);
    check(value[`RDN_TDM_EVENTS] == 8'h0, $sformatf("%s: STATUS %08h", what, value));
    clear_errors();
    quiet_check($sformatf("after %s", what));
    if (fail_count == failed_before) late_single_passed[0]++;
  endtask

  task automatic late_single_tx_fifo();
    logic [1:0]  index;
    int          bit_index;
    int unsigned checked;
    int unsigned silent;
    logic [31:0] value;
    string       what;
    int unsigned failed_before;

    what          = "TX FIFO, one bit of the last sample after the judgement";
    failed_before = fail_count;
    bit_index     = late_bit();
    checked       = tx_frames_checked;
    silent        = tx_silent + tx_muted + tx_partial;
    while (!(u_sink.bit_position >= 40 && u_sink.bit_position < 60)) @(negedge clk);
    index = `SECDED_TX_FIFO.rd_bin_reg[1:0];
    `SECDED_TX_FIFO.store_reg[{index, 4'(WIDTH - 1)}][bit_index] =
        ~`SECDED_TX_FIFO.store_reg[{index, 4'(WIDTH - 1)}][bit_index];
    late_single_injected[1]++;

    late_single_check(`RDN_ERR_TDM0 + TX_PORT, SYND_TX_CORR, 0, 0, what);
    check(tx_frames_checked > checked + 1, $sformatf("%s: frames not checked on the wire", what));
    check(tx_silent + tx_muted + tx_partial == silent, $sformatf("%s: a frame left silent or cut", what));
    read_and_clear(tdm_reg(TX_PORT, `RDN_TDM_PAR_CNT), value);
    check(value == 1, $sformatf("%s: PAR_CNT %0d", what, value));
    read_and_clear(tdm_reg(TX_PORT, `RDN_TDM_STATUS), value);
    check(value[`RDN_TDM_EVENTS] == 8'h0, $sformatf("%s: STATUS %08h", what, value));
    clear_errors();
    quiet_check($sformatf("after %s", what));
    if (fail_count == failed_before) late_single_passed[1]++;
  endtask

  // RX: flipped once the first sample of the frame is written to DMEM
  task automatic late_single_buffer_rx();
    logic [31:0] addr;
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] last;
    int unsigned stored;
    int          entry;
    int          bit_index;
    string       what;
    int unsigned failed_before;

    what          = "DMA buffer RX, one bit of the last sample after the judgement";
    failed_before = fail_count;
    bit_index     = late_bit();
    entry         = -1;
    while (entry < 0) begin
      @(posedge clk);
      if (!(dma_req_valid === 1'b1 && dma_req_ready === 1'b1 && dma_req_write === 1'b1)) continue;
      for (int half = 0; half < 2; half++) begin
        if (dma_req_mask[4*half+:4] == 0) continue;
        addr  = {14'h0, dma_req_addr, 3'b000} + 4 * half;
        value = dma_req_wdata[32*half+:32];
        if (addr < RX_BUF || addr >= RX_BUF + DESCS * BUF_STRIDE || ((addr - RX_BUF) % (4 * WIDTH)) != 0) continue;
        // sample 0 of a frame, and the last sample of the same frame
        last = rx_sample(0, WIDTH - 1);
        last[31:16] = value[31:16];
        if (value[15:8] == 8'd0 && value[7:0] == last[7:0]) entry = buffer_entry(value, last);
      end
    end
    stored = rx_dma_frames;
    @(negedge clk);
    `SECDED_BUFFER[entry+WIDTH-1][bit_index] = ~`SECDED_BUFFER[entry+WIDTH-1][bit_index];
    rx_muted_slot_seen = 0;
    late_single_injected[2]++;

    late_single_check(`RDN_ERR_DMA, SYND_CORR, 1, addr, what);
    check(rx_dma_frames > stored && !rx_muted_slot_seen, $sformatf("%s: frame at %08h not stored whole", what, addr));
    apb_read(dma_reg(RX_CH, `RDN_DMA_CH_STATUS), status);
    check(!status[`RDN_DMA_ST_DATA_ERR], $sformatf("%s: CH_STATUS %08h", what, status));
    apb_write(dma_reg(RX_CH, `RDN_DMA_CH_STATUS), 32'hFFFF_FFFF);
    clear_errors();
    quiet_check($sformatf("after %s", what));
    if (fail_count == failed_before) late_single_passed[2]++;
  endtask

  // TX: flipped in the cycle the first sample of the frame is offered
  task automatic late_single_buffer_tx();
    logic [31:0] status;
    logic [31:0] first;
    int unsigned checked;
    int unsigned silent;
    int          entry;
    int          bit_index;
    string       what;
    int unsigned failed_before;

    what          = "DMA buffer TX, one bit of the last sample after the judgement";
    failed_before = fail_count;
    bit_index     = late_bit();
    entry         = -1;
    while (entry < 0) begin
      @(posedge clk);
      if (!(ep_tx_offer === 1'b1 && ep_tx_offer_q !== 1'b1)) continue;
      first = ep_tx_data;
      foreach (tx_expected[i]) begin
        if (entry < 0 && tx_expected[i].samples[0] == first)
          entry = buffer_entry(first, tx_expected[i].samples[WIDTH-1]);
      end
    end
    checked = tx_frames_checked;
    silent  = tx_silent + tx_muted + tx_partial;
    @(negedge clk);
    `SECDED_BUFFER[entry+WIDTH-1][bit_index] = ~`SECDED_BUFFER[entry+WIDTH-1][bit_index];
    late_single_injected[3]++;

    late_single_check(`RDN_ERR_DMA, SYND_CORR, 0, 0, what);
    check(tx_frames_checked > checked + 1, $sformatf("%s: frames not checked on the wire", what));
    check(tx_silent + tx_muted + tx_partial == silent, $sformatf("%s: a frame left silent or cut", what));
    apb_read(dma_reg(TX_CH, `RDN_DMA_CH_STATUS), status);
    check(!status[`RDN_DMA_ST_DATA_ERR], $sformatf("%s: CH_STATUS %08h", what, status));
    apb_write(dma_reg(TX_CH, `RDN_DMA_CH_STATUS), 32'hFFFF_FFFF);
    clear_errors();
    quiet_check($sformatf("after %s", what));
    if (fail_count == failed_before) late_single_passed[3]++;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial if (on) begin
    int waited;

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

    // every case twice, on other bits
    for (int round = 0; round < 2; round++) begin
      for (int k = 0; k < CASES; k++) begin
        $display("tb_system_secded: %s from cycle %0d", case_name[k], cycle);
        inject_rx_fifo(case_t'(k));
        inject_tx_fifo(case_t'(k));
        inject_buffer_rx(case_t'(k));
        inject_buffer_tx(case_t'(k));
      end
    end

    // flips after the judgement
    for (int round = 0; round < 2; round++) begin
      $display("tb_system_secded: flips after the judgement from cycle %0d", cycle);
      late_rx_fifo();
      late_tx_fifo();
    end
    for (int round = 0; round < 2; round++) begin
      $display("tb_system_secded: single flips after the judgement from cycle %0d", cycle);
      late_single_rx_fifo();
      late_single_tx_fifo();
      late_single_buffer_rx();
      late_single_buffer_tx();
    end

    check(rx_mute.size() == 0 && rx_dma_mute.size() == 0 && tx_mute.size() == 0, "a muted frame never came out");
    check(rx_samples_checked > 0 && tx_samples_checked > 0, "no sample was checked");
    for (int a = 0; a < ARRAYS; a++) begin
      for (int k = 0; k < CASES; k++) begin
        $display("tb_system_secded: %s, %s: %0d injected, %0d as specified", array_name[a], case_name[k],
                 injected[a][k], passed[a][k]);
        check(injected[a][k] == 2, $sformatf("%s, %s: injected %0d times of 2", array_name[a], case_name[k],
                                             injected[a][k]));
      end
    end
    $display("tb_system_secded: after the judgement: RX FIFO %0d injected, %0d as specified; TX FIFO %0d, %0d",
             late_injected[0], late_passed[0], late_injected[1], late_passed[1]);
    for (int k = 0; k < LATE_SINGLE; k++) begin
      $display("tb_system_secded: one bit after the judgement, %s: %0d injected, %0d as specified",
               late_single_name[k], late_single_injected[k], late_single_passed[k]);
      check(late_single_injected[k] == 2, $sformatf("one bit after the judgement, %s: injected %0d times of 2",
                                                    late_single_name[k], late_single_injected[k]));
    end
    $display("tb_system_secded: RX: %0d frames at the endpoint, %0d samples checked; TX: %0d frames, %0d samples checked",
             rx_frames_seen, rx_samples_checked, tx_frames_checked, tx_samples_checked);
    $display("tb_system_secded: %0d checks, %0d cycles", checks, cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end
