// =============================================================================
// tb_system_env.svh : shared top-level audio environment and frame models
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int          CLK_HALF_PS  = 1389;   // 360 MHz
  localparam int          MCLK_HALF_PS = 10173;  // 49.152 MHz
  localparam int          PORTS        = 4;
  localparam int          RX_PORT      = 0;      // codec to port 0, slave
  localparam int          TX_PORT      = 1;      // port 1 to the sink, master
  localparam int          RX_CH        = 0;
  localparam int          TX_CH        = 1;
  localparam int          SLOTS        = 4;
  localparam int          SLOT_BITS    = 32;
  localparam int          WIDTH        = 4;      // samples per frame
  localparam int          DESCS        = 4;      // descriptors per ring
  localparam int          DESC_LEN     = 4;      // frames per descriptor
  localparam int          FRAME_CYCLES = 1875;   // 128 bits at 24.576 MHz

  // data memory layout, byte addresses
  localparam logic [31:0] RX_RING      = 32'h0000_1000;
  localparam logic [31:0] TX_RING      = 32'h0000_1100;
  localparam logic [31:0] RX_BUF       = 32'h0000_2000;
  localparam logic [31:0] TX_BUF       = 32'h0000_3000;
  localparam logic [31:0] BUF_STRIDE   = 32'h0000_0100;
  localparam logic [31:0] SPARE_AREA   = 32'h0000_8000;

  // Each port runs one direction only. The other direction is drained by
  // a channel without descriptors, because an unread RX FIFO logs an
  // overflow and an unfed TX FIFO an underflow on every frame.
  localparam int          DRAIN_RX_CH  = 2;
  localparam int          FEED_TX_CH   = 3;
  localparam logic [31:0] IDLE_RING    = 32'h0000_1300;

  localparam logic [19:0] DMEM_WINDOW  = 20'h4_0000;

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================
  logic clk;
  logic mclk;
  logic rst_n;
  logic mclk_rst_n;
  bit   mclk_run;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = ~clk;
  end

  initial begin
    mclk     = 1'b0;
    mclk_run = 1;
    #(3217);
    forever #(MCLK_HALF_PS) if (mclk_run) mclk = ~mclk;
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic [19:0]      s_apb_paddr;
  logic             s_apb_psel;
  logic             s_apb_penable;
  logic             s_apb_pwrite;
  logic [31:0]      s_apb_pwdata;
  logic [3:0]       s_apb_pstrb;
  logic [2:0]       s_apb_pprot;
  logic [31:0]      s_apb_prdata;
  logic             s_apb_pready;
  logic             s_apb_pslverr;

  logic [3:0]       m_axi_awid;
  logic [31:0]      m_axi_awaddr;
  logic [7:0]       m_axi_awlen;
  logic [2:0]       m_axi_awsize;
  logic [1:0]       m_axi_awburst;
  logic             m_axi_awlock;
  logic [3:0]       m_axi_awcache;
  logic [2:0]       m_axi_awprot;
  logic             m_axi_awvalid;
  logic             m_axi_awready;
  logic [127:0]     m_axi_wdata;
  logic [15:0]      m_axi_wstrb;
  logic             m_axi_wlast;
  logic             m_axi_wvalid;
  logic             m_axi_wready;
  logic [3:0]       m_axi_bid;
  logic [1:0]       m_axi_bresp;
  logic             m_axi_bvalid;
  logic             m_axi_bready;
  logic [3:0]       m_axi_arid;
  logic [31:0]      m_axi_araddr;
  logic [7:0]       m_axi_arlen;
  logic [2:0]       m_axi_arsize;
  logic [1:0]       m_axi_arburst;
  logic             m_axi_arlock;
  logic [3:0]       m_axi_arcache;
  logic [2:0]       m_axi_arprot;
  logic             m_axi_arvalid;
  logic             m_axi_arready;
  logic [3:0]       m_axi_rid;
  logic [127:0]     m_axi_rdata;
  logic [1:0]       m_axi_rresp;
  logic             m_axi_rlast;
  logic             m_axi_rvalid;
  logic             m_axi_rready;

  logic [PORTS-1:0] tdm_bclk_i;
  logic [PORTS-1:0] tdm_bclk_o;
  logic [PORTS-1:0] tdm_bclk_oe;
  logic [PORTS-1:0] tdm_fsync_i;
  logic [PORTS-1:0] tdm_fsync_o;
  logic [PORTS-1:0] tdm_fsync_oe;
  logic [PORTS-1:0] tdm_sdin;
  logic [PORTS-1:0] tdm_sdout;
  logic [PORTS-1:0] tdm_sdout_oe;

  logic             irq_host;
  logic             fault_correctable;
  logic             fault_uncorrectable;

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

  // ===========================================================================
  // System memory
  // ===========================================================================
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
  // Codecs
  // ===========================================================================
  logic codec_enable;

  tb_tdm_codec #(
      .PORT     (RX_PORT),
      .SLOTS    (SLOTS),
      .SLOT_BITS(SLOT_BITS)
  ) u_codec (
      .enable  (codec_enable),
      .bclk_o  (1'b0),
      .bclk_oe (1'b0),
      .fsync_o (1'b0),
      .fsync_oe(1'b0),
      .bclk_i  (tdm_bclk_i[RX_PORT]),
      .fsync_i (tdm_fsync_i[RX_PORT]),
      .sdin    (tdm_sdin[RX_PORT]),
      .sdout   (1'b0),
      .sdout_oe(1'b0)
  );

  tb_audio_sink u_sink (
      .bclk    (tdm_bclk_o[TX_PORT]),
      .fsync   (tdm_fsync_o[TX_PORT]),
      .sdout   (tdm_sdout[TX_PORT]),
      .sdout_oe(tdm_sdout_oe[TX_PORT])
  );

  // pads of the unused and master pins: an enabled output is seen on its
  // own input
  for (genvar p = 1; p < PORTS; p++) begin : g_pad
    assign tdm_bclk_i[p]  = tdm_bclk_oe[p] === 1'b1 ? tdm_bclk_o[p] : 1'b0;
    assign tdm_fsync_i[p] = tdm_fsync_oe[p] === 1'b1 ? tdm_fsync_o[p] : 1'b0;
    assign tdm_sdin[p]    = 1'b0;
  end

  // ===========================================================================
  // Failure and cycle count
  // ===========================================================================
  longint      cycle;
  bit          test_failed;
  int unsigned checks;
  int unsigned fail_count;

  function automatic void fail(input string text);
    $error("%s", text);
    test_failed = 1;
    fail_count++;
  endfunction

  function automatic void check(input bit condition, input string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // ===========================================================================
  // APB driver
  // ===========================================================================
  bit     apb_busy;
  longint last_ready_cycle;

  // One process drives every access for all callers. Verilator copies a
  // task into each place that calls it, and some 6,000 copies of the access
  // made every clock edge test as many delayed assignments.
  int unsigned apb_started;
  int unsigned apb_finished;
  bit          apb_op_write;
  logic [19:0] apb_op_addr;
  logic [31:0] apb_op_wdata;
  logic [31:0] apb_op_rdata;
  bit          apb_op_err;

  task automatic apb_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int unsigned ticket;
    while (apb_busy) @(posedge clk);
    apb_busy     = 1;
    apb_op_write = write;
    apb_op_addr  = addr;
    apb_op_wdata = wdata;
    ticket       = apb_started + 1;
    apb_started  = ticket;
    // a wait on the ticket itself would give every copy a trigger of its own
    do @(apb_finished); while (apb_finished != ticket);
    rdata = apb_op_rdata;
    err   = apb_op_err;
  endtask

  task automatic apb_drive();
    int   waited;
    logic ready;
    @(posedge clk);
    s_apb_psel    <= 1'b1;
    s_apb_penable <= 1'b0;
    s_apb_pwrite  <= apb_op_write;
    s_apb_paddr   <= apb_op_addr;
    s_apb_pwdata  <= apb_op_write ? apb_op_wdata : 32'h0;
    s_apb_pstrb   <= apb_op_write ? 4'hF : 4'h0;
    s_apb_pprot   <= 3'b000;
    @(posedge clk);
    s_apb_penable <= 1'b1;
    waited = 0;

    // sampled at the falling edge, clear of the design's own updates
    do begin
      @(negedge clk);
      ready        = s_apb_pready;
      apb_op_rdata = s_apb_prdata;
      apb_op_err   = s_apb_pslverr;
      if (ready === 1'b1) last_ready_cycle = cycle;
      @(posedge clk);
      waited++;
    end while (ready !== 1'b1 && waited < 2000);
    if (ready !== 1'b1) begin
      fail($sformatf("APB access to %05h got no PREADY", apb_op_addr));
      apb_op_err = 1;
    end
    s_apb_psel    <= 1'b0;
    s_apb_penable <= 1'b0;
    apb_busy = 0;
  endtask

  initial begin
    forever begin
      wait (apb_started != apb_finished);
      apb_drive();
      apb_finished++;
    end
  end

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

  // ===========================================================================
  // Writes acknowledged in a chosen cycle
  // ===========================================================================
  // The bus is held from the caller's reservation to the write, so no other
  // access delays it. The latency from the start of a write to its
  // acknowledge is measured once per window.
  task automatic apb_reserve();
    while (apb_busy) @(posedge clk);
    apb_busy = 1;
  endtask

  task automatic apb_write_latency(input logic [19:0] addr, input logic [31:0] data, output int latency);
    longint start;
    apb_reserve();
    @(posedge clk);
    start    = cycle;
    apb_busy = 0;
    apb_write(addr, data);
    latency = int'(last_ready_cycle - start);
  endtask

  // the bus must be reserved; the write is acknowledged in cycle ack_at, or
  // as soon as it can be when that has passed
  task automatic apb_write_at(input logic [19:0] addr, input logic [31:0] data, input longint ack_at,
                              input int latency);
    while (cycle < ack_at - latency) @(posedge clk);
    apb_busy = 0;
    apb_write(addr, data);
  endtask

  function automatic logic [19:0] tdm_reg(input int port, input logic [11:0] offset);
    return {4'h0, 4'(`RDN_WIN_TDM0 + port), offset};
  endfunction

  function automatic logic [19:0] dma_reg(input int channel, input logic [4:0] offset);
    return {4'h0, `RDN_WIN_DMA, 12'(`RDN_DMA_CH_BASE + `RDN_DMA_CH_STRIDE * channel + 12'(offset))};
  endfunction

  function automatic logic [19:0] err_reg(input int source, input logic [11:0] offset);
    return {4'h0, `RDN_WIN_ERR, 12'(`RDN_ERR_LOG_BASE + `RDN_ERR_LOG_STRIDE * source + offset)};
  endfunction

  function automatic logic [19:0] ctrl_reg(input logic [11:0] offset);
    return {4'h0, `RDN_WIN_CTRL, offset};
  endfunction

  function automatic logic [19:0] dmem_csr(input logic [11:0] offset);
    return {4'h0, `RDN_WIN_DMEM_CSR, offset};
  endfunction

  task automatic dmem_write(input logic [31:0] addr, input logic [31:0] data);
    apb_write(DMEM_WINDOW + 20'(addr), data);
  endtask

  task automatic dmem_read(input logic [31:0] addr, output logic [31:0] data);
    apb_read(DMEM_WINDOW + 20'(addr), data);
  endtask

  // ===========================================================================
  // Backdoor access to the data memory arrays
  // ===========================================================================
  // A word is bank (word address bits 2:0) and row (word address bits
  // 14:3); each 72-bit row holds the data in bits 63:0 and the check bits
  // in bits 71:64.
  task automatic dmem_flip(input logic [31:0] byte_addr, input int bit_index);
    logic [14:0] word;
    word = byte_addr[17:3];
    case (word[2:0])
      3'd0: dut.u_dmem.g_bank[0].u_bank.u_ram.flip_bit(int'(word[14:3]), bit_index);
      3'd1: dut.u_dmem.g_bank[1].u_bank.u_ram.flip_bit(int'(word[14:3]), bit_index);
      3'd2: dut.u_dmem.g_bank[2].u_bank.u_ram.flip_bit(int'(word[14:3]), bit_index);
      3'd3: dut.u_dmem.g_bank[3].u_bank.u_ram.flip_bit(int'(word[14:3]), bit_index);
      3'd4: dut.u_dmem.g_bank[4].u_bank.u_ram.flip_bit(int'(word[14:3]), bit_index);
      3'd5: dut.u_dmem.g_bank[5].u_bank.u_ram.flip_bit(int'(word[14:3]), bit_index);
      3'd6: dut.u_dmem.g_bank[6].u_bank.u_ram.flip_bit(int'(word[14:3]), bit_index);
      default: dut.u_dmem.g_bank[7].u_bank.u_ram.flip_bit(int'(word[14:3]), bit_index);
    endcase
  endtask

  // Hsiao column of a stored bit, from the code's definition
  function automatic logic [7:0] secded_column(input int bit_index);
    int found;
    if (bit_index >= 64) return 8'(1 << (bit_index - 64));
    if (bit_index >= 56) begin
      logic [7:0] column;
      column = 8'h1F;
      for (int r = 0; r < bit_index - 56; r++) column = {column[6:0], column[7]};
      return column;
    end
    found = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(value) == 3) begin
        if (found == bit_index) return 8'(value);
        found++;
      end
    end
    return 8'h00;
  endfunction

  // ===========================================================================
  // Probes on documented unit ports
  // ===========================================================================
  wire         ep_rx_valid   = dut.u_dma.s_ep_valid[RX_PORT];
  wire         ep_rx_ready   = dut.u_dma.s_ep_ready[RX_PORT];
  wire [31:0]  ep_rx_data    = dut.u_dma.s_ep_data[32*RX_PORT+:32];
  wire         ep_rx_last    = dut.u_dma.s_ep_last[RX_PORT];
  wire         ep_tx_valid   = dut.u_dma.m_ep_valid[TX_PORT];
  wire         ep_tx_ready   = dut.u_dma.m_ep_ready[TX_PORT];

  wire         dma_req_valid = dut.u_dma.dma_req_valid;
  wire         dma_req_ready = dut.u_dma.dma_req_ready;
  wire         dma_req_write = dut.u_dma.dma_req_write;
  wire [14:0]  dma_req_addr  = dut.u_dma.dma_req_addr;
  wire [63:0]  dma_req_wdata = dut.u_dma.dma_req_wdata;
  wire [7:0]   dma_req_mask  = dut.u_dma.dma_req_mask;

  // ===========================================================================
  // Sample patterns
  // ===========================================================================
  function automatic logic [31:0] rx_sample(input int unsigned frame, input int position);
    return {8'(RX_PORT), 8'(frame), 8'(position), 8'hA5};
  endfunction

  function automatic logic [31:0] tx_sample(input int unsigned serial, input int position);
    return {4'hC, 16'(serial), 4'(position), 8'h5A};
  endfunction

  // ===========================================================================
  // RX frame model at the port's stream endpoint
  // ===========================================================================
  // Without a window the next frame delivered must be rx_next. A window
  // [lo, hi] allows the frames before it to be dropped (resync, port
  // reset). A frame in rx_mute must arrive as zeros.
  int unsigned rx_next;
  bit          rx_window_on;
  int unsigned rx_window_lo;
  int unsigned rx_window_hi;
  bit          rx_mute[int unsigned];
  bit          rx_drop[int unsigned];
  bit          rx_damaged[int unsigned];
  bit          rx_started;
  bit          rx_gaps_ok;
  int unsigned rx_gap_dropped;
  int unsigned rx_frames_seen;
  int unsigned rx_frames_muted;
  int unsigned rx_frames_dropped;
  int unsigned rx_samples_checked;

  typedef struct {
    logic [31:0]  samples[WIDTH];
    int unsigned  frame;
    bit           zero;
  } rx_frame_t;

  rx_frame_t   rx_delivered[$];
  logic [31:0] rx_collect[WIDTH];
  int          rx_position;

  function automatic void rx_window(input int unsigned lo, input int unsigned hi);
    rx_window_on = 1;
    rx_window_lo = lo;
    rx_window_hi = hi;
  endfunction

  function automatic void rx_model_frame(input logic [31:0] samples[WIDTH]);
    rx_frame_t   entry;
    bit          zero;
    int unsigned frame;
    zero = 1;
    for (int s = 0; s < WIDTH; s++) if (samples[s] !== 32'h0) zero = 0;
    entry.samples = samples;
    entry.zero    = zero;
    rx_frames_seen++;

    if (zero) begin
      check(rx_started && !rx_window_on && rx_mute.exists(rx_next),
            $sformatf("RX endpoint delivered a silent frame where frame %0d was due", rx_next));
      entry.frame = rx_next;
      if (rx_mute.exists(rx_next)) rx_mute.delete(rx_next);
      rx_frames_muted++;
      rx_next++;
      rx_delivered.push_back(entry);
      return;
    end

    // frame number from sample 0, unwrapped against the next one due
    frame = rx_next + 32'(8'(samples[0][23:16] - 8'(rx_next)));
    if (!rx_started) begin
      rx_started = 1;
      rx_next    = frame;
      if (rx_window_on && (frame < rx_window_lo || frame > rx_window_hi)) begin
        fail($sformatf("first RX frame %0d outside %0d to %0d", frame, rx_window_lo, rx_window_hi));
      end
      rx_window_on = 0;
    end else if (rx_window_on) begin
      check(frame >= rx_window_lo && frame <= rx_window_hi,
            $sformatf("RX frame %0d delivered, expected the first frame in %0d to %0d", frame, rx_window_lo,
                      rx_window_hi));
      rx_frames_dropped += frame - rx_next;
      rx_window_on = 0;
    end else if (rx_gaps_ok && frame > rx_next && frame < rx_next + 1000) begin
      rx_gap_dropped += frame - rx_next;
    end else begin
      while (rx_drop.exists(rx_next) && frame != rx_next) begin
        rx_drop.delete(rx_next);
        rx_frames_dropped++;
        rx_next++;
      end
      check(frame == rx_next, $sformatf("RX frame %0d delivered, frame %0d was due", frame, rx_next));
    end
    check(!rx_drop.exists(frame), $sformatf("RX frame %0d delivered, it should be dropped", frame));
    check(!rx_mute.exists(frame), $sformatf("RX frame %0d delivered with data, it should be muted", frame));
    // a frame in rx_damaged carries a sample spoiled after its judgement
    if (rx_damaged.exists(frame)) begin
      rx_damaged.delete(frame);
    end else begin
      for (int s = 0; s < WIDTH; s++) begin
        check(samples[s] === rx_sample(frame, s),
              $sformatf("RX frame %0d sample %0d: expected %08h, seen %08h", frame, s, rx_sample(frame, s),
                        samples[s]));
        rx_samples_checked++;
      end
    end
    entry.frame = frame;
    rx_next     = frame + 1;
    rx_delivered.push_back(entry);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_position = 0;
    end else if (ep_rx_valid === 1'b1 && ep_rx_ready === 1'b1) begin
      if (rx_position < WIDTH) rx_collect[rx_position] = ep_rx_data;
      rx_position++;
      if (ep_rx_last === 1'b1) begin
        check(rx_position == WIDTH, $sformatf("RX endpoint frame of %0d samples", rx_position));
        rx_model_frame(rx_collect);
        rx_position = 0;
      end
    end
  end

  // ===========================================================================
  // RX ring: frames the DMA writes into the data memory
  // ===========================================================================
  // Each frame written must be the next endpoint frame, or a later one when
  // the channel dropped frames for want of a descriptor. A frame in
  // rx_dma_mute (by frame number) must land as zeros.
  logic [31:0] rx_buffer_words[int unsigned];
  bit [WIDTH-1:0] rx_written[int unsigned];
  bit          rx_dma_mute[int unsigned];
  int unsigned rx_dma_frames;
  int unsigned rx_dma_dropped;
  int unsigned rx_dma_muted;
  int unsigned rx_next_slot;
  bit          rx_dma_checking;
  int unsigned rx_muted_slot;
  bit          rx_muted_slot_seen;

  function automatic void rx_dma_frame(input int unsigned slot);
    logic [31:0] samples[WIDTH];
    bit          zero;
    bit          matched;
    for (int s = 0; s < WIDTH; s++) samples[s] = rx_buffer_words[RX_BUF + slot / DESC_LEN * BUF_STRIDE +
                                                                  (slot % DESC_LEN) * WIDTH * 4 + 4 * s];
    zero = 1;
    for (int s = 0; s < WIDTH; s++) if (samples[s] !== 32'h0) zero = 0;
    rx_dma_frames++;
    check(slot == rx_next_slot, $sformatf("RX DMA wrote buffer frame %0d, frame %0d of the ring was due", slot,
                                          rx_next_slot));
    rx_next_slot = (slot + 1) % (DESCS * DESC_LEN);
    if (!rx_dma_checking) return;
    matched = 0;
    while (rx_delivered.size() != 0 && !matched) begin
      rx_frame_t head;
      head = rx_delivered.pop_front();
      if (zero && !head.zero && rx_dma_mute.exists(head.frame)) begin
        rx_dma_mute.delete(head.frame);
        rx_dma_muted++;
        rx_muted_slot      = slot;
        rx_muted_slot_seen = 1;
        matched = 1;
      end else if (head.samples == samples) begin
        check(!rx_dma_mute.exists(head.frame), $sformatf("RX frame %0d reached memory unmuted", head.frame));
        matched = 1;
      end else begin
        rx_dma_dropped++;
      end
    end
    check(matched, $sformatf("RX DMA wrote frame %08h %08h into slot %0d, not delivered by the port",
                             samples[0], samples[1], slot));
  endfunction

  // descriptor write-backs seen on the DMA port; writes of the RX channel
  // counted for the channel reset
  typedef struct {
    int          channel;
    int          index;
    logic [31:0] status;
  } completion_t;

  completion_t completions[$];
  logic [31:0] last_status[int unsigned];
  int unsigned rx_channel_writes;

  always @(posedge clk) begin
    if (rst_n && dma_req_valid === 1'b1 && dma_req_ready === 1'b1 && dma_req_write === 1'b1) begin
      for (int half = 0; half < 2; half++) begin
        if (dma_req_mask[4*half+:4] != 0) begin
          logic [31:0] addr;
          logic [31:0] value;
          addr  = {14'h0, dma_req_addr, 3'b000} + 4 * half;
          value = dma_req_wdata[32*half+:32];
          if ((addr >= RX_BUF && addr < RX_BUF + DESCS * BUF_STRIDE) ||
              (addr >= RX_RING && addr < RX_RING + 16 * DESCS)) begin
            rx_channel_writes++;
          end
          if (addr >= RX_BUF && addr < RX_BUF + DESCS * BUF_STRIDE) begin
            int unsigned slot;
            int unsigned position;
            slot     = (addr - RX_BUF) / BUF_STRIDE * DESC_LEN + ((addr - RX_BUF) % BUF_STRIDE) / (4 * WIDTH);
            position = ((addr - RX_BUF) % BUF_STRIDE) / 4 % WIDTH;
            rx_buffer_words[addr] = value;
            if (!rx_written.exists(slot)) rx_written[slot] = '0;
            rx_written[slot][position] = 1;
            if (rx_written[slot] == '1) begin
              rx_written.delete(slot);
              rx_dma_frame(slot);
            end
          end else if (addr >= RX_RING && addr < RX_RING + 16 * DESCS) begin
            if (addr[3:0] == 4'hC) last_status[addr] = value;
            if (addr[3:0] == 4'h4 && !value[`RDN_DMA_DESC_OWN]) begin
              completion_t done;
              done.channel = RX_CH;
              done.index   = (addr - RX_RING) / 16;
              done.status  = last_status.exists(addr + 8) ? last_status[addr + 8] : 32'hxxxx_xxxx;
              completions.push_back(done);
            end
          end else if (addr >= TX_RING && addr < TX_RING + 16 * DESCS) begin
            if (addr[3:0] == 4'hC) last_status[addr] = value;
            if (addr[3:0] == 4'h4 && !value[`RDN_DMA_DESC_OWN]) begin
              completion_t done;
              done.channel = TX_CH;
              done.index   = (addr - TX_RING) / 16;
              done.status  = last_status.exists(addr + 8) ? last_status[addr + 8] : 32'hxxxx_xxxx;
              completions.push_back(done);
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // TX model: frames on the sink against the frames handed to the DMA
  // ===========================================================================
  // A frame marked in tx_mute (by serial) must come out as zeros in its
  // place. Any other silent frame in the stream is a substitution or an
  // underflow, counted for the check against SUBST and UNF_CNT.
  typedef struct {
    logic [31:0] samples[WIDTH];
    int unsigned serial;
  } tx_frame_t;

  tx_frame_t   tx_expected[$];
  bit          tx_mute[int unsigned];
  bit          tx_partial_ok;
  bit          tx_skip_ok;
  int unsigned tx_skipped;
  bit          tx_stream_on;
  int unsigned tx_serial;
  int unsigned tx_frames_checked;
  int unsigned tx_samples_checked;
  int unsigned tx_silent;
  int unsigned tx_undriven;
  int unsigned tx_muted;
  int unsigned tx_partial;

  function automatic void tx_model_frame(input bit [511:0] words, input bit [15:0] driven);
    bit        zero;
    tx_frame_t head;
    if ((driven[WIDTH-1:0]) != '1) begin
      check(!tx_stream_on, "TX port left enabled slots undriven inside the stream");
      tx_undriven++;
      return;
    end
    zero = 1;
    for (int s = 0; s < WIDTH; s++) if (words[32*s+:32] != 0) zero = 0;
    if (zero) begin
      if (tx_expected.size() != 0 && tx_mute.exists(tx_expected[0].serial)) begin
        head = tx_expected.pop_front();
        tx_mute.delete(head.serial);
        tx_muted++;
      end else begin
        tx_silent++;
      end
      return;
    end
    if (tx_expected.size() == 0) begin
      fail($sformatf("TX port sent %08h with no frame handed over", words[31:0]));
      return;
    end
    // after a channel reset the frames never sent are passed over
    if (tx_skip_ok) begin
      int found;
      found = -1;
      foreach (tx_expected[i]) if (found < 0 && tx_expected[i].samples[0] == words[31:0]) found = i;
      for (int i = 0; i < found; i++) begin
        void'(tx_expected.pop_front());
        tx_skipped++;
      end
    end
    head = tx_expected.pop_front();
    tx_stream_on = 1;
    check(!tx_mute.exists(head.serial), $sformatf("TX frame %0d sent with data, it should be muted", head.serial));
    for (int s = 0; s < WIDTH; s++) begin
      if (words[32*s+:32] !== head.samples[s]) begin
        // a frame cut by a channel reset is completed with zeros
        if (tx_partial_ok && s > 0 && words[32*s+:32] == 0) begin
          bit rest_zero;
          rest_zero = 1;
          for (int r = s; r < WIDTH; r++) if (words[32*r+:32] != 0) rest_zero = 0;
          if (rest_zero) begin
            tx_partial++;
            tx_partial_ok = 0;
            return;
          end
        end
        fail($sformatf("TX frame %0d slot %0d: expected %08h, seen %08h", head.serial, s, head.samples[s],
                       words[32*s+:32]));
        return;
      end
      tx_samples_checked++;
    end
    tx_frames_checked++;
  endfunction

  always @(posedge clk) begin
    while (u_sink.words.size() != 0) tx_model_frame(u_sink.words.pop_front(), u_sink.driven.pop_front());
  end

  // ===========================================================================
  // Set-up
  // ===========================================================================
  localparam logic [31:0] PORT_FORMAT = (32'(SLOTS - 1) << 6) | (32'(`RDN_TDM_SLOT_W32) << 10) |
                                        (32'h1 << `RDN_TDM_CFG_FS_DELAY) | (32'(WIDTH - 1) << 12) |
                                        (32'(WIDTH - 1) << 16);

  task automatic wait_serial_reset(input int port);
    logic [31:0] value;
    int          tries;
    tries = 0;
    do begin
      apb_read(tdm_reg(port, `RDN_TDM_CTRL), value);
      tries++;
    end while (!value[`RDN_TDM_CTRL_SERIAL_RESET] && tries < 2000);
    check(value[`RDN_TDM_CTRL_SERIAL_RESET], $sformatf("port %0d never reported SERIAL_RESET", port));
  endtask

  task automatic configure_port(input int port, input bit master);
    apb_write(tdm_reg(port, `RDN_TDM_CFG), PORT_FORMAT | 32'(master));
    apb_write(tdm_reg(port, `RDN_TDM_DIV), 32'h0);
    apb_write(tdm_reg(port, `RDN_TDM_RX_EN), master ? 32'h0 : 32'((1 << WIDTH) - 1));
    apb_write(tdm_reg(port, `RDN_TDM_TX_EN), master ? 32'((1 << WIDTH) - 1) : 32'h0);
    apb_write(tdm_reg(port, `RDN_TDM_RX_MAP0), 32'h7654_3210);
    apb_write(tdm_reg(port, `RDN_TDM_TX_MAP0), 32'h7654_3210);
    apb_write(tdm_reg(port, `RDN_TDM_IRQ_EN), 32'h0000_FF00);
  endtask

  task automatic leave_port_reset(input int port);
    logic [31:0] value;
    int          tries;
    apb_write(tdm_reg(port, `RDN_TDM_CTRL), 32'h0);
    tries = 0;
    do begin
      apb_read(tdm_reg(port, `RDN_TDM_CTRL), value);
      tries++;
    end while (value[`RDN_TDM_CTRL_IN_RESET] && tries < 4000);
    check(!value[`RDN_TDM_CTRL_IN_RESET], $sformatf("port %0d never left reset", port));
  endtask

  task automatic init_dmem();
    logic [31:0] value;
    int          tries;
    apb_write(dmem_csr(`RDN_DMEM_REG_INIT_CTRL), 32'h1);
    tries = 0;
    do begin
      wait_cycles(64);
      apb_read(dmem_csr(`RDN_DMEM_REG_INIT_CTRL), value);
      tries++;
    end while (!value[`RDN_DMEM_INIT_CTRL_DONE] && tries < 1000);
    check(value[`RDN_DMEM_INIT_CTRL_DONE], "initialization walk never finished");
  endtask

  // descriptor words 0, 2 and 3 first, OWN last
  task automatic arm_descriptor(input logic [31:0] ring, input int index, input logic [31:0] buffer);
    logic [31:0] word1;
    word1 = DESC_LEN | (32'(WIDTH - 1) << 16) | (32'h1 << `RDN_DMA_DESC_IRQ) | (32'h1 << `RDN_DMA_DESC_OWN);
    if (index == DESCS - 1) word1 |= 32'h1 << `RDN_DMA_DESC_WRAP;
    dmem_write(ring + 16 * index, buffer);
    dmem_write(ring + 16 * index + 8, 32'h0);
    dmem_write(ring + 16 * index + 12, 32'h0);
    dmem_write(ring + 16 * index + 4, word1);
  endtask

  // TX buffer of one descriptor, then the frames go on the expected list
  task automatic fill_tx(input int index);
    logic [31:0] buffer;
    buffer = TX_BUF + BUF_STRIDE * index;
    for (int k = 0; k < DESC_LEN; k++) begin
      tx_frame_t frame;
      frame.serial = tx_serial++;
      for (int s = 0; s < WIDTH; s++) begin
        frame.samples[s] = tx_sample(frame.serial, s);
        dmem_write(buffer + 4 * (k * WIDTH + s), frame.samples[s]);
      end
      tx_expected.push_back(frame);
    end
    arm_descriptor(TX_RING, index, buffer);
  endtask

  function automatic logic [31:0] channel_ctrl(input int channel);
    logic [1:0] kind;
    int         endpoint;
    kind     = channel == RX_CH ? `RDN_DMA_KIND_RX : `RDN_DMA_KIND_TX;
    endpoint = channel == RX_CH ? RX_PORT : TX_PORT;
    return 32'h1 | (32'(kind) << 2) | (32'(endpoint) << 4) | (32'(WIDTH - 1) << 8);
  endfunction

  task automatic start_channel(input int channel);
    apb_write(dma_reg(channel, `RDN_DMA_CH_RING), channel == RX_CH ? RX_RING : TX_RING);
    apb_write(dma_reg(channel, `RDN_DMA_CH_CTRL), channel_ctrl(channel));
  endtask

  // ===========================================================================
  // Software: re-arms every completed descriptor unless held
  // ===========================================================================
  bit          hold_rx;
  bit          hold_tx;
  int          held_rx[$];
  int          held_tx[$];
  int unsigned rx_subst_total;
  int unsigned tx_subst_total;
  int unsigned rx_data_err_desc;
  int unsigned tx_data_err_desc;
  int unsigned rx_completions;
  int unsigned tx_completions;
  bit          software_on;
  bit          software_started;

  // model state of a ring restarted from its first descriptor
  function automatic void restart_models(input bit rx, input bit tx);
    if (rx) begin
      rx_written.delete();
      rx_delivered.delete();
      rx_next_slot = 0;
      held_rx.delete();
    end
    if (tx) begin
      tx_expected.delete();
      held_tx.delete();
    end
    for (int i = completions.size() - 1; i >= 0; i--) begin
      if ((rx && completions[i].channel == RX_CH) || (tx && completions[i].channel == TX_CH)) completions.delete(i);
    end
  endfunction

  task automatic software();
    forever begin
      @(posedge clk);
      while (software_on && completions.size() != 0) begin
        completion_t done;
        done = completions.pop_front();
        check(done.status[`RDN_DMA_DSTAT_DONE] === 1'b1,
              $sformatf("channel %0d descriptor %0d written back without DONE (%08h)", done.channel, done.index,
                        done.status));
        check(done.status[`RDN_DMA_DSTAT_SLIP] === (done.status[`RDN_DMA_DSTAT_SUBST] != 0),
              $sformatf("channel %0d descriptor %0d: SLIP and SUBST disagree (%08h)", done.channel, done.index,
                        done.status));
        if (done.channel == RX_CH) begin
          rx_completions++;
          rx_subst_total += done.status[`RDN_DMA_DSTAT_SUBST];
          if (done.status[`RDN_DMA_DSTAT_DATA_ERR]) rx_data_err_desc++;
          if (hold_rx) held_rx.push_back(done.index);
          else arm_descriptor(RX_RING, done.index, RX_BUF + BUF_STRIDE * done.index);
        end else begin
          tx_completions++;
          tx_subst_total += done.status[`RDN_DMA_DSTAT_SUBST];
          if (done.status[`RDN_DMA_DSTAT_DATA_ERR]) tx_data_err_desc++;
          if (hold_tx) held_tx.push_back(done.index);
          else fill_tx(done.index);
        end
      end
    end
  endtask

  task automatic release_held();
    while (held_rx.size() != 0) begin
      int index;
      index = held_rx.pop_front();
      arm_descriptor(RX_RING, index, RX_BUF + BUF_STRIDE * index);
    end
    while (held_tx.size() != 0) fill_tx(held_tx.pop_front());
  endtask

  // ===========================================================================
  // Error unit
  // ===========================================================================
  task automatic clear_errors();
    for (int s = 0; s < `RDN_ERR_SRC_N; s++) apb_write(err_reg(s, `RDN_ERR_LOG_STATUS), 32'h1);
    apb_write({4'h0, `RDN_WIN_ERR, `RDN_ERR_FAULT}, 32'h3);
    apb_write(ctrl_reg(`RDN_CTRL_IRQ_PENDING), 32'hFFFF_FFFF);
  endtask

  task automatic read_valid(output logic [15:0] valid);
    logic [31:0] value;
    apb_read({4'h0, `RDN_WIN_ERR, `RDN_ERR_VALID}, value);
    valid = value[15:0];
  endtask

  // waits for the logs in mask to fill, then checks nothing else was logged
  task automatic wait_logs(input logic [15:0] mask, input int limit, output bit seen);
    logic [15:0] valid;
    int          waited;
    waited = 0;
    do begin
      wait_cycles(32);
      waited += 32;
      read_valid(valid);
    end while ((valid & mask) != mask && waited < limit);
    seen = (valid & mask) == mask;
  endtask

  task automatic dump_logs();
    logic [15:0] valid;
    logic [31:0] status;
    logic [31:0] where;
    read_valid(valid);
    for (int s = 0; s < `RDN_ERR_SRC_N; s++) begin
      if (valid[s]) begin
        apb_read(err_reg(s, `RDN_ERR_LOG_STATUS), status);
        apb_read(err_reg(s, `RDN_ERR_LOG_ADDR), where);
        $display("log %0d: status %08h, address %08h", s, status, where);
      end
    end
    for (int p = 0; p < 2; p++) begin
      apb_read(tdm_reg(p, `RDN_TDM_STATUS), status);
      $display("port %0d STATUS %08h", p, status);
    end
  endtask

  task automatic expect_log(input int source, input bit uncorr, input logic [7:0] synd, input bit check_addr,
                            input logic [31:0] addr, input int min_count, input int max_count);
    logic [31:0] status;
    logic [31:0] where;
    apb_read(err_reg(source, `RDN_ERR_LOG_STATUS), status);
    apb_read(err_reg(source, `RDN_ERR_LOG_ADDR), where);
    check(status[`RDN_ERR_LOG_VALID] === 1'b1, $sformatf("log %0d not valid", source));
    check(status[`RDN_ERR_LOG_UNCORR] === uncorr, $sformatf("log %0d class %0d, expected %0d", source,
                                                             status[`RDN_ERR_LOG_UNCORR], uncorr));
    check(status[`RDN_ERR_LOG_SYND_F] === synd, $sformatf("log %0d syndrome %02h, expected %02h", source,
                                                           status[`RDN_ERR_LOG_SYND_F], synd));
    check(status[`RDN_ERR_LOG_COUNT_F] >= min_count && status[`RDN_ERR_LOG_COUNT_F] <= max_count,
          $sformatf("log %0d count %0d, expected %0d to %0d", source, status[`RDN_ERR_LOG_COUNT_F], min_count,
                    max_count));
    if (check_addr) check(where === addr, $sformatf("log %0d address %08h, expected %08h", source, where, addr));
  endtask

  // ===========================================================================
  // Output checks
  // ===========================================================================
  a_outputs_known : assert property (@(posedge clk) disable iff (!rst_n)
                                     !$isunknown({irq_host, fault_correctable, fault_uncorrectable,
                                                  m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready,
                                                  m_axi_bready, s_apb_pready}))
  else fail("control output unknown after reset");

  // ===========================================================================
  // Common start: resets, memory walk, ports, rings and channels
  // ===========================================================================
  task automatic start_audio();
    reset_and_init();
    setup_audio();
  endtask

  task automatic reset_and_init();
    rst_n         = 1'b0;
    mclk_rst_n    = 1'b0;
    codec_enable  = 1'b1;
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b0;
    s_apb_paddr   = '0;
    s_apb_pwdata  = '0;
    s_apb_pstrb   = '0;
    s_apb_pprot   = '0;
    cycle         = 0;
    u_memory.latency_min = 4;
    u_memory.latency_max = 40;

    u_sink.slots     = SLOTS;
    u_sink.slot_bits = SLOT_BITS;
    u_sink.fs_delay  = 1;
    u_sink.fs_low    = 0;
    u_sink.bclk_fall = 0;

    repeat (20) @(posedge clk);
    fork
      begin
        repeat (3) @(posedge mclk);
        mclk_rst_n <= 1'b1;
      end
    join_none
    rst_n <= 1'b1;
    wait_cycles(8);

    init_dmem();
  endtask

  task automatic setup_audio();
    apb_write(ctrl_reg(`RDN_CTRL_IRQ_ENABLE), 32'hFFFF_FFFF);
    apb_write(ctrl_reg(`RDN_CTRL_IRQ_HOST_MASK), 32'hFFFF_FFFF);

    // rings: every descriptor owned before the channels start
    for (int d = 0; d < DESCS; d++) arm_descriptor(RX_RING, d, RX_BUF + BUF_STRIDE * d);
    for (int d = 0; d < DESCS; d++) fill_tx(d);

    wait_serial_reset(RX_PORT);
    wait_serial_reset(TX_PORT);
    configure_port(RX_PORT, 1'b0);
    configure_port(TX_PORT, 1'b1);
    u_sink.configured = 1;
    start_channel(RX_CH);
    start_channel(TX_CH);
    apb_write(dma_reg(DRAIN_RX_CH, `RDN_DMA_CH_RING), IDLE_RING);
    apb_write(dma_reg(DRAIN_RX_CH, `RDN_DMA_CH_CTRL), 32'h1 | (32'(`RDN_DMA_KIND_RX) << 2) | (32'(TX_PORT) << 4) |
                                                        (32'(WIDTH - 1) << 8));
    apb_write(dma_reg(FEED_TX_CH, `RDN_DMA_CH_RING), IDLE_RING + 32'h40);
    apb_write(dma_reg(FEED_TX_CH, `RDN_DMA_CH_CTRL), 32'h1 | (32'(`RDN_DMA_KIND_TX) << 2) | (32'(RX_PORT) << 4) |
                                                       (32'(WIDTH - 1) << 8));
    software_on = 1;
    rx_dma_checking = 1;
    if (!software_started) begin
      software_started = 1;
      fork
        software();
      join_none
    end
    leave_port_reset(TX_PORT);
    leave_port_reset(RX_PORT);
  endtask
