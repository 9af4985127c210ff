// =============================================================================
// rdn_tdm_core.v : TDM port registers, streams and frame timer
// =============================================================================
`include "rdn_tdm_regs.vh"

module rdn_tdm_core #(
    parameter [3:0] WINDOW = 4'h4
) (
    input wire clk,
    input wire rst_n,

    // register bus
    input  wire        rb_req,
    input  wire        rb_write,
    /* verilator lint_off UNUSEDSIGNAL */
    // registers are word aligned
    input  wire [19:0] rb_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] rb_wdata,
    input  wire [ 3:0] rb_wstrb,
    output reg         rb_ack,
    output reg  [31:0] rb_rdata,
    output reg         rb_err,

    // port reset handshake
    output wire port_reset_req,
    input  wire serial_in_reset,
    output wire port_running,
    output wire fifo_rst_n,

    // static configuration toward the serial side
    output wire        cfg_master,
    output wire        cfg_fs_delay,
    output wire        cfg_fs_slot,
    output wire        cfg_fs_low,
    output wire        cfg_bclk_fall,
    output wire [ 3:0] cfg_slots,
    output wire [ 1:0] cfg_slot_w,
    output wire [ 7:0] cfg_div,
    output wire [15:0] cfg_rx_en,
    output wire [63:0] cfg_rx_map,
    output wire [15:0] cfg_tx_en,
    output wire [63:0] cfg_tx_map,
    output reg  [15:0] cfg_tx_valid_pos,

    // RX FIFO read side
    output wire [ 3:0] rx_rd_slot,
    input  wire [32:0] rx_rd_data,
    input  wire        rx_rd_fixed,
    output reg  [15:0] rx_rd_check,
    input  wire        rx_rd_err,
    input  wire        rx_rd_corr,
    input  wire        rx_empty,
    output reg         rx_release,

    // TX FIFO write side
    output reg         tx_wr_en,
    output reg  [ 3:0] tx_wr_slot,
    output reg  [32:0] tx_wr_data,
    output reg         tx_commit,
    input  wire        tx_full,

    // RX stream source
    output reg         m_rx_valid,
    input  wire        m_rx_ready,
    output reg  [31:0] m_rx_data,
    output reg         m_rx_par,
    output reg         m_rx_last,

    // TX stream sink
    input  wire        s_tx_valid,
    output wire        s_tx_ready,
    output wire        s_tx_closed,
    input  wire [31:0] s_tx_data,
    input  wire        s_tx_par,
    input  wire        s_tx_last,

    // serial side events, already in this clock domain
    input wire ev_frame,
    input wire ev_sync_err,
    input wire ev_rx_ovf,
    input wire ev_tx_unf,
    input wire ev_tx_par,
    input wire ev_tx_corr,
    input wire serial_locked,
    input wire serial_alive,

    // frame events, errors and interrupt
    output reg        frame_event,
    output reg [31:0] frame_time,
    output reg        err_valid,
    output reg        err_uncorr,
    output reg [ 7:0] err_synd,
    output reg [31:0] err_addr,
    output reg        irq
);

  localparam TIMEOUT_RESET = 24'h01_0000;
  localparam STARTUP_CYCLES = 10'd1023;

  // ===========================================================================
  // Register bus decode
  // ===========================================================================
  wire        hit = rb_req && (rb_addr[19:16] == 4'h0) && (rb_addr[15:12] == WINDOW) && !rb_ack;
  wire [11:0] offset = {rb_addr[11:2], 2'b00};
  wire [31:0] wmask = {{8{rb_wstrb[3]}}, {8{rb_wstrb[2]}}, {8{rb_wstrb[1]}}, {8{rb_wstrb[0]}}};
  wire        do_write = hit && rb_write;

  // ===========================================================================
  // Port reset handshake
  // ===========================================================================
  /* verilator lint_off SYNCASYNCNET */
  // the reset request also clears the slave clock branch of the clock mux
  reg         ctrl_reset_reg;
  /* verilator lint_on SYNCASYNCNET */
  reg         running_reg;
  wire        serial_out_seen_n;
  wire        serial_reset_seen = !serial_out_seen_n;

  // rst_n leaves the acknowledge synchronizer running, so that SERIAL_RESET
  // reads the serial reset that rst_n asserts.
  rdn_reset_sync u_ack_sync (
      .clk      (clk),
      .rst_in_n (!serial_in_reset),
      .rst_out_n(serial_out_seen_n)
  );

  reg        flush_reg;
  reg  [9:0] startup_reg;
  wire       started = (startup_reg == STARTUP_CYCLES);
  wire       ack_seen = serial_reset_seen && started;
  wire       running_next = !ctrl_reset_reg && !serial_reset_seen && started;

  // After rst_n the serial side holds its power-up state until the divider
  // clock reaches it, so the run flag and SERIAL_RESET ignore its
  // acknowledge for a fixed number of core cycles.
  always @(posedge clk) begin
    if (!rst_n) begin
      startup_reg <= 10'd0;
    end else if (!started) begin
      startup_reg <= startup_reg + 10'd1;
    end
  end

  // The core side of both FIFOs is flushed from the acknowledge until the port
  // runs again, so neither side ever sees the other's counter jump. rst_n
  // flushes it at once, because rst_n also stops the bit clock and holds the
  // serial side in reset until its first edge after rst_n.
  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      flush_reg   <= 1'b1;
    end else begin
      running_reg <= running_next;
      flush_reg   <= serial_reset_seen || (flush_reg && !running_next);
    end
  end

  // configuration may change only while the serial side is held in reset
  wire cfg_open = ctrl_reset_reg && ack_seen;
  wire dp_rst_n = rst_n && running_reg;

  assign port_reset_req = ctrl_reset_reg;
  assign port_running   = running_reg;
  assign fifo_rst_n     = !flush_reg;

  // ===========================================================================
  // Configuration registers
  // ===========================================================================
  reg [`RDN_TDM_CFG_W-1:0] cfg_reg;
  reg [7:0] div_reg;
  reg [23:0] timeout_reg;
  reg [15:0] rx_en_reg;
  reg [15:0] tx_en_reg;
  reg [63:0] rx_map_reg;
  reg [63:0] tx_map_reg;
  reg [7:0] irq_en_reg;

  wire is_ctrl = (offset == `RDN_TDM_CTRL);
  wire is_cfg = (offset == `RDN_TDM_CFG);
  wire is_div = (offset == `RDN_TDM_DIV);
  wire is_timeout = (offset == `RDN_TDM_TIMEOUT);
  wire is_rx_en = (offset == `RDN_TDM_RX_EN);
  wire is_tx_en = (offset == `RDN_TDM_TX_EN);
  wire is_rx_map0 = (offset == `RDN_TDM_RX_MAP0);
  wire is_rx_map1 = (offset == `RDN_TDM_RX_MAP1);
  wire is_tx_map0 = (offset == `RDN_TDM_TX_MAP0);
  wire is_tx_map1 = (offset == `RDN_TDM_TX_MAP1);
  wire is_irq_en = (offset == `RDN_TDM_IRQ_EN);
  wire is_status = (offset == `RDN_TDM_STATUS);
  wire is_sync_cnt = (offset == `RDN_TDM_SYNC_CNT);
  wire is_ovf_cnt = (offset == `RDN_TDM_OVF_CNT);
  wire is_unf_cnt = (offset == `RDN_TDM_UNF_CNT);
  wire is_par_cnt = (offset == `RDN_TDM_PAR_CNT);
  wire is_period = (offset == `RDN_TDM_PERIOD);
  wire is_rx_frames = (offset == `RDN_TDM_RX_FRAMES);

  wire is_static = is_cfg || is_div || is_rx_en || is_tx_en || is_rx_map0 || is_rx_map1 ||
      is_tx_map0 || is_tx_map1;
  wire is_free = is_ctrl || is_timeout || is_irq_en;
  wire is_datapath = is_status || is_sync_cnt || is_ovf_cnt || is_unf_cnt || is_par_cnt ||
      is_period || is_rx_frames;

  wire access_err = !(is_static || is_free || is_datapath) || (is_datapath && !running_reg) ||
      (is_static && rb_write && !cfg_open);
  wire write_ok = do_write && !access_err;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // merged words are wider than the registers they update
  wire [31:0] cfg_word = {{(32 - `RDN_TDM_CFG_W) {1'b0}}, cfg_reg};
  wire [31:0] cfg_merged = merge(cfg_word, rb_wdata, wmask);
  wire [31:0] div_merged = merge({24'd0, div_reg}, rb_wdata, wmask);
  wire [31:0] timeout_merged = merge({8'd0, timeout_reg}, rb_wdata, wmask);
  wire [31:0] rx_en_merged = merge({16'd0, rx_en_reg}, rb_wdata, wmask);
  wire [31:0] tx_en_merged = merge({16'd0, tx_en_reg}, rb_wdata, wmask);
  wire [31:0] irq_en_merged = merge({16'd0, irq_en_reg, 8'd0}, rb_wdata, wmask);
  wire [31:0] ctrl_merged = merge({31'd0, ctrl_reset_reg}, rb_wdata, wmask);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reset_reg <= 1'b1;
      cfg_reg        <= {`RDN_TDM_CFG_W{1'b0}};
      div_reg        <= 8'd0;
      timeout_reg    <= TIMEOUT_RESET;
      rx_en_reg      <= 16'd0;
      tx_en_reg      <= 16'd0;
      rx_map_reg     <= 64'd0;
      tx_map_reg     <= 64'd0;
      irq_en_reg     <= 8'd0;
    end else if (write_ok) begin
      if (is_ctrl) ctrl_reset_reg <= ctrl_merged[`RDN_TDM_CTRL_RESET];
      if (is_cfg) cfg_reg <= cfg_merged[`RDN_TDM_CFG_W-1:0];
      if (is_div) div_reg <= div_merged[7:0];
      if (is_timeout) timeout_reg <= timeout_merged[23:0];
      if (is_rx_en) rx_en_reg <= rx_en_merged[15:0];
      if (is_tx_en) tx_en_reg <= tx_en_merged[15:0];
      if (is_rx_map0) rx_map_reg[31:0] <= merge(rx_map_reg[31:0], rb_wdata, wmask);
      if (is_rx_map1) rx_map_reg[63:32] <= merge(rx_map_reg[63:32], rb_wdata, wmask);
      if (is_tx_map0) tx_map_reg[31:0] <= merge(tx_map_reg[31:0], rb_wdata, wmask);
      if (is_tx_map1) tx_map_reg[63:32] <= merge(tx_map_reg[63:32], rb_wdata, wmask);
      if (is_irq_en) irq_en_reg <= irq_en_merged[`RDN_TDM_EVENTS];
    end
  end

  // I2S is a two-slot frame with a one-slot, active-low, one-bit-delayed sync
  wire       i2s = cfg_reg[`RDN_TDM_CFG_I2S];
  wire [3:0] rx_ch = cfg_reg[`RDN_TDM_CFG_RX_CH];
  wire [3:0] tx_ch = cfg_reg[`RDN_TDM_CFG_TX_CH];

  assign cfg_master    = cfg_reg[`RDN_TDM_CFG_MASTER];
  assign cfg_fs_delay  = i2s || cfg_reg[`RDN_TDM_CFG_FS_DELAY];
  assign cfg_fs_slot   = i2s || cfg_reg[`RDN_TDM_CFG_FS_SLOT];
  assign cfg_fs_low    = i2s || cfg_reg[`RDN_TDM_CFG_FS_LOW];
  assign cfg_bclk_fall = cfg_reg[`RDN_TDM_CFG_BCLK_FALL];
  assign cfg_slots     = i2s ? 4'd1 : cfg_reg[`RDN_TDM_CFG_SLOTS];
  assign cfg_slot_w    = cfg_reg[`RDN_TDM_CFG_SLOT_W];
  assign cfg_div       = div_reg;
  assign cfg_rx_en     = rx_en_reg;
  assign cfg_rx_map    = rx_map_reg;
  assign cfg_tx_en     = tx_en_reg;
  assign cfg_tx_map    = tx_map_reg;

  // positions that every published frame writes
  integer slot_index;
  integer pos_index;
  reg [15:0] rx_mapped;

  always @(*) begin
    rx_mapped = 16'd0;
    for (slot_index = 0; slot_index < 16; slot_index = slot_index + 1) begin
      if (rx_en_reg[slot_index] && (slot_index <= cfg_slots)) begin
        rx_mapped[rx_map_reg[slot_index*4+:4]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (pos_index = 0; pos_index < 16; pos_index = pos_index + 1) begin
      rx_rd_check[pos_index]      <= rx_mapped[pos_index] && (pos_index <= rx_ch);
      cfg_tx_valid_pos[pos_index] <= (pos_index <= tx_ch);
    end
  end

  // ===========================================================================
  // RX stream source
  // ===========================================================================
  reg  [3:0] rx_pos_reg;
  reg        rx_send_reg;
  reg        rx_mute_reg;
  wire       rx_load = !m_rx_valid || m_rx_ready;
  wire       rx_pos_last = (rx_pos_reg == rx_ch);
  wire       rx_keep = !rx_mute_reg && rx_rd_check[rx_pos_reg];
  wire       rx_start = !rx_send_reg && !rx_release && !rx_empty;
  reg        rx_par_event;
  reg        rx_corr_event;

  // A single-bit error that arises after the judgement is corrected as it is
  // read, and the frame is logged as corrected once, at its release.
  reg        rx_judged_reg;
  reg        rx_fixed_reg;
  wire       rx_late_fix = rx_send_reg && rx_load && rx_keep && rx_rd_fixed && !rx_judged_reg;

  assign rx_rd_slot = rx_pos_reg;

  // The source closes on the reset request, one cycle ahead of the other
  // data-path state, so that it offers nothing once IN_RESET reads 1.
  wire rx_rst_n = dp_rst_n && running_next;

  always @(posedge clk) begin
    if (!rx_rst_n) begin
      rx_pos_reg    <= 4'd0;
      rx_send_reg   <= 1'b0;
      rx_mute_reg   <= 1'b0;
      rx_release    <= 1'b0;
      rx_par_event  <= 1'b0;
      rx_corr_event <= 1'b0;
      rx_judged_reg <= 1'b0;
      rx_fixed_reg  <= 1'b0;
      m_rx_valid    <= 1'b0;
      m_rx_data     <= 32'd0;
      m_rx_par      <= 1'b0;
      m_rx_last     <= 1'b0;
    end else begin
      rx_release    <= 1'b0;
      rx_par_event  <= 1'b0;
      rx_corr_event <= 1'b0;

      // check the whole head frame before its first sample leaves
      if (rx_start) begin
        rx_send_reg   <= 1'b1;
        rx_pos_reg    <= 4'd0;
        rx_mute_reg   <= rx_rd_err;
        rx_par_event  <= rx_rd_err;
        rx_corr_event <= rx_rd_corr;
        rx_judged_reg <= rx_rd_err || rx_rd_corr;
        rx_fixed_reg  <= 1'b0;
      end
      if (rx_late_fix) begin
        rx_fixed_reg <= 1'b1;
      end

      if (rx_load) begin
        m_rx_valid <= rx_send_reg;
        if (rx_send_reg) begin
          m_rx_data  <= rx_keep ? rx_rd_data[31:0] : 32'd0;
          m_rx_par   <= rx_keep ? rx_rd_data[32] : 1'b0;
          m_rx_last  <= rx_pos_last;
          rx_pos_reg <= rx_pos_reg + 4'd1;
          if (rx_pos_last) begin
            rx_release    <= 1'b1;
            rx_send_reg   <= 1'b0;
            rx_corr_event <= rx_fixed_reg || rx_late_fix;
          end
        end
      end
    end
  end

  // ===========================================================================
  // TX stream sink
  // ===========================================================================
  reg  [3:0] tx_pos_reg;
  reg        tx_skip_reg;
  reg        tx_frame_event;
  wire       tx_take = s_tx_valid && s_tx_ready;
  wire       tx_pos_last = (tx_pos_reg == tx_ch);

  // TX direction enable, registered from the static configuration
  reg     [15:0] tx_frame_en;
  reg            tx_enabled_reg;
  integer        tx_slot;

  always @(*) begin
    for (tx_slot = 0; tx_slot < 16; tx_slot = tx_slot + 1) begin
      tx_frame_en[tx_slot] = tx_en_reg[tx_slot] && (tx_slot[3:0] <= cfg_slots);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_enabled_reg <= 1'b0;
    end else begin
      tx_enabled_reg <= |tx_frame_en;
    end
  end

  // Without TX the sink drops frames at the pace the TX FIFO would free
  // them: four after the reset and one more at each frame event. A frame
  // once started is taken to its end, so the DMA never waits inside it.
  localparam [2:0] DROP_AHEAD = 3'd4;

  reg  [2:0] drop_credit_reg;
  reg        drop_frame_reg;
  wire       drop_take = tx_take && !tx_enabled_reg;
  wire       drop_start = drop_take && !drop_frame_reg;
  wire       drop_open = drop_frame_reg || (drop_credit_reg != 3'd0);

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      drop_credit_reg <= DROP_AHEAD;
      drop_frame_reg  <= 1'b0;
    end else begin
      if (drop_take) begin
        drop_frame_reg <= !s_tx_last;
      end
      if (ev_frame && !drop_start && (drop_credit_reg != DROP_AHEAD)) begin
        drop_credit_reg <= drop_credit_reg + 3'd1;
      end else if (drop_start && !ev_frame) begin
        drop_credit_reg <= drop_credit_reg - 3'd1;
      end
    end
  end

  // Hold off for one cycle after a commit, until the full flag has seen it.
  assign s_tx_ready  = running_reg && (tx_enabled_reg ? (!tx_full && !tx_commit) : drop_open);
  assign s_tx_closed = !running_reg;
  wire tx_keep = tx_take && tx_enabled_reg;

  // A frame whose last flag disagrees with the configured channel count is
  // dropped, and the sink realigns on the sample after the next last flag.
  always @(posedge clk) begin
    if (!dp_rst_n) begin
      tx_pos_reg     <= 4'd0;
      tx_skip_reg    <= 1'b0;
      tx_wr_en       <= 1'b0;
      tx_wr_slot     <= 4'd0;
      tx_wr_data     <= 33'd0;
      tx_commit      <= 1'b0;
      tx_frame_event <= 1'b0;
    end else begin
      tx_wr_en       <= 1'b0;
      tx_commit      <= 1'b0;
      tx_frame_event <= 1'b0;
      if (tx_keep) begin
        tx_wr_en   <= !tx_skip_reg;
        tx_wr_slot <= tx_pos_reg;
        tx_wr_data <= {s_tx_par, s_tx_data};
        if (s_tx_last) begin
          tx_pos_reg     <= 4'd0;
          tx_skip_reg    <= 1'b0;
          tx_commit      <= !tx_skip_reg && tx_pos_last;
          tx_frame_event <= !tx_skip_reg && !tx_pos_last;
        end else if (tx_pos_last) begin
          tx_skip_reg    <= 1'b1;
          tx_frame_event <= !tx_skip_reg;
        end else begin
          tx_pos_reg <= tx_pos_reg + 4'd1;
        end
      end
    end
  end

  // ===========================================================================
  // Frame timestamps and frame timer
  // ===========================================================================
  reg [31:0] time_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      time_reg    <= 32'd0;
      frame_event <= 1'b0;
      frame_time  <= 32'd0;
    end else begin
      time_reg    <= time_reg + 32'd1;
      frame_event <= ev_frame;
      if (ev_frame) begin
        frame_time <= time_reg;
      end
    end
  end

  reg  [23:0] idle_reg;
  reg  [23:0] clk_idle_reg;
  reg  [23:0] period_reg;
  reg         period_on_reg;
  reg         alive_prev_reg;
  reg         sync_lost_reg;
  reg         clk_lost_reg;
  reg         sync_lost_event;
  reg         clk_lost_event;
  wire        timer_on = (timeout_reg != 24'd0);
  wire        alive_edge = serial_alive ^ alive_prev_reg;

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      idle_reg        <= 24'd0;
      clk_idle_reg    <= 24'd0;
      period_reg      <= 24'd0;
      period_on_reg   <= 1'b0;
      alive_prev_reg  <= 1'b0;
      sync_lost_reg   <= 1'b0;
      clk_lost_reg    <= 1'b0;
      sync_lost_event <= 1'b0;
      clk_lost_event  <= 1'b0;
    end else begin
      alive_prev_reg  <= serial_alive;
      sync_lost_event <= 1'b0;
      clk_lost_event  <= 1'b0;

      // idle_reg counts from the release until the first frame event, which
      // therefore only arms the period
      if (ev_frame) begin
        idle_reg      <= 24'd0;
        period_on_reg <= 1'b1;
        if (period_on_reg) period_reg <= idle_reg + 24'd1;
        sync_lost_reg <= 1'b0;
      end else if (idle_reg != 24'hFF_FFFF) begin
        idle_reg <= idle_reg + 24'd1;
      end

      if (alive_edge) begin
        clk_idle_reg <= 24'd0;
        clk_lost_reg <= 1'b0;
      end else if (clk_idle_reg != 24'hFF_FFFF) begin
        clk_idle_reg <= clk_idle_reg + 24'd1;
      end

      // clock loss is reported only after sync loss
      if (timer_on && !ev_frame && !sync_lost_reg && (idle_reg >= timeout_reg)) begin
        sync_lost_reg   <= 1'b1;
        sync_lost_event <= 1'b1;
      end
      if (timer_on && !alive_edge && sync_lost_reg && !clk_lost_reg &&
          (clk_idle_reg >= timeout_reg)) begin
        clk_lost_reg   <= 1'b1;
        clk_lost_event <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Status, counters, interrupt and error log
  // ===========================================================================
  reg [7:0] sticky_reg;
  reg [15:0] sync_cnt_reg;
  reg [15:0] ovf_cnt_reg;
  reg [15:0] unf_cnt_reg;
  reg [15:0] par_cnt_reg;
  reg [31:0] rx_frames_reg;

  // sticky bit order follows RDN_TDM_ST_SYNC_ERR upward
  wire [7:0] events = {
    tx_frame_event,
    ev_tx_par,
    rx_par_event,
    ev_tx_unf,
    ev_rx_ovf,
    clk_lost_event,
    sync_lost_event,
    ev_sync_err
  };

  // frames with a storage error, corrected or muted, in both directions
  wire [1:0] store_events = {1'b0, rx_par_event || rx_corr_event} + {1'b0, ev_tx_par || ev_tx_corr};

  wire [7:0] sticky_clear = (write_ok && is_status) ? (rb_wdata[15:8] & wmask[15:8]) : 8'd0;
  wire cnt_clear = write_ok;

  function [15:0] bump;
    input [15:0] value;
    input [1:0] amount;
    reg [16:0] sum;
    begin
      sum  = {1'b0, value} + {15'd0, amount};
      bump = sum[16] ? 16'hFFFF : sum[15:0];
    end
  endfunction

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      sticky_reg    <= 8'd0;
      sync_cnt_reg  <= 16'd0;
      ovf_cnt_reg   <= 16'd0;
      unf_cnt_reg   <= 16'd0;
      par_cnt_reg   <= 16'd0;
      rx_frames_reg <= 32'd0;
      irq           <= 1'b0;
      err_valid     <= 1'b0;
      err_uncorr    <= 1'b0;
      err_synd      <= 8'd0;
      err_addr      <= 32'd0;
    end else begin
      sticky_reg <= (sticky_reg & ~sticky_clear) | events;

      if (cnt_clear && is_sync_cnt) begin
        sync_cnt_reg <= 16'd0;
      end else begin
        sync_cnt_reg <= bump(sync_cnt_reg, {1'b0, ev_sync_err} + {1'b0, sync_lost_event});
      end
      if (cnt_clear && is_ovf_cnt) begin
        ovf_cnt_reg <= 16'd0;
      end else begin
        ovf_cnt_reg <= bump(ovf_cnt_reg, {1'b0, ev_rx_ovf});
      end
      if (cnt_clear && is_unf_cnt) begin
        unf_cnt_reg <= 16'd0;
      end else begin
        unf_cnt_reg <= bump(unf_cnt_reg, {1'b0, ev_tx_unf});
      end
      if (cnt_clear && is_par_cnt) begin
        par_cnt_reg <= 16'd0;
      end else begin
        par_cnt_reg <= bump(par_cnt_reg, store_events);
      end
      if (cnt_clear && is_rx_frames) begin
        rx_frames_reg <= 32'd0;
      end else if (rx_release) begin
        rx_frames_reg <= rx_frames_reg + 32'd1;
      end

      irq        <= |(events & irq_en_reg);

      err_valid  <= |events || rx_corr_event || ev_tx_corr;
      err_uncorr <= rx_par_event || ev_tx_par;
      err_addr   <= time_reg;
      if (rx_par_event) begin
        err_synd <= `RDN_TDM_SYND_RX_PAR;
      end else if (ev_tx_par) begin
        err_synd <= `RDN_TDM_SYND_TX_PAR;
      end else if (rx_corr_event) begin
        err_synd <= `RDN_TDM_SYND_RX_CORR;
      end else if (ev_tx_corr) begin
        err_synd <= `RDN_TDM_SYND_TX_CORR;
      end else if (ev_rx_ovf) begin
        err_synd <= `RDN_TDM_SYND_RX_OVF;
      end else if (ev_tx_unf) begin
        err_synd <= `RDN_TDM_SYND_TX_UNF;
      end else if (ev_sync_err) begin
        err_synd <= `RDN_TDM_SYND_SYNC_ERR;
      end else if (sync_lost_event) begin
        err_synd <= `RDN_TDM_SYND_SYNC_LOST;
      end else if (clk_lost_event) begin
        err_synd <= `RDN_TDM_SYND_CLK_LOST;
      end else begin
        err_synd <= `RDN_TDM_SYND_TX_FRAME;
      end
    end
  end

  // ===========================================================================
  // Register read and reply
  // ===========================================================================
  reg [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    if (is_ctrl) read_value = {29'd0, ack_seen, !running_reg, ctrl_reset_reg};
    if (is_cfg) read_value = cfg_word;
    if (is_div) read_value = {24'd0, div_reg};
    if (is_timeout) read_value = {8'd0, timeout_reg};
    if (is_rx_en) read_value = {16'd0, rx_en_reg};
    if (is_tx_en) read_value = {16'd0, tx_en_reg};
    if (is_rx_map0) read_value = rx_map_reg[31:0];
    if (is_rx_map1) read_value = rx_map_reg[63:32];
    if (is_tx_map0) read_value = tx_map_reg[31:0];
    if (is_tx_map1) read_value = tx_map_reg[63:32];
    if (is_irq_en) read_value = {16'd0, irq_en_reg, 8'd0};
    if (is_status) read_value = {16'd0, sticky_reg, 7'd0, serial_locked};
    if (is_sync_cnt) read_value = {16'd0, sync_cnt_reg};
    if (is_ovf_cnt) read_value = {16'd0, ovf_cnt_reg};
    if (is_unf_cnt) read_value = {16'd0, unf_cnt_reg};
    if (is_par_cnt) read_value = {16'd0, par_cnt_reg};
    if (is_period) read_value = {8'd0, period_reg};
    if (is_rx_frames) read_value = rx_frames_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_ack   <= 1'b0;
      rb_rdata <= 32'd0;
      rb_err   <= 1'b0;
    end else begin
      rb_ack   <= hit;
      rb_err   <= hit && access_err;
      rb_rdata <= (hit && !rb_write && !access_err) ? read_value : 32'd0;
    end
  end

endmodule
