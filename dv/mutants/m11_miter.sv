// =============================================================================
// m11_miter.sv : TDM core, its FIFOs and serial reset against fault m11
// =============================================================================

// Core registers that must match in every step, all but the flush flag
`define M11_CORE_STATE(side) { \
    side.u_core.ctrl_reset_reg, side.u_core.running_reg, side.u_core.startup_reg, \
    side.u_core.u_ack_sync.stage_reg, \
    side.u_core.cfg_reg, side.u_core.div_reg, side.u_core.timeout_reg, \
    side.u_core.rx_en_reg, side.u_core.tx_en_reg, side.u_core.rx_map_reg, \
    side.u_core.tx_map_reg, side.u_core.irq_en_reg, side.u_core.rx_rd_check, \
    side.u_core.cfg_tx_valid_pos, \
    side.u_core.rx_pos_reg, side.u_core.rx_send_reg, side.u_core.rx_mute_reg, \
    side.u_core.rx_release, side.u_core.rx_par_event, side.u_core.rx_corr_event, \
    side.u_core.rx_judged_reg, side.u_core.rx_fixed_reg, side.u_core.m_rx_valid, \
    side.u_core.m_rx_data, side.u_core.m_rx_par, side.u_core.m_rx_last, \
    side.u_core.tx_enabled_reg, side.u_core.drop_credit_reg, side.u_core.drop_frame_reg, \
    side.u_core.tx_pos_reg, side.u_core.tx_skip_reg, side.u_core.tx_wr_en, \
    side.u_core.tx_wr_slot, side.u_core.tx_wr_data, side.u_core.tx_commit, \
    side.u_core.tx_frame_event, \
    side.u_core.time_reg, side.u_core.frame_event, side.u_core.frame_time, \
    side.u_core.idle_reg, side.u_core.clk_idle_reg, side.u_core.period_reg, \
    side.u_core.alive_prev_reg, side.u_core.sync_lost_reg, side.u_core.clk_lost_reg, \
    side.u_core.sync_lost_event, side.u_core.clk_lost_event, \
    side.u_core.sticky_reg, side.u_core.sync_cnt_reg, side.u_core.ovf_cnt_reg, \
    side.u_core.unf_cnt_reg, side.u_core.par_cnt_reg, side.u_core.rx_frames_reg, \
    side.u_core.irq, side.u_core.err_valid, side.u_core.err_uncorr, \
    side.u_core.err_synd, side.u_core.err_addr, \
    side.u_core.rb_ack, side.u_core.rb_rdata, side.u_core.rb_err}

// Serial reset synchronizers
`define M11_SERIAL_RESET(side) { \
    side.u_serial_rst0.stage_reg, side.u_serial_rst1.stage_reg}

// Serial side of both FIFOs
`define M11_SERIAL_FIFO(side) { \
    side.u_rx_fifo.wr_bin_reg, side.u_rx_fifo.wr_gray_reg, \
    side.u_rx_fifo.u_rd_sync.stage_reg[0], side.u_rx_fifo.u_rd_sync.stage_reg[1], \
    side.u_tx_fifo.rd_bin_reg, side.u_tx_fifo.rd_gray_reg, \
    side.u_tx_fifo.u_wr_sync.stage_reg[0], side.u_tx_fifo.u_wr_sync.stage_reg[1]}

// Core side counters, which the serial side reads
`define M11_CORE_COUNT(side) { \
    side.u_rx_fifo.rd_bin_reg, side.u_rx_fifo.rd_gray_reg, \
    side.u_tx_fifo.wr_bin_reg, side.u_tx_fifo.wr_gray_reg}

// Core side synchronizers, which only the core side reads
`define M11_CORE_SYNC(side) { \
    side.u_rx_fifo.u_wr_sync.stage_reg[0], side.u_rx_fifo.u_wr_sync.stage_reg[1], \
    side.u_tx_fifo.u_rd_sync.stage_reg[0], side.u_tx_fifo.u_rd_sync.stage_reg[1]}

// Request and acknowledge path, bit 0 the request and bit 6 the acknowledge
// as the core sees it, each 1 where it says the serial side may run
`define M11_CHAIN(side) { \
    side.u_core.u_ack_sync.stage_reg, side.u_serial_rst1.stage_reg, \
    side.u_serial_rst0.stage_reg, !side.u_core.ctrl_reset_reg}

// =============================================================================
// One copy: core, RX FIFO, TX FIFO and serial reset, wired as in the port
// =============================================================================
module m11_side (
    input wire clk,
    input wire rst_n,
    input wire sclk,

    // core inputs
    input wire        rb_req,
    input wire        rb_write,
    input wire [19:0] rb_addr,
    input wire [31:0] rb_wdata,
    input wire [ 3:0] rb_wstrb,
    input wire        m_rx_ready,
    input wire        s_tx_valid,
    input wire [31:0] s_tx_data,
    input wire        s_tx_par,
    input wire        s_tx_last,
    input wire        ev_frame,
    input wire        ev_sync_err,
    input wire        ev_rx_ovf,
    input wire        ev_tx_unf,
    input wire        ev_tx_par,
    input wire        ev_tx_corr,
    input wire        serial_locked,
    input wire        serial_alive,

    // serial side of the FIFOs
    input wire        rx_wr_en,
    input wire [ 3:0] rx_wr_slot,
    input wire [32:0] rx_wr_data,
    input wire        rx_commit,
    input wire [ 3:0] tx_rd_slot,
    input wire [15:0] tx_rd_check,
    input wire        tx_release,

    // everything the rest of the port reads
    output wire [381:0] observed
);

  wire        rb_ack;
  wire [31:0] rb_rdata;
  wire        rb_err;
  wire        port_reset_req;
  wire        port_running;
  wire        fifo_rst_n;
  wire        cfg_master;
  wire        cfg_fs_delay;
  wire        cfg_fs_slot;
  wire        cfg_fs_low;
  wire        cfg_bclk_fall;
  wire [ 3:0] cfg_slots;
  wire [ 1:0] cfg_slot_w;
  wire [ 7:0] cfg_div;
  wire [15:0] cfg_rx_en;
  wire [63:0] cfg_rx_map;
  wire [15:0] cfg_tx_en;
  wire [63:0] cfg_tx_map;
  wire [15:0] cfg_tx_valid_pos;
  wire [ 3:0] rx_rd_slot;
  wire [32:0] rx_rd_data;
  wire        rx_rd_fixed;
  wire [15:0] rx_rd_check;
  wire        rx_rd_err;
  wire        rx_rd_corr;
  wire        rx_empty;
  wire        rx_release;
  wire        tx_wr_en;
  wire [ 3:0] tx_wr_slot;
  wire [32:0] tx_wr_data;
  wire        tx_commit;
  wire        tx_full;
  wire        m_rx_valid;
  wire [31:0] m_rx_data;
  wire        m_rx_par;
  wire        m_rx_last;
  wire        s_tx_ready;
  wire        s_tx_closed;
  wire        frame_event;
  wire [31:0] frame_time;
  wire        err_valid;
  wire        err_uncorr;
  wire [ 7:0] err_synd;
  wire [31:0] err_addr;
  wire        irq;
  wire        rx_full;
  wire [32:0] tx_rd_data;
  wire        tx_rd_fixed;
  wire        tx_rd_err;
  wire        tx_rd_corr;
  wire        tx_empty;
  wire        serial_in_reset;
  wire        srst_pre_n;
  wire        srst_n;

  // serial side reset as in the port
  rdn_reset_sync u_serial_rst0 (
      .clk      (sclk),
      .rst_in_n (!port_reset_req),
      .rst_out_n(srst_pre_n)
  );

  rdn_reset_sync u_serial_rst1 (
      .clk      (sclk),
      .rst_in_n (srst_pre_n),
      .rst_out_n(srst_n)
  );

  assign serial_in_reset = !srst_n;

  rdn_tdm_core u_core (
      .clk             (clk),
      .rst_n           (rst_n),
      .rb_req          (rb_req),
      .rb_write        (rb_write),
      .rb_addr         (rb_addr),
      .rb_wdata        (rb_wdata),
      .rb_wstrb        (rb_wstrb),
      .rb_ack          (rb_ack),
      .rb_rdata        (rb_rdata),
      .rb_err          (rb_err),
      .port_reset_req  (port_reset_req),
      .serial_in_reset (serial_in_reset),
      .port_running    (port_running),
      .fifo_rst_n      (fifo_rst_n),
      .cfg_master      (cfg_master),
      .cfg_fs_delay    (cfg_fs_delay),
      .cfg_fs_slot     (cfg_fs_slot),
      .cfg_fs_low      (cfg_fs_low),
      .cfg_bclk_fall   (cfg_bclk_fall),
      .cfg_slots       (cfg_slots),
      .cfg_slot_w      (cfg_slot_w),
      .cfg_div         (cfg_div),
      .cfg_rx_en       (cfg_rx_en),
      .cfg_rx_map      (cfg_rx_map),
      .cfg_tx_en       (cfg_tx_en),
      .cfg_tx_map      (cfg_tx_map),
      .cfg_tx_valid_pos(cfg_tx_valid_pos),
      .rx_rd_slot      (rx_rd_slot),
      .rx_rd_data      (rx_rd_data),
      .rx_rd_fixed     (rx_rd_fixed),
      .rx_rd_check     (rx_rd_check),
      .rx_rd_err       (rx_rd_err),
      .rx_rd_corr      (rx_rd_corr),
      .rx_empty        (rx_empty),
      .rx_release      (rx_release),
      .tx_wr_en        (tx_wr_en),
      .tx_wr_slot      (tx_wr_slot),
      .tx_wr_data      (tx_wr_data),
      .tx_commit       (tx_commit),
      .tx_full         (tx_full),
      .m_rx_valid      (m_rx_valid),
      .m_rx_ready      (m_rx_ready),
      .m_rx_data       (m_rx_data),
      .m_rx_par        (m_rx_par),
      .m_rx_last       (m_rx_last),
      .s_tx_valid      (s_tx_valid),
      .s_tx_ready      (s_tx_ready),
      .s_tx_closed     (s_tx_closed),
      .s_tx_data       (s_tx_data),
      .s_tx_par        (s_tx_par),
      .s_tx_last       (s_tx_last),
      .ev_frame        (ev_frame),
      .ev_sync_err     (ev_sync_err),
      .ev_rx_ovf       (ev_rx_ovf),
      .ev_tx_unf       (ev_tx_unf),
      .ev_tx_par       (ev_tx_par),
      .ev_tx_corr      (ev_tx_corr),
      .serial_locked   (serial_locked),
      .serial_alive    (serial_alive),
      .frame_event     (frame_event),
      .frame_time      (frame_time),
      .err_valid       (err_valid),
      .err_uncorr      (err_uncorr),
      .err_synd        (err_synd),
      .err_addr        (err_addr),
      .irq             (irq)
  );

  rdn_frame_fifo #(
      .FRAMES (4),
      .FRAME_W(2),
      .SLOTS  (16),
      .SLOT_W (4),
      .DATA_W (32)
  ) u_rx_fifo (
      .wr_clk       (sclk),
      .wr_rst_n     (srst_n),
      .wr_en        (rx_wr_en),
      .wr_slot      (rx_wr_slot),
      .wr_data      (rx_wr_data),
      .wr_commit    (rx_commit),
      .wr_full      (rx_full),
      .rd_clk       (clk),
      .rd_rst_n     (fifo_rst_n),
      .rd_slot      (rx_rd_slot),
      .rd_data      (rx_rd_data),
      .rd_fixed     (rx_rd_fixed),
      .rd_check     (rx_rd_check),
      .rd_check_err (rx_rd_err),
      .rd_check_corr(rx_rd_corr),
      .rd_empty     (rx_empty),
      .rd_release   (rx_release)
  );

  rdn_frame_fifo #(
      .FRAMES (4),
      .FRAME_W(2),
      .SLOTS  (16),
      .SLOT_W (4),
      .DATA_W (32)
  ) u_tx_fifo (
      .wr_clk       (clk),
      .wr_rst_n     (fifo_rst_n),
      .wr_en        (tx_wr_en),
      .wr_slot      (tx_wr_slot),
      .wr_data      (tx_wr_data),
      .wr_commit    (tx_commit),
      .wr_full      (tx_full),
      .rd_clk       (sclk),
      .rd_rst_n     (srst_n),
      .rd_slot      (tx_rd_slot),
      .rd_data      (tx_rd_data),
      .rd_fixed     (tx_rd_fixed),
      .rd_check     (tx_rd_check),
      .rd_check_err (tx_rd_err),
      .rd_check_corr(tx_rd_corr),
      .rd_empty     (tx_empty),
      .rd_release   (tx_release)
  );

  // fifo_rst_n stays inside; it reaches nothing else in the port
  assign observed = {
    rb_ack, rb_rdata, rb_err, port_reset_req, port_running,
    cfg_master, cfg_fs_delay, cfg_fs_slot, cfg_fs_low, cfg_bclk_fall,
    cfg_slots, cfg_slot_w, cfg_div, cfg_rx_en, cfg_rx_map, cfg_tx_en, cfg_tx_map,
    cfg_tx_valid_pos,
    m_rx_valid, m_rx_data, m_rx_par, m_rx_last, s_tx_ready, s_tx_closed,
    frame_event, frame_time, err_valid, err_uncorr, err_synd, err_addr, irq,
    rx_full, tx_rd_data, tx_rd_fixed, tx_rd_err, tx_rd_corr, tx_empty
  };

endmodule

// =============================================================================
// Miter
// =============================================================================
module m11_miter (
    input wire clk,
    input wire rst_n,
    input wire sclk,

    input wire        rb_req,
    input wire        rb_write,
    input wire [19:0] rb_addr,
    input wire [31:0] rb_wdata,
    input wire [ 3:0] rb_wstrb,
    input wire        m_rx_ready,
    input wire        s_tx_valid,
    input wire [31:0] s_tx_data,
    input wire        s_tx_par,
    input wire        s_tx_last,
    input wire        ev_frame,
    input wire        ev_sync_err,
    input wire        ev_rx_ovf,
    input wire        ev_tx_unf,
    input wire        ev_tx_par,
    input wire        ev_tx_corr,
    input wire        serial_locked,
    input wire        serial_alive,

    input wire        rx_wr_en,
    input wire [ 3:0] rx_wr_slot,
    input wire [32:0] rx_wr_data,
    input wire        rx_commit,
    input wire [ 3:0] tx_rd_slot,
    input wire [15:0] tx_rd_check,
    input wire        tx_release
);

  localparam integer ENTRIES = 64;

  wire [381:0] gold_observed;
  wire [381:0] gate_observed;

  m11_side gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .sclk         (sclk),
      .rb_req       (rb_req),
      .rb_write     (rb_write),
      .rb_addr      (rb_addr),
      .rb_wdata     (rb_wdata),
      .rb_wstrb     (rb_wstrb),
      .m_rx_ready   (m_rx_ready),
      .s_tx_valid   (s_tx_valid),
      .s_tx_data    (s_tx_data),
      .s_tx_par     (s_tx_par),
      .s_tx_last    (s_tx_last),
      .ev_frame     (ev_frame),
      .ev_sync_err  (ev_sync_err),
      .ev_rx_ovf    (ev_rx_ovf),
      .ev_tx_unf    (ev_tx_unf),
      .ev_tx_par    (ev_tx_par),
      .ev_tx_corr   (ev_tx_corr),
      .serial_locked(serial_locked),
      .serial_alive (serial_alive),
      .rx_wr_en     (rx_wr_en),
      .rx_wr_slot   (rx_wr_slot),
      .rx_wr_data   (rx_wr_data),
      .rx_commit    (rx_commit),
      .tx_rd_slot   (tx_rd_slot),
      .tx_rd_check  (tx_rd_check),
      .tx_release   (tx_release),
      .observed     (gold_observed)
  );

  m11_side gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .sclk         (sclk),
      .rb_req       (rb_req),
      .rb_write     (rb_write),
      .rb_addr      (rb_addr),
      .rb_wdata     (rb_wdata),
      .rb_wstrb     (rb_wstrb),
      .m_rx_ready   (m_rx_ready),
      .s_tx_valid   (s_tx_valid),
      .s_tx_data    (s_tx_data),
      .s_tx_par     (s_tx_par),
      .s_tx_last    (s_tx_last),
      .ev_frame     (ev_frame),
      .ev_sync_err  (ev_sync_err),
      .ev_rx_ovf    (ev_rx_ovf),
      .ev_tx_unf    (ev_tx_unf),
      .ev_tx_par    (ev_tx_par),
      .ev_tx_corr   (ev_tx_corr),
      .serial_locked(serial_locked),
      .serial_alive (serial_alive),
      .rx_wr_en     (rx_wr_en),
      .rx_wr_slot   (rx_wr_slot),
      .rx_wr_data   (rx_wr_data),
      .rx_commit    (rx_commit),
      .tx_rd_slot   (tx_rd_slot),
      .tx_rd_check  (tx_rd_check),
      .tx_release   (tx_release),
      .observed     (gate_observed)
  );

  // ===========================================================================
  // Handshake of the software
  // ===========================================================================
  wire [6:0] chain = `M11_CHAIN(gold);
  wire       ctrl_write = rst_n && gold.u_core.write_ok && gold.u_core.is_ctrl && rb_wstrb[0];
  wire       request = gold.u_core.ctrl_reset_reg;
  wire       started = gold.u_core.started;

  // RESET is cleared only once SERIAL_RESET reads 1, and set again only
  // once IN_RESET reads 0
  always @(*) begin
    assume (!(ctrl_write && !rb_wdata[0] && request && !gold.u_core.ack_seen));
    assume (!(ctrl_write && rb_wdata[0] && !request && !gold.u_core.running_reg));
  end

  // held_reg: the request was not cleared since the last rst_n, up to the
  // last core edge
  reg held_reg;

  always @(posedge clk) begin
    held_reg <= !rst_n || (held_reg && request);
  end

  // The divider clock runs the request through to the acknowledge within
  // the startup count.
  always @(*) begin
    if (held_reg && request && started) begin
      assume (chain[6:1] == 6'd0);
    end
  end

  // ===========================================================================
  // Flag difference
  // ===========================================================================
  // differ: the unchanged copy flushes and the faulty one does not
  // differ_reg: that was so before the last core edge
  wire gold_flush = gold.u_core.flush_reg;
  wire gate_flush = gate.u_core.flush_reg;
  wire differ = gold_flush && !gate_flush;
  reg  differ_reg = 1'b0;

  always @(posedge clk) begin
    differ_reg <= differ;
  end

  wire count_differ = (`M11_CORE_COUNT(gold) != `M11_CORE_COUNT(gate));
  wire gold_count_clear = (`M11_CORE_COUNT(gold) == 12'd0);

  // Outside rst_n the request path carries one change at most: a set
  // request moving toward a clear flag, or a clear one toward a set flag.
  // A flush that a request of a running port began reads reset throughout.
  wire rising_only = ((chain[5:0] & ~chain[6:1]) == 6'd0);
  wire falling_only = ((chain[6:1] & ~chain[5:0]) == 6'd0);
  wire path_ok = (gold_flush || rising_only) &&
      (!gold_flush || request || falling_only) &&
      (!gold_flush || !request || held_reg || (chain == 7'd0)) &&
      (!gold.u_core.running_reg || !gold_flush);

  // ===========================================================================
  // One start state
  // ===========================================================================
  wire first_step;

  m11_first_step u_first (.first(first_step));

  always @(*) begin
    if (first_step) begin
      assume (`M11_CORE_STATE(gold) == `M11_CORE_STATE(gate));
      assume (`M11_SERIAL_RESET(gold) == `M11_SERIAL_RESET(gate));
      assume (`M11_SERIAL_FIFO(gold) == `M11_SERIAL_FIFO(gate));
      assume (`M11_CORE_COUNT(gold) == `M11_CORE_COUNT(gate));
      assume (`M11_CORE_SYNC(gold) == `M11_CORE_SYNC(gate));
      assume (gold_flush == gate_flush);
      assume (!differ_reg);
      assume (path_ok);
      assume (gold.u_rx_fifo.rd_gray_reg == (gold.u_rx_fifo.rd_bin_reg ^ (gold.u_rx_fifo.rd_bin_reg >> 1)));
      assume (gold.u_tx_fifo.wr_gray_reg == (gold.u_tx_fifo.wr_bin_reg ^ (gold.u_tx_fifo.wr_bin_reg >> 1)));
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_store
      always @(*) begin
        if (first_step) begin
          assume (gold.u_rx_fifo.store_reg[entry] == gate.u_rx_fifo.store_reg[entry]);
          assume (gold.u_tx_fifo.store_reg[entry] == gate.u_tx_fifo.store_reg[entry]);
        end
        assert (gold.u_rx_fifo.store_reg[entry] == gate.u_rx_fifo.store_reg[entry]);
        assert (gold.u_tx_fifo.store_reg[entry] == gate.u_tx_fifo.store_reg[entry]);
      end
    end
  endgenerate

  // ===========================================================================
  // Equivalence and invariants
  // ===========================================================================
  always @(*) begin
    assert (gold_observed == gate_observed);
    assert (`M11_CORE_STATE(gold) == `M11_CORE_STATE(gate));
    assert (`M11_SERIAL_RESET(gold) == `M11_SERIAL_RESET(gate));
    assert (`M11_SERIAL_FIFO(gold) == `M11_SERIAL_FIFO(gate));

    // the faulty copy never flushes where the unchanged one does not
    assert (!gate_flush || gold_flush);

    // the core side of the FIFOs differs only while the flags differ and
    // for one core edge after
    if (!differ && !differ_reg) begin
      assert (`M11_CORE_COUNT(gold) == `M11_CORE_COUNT(gate));
      assert (`M11_CORE_SYNC(gold) == `M11_CORE_SYNC(gate));
    end
    if (differ_reg && !differ) begin
      assert (gold_flush && gate_flush);
    end

    // while they differ the port is held in reset with its strobes low
    if (differ || differ_reg) begin
      assert (!gold.u_core.running_reg);
      assert (!gold.u_core.rx_release && !gold.u_core.tx_wr_en && !gold.u_core.tx_commit);
    end
    if (differ) begin
      assert (request);
    end

    // counters differ only with the serial side held in reset and no way
    // out before the faulty copy flushes
    if ((differ || differ_reg) && count_differ) begin
      assert (gold_count_clear);
      assert (chain == 7'd0);
      assert (gold.u_core.startup_reg <= {9'd0, differ_reg && !differ});
    end

    // only a flush that began under rst_n finds the counters away from zero
    if (differ && !gold_count_clear) begin
      assert (chain == 7'd0);
      assert (gold.u_core.startup_reg == 10'd0);
    end

    assert (path_ok);
  end

  // Gray copies of the frame counters
  always @(*) begin
    assert (gold.u_rx_fifo.rd_gray_reg == (gold.u_rx_fifo.rd_bin_reg ^ (gold.u_rx_fifo.rd_bin_reg >> 1)));
    assert (gate.u_rx_fifo.rd_gray_reg == (gate.u_rx_fifo.rd_bin_reg ^ (gate.u_rx_fifo.rd_bin_reg >> 1)));
    assert (gold.u_tx_fifo.wr_gray_reg == (gold.u_tx_fifo.wr_bin_reg ^ (gold.u_tx_fifo.wr_bin_reg >> 1)));
    assert (gate.u_tx_fifo.wr_gray_reg == (gate.u_tx_fifo.wr_bin_reg ^ (gate.u_tx_fifo.wr_bin_reg >> 1)));
  end

endmodule
