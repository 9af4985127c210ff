// =============================================================================
// tb_tdm_port.sv : TDM port testbench against a codec model
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_tdm_regs.vh"

module tb_tdm_port;

  localparam int CLK_HALF = 1389;
  localparam int MCLK_HALF = 10173;
  localparam int WATCHDOG_CYCLES = 40_000_000;
  localparam logic [19:0] WIN = 20'h04000;

  // ===========================================================================
  // Clocks, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic mclk = 1'b0;
  logic rst_n = 1'b0;
  logic mclk_rst_n = 1'b0;

  always #(CLK_HALF) clk = !clk;
  always #(MCLK_HALF) mclk = !mclk;

  logic        rb_req = 1'b0;
  logic        rb_write = 1'b0;
  logic [19:0] rb_addr = '0;
  logic [31:0] rb_wdata = '0;
  logic [ 3:0] rb_wstrb = '0;
  logic        rb_ack;
  logic [31:0] rb_rdata;
  logic        rb_err;

  logic        m_rx_valid;
  logic        m_rx_ready = 1'b0;
  logic [31:0] m_rx_data;
  logic        m_rx_par;
  logic        m_rx_last;
  logic        s_tx_valid = 1'b0;
  logic        s_tx_ready;
  logic        s_tx_closed;
  logic [31:0] s_tx_data = '0;
  logic        s_tx_par = 1'b0;
  logic        s_tx_last = 1'b0;

  logic        frame_event;
  logic [31:0] frame_time;
  logic        err_valid;
  logic        err_uncorr;
  logic [ 7:0] err_synd;
  logic [31:0] err_addr;
  logic        irq;

  logic tdm_bclk_i = 1'b0;
  logic tdm_bclk_o;
  logic tdm_bclk_oe;
  logic tdm_fsync_i = 1'b0;
  logic tdm_fsync_o;
  logic tdm_fsync_oe;
  logic tdm_sdin = 1'b0;
  logic tdm_sdout;
  logic tdm_sdout_oe;

  rdn_tdm_port #(
      .WINDOW(4'h4)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .mclk           (mclk),
      .mclk_rst_n     (mclk_rst_n),
      .rb_req         (rb_req),
      .rb_write       (rb_write),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_wstrb       (rb_wstrb),
      .rb_ack         (rb_ack),
      .rb_rdata       (rb_rdata),
      .rb_err         (rb_err),
      .m_rx_valid     (m_rx_valid),
      .m_rx_ready     (m_rx_ready),
      .m_rx_data      (m_rx_data),
      .m_rx_par       (m_rx_par),
      .m_rx_last      (m_rx_last),
      .s_tx_valid     (s_tx_valid),
      .s_tx_ready     (s_tx_ready),
      .s_tx_closed    (s_tx_closed),
      .s_tx_data      (s_tx_data),
      .s_tx_par       (s_tx_par),
      .s_tx_last      (s_tx_last),
      .tdm_frame_event(frame_event),
      .tdm_frame_time (frame_time),
      .err_valid      (err_valid),
      .err_uncorr     (err_uncorr),
      .err_synd       (err_synd),
      .err_addr       (err_addr),
      .irq            (irq),
      .tdm_bclk_i     (tdm_bclk_i),
      .tdm_bclk_o     (tdm_bclk_o),
      .tdm_bclk_oe    (tdm_bclk_oe),
      .tdm_fsync_i    (tdm_fsync_i),
      .tdm_fsync_o    (tdm_fsync_o),
      .tdm_fsync_oe   (tdm_fsync_oe),
      .tdm_sdin       (tdm_sdin),
      .tdm_sdout      (tdm_sdout),
      .tdm_sdout_oe   (tdm_sdout_oe)
  );

  // ===========================================================================
  // Seed, watchdog and failure count
  // ===========================================================================
  int unsigned seed = 1;
  int errors = 0;
  longint cycles = 0;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      begin errors++; $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES); end
      $finish;
    end
  end

  function automatic int rnd(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // ===========================================================================
  // Register bus
  // ===========================================================================
  // One process drives every access for all callers, because Verilator
  // copies a task into each place that calls it. The caller still waits on
  // every clock edge of its access itself. It then wakes on each edge in the
  // same order among the other processes as before, which keeps the
  // $urandom draws, and so the stimulus of each seed, unchanged.
  int unsigned reg_started;
  int unsigned reg_finished;
  bit          reg_op_write;
  logic [11:0] reg_op_offset;
  logic [31:0] reg_op_wdata;

  task automatic reg_access(input bit write, input logic [11:0] offset, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int unsigned ticket;
    @(posedge clk);
    reg_op_write  = write;
    reg_op_offset = offset;
    reg_op_wdata  = wdata;
    ticket        = reg_started + 1;
    reg_started   = ticket;
    do @(posedge clk); while (reg_finished != ticket);
    rdata = rb_rdata;
    err   = rb_err;
  endtask

  task automatic reg_write(input logic [11:0] offset, input logic [31:0] wdata,
                           input bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit err;
    reg_access(1'b1, offset, wdata, rdata, err);
    if (err !== expect_err) begin errors++; $error("write 0x%03h: rb_err %0b, expected %0b", offset, err, expect_err); end
  endtask

  task automatic reg_read(input logic [11:0] offset, output logic [31:0] rdata,
                          input bit expect_err = 1'b0);
    bit err;
    reg_access(1'b0, offset, 32'd0, rdata, err);
    if (err !== expect_err) begin errors++; $error("read 0x%03h: rb_err %0b, expected %0b", offset, err, expect_err); end
  endtask

  // ===========================================================================
  // Configuration of the current run
  // ===========================================================================
  bit c_master, c_i2s, c_delay, c_fs_slot, c_fs_low, c_fall;
  int c_slots, c_width, c_rx_ch, c_tx_ch, c_div;
  bit [15:0] c_rx_en, c_tx_en;
  int c_rx_map[16], c_tx_map[16];
  int c_half;
  int c_jitter;

  // effective frame after the I2S preset
  int e_slots, e_delay, e_fs_slot, e_fs_low;

  function automatic void effective();
    e_slots   = c_i2s ? 2 : c_slots;
    e_delay   = c_i2s ? 1 : int'(c_delay);
    e_fs_slot = c_i2s ? 1 : int'(c_fs_slot);
    e_fs_low  = c_i2s ? 1 : int'(c_fs_low);
  endfunction

  function automatic int frame_bits();
    return e_slots * c_width;
  endfunction

  function automatic logic [31:0] width_mask();
    return c_width == 16 ? 32'hFFFF_0000 : (c_width == 24 ? 32'hFFFF_FF00 : 32'hFFFF_FFFF);
  endfunction

  function automatic void shuffle_map(ref int map[16], input int count);
    int order[16];
    for (int i = 0; i < 16; i++) order[i] = i % count;
    for (int i = 15; i > 0; i--) begin
      int j = rnd(0, i);
      int t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    for (int i = 0; i < 16; i++) map[i] = order[i];
  endfunction

  // Every active slot gets its own position, and positions are below the
  // channel count, so each mapped position has exactly one slot.
  task automatic random_maps();
    int perm[16];
    int used;
    c_rx_en = '0;
    c_tx_en = '0;
    for (int i = 0; i < 16; i++) perm[i] = i;
    for (int i = 15; i > 0; i--) begin
      int j = rnd(0, i);
      int t = perm[i];
      perm[i] = perm[j];
      perm[j] = t;
    end
    used = 0;
    for (int s = 0; s < e_slots; s++) begin
      c_rx_map[s] = perm[s];
      c_rx_en[s]  = (s == 0) || (rnd(0, 3) != 0);
    end
    for (int s = e_slots; s < 16; s++) c_rx_map[s] = perm[s];
    c_rx_ch = 0;
    for (int s = 0; s < e_slots; s++) if (c_rx_en[s] && c_rx_map[s] + 1 > c_rx_ch) c_rx_ch = c_rx_map[s] + 1;
    if (rnd(0, 3) == 0 && c_rx_ch < 16) c_rx_ch = c_rx_ch + 1;
    shuffle_map(c_tx_map, 16);
    for (int s = 0; s < e_slots; s++) c_tx_en[s] = (s == e_slots - 1) || (rnd(0, 3) != 0);
    c_tx_ch = 0;
    for (int s = 0; s < e_slots; s++) if (c_tx_en[s] && c_tx_map[s] + 1 > c_tx_ch) c_tx_ch = c_tx_map[s] + 1;
    used = used + 1;
  endtask

  function automatic logic [31:0] cfg_word();
    logic [31:0] w = '0;
    w[`RDN_TDM_CFG_MASTER]    = c_master;
    w[`RDN_TDM_CFG_I2S]       = c_i2s;
    w[`RDN_TDM_CFG_FS_DELAY]  = c_delay;
    w[`RDN_TDM_CFG_FS_SLOT]   = c_fs_slot;
    w[`RDN_TDM_CFG_FS_LOW]    = c_fs_low;
    w[`RDN_TDM_CFG_BCLK_FALL] = c_fall;
    w[`RDN_TDM_CFG_SLOTS]     = 4'(c_slots - 1);
    w[`RDN_TDM_CFG_SLOT_W]    = c_width == 16 ? `RDN_TDM_SLOT_W16 :
                                (c_width == 24 ? `RDN_TDM_SLOT_W24 : `RDN_TDM_SLOT_W32);
    w[`RDN_TDM_CFG_RX_CH]     = 4'(c_rx_ch - 1);
    w[`RDN_TDM_CFG_TX_CH]     = 4'(c_tx_ch - 1);
    return w;
  endfunction

  function automatic logic [31:0] map_word(int map[16], int half);
    logic [31:0] w = '0;
    for (int i = 0; i < 8; i++) w[i*4+:4] = 4'(map[half*8+i]);
    return w;
  endfunction

  // ===========================================================================
  // Shared scoreboard state
  // ===========================================================================
  int port_epoch = 0;
  int codec_fid = 0;
  logic [31:0] rx_sent[256][16];
  int rx_skip[int];
  int rx_expect = -1;
  int rx_frames = 0;
  int rx_gaps = 0;
  bit rx_gap_ok = 1'b0;
  int rx_mute_pending = 0;
  int rx_muted = 0;

  logic [31:0] tx_sent[256][16];
  int tx_gid = 0;
  int tx_expect = -1;
  int tx_frames = 0;
  int tx_silent = 0;
  bit tx_silent_ok = 1'b0;
  int tx_mute_pending = 0;
  // samples that become uncorrectable after their frame was judged: an RX
  // sample that leaves with bad parity, a TX frame cut to zeros from a slot on
  int rx_late_pending = 0;
  int rx_late_seen = 0;
  int rx_late_pos = -1;
  int tx_late_pending = 0;
  int tx_late_seen = 0;
  // the next TX frame carries a sample with bad parity at position 0
  bit tx_bad_par_next = 1'b0;
  int tx_bad_par_gid = -1;
  bit tx_hold = 1'b0;
  bit tx_keep_offer = 1'b0;
  bit tx_drop_on_close = 1'b0;
  int tx_closed_drops = 0;
  bit tx_cut_arm = 1'b0;
  bit tx_cut_paused = 1'b0;
  int tx_src_frames = 0;
  bit tx_inject_bad = 1'b0;
  int tx_gap_ok = 0;
  bit tx_check_on = 1'b0;
  bit tx_unchecked[int];

  int rx_ready_pct = 70;
  int tx_valid_pct = 70;

  // ===========================================================================
  // RX stream sink
  // ===========================================================================
  logic [31:0] rx_frame[16];
  int rx_pos = 0;
  int rx_epoch_seen = 0;

  always @(posedge clk) begin
    m_rx_ready <= (rnd(1, 100) <= rx_ready_pct);
  end

  function automatic int rx_slot_for(int pos);
    for (int s = 0; s < e_slots; s++) if (c_rx_en[s] && c_rx_map[s] == pos) return s;
    return -1;
  endfunction

  function automatic logic [2:0] gray_to_bin(logic [2:0] gray);
    return {gray[2], gray[2] ^ gray[1], gray[2] ^ gray[1] ^ gray[0]};
  endfunction

  function automatic int resolve_id(int id8, int newest);
    int base = newest - ((newest - id8) & 255);
    return base;
  endfunction

  task automatic rx_check_frame();
    int first = -1;
    bit all_zero = 1'b1;
    int fid;
    for (int p = 0; p < c_rx_ch; p++) begin
      if (rx_frame[p] != 0) all_zero = 1'b0;
      if (first < 0 && rx_slot_for(p) >= 0) first = p;
    end
    rx_frames++;

    if (all_zero) begin
      if (rx_mute_pending > 0) begin
        rx_mute_pending--;
        rx_muted++;
        if (rx_expect >= 0) rx_expect++;
      end else begin
        begin errors++; $error("RX frame of zeros with no parity error pending"); end
      end
      return;
    end

    fid = resolve_id(int'(rx_frame[first][31:24]), codec_fid);
    for (int p = 0; p < c_rx_ch; p++) begin
      int s = rx_slot_for(p);
      logic [31:0] expected = (s >= 0) ? (rx_sent[fid%256][s] & width_mask()) : 32'd0;
      if (p == rx_late_pos) continue;
      if (rx_frame[p] !== expected)
        begin errors++; $error("RX frame %0d position %0d: 0x%08h, expected 0x%08h", fid, p, rx_frame[p], expected); end
    end

    if (rx_expect >= 0) begin
      while (rx_skip.exists(rx_expect)) rx_expect = rx_skip[rx_expect];
      if (fid != rx_expect) begin
        if (fid > rx_expect && rx_gap_ok) begin
          rx_gaps += fid - rx_expect;
        end else begin
          begin errors++; $error("RX frame %0d arrived, expected %0d", fid, rx_expect); end
        end
      end
    end
    rx_expect = fid + 1;
    rx_late_pos = -1;
  endtask

  always @(posedge clk) begin
    if (port_epoch != rx_epoch_seen) begin
      rx_epoch_seen = port_epoch;
      rx_pos = 0;
    end
    if (m_rx_valid && m_rx_ready) begin
      if (^{m_rx_par, m_rx_data} !== 1'b0) begin
        if (rx_late_pending > 0) begin
          rx_late_pending--;
          rx_late_seen++;
          rx_late_pos = rx_pos;
        end else begin
          errors++;
          $error("RX sample parity wrong");
        end
      end
      if (rx_pos < 16) rx_frame[rx_pos] = m_rx_data;
      if (m_rx_last !== (rx_pos == c_rx_ch - 1)) begin errors++; $error("RX last flag at position %0d", rx_pos); end
      rx_pos++;
      if (m_rx_last) begin
        rx_check_frame();
        rx_pos = 0;
      end
    end
  end

  // ===========================================================================
  // TX stream source
  // ===========================================================================
  initial begin
    int pos;
    int epoch;
    logic [31:0] word;
    pos = 0;
    epoch = 0;
    forever begin
      @(posedge clk);
      // a source that keeps its offer through a port reset, or one that drops
      // the rest of its frame when the sink closes, as the DMA does
      if (tx_keep_offer) epoch = port_epoch;
      if (tx_drop_on_close && s_tx_closed) begin
        if (s_tx_valid || pos != 0) begin
          tx_closed_drops++;
          tx_gid++;
        end
        pos = 0;
        s_tx_valid <= 1'b0;
      end else if (epoch != port_epoch) begin
        epoch = port_epoch;
        if (pos != 0) tx_gid++;
        pos = 0;
        s_tx_valid <= 1'b0;
      end else if (s_tx_valid && s_tx_ready) begin
        s_tx_valid <= 1'b0;
        if (pos == c_tx_ch - 1 || s_tx_last) begin
          pos = 0;
          tx_gid++;
          tx_src_frames++;
        end else begin
          pos++;
          if (tx_cut_arm) begin
            tx_cut_arm = 1'b0;
            tx_cut_paused = 1'b1;
          end
        end
      end
      if (!(s_tx_valid && !s_tx_ready) && epoch == port_epoch && !tx_hold && !tx_cut_paused &&
          !(tx_drop_on_close && s_tx_closed) && c_tx_ch > 0 && rnd(1, 100) <= tx_valid_pct) begin
        if (pos == 0) begin
          for (int p = 0; p < 16; p++)
            tx_sent[tx_gid%256][p] = {8'(tx_gid), 4'(p), 1'b1, 19'($urandom)};
        end
        word = tx_sent[tx_gid%256][pos];
        s_tx_valid <= 1'b1;
        s_tx_data  <= word;
        s_tx_par   <= ^word;
        if (pos == 0 && tx_bad_par_next) begin
          s_tx_par <= !(^word);
          tx_bad_par_next = 1'b0;
          tx_bad_par_gid = tx_gid;
        end
        s_tx_last  <= (pos == c_tx_ch - 1);
        // one frame cut short, which the port must drop
        if (pos == 0 && tx_inject_bad && c_tx_ch > 1) begin
          s_tx_last <= 1'b1;
          tx_inject_bad = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // TX frame check at the codec
  // ===========================================================================
  logic [31:0] txc_word[16];
  bit txc_oe[16];
  bit txc_oe_mixed[16];

  task automatic tx_frame_begin();
    for (int s = 0; s < 16; s++) begin
      txc_word[s] = '0;
      txc_oe[s] = 1'b0;
      txc_oe_mixed[s] = 1'b0;
    end
  endtask

  task automatic tx_capture(int slot, int bit_index, logic sd, logic oe);
    if (bit_index == 0) txc_oe[slot] = oe;
    else if (oe !== txc_oe[slot]) txc_oe_mixed[slot] = 1'b1;
    txc_word[slot][31-bit_index] = (oe === 1'b1) ? sd : 1'b0;
  endtask

  task automatic tx_frame_end(int fid);
    int driven = 0;
    int idle = 0;
    bit all_zero = 1'b1;
    int first = -1;
    int gid;
    if (tx_unchecked.exists(fid)) tx_expect = -1;
    if (!tx_check_on || fid < 0 || tx_unchecked.exists(fid)) return;
    for (int s = 0; s < e_slots; s++) begin
      if (txc_oe_mixed[s]) begin errors++; $error("TX frame %0d slot %0d: output enable changed inside the slot", fid, s); end
      if (!c_tx_en[s]) begin
        if (txc_oe[s]) begin errors++; $error("TX frame %0d slot %0d: SDOUT driven in an inactive slot", fid, s); end
      end else begin
        if (txc_oe[s]) driven++;
        else idle++;
        if (txc_word[s] != 0) all_zero = 1'b0;
        if (first < 0 && c_tx_map[s] < c_tx_ch) first = s;
      end
    end
    if (driven == 0) begin
      if (tx_expect >= 0) begin errors++; $error("TX frame %0d: SDOUT not driven while locked", fid); end
      return;
    end
    if (idle != 0) begin errors++; $error("TX frame %0d: some active slots undriven", fid); end
    tx_frames++;
    if (all_zero) begin
      if (tx_mute_pending > 0) begin
        tx_mute_pending--;
        if (tx_expect >= 0) tx_expect++;
      end else if (tx_silent_ok || tx_expect < 0) begin
        tx_silent++;
      end else begin
        begin errors++; $error("TX frame %0d: silent frame", fid); end
      end
      return;
    end
    gid = resolve_id(int'(txc_word[first][31:24]), tx_gid);
    // a frame cut to zeros from some slot on, after a late uncorrectable sample
    if (tx_late_pending > 0) begin
      bit cut = 1'b0;
      bit cut_ok = 1'b1;
      for (int s = 0; s < e_slots; s++) begin
        if (c_tx_en[s] && c_tx_map[s] < c_tx_ch) begin
          logic [31:0] expected = tx_sent[gid%256][c_tx_map[s]] & width_mask();
          if (txc_word[s] !== expected) cut = 1'b1;
          if (cut && txc_word[s] !== 32'd0) cut_ok = 1'b0;
        end
      end
      if (cut) begin
        tx_late_pending--;
        tx_late_seen++;
        if (!cut_ok) begin errors++; $error("TX frame %0d: not zero after its late uncorrectable sample", fid); end
        tx_expect = gid + 1;
        return;
      end
    end
    for (int s = 0; s < e_slots; s++) begin
      if (c_tx_en[s]) begin
        logic [31:0] expected = (c_tx_map[s] < c_tx_ch) ? (tx_sent[gid%256][c_tx_map[s]] & width_mask()) : 32'd0;
        if (txc_word[s] !== expected)
          begin errors++; $error("TX frame %0d slot %0d: 0x%08h, expected 0x%08h (source frame %0d)", fid, s,
                 txc_word[s], expected, gid); end
      end
    end
    if (tx_expect >= 0 && gid == tx_expect + 1 && tx_gap_ok > 0) begin
      tx_gap_ok--;
      tx_expect++;
    end
    if (tx_expect >= 0 && gid != tx_expect) begin errors++; $error("TX source frame %0d, expected %0d", gid, tx_expect); end
    tx_expect = gid + 1;
  endtask

  // ===========================================================================
  // Codec as bit clock master (port in slave mode)
  // ===========================================================================
  typedef struct {
    bit sd;
    bit fs;
    int fid;
    int slot;
    int bit_index;
    bit glitch;
    bit frame_end;
    bit sync_here;
  } cell_t;

  cell_t cell_q[$];
  bit codec_run = 1'b0;

  function automatic cell_t filler();
    cell_t c;
    c.sd = 1'($urandom);
    c.fs = 1'b0;
    c.fid = -1;
    c.slot = 0;
    c.bit_index = 0;
    c.glitch = 1'b0;
    c.frame_end = 1'b0;
    c.sync_here = 1'b0;
    return c;
  endfunction

  function automatic int jittered();
    return c_half + rnd(-c_jitter, c_jitter);
  endfunction

  // The FSYNC window opens on the cell that starts a frame, or one cell
  // earlier with a one-bit delay, so the emitter looks one cell ahead.
  initial begin
    cell_t c;
    int cur_fid;
    int fs_left;
    cur_fid = -1;
    fs_left = 0;
    forever begin
      if (!codec_run || c_master) begin
        fs_left = 0;
        @(posedge clk);
      end else begin
        if (cell_q.size() > 0) c = cell_q.pop_front();
        else c = filler();
        if ((e_delay == 0 && c.sync_here) || (e_delay == 1 && cell_q.size() > 0 && cell_q[0].sync_here))
          fs_left = e_fs_slot ? c_width : 1;
        c.fs = (fs_left > 0);
        if (fs_left > 0) fs_left--;

        // launch edge
        tdm_bclk_i  = c_fall;
        tdm_sdin    = c.sd;
        tdm_fsync_i = c.fs ^ e_fs_low[0];
        #(jittered());

        // sampling edge
        tdm_bclk_i = !c_fall;
        if (c.fid >= 0) begin
          if (c.fid != cur_fid) begin
            cur_fid = c.fid;
            tx_frame_begin();
          end
          tx_capture(c.slot, c.bit_index, tdm_sdout, tdm_sdout_oe);
        end
        if (c.glitch) begin
          #(c_half / 3);
          tdm_bclk_i = c_fall;
          #(c_half / 6);
          tdm_bclk_i = !c_fall;
          #(jittered() - c_half / 3 - c_half / 6);
        end else begin
          #(jittered());
        end
        if (c.frame_end) tx_frame_end(c.fid);
      end
    end
  end

  localparam int DIS_NONE = 0;
  localparam int DIS_LATE = 1;
  localparam int DIS_EARLY = 2;
  localparam int DIS_MISSING = 3;
  localparam int DIS_EXTRA_EDGE = 4;
  localparam int DIS_SLOT_LATE = 5;

  // Appends frames to the codec queue and records, from the resync rule, the
  // frames that the port must drop around a disturbed frame X: X itself and
  // the two frames that confirm the new position.
  task automatic codec_frames(int count, int disturb = DIS_NONE, int at = 0);
    int fb = frame_bits();
    int first = codec_fid;
    int x = first + at;
    cell_t c;

    for (int f = first; f < first + count; f++) begin
      int cells = fb;
      if (f == x + 1 && disturb == DIS_LATE) for (int k = 0; k < rnd(1, 3); k++) cell_q.push_back(filler());
      if (f == x + 1 && disturb == DIS_SLOT_LATE) for (int k = 0; k < c_width; k++) cell_q.push_back(filler());
      if (f == x && disturb == DIS_EARLY) cells = rnd(fb / 4 + 1, fb / 2 + 1);
      for (int s = 0; s < 16; s++) rx_sent[f%256][s] = {8'(f), 4'(s), 1'b1, 19'($urandom)};
      for (int p = 0; p < cells; p++) begin
        c = filler();
        c.fid = f;
        c.slot = p / c_width;
        c.bit_index = p % c_width;
        c.sd = rx_sent[f%256][c.slot][31-c.bit_index];
        c.glitch = (disturb == DIS_EXTRA_EDGE) && (f == x) && (c.slot == 3) && (c.bit_index == 5);
        c.frame_end = (p == cells - 1);
        c.sync_here = (p == 0) && !(disturb == DIS_MISSING && f == x + 1);
        cell_q.push_back(c);
      end
    end

    if (disturb != DIS_NONE) begin
      int resume = (disturb == DIS_MISSING) ? x + 2 : x + 1;
      $display("%0t disturbance %0d at frame %0d", $time, disturb, x);
      rx_skip[x] = resume + 2;
      for (int f = x - 1; f <= resume + 3; f++) tx_unchecked[f] = 1'b1;
    end
    codec_fid = first + count;
  endtask

  // closing FSYNC after the last queued frame
  task automatic codec_close();
    cell_t c;
    for (int p = 0; p < c_width; p++) begin
      c = filler();
      c.sync_here = (p == 0);
      cell_q.push_back(c);
    end
  endtask

  // keeps a few frames queued so that the stream never runs dry
  task automatic codec_stream(int count, int disturb = DIS_NONE, int at = 0);
    codec_frames(count, disturb, at);
    wait (cell_q.size() < 3 * frame_bits());
  endtask

  task automatic codec_drain();
    while (cell_q.size() > 0) @(posedge clk);
    repeat (50) @(posedge clk);
  endtask

  // ===========================================================================
  // Codec as bit clock slave (port in master mode)
  // ===========================================================================
  int slave_pos = 0;
  bit slave_synced = 1'b0;
  int slave_fid = 0;
  logic slave_fs_prev = 1'b1;
  bit slave_on = 1'b0;
  int slave_fs_len = 0;

  initial begin
    forever begin
      @(tdm_bclk_o);
      if (slave_on && c_master) begin
        if (tdm_bclk_o === !c_fall) begin
          // sampling edge
          logic fs;
          int cur;
          int e_pos;
          fs = tdm_fsync_o ^ e_fs_low[0];
          e_pos = e_delay ? frame_bits() - 1 : 0;
          cur = slave_pos;
          if (fs && !slave_fs_prev) begin
            if (slave_synced && cur != e_pos) begin errors++; $error("master FSYNC at bit %0d, expected %0d", cur, e_pos); end
            if (!slave_synced) begin
              slave_synced = 1'b1;
              cur = e_pos;
              tx_frame_begin();
              if (e_delay == 0) begin
                slave_fid = codec_fid;
                codec_fid++;
              end else begin
                slave_fid = -1;
              end
            end
          end
          if (fs) slave_fs_len++;
          if (!fs && slave_fs_prev && slave_synced && slave_fs_len != (e_fs_slot ? c_width : 1))
            begin errors++; $error("master FSYNC active for %0d bits", slave_fs_len); end
          if (!fs) slave_fs_len = 0;
          slave_fs_prev = fs;
          if (slave_synced) begin
            tx_capture(cur / c_width, cur % c_width, tdm_sdout, tdm_sdout_oe);
            if (cur == frame_bits() - 1) begin
              tx_frame_end(slave_fid);
              slave_fid = codec_fid;
              codec_fid++;
              tx_frame_begin();
              for (int s = 0; s < 16; s++)
                rx_sent[slave_fid%256][s] = {8'(slave_fid), 4'(s), 1'b1, 19'($urandom)};
            end
          end
          slave_pos = (cur + 1) % frame_bits();
        end else if (slave_synced) begin
          // launch edge
          tdm_sdin = rx_sent[slave_fid%256][slave_pos/c_width][31-(slave_pos%c_width)];
        end
      end
    end
  end

  // ===========================================================================
  // Error and interrupt monitor
  // ===========================================================================
  int err_count[256];
  int err_uncorr_count = 0;
  int irq_count = 0;
  int sync_lost_at = -1;
  int clk_lost_at = -1;

  always @(posedge clk) begin
    if (err_valid) begin
      err_count[err_synd]++;
      if (err_uncorr) err_uncorr_count++;
      if (err_synd == `RDN_TDM_SYND_SYNC_LOST && sync_lost_at < 0) sync_lost_at = int'(cycles);
      if (err_synd == `RDN_TDM_SYND_CLK_LOST && clk_lost_at < 0) clk_lost_at = int'(cycles);
    end
    if (irq) irq_count++;
  end

  // ===========================================================================
  // Quiet monitor for one-direction runs
  // ===========================================================================
  // A direction that is not enabled must report no event, never offer an RX
  // sample or drive SDOUT, and take and drop every TX sample while running.
  bit quiet_on = 1'b0;
  bit quiet_rx_off = 1'b0;
  bit quiet_tx_off = 1'b0;
  int quiet_events = 0;
  int quiet_endpoint = 0;

  always @(posedge clk) begin
    if (quiet_on) begin
      if (err_valid || irq) begin
        quiet_events++;
        if (quiet_events <= 3) $display("%0t quiet run: event valid %0b syndrome 0x%02h irq %0b", $time,
                                        err_valid, err_synd, irq);
      end
      if (quiet_rx_off && m_rx_valid) quiet_endpoint++;
      if (quiet_tx_off && (tdm_sdout_oe || dut.u_core.tx_wr_en || dut.u_core.tx_commit))
        quiet_endpoint++;
    end
  end

  // ===========================================================================
  // TX sink without TX, and the closed flag
  // ===========================================================================
  // Without TX the sink takes four frames after the reset and one more at
  // each frame event, holding up to four, and takes a started frame to its
  // end. The closed flag is set exactly while the core side is held.
  int drop_credit = 4;
  bit drop_in_frame = 1'b0;
  int drop_errors = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_tx_closed !== !dut.u_core.running_reg) begin
        errors++;
        $error("s_tx_closed %0b with running %0b", s_tx_closed, dut.u_core.running_reg);
      end
      if (s_tx_closed && s_tx_ready) begin errors++; $error("TX sink ready while closed"); end
      if (!dut.u_core.running_reg) begin
        drop_credit = 4;
        drop_in_frame = 1'b0;
      end else if (!dut.u_core.tx_enabled_reg) begin
        if (s_tx_ready !== (drop_in_frame || drop_credit > 0)) begin
          errors++;
          drop_errors++;
          if (drop_errors <= 3)
            $error("TX sink without TX: ready %0b with %0d frames allowed, in frame %0b", s_tx_ready,
                   drop_credit, drop_in_frame);
        end
        if (s_tx_valid && s_tx_ready) begin
          if (!drop_in_frame) drop_credit--;
          drop_in_frame = !s_tx_last;
        end
        if (dut.u_core.ev_frame && drop_credit < 4) drop_credit++;
      end
    end
  end

  // ===========================================================================
  // Frame timestamps
  // ===========================================================================
  // The stamp counter runs free, and consecutive stamps must differ by the
  // number of core cycles between their events, port resets included. It
  // restarts at rst_n.
  int stamp_events = 0;
  int stamp_first = 0;
  logic [31:0] stamp_prev;
  longint stamp_prev_cycle;

  always @(posedge clk) begin
    if (!rst_n) stamp_first = stamp_events;
    if (rst_n && frame_event) begin
      if (stamp_events > stamp_first && frame_time - stamp_prev !== 32'(cycles - stamp_prev_cycle))
        begin errors++; $error("frame stamp 0x%08h, %0d core cycles after stamp 0x%08h", frame_time,
                               cycles - stamp_prev_cycle, stamp_prev); end
      stamp_prev = frame_time;
      stamp_prev_cycle = cycles;
      stamp_events++;
    end
  end

  // Frame events on the port since its run flag rose, with the stamps of
  // the last two. An event in the first cycle of the run left the serial
  // side before the data path was released, so it is not counted.
  int run_events = 0;
  int run_cycles = 0;
  logic [31:0] run_stamp[2];

  always @(posedge clk) begin
    if (dut.u_core.running_reg !== 1'b1) begin
      run_events <= 0;
      run_cycles <= 0;
    end else begin
      run_cycles <= run_cycles + 1;
      if (frame_event && run_cycles > 0) begin
        run_events   <= run_events + 1;
        run_stamp[0] <= run_stamp[1];
        run_stamp[1] <= frame_time;
      end
    end
  end

  // ===========================================================================
  // Port control sequences
  // ===========================================================================
  task automatic port_reset_enter();
    logic [31:0] value;
    reg_write(`RDN_TDM_CTRL, 32'h1);
    port_epoch++;
    tx_check_on = 1'b0;
    // the acknowledge returns across the crossing
    do reg_read(`RDN_TDM_CTRL, value); while (value[`RDN_TDM_CTRL_SERIAL_RESET] !== 1'b1);
    reg_read(`RDN_TDM_STATUS, value, 1'b1);
  endtask

  task automatic port_configure();
    logic [31:0] value;
    reg_write(`RDN_TDM_CFG, cfg_word());
    reg_write(`RDN_TDM_DIV, 32'(c_div));
    reg_write(`RDN_TDM_RX_EN, {16'd0, c_rx_en});
    reg_write(`RDN_TDM_TX_EN, {16'd0, c_tx_en});
    reg_write(`RDN_TDM_RX_MAP0, map_word(c_rx_map, 0));
    reg_write(`RDN_TDM_RX_MAP1, map_word(c_rx_map, 1));
    reg_write(`RDN_TDM_TX_MAP0, map_word(c_tx_map, 0));
    reg_write(`RDN_TDM_TX_MAP1, map_word(c_tx_map, 1));
    reg_write(`RDN_TDM_IRQ_EN, 32'h0000_FF00);
    reg_read(`RDN_TDM_CFG, value);
    if (value !== cfg_word()) begin errors++; $error("CFG read back 0x%08h, expected 0x%08h", value, cfg_word()); end
  endtask

  // Releases the port and reads STATUS in the first cycle that it is running.
  task automatic port_reset_leave();
    logic [31:0] value;
    bit err;
    rx_expect = -1;
    tx_expect = -1;
    rx_pos = 0;
    reg_write(`RDN_TDM_CTRL, 32'h0);
    @(posedge dut.u_core.running_reg);
    rb_req   = 1'b1;
    rb_write = 1'b0;
    rb_addr  = WIN | {8'd0, `RDN_TDM_STATUS};
    do @(posedge clk); while (!rb_ack);
    err = rb_err;
    rb_req <= 1'b0;
    if (err) begin errors++; $error("STATUS access in the first cycle after port reset failed"); end
    reg_write(`RDN_TDM_CFG, cfg_word(), 1'b1);
    reg_read(`RDN_TDM_CTRL, value);
    if (value[`RDN_TDM_CTRL_IN_RESET]) begin errors++; $error("port still in reset"); end
  endtask

  task automatic counters(output int sync_cnt, output int ovf, output int unf, output int par);
    logic [31:0] value;
    reg_read(`RDN_TDM_SYNC_CNT, value);
    sync_cnt = int'(value);
    reg_read(`RDN_TDM_OVF_CNT, value);
    ovf = int'(value);
    reg_read(`RDN_TDM_UNF_CNT, value);
    unf = int'(value);
    reg_read(`RDN_TDM_PAR_CNT, value);
    par = int'(value);
  endtask

  task automatic random_frame(bit master, bit i2s, int slots, int width);
    c_master  = master;
    c_i2s     = i2s;
    c_slots   = slots;
    c_width   = width;
    c_delay   = 1'($urandom);
    c_fs_slot = (slots > 1) && (rnd(0, 1) == 1);
    c_fs_low  = 1'($urandom);
    c_fall    = 1'($urandom);
    c_div     = rnd(0, 2);
    c_half    = rnd(20000, 50000);
    c_jitter  = c_half / 20;
    effective();
    random_maps();
  endtask

  // One run: reset, configure, then frames from the codec in its role.
  task automatic run_frames(int frames, int disturb = DIS_NONE, int at = 0);
    if (c_master) begin
      slave_on = 1'b1;
      repeat (frames) begin
        int fid = codec_fid;
        wait (codec_fid > fid + 0);
      end
      wait (codec_fid >= 0);
    end else begin
      codec_frames(frames, disturb, at);
      codec_drain();
    end
  endtask

  task automatic start_port();
    $display("%0t run: master %0d i2s %0d slots %0d width %0d delay %0d fs_slot %0d low %0d fall %0d rx_ch %0d tx_ch %0d div %0d half %0d",
             $time, c_master, c_i2s, e_slots, c_width, e_delay, e_fs_slot, e_fs_low, c_fall, c_rx_ch, c_tx_ch, c_div, c_half);
    codec_run = 1'b0;
    slave_on = 1'b0;
    port_reset_enter();
    slave_synced = 1'b0;
    slave_fs_prev = 1'b1;
    slave_fs_len = 0;
    slave_pos = 0;
    port_configure();
    if (!c_master) codec_run = 1'b1;
    repeat (20) @(posedge clk);
    port_reset_leave();
    if (c_master) slave_on = 1'b1;
    tx_check_on = 1'b1;
  endtask

  task automatic run_clean(int frames);
    int sync_cnt, ovf, unf, par;
    int rx_before = rx_frames;
    start_port();
    if (c_master) begin
      int target = codec_fid + frames;
      wait (codec_fid >= target);
    end else begin
      codec_frames(frames);
      codec_close();
      codec_drain();
    end
    repeat (400) @(posedge clk);
    counters(sync_cnt, ovf, unf, par);
    if (rx_frames - rx_before < frames - 4)
      begin errors++; $error("only %0d RX frames in a run of %0d", rx_frames - rx_before, frames); end
    if (ovf != 0 || par != 0) begin errors++; $error("clean run counted overflow %0d, parity %0d", ovf, par); end
    begin
      logic [31:0] period;
      real expected;
      expected = real'(frame_bits()) * (c_master ? 2.0 * (c_div + 1) * 2 * MCLK_HALF : 2.0 * c_half) /
                 (2.0 * CLK_HALF);
      reg_read(`RDN_TDM_PERIOD, period);
      if (real'(period) < 0.95 * expected || real'(period) > 1.05 * expected)
        begin errors++; $error("frame period %0d core cycles, expected about %0d", period, int'(expected)); end
    end
  endtask

  // One direction enabled and served, the other disabled and left unserved,
  // with every error and interrupt output watched for the whole run.
  task automatic run_one_direction(bit rx_side, int frames);
    int sync_cnt, ovf, unf, par;
    int rx_before = rx_frames;
    int tx_before = tx_frames;
    int taken_before = tx_src_frames;
    logic [31:0] value;
    if (rx_side) c_tx_en = '0;
    else c_rx_en = '0;
    rx_ready_pct = rx_side ? 70 : 0;
    tx_hold = 1'b0;
    quiet_rx_off = !rx_side;
    quiet_tx_off = rx_side;
    quiet_events = 0;
    quiet_endpoint = 0;
    start_port();
    quiet_on = 1'b1;
    if (c_master) begin
      int target = codec_fid + frames;
      wait (codec_fid >= target);
    end else begin
      codec_frames(frames);
      codec_close();
      wait (cell_q.size() == 0);
    end
    quiet_on = 1'b0;
    counters(sync_cnt, ovf, unf, par);
    reg_read(`RDN_TDM_RX_FRAMES, value);
    if (quiet_events != 0 || quiet_endpoint != 0)
      begin errors++; $error("%s only: %0d events, %0d cycles of activity on the disabled side",
                             rx_side ? "RX" : "TX", quiet_events, quiet_endpoint); end
    if (ovf != 0 || unf != 0 || par != 0)
      begin errors++; $error("%s only: overflow %0d, underflow %0d, parity %0d", rx_side ? "RX" : "TX",
                             ovf, unf, par); end
    if (rx_side && rx_frames - rx_before < frames - 4)
      begin errors++; $error("RX only: %0d frames in a run of %0d", rx_frames - rx_before, frames); end
    if (!rx_side && (value != 0 || rx_frames != rx_before))
      begin errors++; $error("TX only: %0d RX frames delivered", value); end
    if (!rx_side && tx_frames - tx_before < frames - 4)
      begin errors++; $error("TX only: %0d frames in a run of %0d", tx_frames - tx_before, frames); end
    if (rx_side && tx_src_frames - taken_before < frames - 4)
      begin errors++; $error("RX only: %0d TX frames taken and dropped in a run of %0d", tx_src_frames - taken_before,
                             frames); end
    if (!c_master) codec_drain();
    rx_ready_pct = 70;
    tx_hold = 1'b0;
  endtask

  // A port reset lands while the source is in the middle of a TX frame. The
  // source either keeps its offer through the reset, or drops the rest of its
  // frame when the sink closes, as the DMA does. The port comes back with or
  // without TX, and the source must go on within a bound of core cycles.
  task automatic run_reset_on_offer(bit tx_after, bit dma_like = 1'b0);
    logic [31:0] value;
    int taken_mark;
    int frame_mark;
    int checked_mark;
    int waited;
    int target;
    do random_frame(1'b1, 1'b0, rnd(2, 6), 32); while (c_tx_ch < 2);
    start_port();
    target = codec_fid + 4;
    wait (codec_fid >= target);

    // stop after a sample inside the frame, then reset with the rest on offer
    tx_keep_offer = !dma_like;
    tx_drop_on_close = dma_like;
    tx_cut_arm = 1'b1;
    waited = 0;
    while (!tx_cut_paused && waited < 10000) begin
      @(posedge clk);
      waited++;
    end
    if (!tx_cut_paused) begin errors++; $error("TX source never stopped inside a frame"); end
    reg_write(`RDN_TDM_CTRL, 32'h1);
    port_epoch++;
    tx_check_on = 1'b0;
    slave_on = 1'b0;
    tx_cut_paused = 1'b0;
    do reg_read(`RDN_TDM_CTRL, value); while (value[`RDN_TDM_CTRL_SERIAL_RESET] !== 1'b1);
    if (s_tx_valid === dma_like) begin errors++; $error("TX offer %0s during the port reset", dma_like ? "kept" : "lost"); end
    if (dma_like && tx_closed_drops == 0) begin errors++; $error("TX source saw no closed sink"); end
    slave_synced = 1'b0;
    slave_fs_prev = 1'b1;
    slave_fs_len = 0;
    slave_pos = 0;
    if (!tx_after) c_tx_en = '0;
    port_configure();
    frame_mark = err_count[`RDN_TDM_SYND_TX_FRAME];
    taken_mark = tx_src_frames;
    quiet_rx_off = 1'b0;
    quiet_tx_off = !tx_after;
    quiet_events = 0;
    quiet_endpoint = 0;
    port_reset_leave();
    quiet_on = !tx_after;
    slave_on = 1'b1;
    tx_check_on = 1'b1;
    checked_mark = tx_frames;

    // cycle watchdog of the phase: four frames, the first of them the rest of
    // the cut frame when the source kept its offer
    waited = 0;
    while (tx_src_frames < taken_mark + 4 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (tx_src_frames < taken_mark + 4)
      begin errors++; $error("TX %0s after the reset: %0d of 4 frames taken in %0d core cycles", tx_after ? "on" : "off",
                             tx_src_frames - taken_mark, waited); end
    target = codec_fid + 8;
    wait (codec_fid >= target);
    quiet_on = 1'b0;
    reg_read(`RDN_TDM_STATUS, value);
    if (tx_after) begin
      if (err_count[`RDN_TDM_SYND_TX_FRAME] != frame_mark + (dma_like ? 0 : 1) ||
          value[`RDN_TDM_ST_TX_FRAME] == dma_like)
        begin errors++; $error("rest of the cut TX frame: %0d TX_FRAME events, status 0x%08h",
                               err_count[`RDN_TDM_SYND_TX_FRAME] - frame_mark, value); end
      if (tx_frames - checked_mark < 4)
        begin errors++; $error("only %0d TX frames checked after the reset", tx_frames - checked_mark); end
    end else begin
      if (quiet_events != 0 || quiet_endpoint != 0 || value[15:8] != 0)
        begin errors++; $error("TX off after the reset: %0d events, %0d cycles of TX activity, status 0x%08h",
                               quiet_events, quiet_endpoint, value); end
      if (tx_src_frames - taken_mark < 8)
        begin errors++; $error("TX off after the reset: only %0d frames dropped", tx_src_frames - taken_mark); end
    end
    tx_keep_offer = 1'b0;
    tx_drop_on_close = 1'b0;
    quiet_tx_off = 1'b0;
  endtask

  // rst_n alone, for 8 to 60 core cycles at a random point of master traffic
  // with the TX FIFO kept full and RX frames arriving. mclk_rst_n stays high.
  // The FIFO checkers watch the reset, and the next run checks the frames.
  task automatic run_core_reset(int tries);
    logic [31:0] value;
    int hold;
    int held;
    int target;
    int tx_before;
    for (int i = 0; i <= tries; i++) begin
      random_frame(1'b1, 1'b0, 2, 16);
      tx_before = tx_frames;
      run_clean(8);
      if (tx_frames - tx_before < 4)
        begin errors++; $error("only %0d TX frames checked in a run of 8", tx_frames - tx_before); end
      if (i == tries) break;
      target = codec_fid + 2;
      wait (codec_fid >= target);
      repeat (rnd(0, 1500)) @(posedge clk);
      hold = rnd(8, 60);
      held = (dut.u_tx_fifo.wr_bin_reg - dut.u_tx_fifo.rd_bin_reg) & 7;
      $display("%0t rst_n alone for %0d core cycles, TX FIFO holding %0d frames", $time, hold, held);
      if (held < 3) begin errors++; $error("TX FIFO holds only %0d frames before rst_n", held); end
      // The codec stops at once, because the pins change at the first edge.
      // The streams see the reset after that edge, which may still complete
      // a transfer.
      @(negedge clk);
      rst_n = 1'b0;
      tx_check_on = 1'b0;
      slave_on = 1'b0;
      @(negedge clk);
      port_epoch++;
      repeat (hold - 1) @(negedge clk);
      rst_n = 1'b1;
      reg_read(`RDN_TDM_CTRL, value);
      if (value[`RDN_TDM_CTRL_RESET] !== 1'b1) begin errors++; $error("port not in reset after rst_n"); end
    end
  endtask

  // PERIOD read every 5 to 40 core cycles until the given frame event after
  // the release. It reads 0 until the second event, and then the distance of
  // the last two stamps. A read that an event overtook is not judged.
  task automatic check_period(int frames);
    logic [31:0] value;
    int events_before;
    int judged = 0;
    int events_seen = 0;
    while (run_events < frames) begin
      repeat (rnd(5, 40)) @(posedge clk);
      events_before = run_events;
      reg_read(`RDN_TDM_PERIOD, value);
      if (run_events != events_before) continue;
      judged++;
      if (events_before < 2 && value !== 32'd0)
        begin errors++; $error("PERIOD 0x%08h after %0d frame events of the run, expected 0", value, events_before); end
      if (events_before >= 2 && value !== run_stamp[1] - run_stamp[0])
        begin errors++; $error("PERIOD %0d after %0d frame events of the run, stamps %0d apart", value, events_before,
                               run_stamp[1] - run_stamp[0]); end
      if (events_before < 2) events_seen++;
    end
    if (judged < 3 * frames || events_seen == 0)
      begin errors++; $error("PERIOD judged %0d times, %0d of them before the second event", judged, events_seen); end
  endtask

  // a master port released from port reset twice, each time read for three frames
  task automatic run_period();
    random_frame(1'b1, 1'b0, rnd(1, 4), 16 + 8 * rnd(0, 2));
    for (int i = 0; i < 2; i++) begin
      start_port();
      check_period(3);
    end
  endtask

  // Reserved bits of every register read 0. The data-path registers are read
  // while the port runs, and the others are written with all ones while it
  // is held in reset.
  typedef struct {
    logic [11:0] offset;
    logic [31:0] mask;
  } field_t;

  task automatic check_reserved_bits();
    field_t running[7] = '{
        '{`RDN_TDM_STATUS, 32'h0000_FF01},
        '{`RDN_TDM_SYNC_CNT, 32'h0000_FFFF},
        '{`RDN_TDM_OVF_CNT, 32'h0000_FFFF},
        '{`RDN_TDM_UNF_CNT, 32'h0000_FFFF},
        '{`RDN_TDM_PAR_CNT, 32'h0000_FFFF},
        '{`RDN_TDM_PERIOD, 32'h00FF_FFFF},
        '{`RDN_TDM_RX_FRAMES, 32'hFFFF_FFFF}
    };
    field_t held[11] = '{
        '{`RDN_TDM_CTRL, 32'h0000_0007},
        '{`RDN_TDM_CFG, 32'h000F_FFFF},
        '{`RDN_TDM_DIV, 32'h0000_00FF},
        '{`RDN_TDM_TIMEOUT, 32'h00FF_FFFF},
        '{`RDN_TDM_RX_EN, 32'h0000_FFFF},
        '{`RDN_TDM_TX_EN, 32'h0000_FFFF},
        '{`RDN_TDM_RX_MAP0, 32'hFFFF_FFFF},
        '{`RDN_TDM_RX_MAP1, 32'hFFFF_FFFF},
        '{`RDN_TDM_TX_MAP0, 32'hFFFF_FFFF},
        '{`RDN_TDM_TX_MAP1, 32'hFFFF_FFFF},
        '{`RDN_TDM_IRQ_EN, 32'h0000_FF00}
    };
    logic [31:0] value;

    for (int i = 0; i < 7; i++) begin
      reg_read(running[i].offset, value);
      if ((value & ~running[i].mask) !== 32'd0)
        begin errors++; $error("register 0x%03h read 0x%08h, reserved bits set", running[i].offset, value); end
    end

    slave_on = 1'b0;
    port_reset_enter();
    for (int i = 0; i < 11; i++) begin
      reg_write(held[i].offset, 32'hFFFF_FFFF);
      reg_read(held[i].offset, value);
      if (value !== held[i].mask)
        begin errors++; $error("register 0x%03h read 0x%08h after a write of all ones, expected 0x%08h",
                               held[i].offset, value, held[i].mask); end
    end
    reg_write(`RDN_TDM_TIMEOUT, 32'h0001_0000);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    logic [31:0] value;
    int sync_cnt, ovf, unf, par;
    int mark;
    int mark_corr;
    int late_pos;
    int late_par;

    c_master = 1'b0;
    c_slots = 2;
    c_width = 32;
    c_rx_ch = 1;
    c_tx_ch = 1;
    c_half = 40000;
    c_jitter = 0;
    effective();

    repeat (10) @(posedge clk);
    rst_n = 1'b1;
    mclk_rst_n = 1'b1;
    repeat (10) @(posedge clk);

    // reset state and access rules
    reg_read(`RDN_TDM_CTRL, value);
    if (value[`RDN_TDM_CTRL_RESET] !== 1'b1) begin errors++; $error("port not in reset after rst_n"); end
    reg_read(`RDN_TDM_STATUS, value, 1'b1);
    reg_read(12'h3F0, value, 1'b1);

    // sweep of both roles, every slot count and width
    for (int master = 0; master < 2; master++) begin
      for (int slots = 1; slots <= 16; slots++) begin
        for (int width = 16; width <= 32; width += 8) begin
          random_frame(master[0], 1'b0, slots, width);
          run_clean(5);
        end
      end
      for (int width = 16; width <= 32; width += 8) begin
        random_frame(master[0], 1'b1, 2, width);
        run_clean(6);
      end
    end
    $display("sweep done: %0d RX frames, %0d TX frames", rx_frames, tx_frames);

    $display("%0t phase: one direction", $time);
    for (int master = 0; master < 2; master++) begin
      for (int i2s = 0; i2s < 2; i2s++) begin
        for (int side = 0; side < 2; side++) begin
          random_frame(master[0], i2s[0], i2s ? 2 : rnd(2, 6), 16 + 8 * rnd(0, 2));
          run_one_direction(side[0], 40);
        end
      end
    end

    $display("%0t phase: port reset with a TX frame on offer", $time);
    run_reset_on_offer(1'b0);
    run_reset_on_offer(1'b1);
    run_reset_on_offer(1'b0, 1'b1);
    run_reset_on_offer(1'b1, 1'b1);
    if (drop_errors != 0) begin errors++; $error("%0d cycles of the TX sink without TX off its pace", drop_errors); end

    // frame sync faults in slave mode
    for (int kind = DIS_LATE; kind <= DIS_SLOT_LATE; kind++) begin
      random_frame(1'b0, 1'b0, rnd(4, 8), 32);
      start_port();
      codec_stream(5);
      codec_stream(8, kind, 2);
      codec_stream(3);
      counters(sync_cnt, ovf, unf, par);
      if (sync_cnt != 1) begin errors++; $error("sync fault %0d counted %0d times", kind, sync_cnt); end
      codec_close();
      codec_drain();
    end

    $display("%0t phase: overflow with the sink stalled", $time);
    // overflow with the sink stalled
    random_frame(1'b0, 1'b0, 8, 32);
    start_port();
    codec_stream(4);
    rx_ready_pct = 0;
    rx_gap_ok = 1'b1;
    mark = rx_gaps;
    codec_stream(10);
    rx_ready_pct = 70;
    codec_stream(5);
    counters(sync_cnt, ovf, unf, par);
    rx_gap_ok = 1'b0;
    if (ovf == 0 || ovf != rx_gaps - mark) begin errors++; $error("overflow count %0d, frames missing %0d", ovf, rx_gaps - mark); end

    $display("%0t phase: underflow with the source held", $time);
    // underflow with the source held
    tx_hold = 1'b1;
    tx_silent_ok = 1'b1;
    mark = tx_silent;
    codec_stream(10);
    tx_hold = 1'b0;
    codec_stream(6);
    counters(sync_cnt, ovf, unf, par);
    tx_silent_ok = 1'b0;
    if (c_tx_ch > 1) begin
      tx_inject_bad = 1'b1;
      tx_gap_ok = 1;
      codec_stream(6);
      reg_read(`RDN_TDM_STATUS, value);
      if (!value[`RDN_TDM_ST_TX_FRAME] || tx_gap_ok != 0) begin errors++; $error("short TX frame not dropped: status 0x%08h", value); end
    end
    if (unf == 0 || unf != tx_silent - mark) begin errors++; $error("underflow count %0d, silent frames %0d", unf, tx_silent - mark); end

    $display("%0t phase: RX single-bit errors", $time);
    // RX single-bit errors: one flip in a data bit and one in a check bit of
    // two samples of the frame behind the head; the frame is delivered as sent
    rx_ready_pct = 0;
    mark = err_uncorr_count;
    mark_corr = err_count[`RDN_TDM_SYND_RX_CORR];
    codec_frames(3);
    do @(posedge clk); while (((gray_to_bin(dut.u_rx_fifo.wr_gray_rclk) - dut.u_rx_fifo.rd_bin_reg) & 7) < 2);
    begin
      int index;
      int pos;
      index = (int'(dut.u_rx_fifo.rd_bin_reg) + 1) % 4;
      pos = c_rx_map[0];
      dut.u_rx_fifo.store_reg[index*16+pos][7] = !dut.u_rx_fifo.store_reg[index*16+pos][7];
      if (c_rx_ch - 1 != pos) begin
        pos = c_rx_ch - 1;
        dut.u_rx_fifo.store_reg[index*16+pos][35] = !dut.u_rx_fifo.store_reg[index*16+pos][35];
      end
    end
    rx_ready_pct = 70;
    codec_stream(4);
    counters(sync_cnt, ovf, unf, par);
    if (par != 1) begin errors++; $error("RX corrected frame not counted (%0d)", par); end
    if (err_uncorr_count != mark || err_count[`RDN_TDM_SYND_RX_CORR] != mark_corr + 1) begin
      errors++;
      $error("RX corrected frame not logged once as correctable");
    end

    $display("%0t phase: RX uncorrectable", $time);
    // RX double-bit error: two flips in one stored sample of the frame behind
    // the head while the sink waits
    rx_ready_pct = 0;
    codec_frames(3);
    do @(posedge clk); while (((gray_to_bin(dut.u_rx_fifo.wr_gray_rclk) - dut.u_rx_fifo.rd_bin_reg) & 7) < 2);
    begin
      int index;
      int pos;
      index = (int'(dut.u_rx_fifo.rd_bin_reg) + 1) % 4;
      pos = c_rx_map[0];
      dut.u_rx_fifo.store_reg[index*16+pos][7] = !dut.u_rx_fifo.store_reg[index*16+pos][7];
      dut.u_rx_fifo.store_reg[index*16+pos][20] = !dut.u_rx_fifo.store_reg[index*16+pos][20];
    end
    rx_mute_pending = 1;
    rx_ready_pct = 70;
    codec_stream(4);
    counters(sync_cnt, ovf, unf, par);
    if (rx_mute_pending != 0 || par != 2) begin errors++; $error("RX double-bit error not muted and counted (%0d)", par); end
    if (err_uncorr_count != mark + 1) begin errors++; $error("RX double-bit error not logged as uncorrectable"); end

    $display("%0t phase: TX single-bit error", $time);
    // TX single-bit error: one flip in a frame queued behind the head, which is
    // sent as written
    mark_corr = err_count[`RDN_TDM_SYND_TX_CORR];
    codec_frames(2);
    do @(posedge clk); while (((dut.u_tx_fifo.wr_bin_reg - dut.u_tx_fifo.rd_bin_reg) & 7) < 3);
    begin
      int index;
      index = (int'(dut.u_tx_fifo.rd_bin_reg) + 2) % 4;
      dut.u_tx_fifo.store_reg[index*16][3] = !dut.u_tx_fifo.store_reg[index*16][3];
    end
    codec_stream(6);
    counters(sync_cnt, ovf, unf, par);
    if (par != 3) begin errors++; $error("TX corrected frame not counted (%0d)", par); end
    if (err_uncorr_count != mark + 1 || err_count[`RDN_TDM_SYND_TX_CORR] != mark_corr + 1) begin
      errors++;
      $error("TX corrected frame not logged once as correctable");
    end

    $display("%0t phase: TX uncorrectable", $time);
    // TX double-bit error: two flips in one sample of a frame queued behind
    // the head
    codec_frames(2);
    do @(posedge clk); while (((dut.u_tx_fifo.wr_bin_reg - dut.u_tx_fifo.rd_bin_reg) & 7) < 3);
    begin
      int index;
      index = (int'(dut.u_tx_fifo.rd_bin_reg) + 2) % 4;
      dut.u_tx_fifo.store_reg[index*16][3] = !dut.u_tx_fifo.store_reg[index*16][3];
      dut.u_tx_fifo.store_reg[index*16][33] = !dut.u_tx_fifo.store_reg[index*16][33];
    end
    tx_mute_pending = 1;
    codec_stream(6);
    counters(sync_cnt, ovf, unf, par);
    if (tx_mute_pending != 0 || par != 4) begin errors++; $error("TX double-bit error not muted and counted (%0d)", par); end
    if (err_uncorr_count != mark + 2) begin errors++; $error("TX double-bit error not logged as uncorrectable"); end
    $display("%0t phase: TX sample with bad parity and one more flip", $time);
    // A sample that arrives with bad parity is marked, and one more flip of a
    // check bit must not make it read as correctable.
    tx_bad_par_gid = -1;
    tx_mute_pending = 1;
    tx_bad_par_next = 1'b1;
    codec_frames(3);
    begin
      int index;
      int waited;
      index = -1;
      waited = 0;
      while (index < 0 && tx_mute_pending != 0 && waited < 200000) begin
        @(posedge clk);
        waited++;
        if (tx_bad_par_gid >= 0) begin
          for (int f = 0; f < int'((dut.u_tx_fifo.wr_bin_reg - dut.u_tx_fifo.rd_bin_reg) & 7); f++) begin
            int e = (int'(dut.u_tx_fifo.rd_bin_reg) + f) % 4;
            if (dut.u_tx_fifo.store_reg[e*16][31:0] == tx_sent[tx_bad_par_gid%256][0]) index = e;
          end
        end
        if (index < 0 && cell_q.size() < 2 * frame_bits()) codec_frames(1);
      end
      // the marked frame may leave muted before the testbench sees it queued
      if (index >= 0) dut.u_tx_fifo.store_reg[index*16][32] = !dut.u_tx_fifo.store_reg[index*16][32];
      else if (tx_mute_pending != 0) begin errors++; $error("marked TX sample never found queued"); end
      $display("marked TX sample %0s", index >= 0 ? "flipped in the FIFO" : "sent before it was seen queued");
    end
    codec_stream(6);
    counters(sync_cnt, ovf, unf, par);
    if (tx_mute_pending != 0 || par != 5) begin errors++; $error("marked TX sample with a flipped check bit not muted (%0d)", par); end
    if (err_uncorr_count != mark + 3) begin errors++; $error("marked TX sample not logged as uncorrectable"); end

    $display("%0t phase: RX sample uncorrectable after the judgement", $time);
    // Two flips in a later sample of the head frame once its first sample is
    // on offer: that sample leaves with bad parity.
    if (c_rx_ch > 1) begin
      rx_ready_pct = 0;
      codec_frames(3);
      do @(posedge clk); while (!(m_rx_valid && dut.u_core.rx_send_reg));
      begin
        int index;
        int pos;
        index = int'(dut.u_rx_fifo.rd_bin_reg) % 4;
        pos = c_rx_ch - 1;
        dut.u_rx_fifo.store_reg[index*16+pos][4] = !dut.u_rx_fifo.store_reg[index*16+pos][4];
        dut.u_rx_fifo.store_reg[index*16+pos][9] = !dut.u_rx_fifo.store_reg[index*16+pos][9];
      end
      rx_late_pending = 1;
      rx_ready_pct = 70;
      codec_stream(4);
      if (rx_late_pending != 0 || rx_late_seen != 1) begin errors++; $error("RX sample uncorrectable after the judgement left with good parity"); end
    end

    $display("%0t phase: TX sample uncorrectable after the judgement", $time);
    // Two flips in the last position of the head frame once its slot 1 is on
    // the wire: the rest of the frame goes out as zeros, logged as TX_PAR.
    late_pos = -1;
    for (int s = 3; s < e_slots; s++) if (late_pos < 0 && c_tx_en[s] && c_tx_map[s] < c_tx_ch) late_pos = c_tx_map[s];
    if (late_pos >= 0) begin
      codec_frames(2);
      do @(posedge clk); while (!(dut.u_serial.tx_held_reg && dut.u_serial.slot_reg == 4'd1));
      begin
        int index;
        int pos;
        index = int'(dut.u_tx_fifo.rd_bin_reg) % 4;
        pos = late_pos;
        dut.u_tx_fifo.store_reg[index*16+pos][4] = !dut.u_tx_fifo.store_reg[index*16+pos][4];
        dut.u_tx_fifo.store_reg[index*16+pos][9] = !dut.u_tx_fifo.store_reg[index*16+pos][9];
      end
      tx_late_pending = 1;
      codec_stream(6);
      $display("TX late sample at position %0d: %0d frame cut", late_pos, tx_late_seen);
      if (tx_late_pending != 0 || tx_late_seen != 1) begin errors++; $error("TX sample uncorrectable after the judgement was sent"); end
      if (err_uncorr_count != mark + 4) begin errors++; $error("late TX uncorrectable sample not logged"); end
    end

    $display("%0t phase: RX single flip after the judgement", $time);
    // One flip in a later sample of the head frame once its first sample is
    // on offer: the sample is corrected and the frame logged once as RX_CORR.
    if (c_rx_ch > 1) begin
      counters(sync_cnt, ovf, unf, par);
      mark = err_uncorr_count;
      mark_corr = err_count[`RDN_TDM_SYND_RX_CORR];
      rx_ready_pct = 0;
      codec_frames(3);
      do @(posedge clk); while (!(m_rx_valid && dut.u_core.rx_send_reg));
      begin
        int index;
        int pos;
        index = int'(dut.u_rx_fifo.rd_bin_reg) % 4;
        pos = c_rx_ch - 1;
        dut.u_rx_fifo.store_reg[index*16+pos][9] = !dut.u_rx_fifo.store_reg[index*16+pos][9];
      end
      rx_ready_pct = 70;
      codec_stream(4);
      late_par = par;
      counters(sync_cnt, ovf, unf, par);
      if (par != late_par + 1) begin errors++; $error("RX frame corrected after the judgement not counted (%0d)", par - late_par); end
      if (err_uncorr_count != mark || err_count[`RDN_TDM_SYND_RX_CORR] != mark_corr + 1) begin
        errors++;
        $error("RX frame corrected after the judgement logged %0d times as correctable",
               err_count[`RDN_TDM_SYND_RX_CORR] - mark_corr);
      end
    end

    $display("%0t phase: TX single flip after the judgement", $time);
    // One flip in the last position of the head frame once its slot 1 is on
    // the wire: the frame is sent corrected and logged once as TX_CORR.
    if (late_pos >= 0) begin
      counters(sync_cnt, ovf, unf, par);
      mark = err_uncorr_count;
      mark_corr = err_count[`RDN_TDM_SYND_TX_CORR];
      codec_frames(2);
      do @(posedge clk); while (!(dut.u_serial.tx_held_reg && dut.u_serial.slot_reg == 4'd1));
      begin
        int index;
        index = int'(dut.u_tx_fifo.rd_bin_reg) % 4;
        dut.u_tx_fifo.store_reg[index*16+late_pos][9] = !dut.u_tx_fifo.store_reg[index*16+late_pos][9];
      end
      codec_stream(6);
      late_par = par;
      counters(sync_cnt, ovf, unf, par);
      if (par != late_par + 1) begin errors++; $error("TX frame corrected after the judgement not counted (%0d)", par - late_par); end
      if (err_uncorr_count != mark || err_count[`RDN_TDM_SYND_TX_CORR] != mark_corr + 1) begin
        errors++;
        $error("TX frame corrected after the judgement logged %0d times as correctable",
               err_count[`RDN_TDM_SYND_TX_CORR] - mark_corr);
      end
    end

    reg_read(`RDN_TDM_STATUS, value);
    if (!value[`RDN_TDM_ST_RX_PAR] || !value[`RDN_TDM_ST_TX_PAR]) begin errors++; $error("parity status bits not set"); end
    if (irq_count == 0) begin errors++; $error("no interrupt raised"); end
    codec_close();
    codec_drain();

    $display("%0t phase: clock stop", $time);
    // clock stop: sync loss then clock loss, and a port reset with BCLK stopped
    random_frame(1'b0, 1'b0, 16, 32);
    c_half = 20000;
    c_jitter = 1000;
    start_port();
    reg_write(`RDN_TDM_TIMEOUT, 32'd20000);
    codec_frames(6);
    wait (cell_q.size() < 300);
    codec_run = 1'b0;
    cell_q.delete();
    sync_lost_at = -1;
    clk_lost_at = -1;
    repeat (60000) @(posedge clk);
    reg_read(`RDN_TDM_STATUS, value);
    if (!value[`RDN_TDM_ST_SYNC_LOST] || !value[`RDN_TDM_ST_CLK_LOST]) begin errors++; $error("clock stop not reported: 0x%08h", value); end
    if (sync_lost_at < 0 || clk_lost_at < sync_lost_at) begin errors++; $error("sync loss at %0d, clock loss at %0d", sync_lost_at, clk_lost_at); end

    $display("%0t phase: reconfigure as master", $time);
    // reconfigure as master with the slave bit clock still stopped
    random_frame(1'b1, 1'b0, 8, 24);
    run_clean(8);

    if (stamp_events < 100) begin errors++; $error("only %0d frame events stamped", stamp_events); end

    $display("%0t phase: reserved register bits", $time);
    check_reserved_bits();

    $display("%0t phase: rst_n alone during master traffic", $time);
    run_core_reset(12);

    $display("%0t phase: PERIOD after a port reset", $time);
    run_period();

    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  // ===========================================================================
  // Register bus driver
  // ===========================================================================
  // This process is placed last so that the processes above keep their
  // order. rb_ack is a register of clk, so the value read at a falling edge
  // is the one that a process woken by the next rising edge reads.
  initial begin
    forever begin
      wait (reg_started != reg_finished);
      rb_req   <= 1'b1;
      rb_write <= reg_op_write;
      rb_addr  <= WIN | {8'd0, reg_op_offset};
      rb_wdata <= reg_op_wdata;
      rb_wstrb <= 4'hF;
      do @(negedge clk); while (!rb_ack);
      reg_finished = reg_started;
      @(posedge clk);
      rb_req <= 1'b0;
    end
  end

endmodule
