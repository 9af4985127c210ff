// =============================================================================
// tb_system_errmeet.svh : DMA AXI error and data error logged together
// =============================================================================

  int seed;

  // ===========================================================================
  // Two copy channels
  // ===========================================================================
  // Channel AXI_CH meets an AXI error, on the write of its frame to system
  // memory or on the read of its frame from there. Channel DATA_CH reads a
  // data memory word with a double-bit error.
  localparam int          AXI_CH     = 4;
  localparam int          DATA_CH    = 5;
  localparam int          WORDS      = 4;
  localparam logic [31:0] AXI_RING   = 32'h0000_1200;
  localparam logic [31:0] DATA_RING  = 32'h0000_1240;
  localparam logic [31:0] AXI_DMEM   = 32'h0000_9000;
  localparam logic [31:0] DATA_DMEM  = 32'h0000_9100;
  localparam logic [31:0] AXI_SYS    = 32'h2000_0000;
  localparam logic [31:0] DATA_SYS   = 32'h2000_1000;
  localparam int          FLIP_FIRST = 3;
  localparam int          FLIP_SECOND = 17;

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // The memory model answers SLVERR; a DECERR trial turns that answer into
  // DECERR on its way into the design.
  bit decerr;

  always @* if (on) begin
    if (decerr) begin
      force dut.m_axi_bresp = m_axi_bresp == RESP_SLVERR ? RESP_DECERR : m_axi_bresp;
      force dut.m_axi_rresp = m_axi_rresp == RESP_SLVERR ? RESP_DECERR : m_axi_rresp;
    end else begin
      release dut.m_axi_bresp;
      release dut.m_axi_rresp;
    end
  end

  // cycles of the error answer and of the data memory read of the bad word
  longint axi_error_cycle;
  longint data_error_cycle;

  always @(posedge clk) if (on) begin
    if (rst_n && m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1 && m_axi_bresp != 2'b00) axi_error_cycle = cycle;
    if (rst_n && m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && m_axi_rresp != 2'b00 && m_axi_rlast === 1'b1) begin
      axi_error_cycle = cycle;
    end
    if (rst_n && dut.u_dma.dma_rsp_valid === 1'b1 && dut.u_dma.dma_rsp_err != 2'b00 && data_error_cycle == 0) begin
      data_error_cycle = cycle;
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task automatic reset_channel(input int channel);
    logic [31:0] ctrl;
    int          tries;
    apb_write(dma_reg(channel, `RDN_DMA_CH_CTRL), 32'h1 << `RDN_DMA_CTRL_RESET);
    tries = 0;
    do begin
      apb_read(dma_reg(channel, `RDN_DMA_CH_CTRL), ctrl);
      tries++;
    end while (ctrl[`RDN_DMA_CTRL_RESET] && tries < 400);
    check(!ctrl[`RDN_DMA_CTRL_RESET], $sformatf("channel %0d reset never completed", channel));
  endtask

  // one job of WORDS words; the descriptor after it stays empty
  task automatic arm(input logic [31:0] ring, input logic [31:0] source, input logic [31:0] destination);
    dmem_write(ring, source);
    dmem_write(ring + 8, destination);
    dmem_write(ring + 12, 32'h0);
    dmem_write(ring + 4, 32'h1 | (32'(WORDS - 1) << 16) | (32'h1 << `RDN_DMA_DESC_OWN));
  endtask

  function automatic logic [31:0] copy_ctrl(input bit from_axi);
    return 32'h1 | (32'(`RDN_DMA_KIND_M2M) << 2) | (32'(WORDS - 1) << 8) | (32'(from_axi) << `RDN_DMA_CTRL_SRC_AXI);
  endfunction

  task automatic wait_status(input logic [31:0] ring, output logic [31:0] status);
    int tries;
    tries = 0;
    do begin
      wait_cycles(20);
      dmem_read(ring + 12, status);
      tries++;
    end while (status == 0 && tries < 200);
  endtask

  // ===========================================================================
  // One trial
  // ===========================================================================
  int unsigned trials;
  int unsigned axi_first;
  int unsigned data_first;
  int          gap_min;
  int          gap_max;

  task automatic trial(input bit read_error, input int delay, input bit use_decerr);
    logic [31:0] status;
    logic [31:0] where;
    logic [31:0] value;
    logic [15:0] valid;
    logic [7:0]  syndrome;
    string       what;
    int          gap;

    what = $sformatf("%s error (%s), data channel %0d cycles later", read_error ? "read" : "write",
                     use_decerr ? "DECERR" : "SLVERR", delay);

    // fresh channels, memory and logs
    reset_channel(AXI_CH);
    reset_channel(DATA_CH);
    for (int i = 0; i < WORDS; i++) begin
      u_memory.write_word(AXI_SYS + 4 * i, read_error ? 32'h5100_0000 | 32'(i) : 32'hFFFF_FFFF);
      u_memory.write_word(DATA_SYS + 4 * i, 32'hFFFF_FFFF);
    end
    arm(AXI_RING, read_error ? AXI_SYS : AXI_DMEM, read_error ? AXI_DMEM : AXI_SYS);
    arm(DATA_RING, DATA_DMEM, DATA_SYS);
    dmem_flip(DATA_DMEM, FLIP_FIRST);
    dmem_flip(DATA_DMEM, FLIP_SECOND);
    clear_errors();
    u_memory.error_addr  = AXI_SYS;
    u_memory.error_count = 1;
    decerr               = use_decerr;
    axi_error_cycle      = 0;
    data_error_cycle     = 0;

    // the AXI channel first, the data channel delay cycles after it
    apb_write(dma_reg(AXI_CH, `RDN_DMA_CH_RING), AXI_RING);
    apb_write(dma_reg(DATA_CH, `RDN_DMA_CH_RING), DATA_RING);
    fork
      apb_write(dma_reg(AXI_CH, `RDN_DMA_CH_CTRL), copy_ctrl(read_error));
      begin
        wait_cycles(delay);
        apb_write(dma_reg(DATA_CH, `RDN_DMA_CH_CTRL), copy_ctrl(1'b0));
      end
    join

    wait_status(AXI_RING, status);
    check(status[`RDN_DMA_DSTAT_AXI_ERR] && !status[`RDN_DMA_DSTAT_DONE],
          $sformatf("%s: AXI channel descriptor status %08h", what, status));
    wait_status(DATA_RING, status);
    check(status[`RDN_DMA_DSTAT_DONE] && status[`RDN_DMA_DSTAT_DATA_ERR] && !status[`RDN_DMA_DSTAT_AXI_ERR],
          $sformatf("%s: data channel descriptor status %08h", what, status));
    wait_cycles(50);
    decerr = 0;
    check(u_memory.errors_sent > 0 && u_memory.error_count == 0, $sformatf("%s: no error answer sent", what));
    gap = axi_error_cycle != 0 && data_error_cycle != 0 ? int'(axi_error_cycle - data_error_cycle) : 0;
    if (trials == 0 || gap < gap_min) gap_min = gap;
    if (trials == 0 || gap > gap_max) gap_max = gap;

    // both events on the DMA log, each with its own syndrome
    apb_read(err_reg(`RDN_ERR_DMA, `RDN_ERR_LOG_STATUS), status);
    apb_read(err_reg(`RDN_ERR_DMA, `RDN_ERR_LOG_ADDR), where);
    syndrome = status[`RDN_ERR_LOG_SYND_F];
    check(status[`RDN_ERR_LOG_VALID] && status[`RDN_ERR_LOG_UNCORR] && status[`RDN_ERR_LOG_COUNT_F] == 2 &&
          status[`RDN_ERR_LOG_OVERFLOW], $sformatf("%s: DMA log %08h, two uncorrectable events expected", what,
                                                   status));
    if (syndrome == `RDN_DMA_SYND_AXI) begin
      axi_first++;
      check(where == AXI_CH, $sformatf("%s: AXI error logged with address %08h", what, where));
    end else begin
      data_first++;
      check(syndrome == `RDN_DMA_SYND_DATA && where == DATA_SYS,
            $sformatf("%s: first DMA event syndrome %02h address %08h", what, syndrome, where));
    end
    apb_read(err_reg(`RDN_ERR_DMEM_DMA, `RDN_ERR_LOG_STATUS), status);
    check(status[`RDN_ERR_LOG_VALID] && status[`RDN_ERR_LOG_UNCORR],
          $sformatf("%s: data memory log %08h", what, status));
    read_valid(valid);
    check(valid == ((16'h1 << `RDN_ERR_DMA) | (16'h1 << `RDN_ERR_DMEM_DMA)), $sformatf("%s: logs %04h valid", what,
                                                                                       valid));
    check(fault_uncorrectable === 1'b1, $sformatf("%s: uncorrectable fault not raised", what));

    // channel status and the muted frames
    apb_read(dma_reg(AXI_CH, `RDN_DMA_CH_STATUS), value);
    check(value[`RDN_DMA_ST_AXI_ERR], $sformatf("%s: AXI channel CH_STATUS %08h", what, value));
    apb_read(dma_reg(DATA_CH, `RDN_DMA_CH_STATUS), value);
    check(value[`RDN_DMA_ST_DATA_ERR] && !value[`RDN_DMA_ST_AXI_ERR],
          $sformatf("%s: data channel CH_STATUS %08h", what, value));
    for (int i = 0; i < WORDS; i++) begin
      check(u_memory.read_word(DATA_SYS + 4 * i) == 32'h0, $sformatf("%s: data channel word %0d reached memory as %08h",
                                                                     what, i, u_memory.read_word(DATA_SYS + 4 * i)));
      if (read_error) begin
        dmem_read(AXI_DMEM + 4 * i, value);
        check(value == 32'h0, $sformatf("%s: word %0d read with an error stored as %08h", what, i, value));
      end
    end

    // the bad word repaired for the next trial
    dmem_flip(DATA_DMEM, FLIP_FIRST);
    dmem_flip(DATA_DMEM, FLIP_SECOND);
    for (int i = 0; i < WORDS; i++) dmem_write(AXI_DMEM + 4 * i, 32'hA500_0000 | 32'(i));
    clear_errors();
    trials++;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial if (on) begin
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
    for (int i = 0; i < WORDS; i++) begin
      dmem_write(AXI_DMEM + 4 * i, 32'hA500_0000 | 32'(i));
      dmem_write(DATA_DMEM + 4 * i, 32'hDA00_0000 | 32'(i));
    end
    for (int w = 4; w < 8; w++) begin
      dmem_write(AXI_RING + 4 * w, 32'h0);
      dmem_write(DATA_RING + 4 * w, 32'h0);
    end

    // fixed memory timing, so that each delay is one alignment
    u_memory.ready_percent  = 100;
    u_memory.rvalid_percent = 100;
    u_memory.bvalid_percent = 100;
    u_memory.latency_min    = 24;
    u_memory.latency_max    = 24;
    for (int delay = 0; delay < 48; delay++) trial(1'b1, delay, delay % 2);
    // the write answer comes 1 to 8 cycles after the last beat
    u_memory.latency_min = 2;
    u_memory.latency_max = 16;
    for (int delay = 0; delay < 48; delay++) trial(1'b0, delay, delay % 2);

    $display("tb_system_errmeet: %0d trials, AXI error logged first in %0d, data error first in %0d", trials,
             axi_first, data_first);
    $display("tb_system_errmeet: error answer minus bad read, %0d to %0d cycles", gap_min, gap_max);
    $display("tb_system_errmeet: %0d checks, %0d cycles", checks, cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end
