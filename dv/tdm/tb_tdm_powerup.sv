// =============================================================================
// tb_tdm_powerup.sv : ports from a random power-up through both resets
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_tdm_regs.vh"

module tb_tdm_powerup;

  localparam int PORTS           = 8;
  localparam int SLAVES          = 4;
  localparam int CLK_HALF        = 1389;
  localparam int MCLK_HALF       = 10173;
  localparam int BCLK_HALF       = 20345;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int BOTH_CYCLES     = 40;
  localparam int FRAMES_CHECKED  = 8;
  localparam logic [19:0] WIN    = 20'h04000;

  // ===========================================================================
  // Clocks, resets, seed and watchdog
  // ===========================================================================
  logic clk = 1'b0;
  logic mclk = 1'b0;
  logic rst_n = 1'b0;
  logic mclk_rst_n = 1'b0;

  always #(CLK_HALF) clk = !clk;
  always #(MCLK_HALF) mclk = !mclk;

  int unsigned seed = 1;
  int errors = 0;
  longint cycles = 0;
  bit mclk_first;
  int rst_extra;
  int fall[PORTS];
  int bclk_phase[PORTS];
  int run_go = 0;
  int runs_done[PORTS];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    mclk_first = 1'($urandom);
    rst_extra  = mclk_first ? 60 + int'($urandom % 241) : 0;
    for (int p = 0; p < PORTS; p++) begin
      fall[p]       = int'($urandom % 2);
      bclk_phase[p] = int'($urandom % (2 * BCLK_HALF));
      runs_done[p]  = 0;
    end
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      errors++;
      $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  function automatic logic [31:0] sample(int fid, int slot);
    return {8'(fid), 8'(slot), 16'(fid * 7 + slot * 3) ^ 16'h5A00};
  endfunction

  // ===========================================================================
  // Ports
  // ===========================================================================
  wire [PORTS-1:0]    rb_req_all;
  wire [PORTS-1:0]    rb_write_all;
  wire [PORTS*20-1:0] rb_addr_all;
  wire [PORTS*32-1:0] rb_wdata_all;
  wire [PORTS-1:0]    rb_ack_all;
  wire [PORTS*32-1:0] rb_rdata_all;
  wire [PORTS-1:0]    rb_err_all;
  wire [PORTS-1:0]    m_rx_valid_all;
  wire [PORTS*32-1:0] m_rx_data_all;
  wire [PORTS-1:0]    m_rx_par_all;
  wire [PORTS-1:0]    m_rx_last_all;
  wire [PORTS-1:0]    s_tx_valid_all;
  wire [PORTS-1:0]    s_tx_ready_all;
  wire [PORTS-1:0]    s_tx_closed_all;
  wire [PORTS*32-1:0] s_tx_data_all;
  wire [PORTS-1:0]    s_tx_par_all;
  wire [PORTS-1:0]    s_tx_last_all;
  wire [PORTS-1:0]    tdm_bclk_i_all;
  wire [PORTS-1:0]    tdm_fsync_i_all;
  wire [PORTS-1:0]    tdm_sdin_all;
  wire [PORTS-1:0]    tdm_sdout_all;

  tb_tdm_powerup_ports #(
      .PORTS(PORTS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .mclk       (mclk),
      .mclk_rst_n (mclk_rst_n),
      .rb_req     (rb_req_all),
      .rb_write   (rb_write_all),
      .rb_addr    (rb_addr_all),
      .rb_wdata   (rb_wdata_all),
      .rb_ack     (rb_ack_all),
      .rb_rdata   (rb_rdata_all),
      .rb_err     (rb_err_all),
      .m_rx_valid (m_rx_valid_all),
      .m_rx_data  (m_rx_data_all),
      .m_rx_par   (m_rx_par_all),
      .m_rx_last  (m_rx_last_all),
      .s_tx_valid (s_tx_valid_all),
      .s_tx_ready (s_tx_ready_all),
      .s_tx_closed(s_tx_closed_all),
      .s_tx_data  (s_tx_data_all),
      .s_tx_par   (s_tx_par_all),
      .s_tx_last  (s_tx_last_all),
      .tdm_bclk_i (tdm_bclk_i_all),
      .tdm_fsync_i(tdm_fsync_i_all),
      .tdm_sdin   (tdm_sdin_all),
      .tdm_sdout  (tdm_sdout_all)
  );

  // ===========================================================================
  // Codecs, register accesses and checks
  // ===========================================================================
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    localparam bit SLAVE = (p < SLAVES);
    localparam logic IDLE = p % 2;

    logic        rb_req = 1'b0;
    logic        rb_write = 1'b0;
    logic [19:0] rb_addr = '0;
    logic [31:0] rb_wdata = '0;
    logic        rb_ack;
    logic [31:0] rb_rdata;
    logic        rb_err;

    logic        m_rx_valid;
    logic [31:0] m_rx_data;
    logic        m_rx_par;
    logic        m_rx_last;
    logic        s_tx_valid = 1'b0;
    logic        s_tx_ready;
    logic        s_tx_closed;
    logic [31:0] s_tx_data = '0;
    logic        s_tx_last = 1'b0;
    logic        tdm_bclk_i = IDLE;
    logic        tdm_fsync_i = 1'b0;
    logic        tdm_sdin = 1'b0;

    assign rb_req_all[p]           = rb_req;
    assign rb_write_all[p]         = rb_write;
    assign rb_addr_all[p*20+:20]   = rb_addr;
    assign rb_wdata_all[p*32+:32]  = rb_wdata;
    assign rb_ack                  = rb_ack_all[p];
    assign rb_rdata                = rb_rdata_all[p*32+:32];
    assign rb_err                  = rb_err_all[p];
    assign m_rx_valid              = m_rx_valid_all[p];
    assign m_rx_data               = m_rx_data_all[p*32+:32];
    assign m_rx_par                = m_rx_par_all[p];
    assign m_rx_last               = m_rx_last_all[p];
    assign s_tx_valid_all[p]       = s_tx_valid;
    assign s_tx_ready              = s_tx_ready_all[p];
    assign s_tx_closed             = s_tx_closed_all[p];
    assign s_tx_data_all[p*32+:32] = s_tx_data;
    assign s_tx_par_all[p]         = ^s_tx_data;
    assign s_tx_last_all[p]        = s_tx_last;
    assign tdm_bclk_i_all[p]       = tdm_bclk_i;
    assign tdm_fsync_i_all[p]      = tdm_fsync_i;
    // a master port receives its own SDOUT
    assign tdm_sdin_all[p]         = SLAVE ? tdm_sdin : tdm_sdout_all[p];

    // codec of a slave port, running from power-up
    // Two 32-bit slots a frame with FSYNC high for the first bit, launched on
    // the edge opposite to the one that the port samples.
    int codec_fid = 0;
    int codec_bit = 0;

    if (SLAVE) begin : g_codec
      initial begin
        #(bclk_phase[p]);
        forever #(BCLK_HALF) tdm_bclk_i = !tdm_bclk_i;
      end

      always @(posedge tdm_bclk_i or negedge tdm_bclk_i) begin
        if (tdm_bclk_i == fall[p]) begin
          logic [31:0] word;
          word = sample(codec_fid, codec_bit / 32);
          tdm_fsync_i <= (codec_bit == 0);
          tdm_sdin    <= word[31-codec_bit%32];
          if (codec_bit == 63) begin
            codec_bit = 0;
            codec_fid++;
          end else begin
            codec_bit++;
          end
        end
      end
    end

    // TX source of a master port, always offering two-sample frames
    // A closed sink drops the rest of the frame on offer, as the DMA does.
    int tx_next = 0;

    always @(posedge clk) begin
      if (!SLAVE && run_go > 0) begin
        if (s_tx_closed) begin
          if (tx_next % 2 == 1) tx_next = tx_next + 1;
          s_tx_valid <= 1'b0;
        end else begin
          if (s_tx_valid && s_tx_ready) tx_next = tx_next + 1;
          s_tx_valid <= 1'b1;
          s_tx_data  <= {8'(tx_next / 2), 8'(tx_next % 2), 16'hA55A};
          s_tx_last  <= (tx_next % 2 == 1);
        end
      end
    end

    // RX stream check
    // A slave port's frames carry the codec numbering, and a master port's
    // carry the TX samples it sent, so the frame order is checked on both.
    logic [31:0] rx_word[2];
    int rx_pos = 0;
    int rx_frames = 0;
    int rx_last_fid = -1;

    always @(posedge clk) begin
      if (rst_n && m_rx_valid) begin
        if (^{m_rx_par, m_rx_data} !== 1'b0) begin
          errors++;
          $error("port %0d: RX sample 0x%08h with wrong parity", p, m_rx_data);
        end
        if (m_rx_last !== (rx_pos == 1)) begin
          errors++;
          $error("port %0d: RX last flag at position %0d", p, rx_pos);
        end
        if (rx_pos < 2) rx_word[rx_pos] = m_rx_data;
        rx_pos++;
        // A master port's RX frames start one frame ahead of its TX frames,
        // so silent frames at the start of a run are skipped.
        if (m_rx_last === 1'b1 && !SLAVE && rx_last_fid < 0 && rx_word[0] === 32'd0 && rx_word[1] === 32'd0) begin
          rx_pos = 0;
        end else if (m_rx_last === 1'b1) begin
          int fid;
          fid = int'(rx_word[0][31:24]);
          for (int q = 0; q < 2; q++) begin
            logic [31:0] expected;
            expected = SLAVE ? sample(fid, q) : {8'(fid), 8'(q), 16'hA55A};
            if (rx_word[q] !== expected) begin
              errors++;
              $error("port %0d: RX frame %0d position %0d: 0x%08h, expected 0x%08h", p, fid, q, rx_word[q],
                     expected);
            end
          end
          if (rx_last_fid >= 0 && fid != ((rx_last_fid + 1) & 255)) begin
            errors++;
            $error("port %0d: RX frame %0d follows frame %0d", p, fid, rx_last_fid);
          end
          rx_last_fid = fid;
          rx_frames++;
          rx_pos = 0;
        end
      end
    end

    // register bus
    task automatic reg_access(input bit write, input logic [11:0] offset, input logic [31:0] wdata,
                              output logic [31:0] rdata);
      @(posedge clk);
      rb_req   <= 1'b1;
      rb_write <= write;
      rb_addr  <= WIN | {8'd0, offset};
      rb_wdata <= wdata;
      do @(negedge clk); while (!rb_ack);
      rdata = rb_rdata;
      if (rb_err) begin
        errors++;
        $error("port %0d: %s 0x%03h refused", p, write ? "write" : "read", offset);
      end
      @(posedge clk);
      rb_req <= 1'b0;
    endtask

    // configuration, release and eight frames, once for each run
    initial begin
      logic [31:0] value;
      logic [31:0] cfg;
      for (int run = 1; run <= 2; run++) begin
        wait (run_go == run);
        do reg_access(1'b0, `RDN_TDM_CTRL, 32'd0, value); while (value[`RDN_TDM_CTRL_SERIAL_RESET] !== 1'b1);
        cfg = '0;
        cfg[`RDN_TDM_CFG_MASTER]    = !SLAVE;
        cfg[`RDN_TDM_CFG_BCLK_FALL] = fall[p][0];
        cfg[`RDN_TDM_CFG_SLOTS]     = 4'd1;
        cfg[`RDN_TDM_CFG_SLOT_W]    = `RDN_TDM_SLOT_W32;
        cfg[`RDN_TDM_CFG_RX_CH]     = 4'd1;
        cfg[`RDN_TDM_CFG_TX_CH]     = 4'd1;
        reg_access(1'b1, `RDN_TDM_CFG, cfg, value);
        reg_access(1'b1, `RDN_TDM_DIV, 32'(p % 3), value);
        reg_access(1'b1, `RDN_TDM_RX_EN, 32'h0000_0003, value);
        reg_access(1'b1, `RDN_TDM_TX_EN, SLAVE ? 32'h0 : 32'h0000_0003, value);
        reg_access(1'b1, `RDN_TDM_RX_MAP0, 32'h0000_0010, value);
        reg_access(1'b1, `RDN_TDM_TX_MAP0, 32'h0000_0010, value);
        rx_last_fid = -1;
        rx_pos      = 0;
        rx_frames   = 0;
        reg_access(1'b1, `RDN_TDM_CTRL, 32'h0, value);
        do reg_access(1'b0, `RDN_TDM_CTRL, 32'd0, value); while (value[`RDN_TDM_CTRL_IN_RESET] !== 1'b0);

        wait (rx_frames >= FRAMES_CHECKED);
        reg_access(1'b0, `RDN_TDM_STATUS, 32'd0, value);
        if (!value[`RDN_TDM_ST_LOCKED] || value[`RDN_TDM_EVENTS] != 0) begin
          errors++;
          $error("port %0d: STATUS 0x%08h after run %0d", p, value, run);
        end
        $display("port %0d: run %0d, %0d RX frames checked, last frame %0d", p, run, rx_frames, rx_last_fid);
        runs_done[p] = run;
      end
    end

    // ===========================================================================
    // Reset state of the muxes and of the FIFO core side
    // ===========================================================================
    // From the sixth core cycle of rst_n on, every branch of both clock muxes
    // is closed, and from the fourth the core side of both frame FIFOs holds
    // its reset state, until the release of rst_n.
    int rst_cycles = 0;

    always @(posedge clk) begin
      if (rst_n) begin
        rst_cycles <= 0;
      end else begin
        rst_cycles <= rst_cycles + 1;
        if (rst_cycles >= 6) begin
          if ({dut.g_port[p].u_port.u_clk_mux.enable0_reg, dut.g_port[p].u_port.u_clk_mux.enable1_reg,
               dut.g_port[p].u_port.u_edge_mux.enable0_reg, dut.g_port[p].u_port.u_edge_mux.enable1_reg}
              !== 4'b0000) begin
            errors++;
            $error("port %0d: clock mux enables %b%b, edge mux enables %b%b in rst_n", p,
                   dut.g_port[p].u_port.u_clk_mux.enable0_reg, dut.g_port[p].u_port.u_clk_mux.enable1_reg,
                   dut.g_port[p].u_port.u_edge_mux.enable0_reg, dut.g_port[p].u_port.u_edge_mux.enable1_reg);
          end
        end
        if (rst_cycles >= 4) begin
          if ({dut.g_port[p].u_port.u_rx_fifo.rd_bin_reg, dut.g_port[p].u_port.u_rx_fifo.rd_gray_reg,
               dut.g_port[p].u_port.u_tx_fifo.wr_bin_reg, dut.g_port[p].u_port.u_tx_fifo.wr_gray_reg} !== 12'd0) begin
            errors++;
            $error("port %0d: FIFO core side RX %0d/%0d, TX %0d/%0d in rst_n", p,
                   dut.g_port[p].u_port.u_rx_fifo.rd_bin_reg, dut.g_port[p].u_port.u_rx_fifo.rd_gray_reg,
                   dut.g_port[p].u_port.u_tx_fifo.wr_bin_reg, dut.g_port[p].u_port.u_tx_fifo.wr_gray_reg);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  // The clear of the clock muxes is a register of clk, so a simulator can see
  // the branches of their power-up state pass an edge before the first clk
  // edge. Assertions are therefore switched on at the second clk edge.
  initial begin
    int hold;
    $assertoff;
    repeat (2) @(posedge clk);
    $asserton;
    $display("seed %0d: %s, rst_n held %0d cycles more", seed,
             mclk_first ? "mclk_rst_n released first" : "both released together", rst_extra);

    // power-up reset in the order of the seed
    repeat (BOTH_CYCLES) @(posedge clk);
    mclk_rst_n = 1'b1;
    repeat (rst_extra) @(posedge clk);
    rst_n = 1'b1;

    run_go = 1;
    for (int p = 0; p < PORTS; p++) wait (runs_done[p] >= 1);

    // rst_n alone during traffic, with the TX FIFOs of the master ports full
    repeat (int'($urandom % 1500)) @(posedge clk);
    hold = 8 + int'($urandom % 53);
    $display("%0t rst_n alone for %0d core cycles", $time, hold);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;

    run_go = 2;
    for (int p = 0; p < PORTS; p++) wait (runs_done[p] >= 2);

    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule

// =============================================================================
// Ports with their bus, streams and pins wired
// =============================================================================
module tb_tdm_powerup_ports #(
    parameter PORTS = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                mclk,
    input  wire                mclk_rst_n,
    input  wire [PORTS-1:0]    rb_req,
    input  wire [PORTS-1:0]    rb_write,
    input  wire [PORTS*20-1:0] rb_addr,
    input  wire [PORTS*32-1:0] rb_wdata,
    output wire [PORTS-1:0]    rb_ack,
    output wire [PORTS*32-1:0] rb_rdata,
    output wire [PORTS-1:0]    rb_err,
    output wire [PORTS-1:0]    m_rx_valid,
    output wire [PORTS*32-1:0] m_rx_data,
    output wire [PORTS-1:0]    m_rx_par,
    output wire [PORTS-1:0]    m_rx_last,
    input  wire [PORTS-1:0]    s_tx_valid,
    output wire [PORTS-1:0]    s_tx_ready,
    output wire [PORTS-1:0]    s_tx_closed,
    input  wire [PORTS*32-1:0] s_tx_data,
    input  wire [PORTS-1:0]    s_tx_par,
    input  wire [PORTS-1:0]    s_tx_last,
    input  wire [PORTS-1:0]    tdm_bclk_i,
    input  wire [PORTS-1:0]    tdm_fsync_i,
    input  wire [PORTS-1:0]    tdm_sdin,
    output wire [PORTS-1:0]    tdm_sdout
);

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    wire        frame_event;
    wire [31:0] frame_time;
    wire        err_valid;
    wire        err_uncorr;
    wire [ 7:0] err_synd;
    wire [31:0] err_addr;
    wire        irq;
    wire        tdm_bclk_o;
    wire        tdm_bclk_oe;
    wire        tdm_fsync_o;
    wire        tdm_fsync_oe;
    wire        tdm_sdout_oe;

    rdn_tdm_port #(
        .WINDOW(4'h4)
    ) u_port (
        .clk            (clk),
        .rst_n          (rst_n),
        .mclk           (mclk),
        .mclk_rst_n     (mclk_rst_n),
        .rb_req         (rb_req[p]),
        .rb_write       (rb_write[p]),
        .rb_addr        (rb_addr[p*20+:20]),
        .rb_wdata       (rb_wdata[p*32+:32]),
        .rb_wstrb       (4'hF),
        .rb_ack         (rb_ack[p]),
        .rb_rdata       (rb_rdata[p*32+:32]),
        .rb_err         (rb_err[p]),
        .m_rx_valid     (m_rx_valid[p]),
        .m_rx_ready     (1'b1),
        .m_rx_data      (m_rx_data[p*32+:32]),
        .m_rx_par       (m_rx_par[p]),
        .m_rx_last      (m_rx_last[p]),
        .s_tx_valid     (s_tx_valid[p]),
        .s_tx_ready     (s_tx_ready[p]),
        .s_tx_closed    (s_tx_closed[p]),
        .s_tx_data      (s_tx_data[p*32+:32]),
        .s_tx_par       (s_tx_par[p]),
        .s_tx_last      (s_tx_last[p]),
        .tdm_frame_event(frame_event),
        .tdm_frame_time (frame_time),
        .err_valid      (err_valid),
        .err_uncorr     (err_uncorr),
        .err_synd       (err_synd),
        .err_addr       (err_addr),
        .irq            (irq),
        .tdm_bclk_i     (tdm_bclk_i[p]),
        .tdm_bclk_o     (tdm_bclk_o),
        .tdm_bclk_oe    (tdm_bclk_oe),
        .tdm_fsync_i    (tdm_fsync_i[p]),
        .tdm_fsync_o    (tdm_fsync_o),
        .tdm_fsync_oe   (tdm_fsync_oe),
        .tdm_sdin       (tdm_sdin[p]),
        .tdm_sdout      (tdm_sdout[p]),
        .tdm_sdout_oe   (tdm_sdout_oe)
    );
  end

endmodule
