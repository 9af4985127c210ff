// =============================================================================
// tb_power.sv : TDM ports after random power-up and reset orders
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"
`include "rdn_tdm_regs.vh"
`include "rdn_dma_regs.vh"
`include "rdn_dmem_regs.vh"

module tb_power;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int          CLK_HALF_PS  = 1389;    // 360 MHz
  localparam int          MCLK_HALF_PS = 10173;   // 49.152 MHz
  localparam int          CLK_PS       = 2 * CLK_HALF_PS;
  localparam int          MCLK_PS      = 2 * MCLK_HALF_PS;
  localparam int          PORTS        = 4;
  localparam int          RESET_CYCLES = 40;
  localparam int          BCLK_START   = 200;     // clk cycles after both releases
  localparam int          RX_DESCS     = 2;
  localparam int          RX_LEN       = 4;       // frames per RX descriptor
  localparam int          RX_FRAMES    = RX_DESCS * RX_LEN;
  localparam int          TX_DESCS     = 4;
  localparam int          TX_SPAN      = 20000;   // clk cycles of TX frames left after the RX ring
  localparam int          SILENT_MAX   = 2;       // frames before the first looped-back frame
  localparam longint      WATCHDOG     = 600_000;
  localparam logic [19:0] DMEM_WINDOW  = 20'h4_0000;

  // data memory layout of port p, byte addresses
  localparam logic [31:0] RING_BASE    = 32'h0000_1000;
  localparam logic [31:0] RX_BUF_BASE  = 32'h0000_4000;
  localparam logic [31:0] TX_BUF_BASE  = 32'h0000_8000;
  localparam logic [31:0] RING_STRIDE  = 32'h0000_0100;
  localparam logic [31:0] PORT_STRIDE  = 32'h0000_1000;
  localparam logic [31:0] BUF_STRIDE   = 32'h0000_0400;
  localparam logic [31:0] RX_MARK      = 32'hDEAD_0000;

  // reset orders, drawn from the seed
  localparam int          TOGETHER     = 0;       // both released in one instant
  localparam int          MCLK_FIRST   = 1;       // rst_n 60 to 300 cycles later
  localparam int          RST_FIRST    = 2;       // mclk_rst_n 0 to 300 cycles later
  localparam int          RST_ALONE    = 3;       // together, then rst_n alone in traffic

  // ===========================================================================
  // Clocks
  // ===========================================================================
  logic clk = 1'b0;
  logic mclk = 1'b0;
  logic rst_n;
  logic mclk_rst_n;

  always #(CLK_HALF_PS) clk = !clk;

  initial begin
    #(3217);
    forever #(MCLK_HALF_PS) mclk = !mclk;
  end

  // ===========================================================================
  // Failure count, cycle count and watchdog
  // ===========================================================================
  longint      cycle = 0;
  bit          test_failed = 1'b0;
  int unsigned checks = 0;
  int unsigned fails = 0;

  function automatic void fail(input string text);
    if (fails < 20) $error("%s", text);
    test_failed = 1'b1;
    fails++;
  endfunction

  function automatic void check(input bit condition, input string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG) begin
      fail($sformatf("watchdog: test still running after %0d cycles", WATCHDOG));
      $finish;
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // ===========================================================================
  // Port settings
  // ===========================================================================
  typedef struct {
    bit          master;
    bit          early;         // tdm_bclk_i runs from power-up
    int          slots;
    int          slot_bits;
    logic [1:0]  slot_code;
    int          width;         // positions of a stream frame
    logic [15:0] enables;
    logic [63:0] map;
    bit          fs_delay;
    bit          fs_low;
    bit          bclk_fall;
    int          div;
    int          bclk_half_ps;  // codec bit clock of a slave port
    int          frame_cycles;
    int          tx_len;        // frames per TX descriptor
  } port_setting_t;

  port_setting_t setting[PORTS];
  bit            settings_ready = 1'b0;
  bit            codec_run[PORTS];

  function automatic void choose_port(input int p);
    port_setting_t s;
    int            order[16];
    int            frame_bits;
    longint        frame_ps;
    int            tx_frames;

    s.master    = 1'($urandom_range(0, 1));
    s.early     = 1'($urandom_range(0, 1));
    s.slots     = $urandom_range(1, 16);
    s.slot_code = s.slots <= 8 ? 2'($urandom_range(0, 2)) : `RDN_TDM_SLOT_W16;
    s.slot_bits = 16 + 8 * int'(s.slot_code);
    s.width     = $urandom_range(1, s.slots);
    s.fs_delay  = 1'($urandom_range(0, 1));
    s.fs_low    = 1'($urandom_range(0, 1));
    s.bclk_fall = 1'($urandom_range(0, 1));

    // random slots carry the positions 0 to width - 1, the same both ways
    for (int i = 0; i < 16; i++) order[i] = i;
    for (int i = s.slots - 1; i > 0; i--) begin
      int j;
      int t;
      j        = $urandom_range(0, i);
      t        = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    s.enables = '0;
    s.map     = '0;
    for (int k = 0; k < s.width; k++) begin
      s.enables[order[k]]       = 1'b1;
      s.map[4*order[k]+:4]      = 4'(k);
    end

    frame_bits     = s.slots * s.slot_bits;
    s.div          = frame_bits <= 128 ? $urandom_range(0, 1) : 0;
    s.bclk_half_ps = $urandom_range(20000, 25000);
    frame_ps       = longint'(frame_bits) * (s.master ? 2 * (s.div + 1) * MCLK_PS : 2 * s.bclk_half_ps);
    s.frame_cycles = int'(frame_ps / CLK_PS);
    tx_frames      = RX_FRAMES + SILENT_MAX + 2 + TX_SPAN / s.frame_cycles;
    s.tx_len       = (tx_frames + TX_DESCS - 1) / TX_DESCS;
    setting[p]     = s;
  endfunction

  function automatic logic [31:0] port_format(input int p);
    return 32'(setting[p].master) | (32'(setting[p].fs_delay) << `RDN_TDM_CFG_FS_DELAY) |
           (32'(setting[p].fs_low) << `RDN_TDM_CFG_FS_LOW) | (32'(setting[p].bclk_fall) << `RDN_TDM_CFG_BCLK_FALL) |
           (32'(setting[p].slots - 1) << 6) | (32'(setting[p].slot_code) << 10) |
           (32'(setting[p].width - 1) << 12) | (32'(setting[p].width - 1) << 16);
  endfunction

  // a slot of 16 or 24 bits carries the upper bits of its sample
  function automatic logic [31:0] slot_mask(input int p);
    return setting[p].slot_bits == 16 ? 32'hFFFF_0000 : setting[p].slot_bits == 24 ? 32'hFFFF_FF00 : 32'hFFFF_FFFF;
  endfunction

  // the upper 16 bits name the port, the position and the frame
  function automatic logic [31:0] sample(input int p, input int serial, input int position);
    return {1'b1, 3'(p), 4'(position), 8'(serial), 8'(serial * 5 + position * 3), 8'(8'h3C ^ 8'(position))};
  endfunction

  // ===========================================================================
  // Codecs and pads
  // ===========================================================================
  // Every port loops SDOUT back to its own SDIN. A slave port takes BCLK and
  // FSYNC from its codec, which runs from power-up or starts after the chip
  // reset. A master port drives both, and its codec clock, if it runs from
  // power-up, stops before the port is configured.
  logic [PORTS-1:0] tdm_bclk_i;
  logic [PORTS-1:0] tdm_bclk_o;
  logic [PORTS-1:0] tdm_bclk_oe;
  logic [PORTS-1:0] tdm_fsync_i;
  logic [PORTS-1:0] tdm_fsync_o;
  logic [PORTS-1:0] tdm_fsync_oe;
  logic [PORTS-1:0] tdm_sdin;
  logic [PORTS-1:0] tdm_sdout;
  logic [PORTS-1:0] tdm_sdout_oe;

  for (genvar p = 0; p < PORTS; p++) begin : g_codec
    logic bclk = 1'b0;
    logic fsync = 1'b0;
    int   launched = 0;

    // FSYNC is launched on the edge opposite to the port's sampling edge
    initial begin
      wait (settings_ready);
      bclk  = 1'b0;
      fsync = setting[p].fs_low;
      #($urandom_range(1, 2 * setting[p].bclk_half_ps));
      forever begin
        #(setting[p].bclk_half_ps);
        if (codec_run[p]) begin
          bclk = !bclk;
          if (bclk == setting[p].bclk_fall) begin
            launched = (launched + 1) % (setting[p].slots * setting[p].slot_bits);
            fsync    = (launched == (setting[p].fs_delay ? setting[p].slots * setting[p].slot_bits - 1 : 0)) ^
                       setting[p].fs_low;
          end
        end
      end
    end

    assign tdm_bclk_i[p]  = tdm_bclk_oe[p] === 1'b1 ? tdm_bclk_o[p] : bclk;
    assign tdm_fsync_i[p] = tdm_fsync_oe[p] === 1'b1 ? tdm_fsync_o[p] : fsync;
    assign tdm_sdin[p]    = tdm_sdout_oe[p] === 1'b1 && tdm_sdout[p] === 1'b1;
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic [19:0]  s_apb_paddr;
  logic         s_apb_psel;
  logic         s_apb_penable;
  logic         s_apb_pwrite;
  logic [31:0]  s_apb_pwdata;
  logic [3:0]   s_apb_pstrb;
  logic [2:0]   s_apb_pprot;
  logic [31:0]  s_apb_prdata;
  logic         s_apb_pready;
  logic         s_apb_pslverr;

  logic [3:0]   m_axi_awid;
  logic [31:0]  m_axi_awaddr;
  logic [7:0]   m_axi_awlen;
  logic [2:0]   m_axi_awsize;
  logic [1:0]   m_axi_awburst;
  logic         m_axi_awlock;
  logic [3:0]   m_axi_awcache;
  logic [2:0]   m_axi_awprot;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0]  m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [3:0]   m_axi_bid;
  logic [1:0]   m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [3:0]   m_axi_arid;
  logic [31:0]  m_axi_araddr;
  logic [7:0]   m_axi_arlen;
  logic [2:0]   m_axi_arsize;
  logic [1:0]   m_axi_arburst;
  logic         m_axi_arlock;
  logic [3:0]   m_axi_arcache;
  logic [2:0]   m_axi_arprot;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [3:0]   m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0]   m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;

  logic         irq_host;
  logic         fault_correctable;
  logic         fault_uncorrectable;

  rdn_dsp_top dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .mclk               (mclk),
      .mclk_rst_n         (mclk_rst_n),
      .instance_id        (2'd1),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awlock       (m_axi_awlock),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arlock       (m_axi_arlock),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .tdm_bclk_i         (tdm_bclk_i),
      .tdm_bclk_o         (tdm_bclk_o),
      .tdm_bclk_oe        (tdm_bclk_oe),
      .tdm_fsync_i        (tdm_fsync_i),
      .tdm_fsync_o        (tdm_fsync_o),
      .tdm_fsync_oe       (tdm_fsync_oe),
      .tdm_sdin           (tdm_sdin),
      .tdm_sdout          (tdm_sdout),
      .tdm_sdout_oe       (tdm_sdout_oe),
      .irq_host           (irq_host),
      .fault_correctable  (fault_correctable),
      .fault_uncorrectable(fault_uncorrectable)
  );

  // the core is never started, so the memory sees no traffic
  tb_axi_mem #(
      .ID_W  (4),
      .DATA_W(128)
  ) u_memory (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (m_axi_awid),
      .s_axi_awaddr (m_axi_awaddr),
      .s_axi_awlen  (m_axi_awlen),
      .s_axi_awsize (m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_wdata  (m_axi_wdata),
      .s_axi_wstrb  (m_axi_wstrb),
      .s_axi_wlast  (m_axi_wlast),
      .s_axi_wvalid (m_axi_wvalid),
      .s_axi_wready (m_axi_wready),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp),
      .s_axi_bvalid (m_axi_bvalid),
      .s_axi_bready (m_axi_bready),
      .s_axi_arid   (m_axi_arid),
      .s_axi_araddr (m_axi_araddr),
      .s_axi_arlen  (m_axi_arlen),
      .s_axi_arsize (m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_rid    (m_axi_rid),
      .s_axi_rdata  (m_axi_rdata),
      .s_axi_rresp  (m_axi_rresp),
      .s_axi_rlast  (m_axi_rlast),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (m_axi_rready)
  );

  // ===========================================================================
  // APB driver
  // ===========================================================================
  task automatic apb_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int   waited;
    logic ready;
    @(posedge clk);
    s_apb_psel    <= 1'b1;
    s_apb_penable <= 1'b0;
    s_apb_pwrite  <= write;
    s_apb_paddr   <= addr;
    s_apb_pwdata  <= write ? wdata : 32'h0;
    s_apb_pstrb   <= write ? 4'hF : 4'h0;
    s_apb_pprot   <= 3'b000;
    @(posedge clk);
    s_apb_penable <= 1'b1;
    waited = 0;

    // sampled at the falling edge, clear of the design's own updates
    do begin
      @(negedge clk);
      ready = s_apb_pready;
      rdata = s_apb_prdata;
      err   = s_apb_pslverr;
      @(posedge clk);
      waited++;
    end while (ready !== 1'b1 && waited < 2000);
    if (ready !== 1'b1) begin
      fail($sformatf("APB access to %05h got no PREADY", addr));
      err = 1'b1;
    end
    s_apb_psel    <= 1'b0;
    s_apb_penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [19:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit          err;
    apb_access(1'b1, addr, data, unused, err);
    if (err) fail($sformatf("APB write %05h = %08h answered PSLVERR", addr, data));
  endtask

  task automatic apb_read(input logic [19:0] addr, output logic [31:0] data);
    bit err;
    apb_access(1'b0, addr, 32'h0, data, err);
    if (err) fail($sformatf("APB read %05h answered PSLVERR", addr));
  endtask

  function automatic logic [19:0] tdm_reg(input int p, input logic [11:0] offset);
    return {4'h0, 4'(`RDN_WIN_TDM0 + p), offset};
  endfunction

  function automatic logic [19:0] dma_reg(input int channel, input logic [4:0] offset);
    return {4'h0, `RDN_WIN_DMA, 12'(`RDN_DMA_CH_BASE + `RDN_DMA_CH_STRIDE * channel + 12'(offset))};
  endfunction

  task automatic dmem_write(input logic [31:0] addr, input logic [31:0] data);
    apb_write(DMEM_WINDOW + 20'(addr), data);
  endtask

  task automatic dmem_read(input logic [31:0] addr, output logic [31:0] data);
    apb_read(DMEM_WINDOW + 20'(addr), data);
  endtask

  // ===========================================================================
  // Rings, ports and channels
  // ===========================================================================
  // Port p uses RX channel p and TX channel 4 + p. Its RX ring holds
  // RX_FRAMES frames. Its TX ring holds enough frames to outlast the RX ring
  // and the checks that follow it, so the TX FIFO stays full meanwhile.
  function automatic logic [31:0] rx_ring(input int p);
    return RING_BASE + RING_STRIDE * p;
  endfunction

  function automatic logic [31:0] tx_ring(input int p);
    return RING_BASE + RING_STRIDE * p + 32'h80;
  endfunction

  function automatic logic [31:0] rx_frame_addr(input int p, input int frame);
    return RX_BUF_BASE + PORT_STRIDE * p + BUF_STRIDE * (frame / RX_LEN) + 4 * (frame % RX_LEN) * setting[p].width;
  endfunction

  function automatic logic [31:0] tx_frame_addr(input int p, input int frame);
    return TX_BUF_BASE + PORT_STRIDE * p + BUF_STRIDE * (frame / setting[p].tx_len) +
           4 * (frame % setting[p].tx_len) * setting[p].width;
  endfunction

  function automatic logic [31:0] channel_ctrl(input int p, input logic [1:0] kind);
    return 32'h1 | (32'(kind) << 2) | (32'(p) << 4) | (32'(setting[p].width - 1) << 8);
  endfunction

  task automatic write_descriptor(input logic [31:0] addr, input logic [31:0] buffer, input int length,
                                  input int width, input bit wrap);
    logic [31:0] word1;
    word1 = 32'(length) | (32'(width - 1) << 16) | (32'h1 << `RDN_DMA_DESC_OWN) |
            (32'(wrap) << `RDN_DMA_DESC_WRAP);
    dmem_write(addr, buffer);
    dmem_write(addr + 8, 32'h0);
    dmem_write(addr + 12, 32'h0);
    dmem_write(addr + 4, word1);
  endtask

  task automatic build_rings(input int p, input int first_serial);
    for (int f = 0; f < RX_FRAMES; f++) begin
      for (int s = 0; s < setting[p].width; s++) dmem_write(rx_frame_addr(p, f) + 4 * s, RX_MARK | 32'(f));
    end
    for (int f = 0; f < TX_DESCS * setting[p].tx_len; f++) begin
      for (int s = 0; s < setting[p].width; s++) dmem_write(tx_frame_addr(p, f) + 4 * s, sample(p, first_serial + f, s));
    end
    for (int d = 0; d < RX_DESCS; d++) begin
      write_descriptor(rx_ring(p) + 16 * d, rx_frame_addr(p, d * RX_LEN), RX_LEN, setting[p].width, d == RX_DESCS - 1);
    end
    for (int d = 0; d < TX_DESCS; d++) begin
      write_descriptor(tx_ring(p) + 16 * d, tx_frame_addr(p, d * setting[p].tx_len), setting[p].tx_len,
                       setting[p].width, d == TX_DESCS - 1);
    end
  endtask

  task automatic wait_init_done();
    logic [31:0] value;
    int          tries;
    tries = 0;
    do begin
      wait_cycles(64);
      apb_read({4'h0, `RDN_WIN_DMEM_CSR, `RDN_DMEM_REG_INIT_CTRL}, value);
      tries++;
    end while (!value[`RDN_DMEM_INIT_CTRL_DONE] && tries < 400);
    check(value[`RDN_DMEM_INIT_CTRL_DONE], "initialization walk never finished");
  endtask

  task automatic configure_port(input int p);
    logic [31:0] value;
    int          tries;
    tries = 0;
    do begin
      apb_read(tdm_reg(p, `RDN_TDM_CTRL), value);
      tries++;
    end while (!value[`RDN_TDM_CTRL_SERIAL_RESET] && tries < 2000);
    check(value[`RDN_TDM_CTRL_SERIAL_RESET], $sformatf("port %0d never reported SERIAL_RESET", p));

    if (setting[p].master) codec_run[p] = 1'b0;
    apb_write(tdm_reg(p, `RDN_TDM_CFG), port_format(p));
    apb_write(tdm_reg(p, `RDN_TDM_DIV), 32'(setting[p].div));
    apb_write(tdm_reg(p, `RDN_TDM_RX_EN), 32'(setting[p].enables));
    apb_write(tdm_reg(p, `RDN_TDM_TX_EN), 32'(setting[p].enables));
    apb_write(tdm_reg(p, `RDN_TDM_RX_MAP0), setting[p].map[31:0]);
    apb_write(tdm_reg(p, `RDN_TDM_RX_MAP1), setting[p].map[63:32]);
    apb_write(tdm_reg(p, `RDN_TDM_TX_MAP0), setting[p].map[31:0]);
    apb_write(tdm_reg(p, `RDN_TDM_TX_MAP1), setting[p].map[63:32]);
    apb_read(tdm_reg(p, `RDN_TDM_CFG), value);
    check(value == port_format(p), $sformatf("port %0d CFG reads %08h, written %08h", p, value, port_format(p)));

    apb_write(dma_reg(p, `RDN_DMA_CH_RING), rx_ring(p));
    apb_write(dma_reg(4 + p, `RDN_DMA_CH_RING), tx_ring(p));
    apb_write(dma_reg(p, `RDN_DMA_CH_CTRL), channel_ctrl(p, `RDN_DMA_KIND_RX));
    apb_write(dma_reg(4 + p, `RDN_DMA_CH_CTRL), channel_ctrl(p, `RDN_DMA_KIND_TX));
  endtask

  // ===========================================================================
  // Traffic and its checks
  // ===========================================================================
  // Counters are read as soon as the port's RX ring completes, while its TX
  // ring still has frames to send.
  typedef struct {
    logic [31:0] status;
    logic [31:0] sync_count;
    logic [31:0] overflows;
    logic [31:0] underflows;
    logic [31:0] parity;
    logic [31:0] period;
    logic [31:0] rx_frames;
    longint      at;
  } counters_t;

  counters_t counters[PORTS];
  int        silent_lead[PORTS];

  task automatic read_counters(input int p, output counters_t c);
    c.at = cycle;
    apb_read(tdm_reg(p, `RDN_TDM_UNF_CNT), c.underflows);
    apb_read(tdm_reg(p, `RDN_TDM_OVF_CNT), c.overflows);
    apb_read(tdm_reg(p, `RDN_TDM_STATUS), c.status);
    apb_read(tdm_reg(p, `RDN_TDM_SYNC_CNT), c.sync_count);
    apb_read(tdm_reg(p, `RDN_TDM_PAR_CNT), c.parity);
    apb_read(tdm_reg(p, `RDN_TDM_PERIOD), c.period);
    apb_read(tdm_reg(p, `RDN_TDM_RX_FRAMES), c.rx_frames);
  endtask

  task automatic check_port(input int p, input int phase, input int first_serial);
    logic [31:0] value;
    int          serial;
    int          data_frames;
    counters_t   c;
    int          period;
    string       name;
    name = $sformatf("phase %0d port %0d", phase, p);

    // descriptors
    for (int d = 0; d < RX_DESCS; d++) begin
      dmem_read(rx_ring(p) + 16 * d + 12, value);
      check(value[`RDN_DMA_DSTAT_DONE] && value[30:0] == 0, $sformatf("%s: RX descriptor %0d status %08h", name, d,
                                                                     value));
    end
    dmem_read(tx_ring(p) + 12, value);
    check(value[`RDN_DMA_DSTAT_DONE] && value[30:0] == 0, $sformatf("%s: TX descriptor 0 status %08h", name, value));

    // frames: silent ones first, then the TX frames in order from the first
    serial        = first_serial;
    data_frames   = 0;
    silent_lead[p] = 0;
    for (int f = 0; f < RX_FRAMES; f++) begin
      logic [31:0] words[16];
      bit          zero;
      bit          good;
      zero = 1'b1;
      good = 1'b1;
      for (int s = 0; s < setting[p].width; s++) begin
        dmem_read(rx_frame_addr(p, f) + 4 * s, words[s]);
        if (words[s] != 0) zero = 1'b0;
        if (words[s] !== (sample(p, serial, s) & slot_mask(p))) good = 1'b0;
      end
      if (zero && data_frames == 0) begin
        silent_lead[p]++;
      end else if (zero) begin
        fail($sformatf("%s: RX buffer frame %0d silent inside the stream, frame %0d was due", name, f, serial));
      end else begin
        check(good, $sformatf("%s: RX buffer frame %0d reads %08h, expected frame %0d (%08h)", name, f, words[0],
                              serial, sample(p, serial, 0) & slot_mask(p)));
        serial++;
        data_frames++;
      end
    end
    check(silent_lead[p] <= SILENT_MAX, $sformatf("%s: %0d silent frames before the first TX frame", name,
                                                   silent_lead[p]));

    // counters at the completion of the ring
    c      = counters[p];
    period = setting[p].frame_cycles;
    check(c.overflows == 0, $sformatf("%s: OVF_CNT %0d", name, c.overflows));
    check(c.sync_count == 0, $sformatf("%s: SYNC_CNT %0d", name, c.sync_count));
    check(c.parity == 0, $sformatf("%s: PAR_CNT %0d", name, c.parity));
    check(c.underflows <= silent_lead[p], $sformatf("%s: UNF_CNT %0d with %0d silent frames", name, c.underflows,
                                                    silent_lead[p]));
    check(int'(c.period) >= period - 2 && int'(c.period) <= period + 2,
          $sformatf("%s: PERIOD %0d, frame of %0d cycles", name, c.period, period));
    check(c.rx_frames >= RX_FRAMES && c.rx_frames <= RX_FRAMES + 3,
          $sformatf("%s: RX_FRAMES %0d at the completion of a ring of %0d", name, c.rx_frames, RX_FRAMES));
    check(c.status[`RDN_TDM_ST_LOCKED], $sformatf("%s: STATUS %08h not LOCKED", name, c.status));
    check((c.status & 32'hEF00) == 0 && c.status[`RDN_TDM_ST_TX_UNF] == (c.underflows != 0),
          $sformatf("%s: STATUS %08h with UNF_CNT %0d", name, c.status, c.underflows));
    $display("tb_power: %s: %0d silent, %0d frames checked, UNF_CNT %0d, PERIOD %0d, RX_FRAMES %0d", name,
             silent_lead[p], data_frames, c.underflows, c.period, c.rx_frames);
  endtask

  task automatic run_traffic(input int phase);
    logic [31:0] value;
    bit   [PORTS-1:0] done;
    longint      started;
    int          longest;

    wait_init_done();
    for (int p = 0; p < PORTS; p++) build_rings(p, 128 * phase);
    for (int p = 0; p < PORTS; p++) configure_port(p);
    for (int p = 0; p < PORTS; p++) apb_write(tdm_reg(p, `RDN_TDM_CTRL), 32'h0);
    for (int p = 0; p < PORTS; p++) begin
      int tries;
      tries = 0;
      do begin
        apb_read(tdm_reg(p, `RDN_TDM_CTRL), value);
        tries++;
      end while (value[`RDN_TDM_CTRL_IN_RESET] && tries < 4000);
      check(!value[`RDN_TDM_CTRL_IN_RESET], $sformatf("phase %0d port %0d never left reset", phase, p));
    end

    // every RX ring to its completion
    started = cycle;
    longest = 0;
    for (int p = 0; p < PORTS; p++) if (setting[p].frame_cycles > longest) longest = setting[p].frame_cycles;
    done = '0;
    while (done != '1 && cycle < started + longest * (RX_FRAMES + 12)) begin
      for (int p = 0; p < PORTS; p++) begin
        if (!done[p]) begin
          dmem_read(rx_ring(p) + 16 * (RX_DESCS - 1) + 4, value);
          if (!value[`RDN_DMA_DESC_OWN]) begin
            done[p] = 1'b1;
            read_counters(p, counters[p]);
          end
        end
      end
      wait_cycles(32);
    end
    check(done == '1, $sformatf("phase %0d: RX rings completed %b after %0d cycles", phase, done, cycle - started));
    for (int p = 0; p < PORTS; p++) if (done[p]) check_port(p, phase, 128 * phase);
    $display("tb_power: phase %0d checked at cycle %0d", phase, cycle);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  int unsigned seed;
  int          order;
  int          gap;

  function automatic string order_name(input int which);
    case (which)
      TOGETHER:   return "together";
      MCLK_FIRST: return "mclk_rst_n first";
      RST_FIRST:  return "rst_n first";
      default:    return "rst_n alone in traffic";
    endcase
  endfunction

  initial begin
    bit any_master;

    // Checks start at the first release. Until then a clock mux branch can
    // keep its power-up state for the edges that its reset synchronizer
    // takes, and both branches may pass an edge while every reset is held.
    $assertoff;
    rst_n         = 1'b0;
    mclk_rst_n    = 1'b0;
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b0;
    s_apb_paddr   = '0;
    s_apb_pwdata  = '0;
    s_apb_pstrb   = '0;
    s_apb_pprot   = '0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    order = int'(seed % 4);
    gap   = order == MCLK_FIRST ? $urandom_range(60, 300) : order == RST_FIRST ? $urandom_range(0, 300) : 0;
    any_master = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      choose_port(p);
      any_master |= setting[p].master;
    end
    if (order == RST_ALONE && !any_master) begin
      setting[0].master = 1'b1;
      choose_port_timing(0);
    end
    for (int p = 0; p < PORTS; p++) codec_run[p] = setting[p].early;
    settings_ready = 1'b1;

    #1;
    $display("tb_power: seed %0d, %s, gap %0d cycles", seed, order_name(order), gap);
    for (int p = 0; p < PORTS; p++) begin
      $display("tb_power: port %0d %s, bclk %s, %0d slots of %0d bits, %0d positions, map %016h, CFG %08h, %s %0d",
               p, setting[p].master ? "master" : "slave", setting[p].early ? "from power-up" : "idle",
               setting[p].slots, setting[p].slot_bits, setting[p].width, setting[p].map, port_format(p),
               setting[p].master ? "DIV" : "BCLK half period ps", setting[p].master ? setting[p].div :
               setting[p].bclk_half_ps);
    end

    // chip reset, released in the order of the seed
    repeat (RESET_CYCLES) @(posedge clk);
    #($urandom_range(1, CLK_PS - 1));
    $asserton;
    case (order)
      MCLK_FIRST: begin
        mclk_rst_n = 1'b1;
        $display("tb_power: mclk_rst_n released at %0t", $time);
        wait_cycles(gap);
        #($urandom_range(1, CLK_PS - 1));
        rst_n = 1'b1;
      end
      RST_FIRST: begin
        rst_n = 1'b1;
        wait_cycles(gap);
        #($urandom_range(1, CLK_PS - 1));
        mclk_rst_n = 1'b1;
      end
      default: begin
        rst_n      = 1'b1;
        mclk_rst_n = 1'b1;
      end
    endcase
    $display("tb_power: both resets released at %0t, cycle %0d", $time, cycle);

    // codecs of slave ports that were idle start while the ports are held
    wait_cycles(BCLK_START);
    for (int p = 0; p < PORTS; p++) if (!setting[p].master) codec_run[p] = 1'b1;

    run_traffic(0);

    // rst_n alone while the master ports send from full TX FIFOs and receive
    if (order == RST_ALONE) begin
      int hold;
      hold = $urandom_range(8, 60);
      for (int p = 0; p < PORTS; p++) begin
        logic [31:0] value;
        apb_read(tdm_reg(p, `RDN_TDM_UNF_CNT), value);
        check(value == counters[p].underflows, $sformatf("port %0d underflowed before rst_n (UNF_CNT %0d, was %0d)",
                                                         p, value, counters[p].underflows));
      end
      wait_cycles($urandom_range(0, setting[0].frame_cycles));
      #($urandom_range(1, CLK_PS - 1));
      rst_n = 1'b0;
      $display("tb_power: rst_n alone for %0d cycles at %0t", hold, $time);
      wait_cycles(hold);
      #($urandom_range(1, CLK_PS - 1));
      rst_n = 1'b1;
      run_traffic(1);
    end

    $display("tb_power: %0d checks, %0d cycles", checks, cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end

  // a port turned master keeps its format and takes the master frame time
  function automatic void choose_port_timing(input int p);
    int     frame_bits;
    longint frame_ps;
    int     tx_frames;
    frame_bits               = setting[p].slots * setting[p].slot_bits;
    frame_ps                 = longint'(frame_bits) * 2 * (setting[p].div + 1) * MCLK_PS;
    setting[p].frame_cycles = int'(frame_ps / CLK_PS);
    tx_frames                = RX_FRAMES + SILENT_MAX + 2 + TX_SPAN / setting[p].frame_cycles;
    setting[p].tx_len       = (tx_frames + TX_DESCS - 1) / TX_DESCS;
  endfunction

endmodule

// =============================================================================
// Checkers: the clock muxes and the frame FIFOs only
// =============================================================================
bind rdn_clk_mux rdn_clk_mux_sva u_sva (
    .clk0       (clk0),
    .clk1       (clk1),
    .rst0_n     (rst0_n),
    .rst1_n     (rst1_n),
    .clear      (clear),
    .force_clk0 (force_clk0),
    .enable0_reg(enable0_reg),
    .enable1_reg(enable1_reg)
);

bind rdn_frame_fifo tb_power_fifo_check #(
    .PTR_W(FRAME_W + 1)
) u_sva (
    .wr_clk      (wr_clk),
    .wr_rst_n    (wr_rst_n),
    .wr_en       (wr_en),
    .wr_commit   (wr_commit),
    .wr_full     (wr_full),
    .wr_bin_reg  (wr_bin_reg),
    .wr_gray_reg (wr_gray_reg),
    .rd_gray_wclk(rd_gray_wclk),
    .rd_clk      (rd_clk),
    .rd_rst_n    (rd_rst_n),
    .rd_release  (rd_release),
    .rd_empty    (rd_empty),
    .rd_bin_reg  (rd_bin_reg),
    .rd_gray_reg (rd_gray_reg),
    .wr_gray_rclk(wr_gray_rclk)
);

// =============================================================================
// Frame FIFO checker with each reset held one edge longer
// =============================================================================
// The checker's guard reads the reset in its disable condition, on current
// values. A simulator that evaluates it after the edge, as the standard
// does, sees a reset that fell or rose at that edge in its new state, so a
// power-up pulse of the serial reset that lasts one edge has the checker
// judge the values from before the edge, which the reset has just replaced.
// The reset as the edge sampled it, ANDed with the reset itself, is low at
// that edge whichever way the simulator evaluates it.
module tb_power_fifo_check #(
    parameter PTR_W = 3
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_en,
    input logic             wr_commit,
    input logic             wr_full,
    input logic [PTR_W-1:0] wr_bin_reg,
    input logic [PTR_W-1:0] wr_gray_reg,
    input logic [PTR_W-1:0] rd_gray_wclk,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_release,
    input logic             rd_empty,
    input logic [PTR_W-1:0] rd_bin_reg,
    input logic [PTR_W-1:0] rd_gray_reg,
    input logic [PTR_W-1:0] wr_gray_rclk
);

  logic wr_rst_sampled = 1'b1;
  logic rd_rst_sampled = 1'b1;

  always @(posedge wr_clk) wr_rst_sampled <= wr_rst_n;
  always @(posedge rd_clk) rd_rst_sampled <= rd_rst_n;

  rdn_frame_fifo_sva #(
      .PTR_W(PTR_W)
  ) u_check (
      .wr_clk      (wr_clk),
      .wr_rst_n    (wr_rst_n & wr_rst_sampled),
      .wr_en       (wr_en),
      .wr_commit   (wr_commit),
      .wr_full     (wr_full),
      .wr_bin_reg  (wr_bin_reg),
      .wr_gray_reg (wr_gray_reg),
      .rd_gray_wclk(rd_gray_wclk),
      .rd_clk      (rd_clk),
      .rd_rst_n    (rd_rst_n & rd_rst_sampled),
      .rd_release  (rd_release),
      .rd_empty    (rd_empty),
      .rd_bin_reg  (rd_bin_reg),
      .rd_gray_reg (rd_gray_reg),
      .wr_gray_rclk(wr_gray_rclk)
  );

endmodule
