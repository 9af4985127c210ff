// =============================================================================
// rdn_tdm_port.v : TDM serial port with frame-atomic FIFOs
// =============================================================================

module rdn_tdm_port #(
    parameter [3:0] WINDOW      = 4'h4,
    parameter       FIFO_FRAMES = 4,
    parameter       FIFO_FW     = 2
) (
    input wire clk,
    input wire rst_n,
    input wire mclk,
    input wire mclk_rst_n,

    // register bus
    input  wire        rb_req,
    input  wire        rb_write,
    input  wire [19:0] rb_addr,
    input  wire [31:0] rb_wdata,
    input  wire [ 3:0] rb_wstrb,
    output wire        rb_ack,
    output wire [31:0] rb_rdata,
    output wire        rb_err,

    // RX stream source
    output wire        m_rx_valid,
    input  wire        m_rx_ready,
    output wire [31:0] m_rx_data,
    output wire        m_rx_par,
    output wire        m_rx_last,

    // TX stream sink
    input  wire        s_tx_valid,
    output wire        s_tx_ready,
    output wire        s_tx_closed,
    input  wire [31:0] s_tx_data,
    input  wire        s_tx_par,
    input  wire        s_tx_last,

    // frame events, errors and interrupt
    output wire        tdm_frame_event,
    output wire [31:0] tdm_frame_time,
    output wire        err_valid,
    output wire        err_uncorr,
    output wire [ 7:0] err_synd,
    output wire [31:0] err_addr,
    output wire        irq,

    // pins
    input  wire tdm_bclk_i,
    output wire tdm_bclk_o,
    output wire tdm_bclk_oe,
    input  wire tdm_fsync_i,
    output wire tdm_fsync_o,
    output wire tdm_fsync_oe,
    input  wire tdm_sdin,
    output wire tdm_sdout,
    output wire tdm_sdout_oe
);

  // ===========================================================================
  // Core side
  // ===========================================================================
  wire        port_reset_req;
  wire        port_running;
  wire        fifo_rst_n;
  wire        serial_in_reset;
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
  wire [15:0] rx_rd_check;
  wire        rx_rd_err;
  wire        rx_rd_corr;
  wire        rx_rd_fixed;
  wire        rx_empty;
  wire        rx_release;
  wire        tx_wr_en;
  wire [ 3:0] tx_wr_slot;
  wire [32:0] tx_wr_data;
  wire        tx_commit;
  wire        tx_full;

  wire        ev_frame;
  wire        ev_sync_err;
  wire        ev_rx_ovf;
  wire        ev_tx_unf;
  wire        ev_tx_par;
  wire        ev_tx_corr;
  wire        serial_locked;
  wire        serial_alive;
  wire        core_frame_event;

  rdn_tdm_core #(
      .WINDOW(WINDOW)
  ) u_core (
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
      .rx_rd_check     (rx_rd_check),
      .rx_rd_err       (rx_rd_err),
      .rx_rd_corr      (rx_rd_corr),
      .rx_rd_fixed     (rx_rd_fixed),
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
      .frame_event     (core_frame_event),
      .frame_time      (tdm_frame_time),
      .err_valid       (err_valid),
      .err_uncorr      (err_uncorr),
      .err_synd        (err_synd),
      .err_addr        (err_addr),
      .irq             (irq)
  );

  // spurious pulses from a serial reset arrive while the core side is held
  assign tdm_frame_event = core_frame_event && port_running;

  // ===========================================================================
  // Clock mux clears
  // ===========================================================================
  // Under mclk_rst_n the divider stops low, so the master branch passes no
  // clock and stays open, and a master port goes on with its frame when the
  // divider restarts. The edge mux closes instead. A running slave bit clock
  // closes its branches through its own synchronizers within three of its
  // periods, so the clear of a held mclk_rst_n waits 255 core cycles and
  // cuts no high phase of a bit clock of 4.3 MHz or more.
  localparam [7:0] MCLK_HOLD_CYCLES = 8'd255;

  wire       mclk_rst_core_n;
  reg  [7:0] mclk_hold_reg;
  reg  [1:0] clear_phase_reg;
  reg        reset_clear_reg;
  reg        edge_clear_reg;

  rdn_reset_sync u_mclk_rst_sync (
      .clk      (clk),
      .rst_in_n (mclk_rst_n),
      .rst_out_n(mclk_rst_core_n)
  );

  always @(posedge clk) begin
    if (mclk_rst_core_n) begin
      mclk_hold_reg <= 8'd0;
    end else if (!rst_n || (mclk_hold_reg == MCLK_HOLD_CYCLES)) begin
      mclk_hold_reg <= MCLK_HOLD_CYCLES;
    end else begin
      mclk_hold_reg <= mclk_hold_reg + 8'd1;
    end
  end

  // Under rst_n both clears drop for one core cycle in four. Simulation takes
  // an asynchronous clear on its rising edge only, so a clear that powered up
  // high would leave the mux as it powered up, while silicon holds it closed.
  // A branch needs several edges of its own clock to open, so one core cycle
  // without the clear opens none.
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_phase_reg <= clear_phase_reg + 2'd1;
      reset_clear_reg <= (clear_phase_reg != 2'd0);
      edge_clear_reg  <= (clear_phase_reg != 2'd0);
    end else begin
      clear_phase_reg <= 2'd0;
      reset_clear_reg <= 1'b0;
      edge_clear_reg  <= (mclk_hold_reg == MCLK_HOLD_CYCLES);
    end
  end

  // ===========================================================================
  // Bit clock selection
  // ===========================================================================
  wire bclk_master;
  wire bclk_master_pin;
  wire bclk_pin_inv;
  wire bclk_slave;
  wire master_rst_n;
  wire rise_rst_n;
  wire fall_rst_n;
  wire slave_rst_n;
  wire sclk;
  reg  mux_force_reg;

  rdn_tdm_bclk_div u_div (
      .mclk      (mclk),
      .mclk_rst_n(mclk_rst_n),
      .div       (cfg_div),
      .pin_invert(cfg_bclk_fall),
      .bclk      (bclk_master),
      .bclk_pin  (bclk_master_pin)
  );

  rdn_reset_sync u_master_rst (
      .clk      (bclk_master),
      .rst_in_n (mclk_rst_n),
      .rst_out_n(master_rst_n)
  );

  // slave edge select
  // The edge is picked by a clock mux of its own, because gating the pin with
  // the configuration bit would put a core register on the clock net. The
  // select is written only while the port is held in reset, and the port
  // reset force holds the rising edge until the port leaves it. The port mux
  // below needs at least two edges of the new polarity before it opens its
  // slave branch, so the serial side never leaves reset on the old edge.
  assign bclk_pin_inv = !tdm_bclk_i;

  rdn_reset_sync u_rise_rst (
      .clk      (tdm_bclk_i),
      .rst_in_n (mclk_rst_n),
      .rst_out_n(rise_rst_n)
  );

  rdn_reset_sync u_fall_rst (
      .clk      (bclk_pin_inv),
      .rst_in_n (mclk_rst_n),
      .rst_out_n(fall_rst_n)
  );

  rdn_clk_mux u_edge_mux (
      .clk0      (tdm_bclk_i),
      .clk1      (bclk_pin_inv),
      .rst0_n    (rise_rst_n),
      .rst1_n    (fall_rst_n),
      .sel       (cfg_bclk_fall),
      .clear     (edge_clear_reg),
      .force_clk0(mux_force_reg),
      .clk_out   (bclk_slave)
  );

  rdn_reset_sync u_slave_rst (
      .clk      (bclk_slave),
      .rst_in_n (mclk_rst_n),
      .rst_out_n(slave_rst_n)
  );

  // A port reset clears the input 1 branches of both muxes without a bit
  // clock and selects input 0, so the reset completes with the slave bit
  // clock stopped. The force is held low through rst_n, because the input 1
  // branches take the clear and the force as one asynchronous clear, which
  // must keep the rising edges of the clear.
  always @(posedge clk) begin
    if (!rst_n) mux_force_reg <= 1'b0;
    else mux_force_reg <= port_reset_req;
  end

  rdn_clk_mux u_clk_mux (
      .clk0      (bclk_master),
      .clk1      (bclk_slave),
      .rst0_n    (master_rst_n),
      .rst1_n    (slave_rst_n),
      .sel       (!cfg_master),
      .clear     (reset_clear_reg),
      .force_clk0(mux_force_reg),
      .clk_out   (sclk)
  );

  assign tdm_bclk_o  = bclk_master_pin;
  assign tdm_bclk_oe = cfg_master;

  // ===========================================================================
  // Serial side reset
  // ===========================================================================
  // Two synchronizers in series hold the serial side for a few more edges
  // while the clock mux leaves the forced clock. rst_n asserts the serial
  // reset through the clear of the port mux while the bit clock is stopped,
  // so the serial side is in reset at its first edge after rst_n, whatever
  // its synchronizers powered up as, and never sees the core side of a FIFO
  // flushed.
  wire srst_pre_n;
  wire srst_n;

  rdn_tdm_reset_sync u_serial_rst0 (
      .clk      (sclk),
      .clear    (reset_clear_reg),
      .rst_in_n (!port_reset_req),
      .rst_out_n(srst_pre_n)
  );

  rdn_tdm_reset_sync u_serial_rst1 (
      .clk      (sclk),
      .clear    (reset_clear_reg),
      .rst_in_n (srst_pre_n),
      .rst_out_n(srst_n)
  );

  assign serial_in_reset = !srst_n;

  // ===========================================================================
  // Serial engine
  // ===========================================================================
  wire        rx_wr_en;
  wire [ 3:0] rx_wr_slot;
  wire [32:0] rx_wr_data;
  wire        rx_commit;
  wire        rx_full;
  wire [ 3:0] tx_rd_slot;
  wire [32:0] tx_rd_data;
  wire [15:0] tx_rd_check;
  wire        tx_rd_err;
  wire        tx_rd_corr;
  wire        tx_rd_fixed;
  wire        tx_empty;
  wire        tx_release;
  wire        frame_pulse;
  wire        sync_err_pulse;
  wire        rx_ovf_pulse;
  wire        tx_unf_pulse;
  wire        tx_par_pulse;
  wire        tx_corr_pulse;
  wire        locked;
  wire        alive_toggle;
  wire        fsync_out;
  wire        serial_sdout_oe;

  rdn_tdm_serial u_serial (
      .sclk            (sclk),
      .srst_n          (srst_n),
      .cfg_master      (cfg_master),
      .cfg_fs_delay    (cfg_fs_delay),
      .cfg_fs_slot     (cfg_fs_slot),
      .cfg_fs_low      (cfg_fs_low),
      .cfg_slots       (cfg_slots),
      .cfg_slot_w      (cfg_slot_w),
      .cfg_rx_en       (cfg_rx_en),
      .cfg_rx_map      (cfg_rx_map),
      .cfg_tx_en       (cfg_tx_en),
      .cfg_tx_map      (cfg_tx_map),
      .cfg_tx_valid_pos(cfg_tx_valid_pos),
      .fsync_in        (tdm_fsync_i ^ cfg_fs_low),
      .sdin            (tdm_sdin),
      .fsync_out       (fsync_out),
      .sdout           (tdm_sdout),
      .sdout_oe        (serial_sdout_oe),
      .rx_wr_en        (rx_wr_en),
      .rx_wr_slot      (rx_wr_slot),
      .rx_wr_data      (rx_wr_data),
      .rx_commit       (rx_commit),
      .rx_full         (rx_full),
      .tx_rd_slot      (tx_rd_slot),
      .tx_rd_data      (tx_rd_data),
      .tx_rd_check     (tx_rd_check),
      .tx_rd_err       (tx_rd_err),
      .tx_rd_corr      (tx_rd_corr),
      .tx_rd_fixed     (tx_rd_fixed),
      .tx_empty        (tx_empty),
      .tx_release      (tx_release),
      .frame_pulse     (frame_pulse),
      .sync_err_pulse  (sync_err_pulse),
      .rx_ovf_pulse    (rx_ovf_pulse),
      .tx_unf_pulse    (tx_unf_pulse),
      .tx_par_pulse    (tx_par_pulse),
      .tx_corr_pulse   (tx_corr_pulse),
      .locked          (locked),
      .alive_toggle    (alive_toggle)
  );

  assign tdm_fsync_o  = fsync_out;
  assign tdm_fsync_oe = cfg_master;

  // The SDOUT enable is gated with the core-side run flag, because the serial
  // side is reset only after rst_n rises, through the handshake. The flag
  // rises while the serial enable is still low and falls on a reset request,
  // so the gate adds at most a runt inside a slot this port drives anyway.
  // The enable only leaves the chip, so no register here samples the mix.
  assign tdm_sdout_oe = serial_sdout_oe && port_running;

  // ===========================================================================
  // Frame FIFOs
  // ===========================================================================
  rdn_frame_fifo #(
      .FRAMES (FIFO_FRAMES),
      .FRAME_W(FIFO_FW),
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
      .FRAMES (FIFO_FRAMES),
      .FRAME_W(FIFO_FW),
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

  // ===========================================================================
  // Serial events into the core clock domain
  // ===========================================================================
  rdn_pulse_sync u_frame_sync (
      .src_clk  (sclk),
      .src_rst_n(srst_n),
      .src_pulse(frame_pulse),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(ev_frame)
  );

  rdn_pulse_sync u_sync_err_sync (
      .src_clk  (sclk),
      .src_rst_n(srst_n),
      .src_pulse(sync_err_pulse),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(ev_sync_err)
  );

  rdn_pulse_sync u_ovf_sync (
      .src_clk  (sclk),
      .src_rst_n(srst_n),
      .src_pulse(rx_ovf_pulse),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(ev_rx_ovf)
  );

  rdn_pulse_sync u_unf_sync (
      .src_clk  (sclk),
      .src_rst_n(srst_n),
      .src_pulse(tx_unf_pulse),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(ev_tx_unf)
  );

  rdn_pulse_sync u_par_sync (
      .src_clk  (sclk),
      .src_rst_n(srst_n),
      .src_pulse(tx_par_pulse),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(ev_tx_par)
  );

  rdn_pulse_sync u_corr_sync (
      .src_clk  (sclk),
      .src_rst_n(srst_n),
      .src_pulse(tx_corr_pulse),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(ev_tx_corr)
  );

  rdn_sync #(
      .WIDTH (2),
      .STAGES(2)
  ) u_level_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({alive_toggle, locked}),
      .q    ({serial_alive, serial_locked})
  );

endmodule
