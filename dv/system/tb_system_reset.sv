// =============================================================================
// tb_system_reset.sv : channel, port and mclk resets under audio traffic
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"
`include "rdn_ctrl_regs.vh"
`include "rdn_tdm_regs.vh"
`include "rdn_dma_regs.vh"
`include "rdn_dmem_regs.vh"

module tb_system_reset;

  `include "tb_system_env.svh"

  int seed;

  // ===========================================================================
  // APB access with the cycle of its PREADY
  // ===========================================================================
  longint last_ready_cycle;

  always @(posedge clk) begin
    if (s_apb_psel === 1'b1 && s_apb_penable === 1'b1 && s_apb_pready === 1'b1) last_ready_cycle <= cycle;
  end

  task automatic apb_try(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output bit err);
    apb_access(write, addr, wdata, rdata, err);
  endtask

  task automatic wait_frames_flowing(input string what);
    int unsigned rx_before;
    int unsigned tx_before;
    int          waited;
    rx_before = rx_dma_frames;
    tx_before = tx_frames_checked;
    waited    = 0;
    while ((rx_dma_frames < rx_before + 6 || tx_frames_checked < tx_before + 6) && waited < 60 * FRAME_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(rx_dma_frames >= rx_before + 6 && tx_frames_checked >= tx_before + 6,
          $sformatf("%s: audio did not flow (%0d RX, %0d TX frames)", what, rx_dma_frames - rx_before,
                    tx_frames_checked - tx_before));
  endtask

  // ===========================================================================
  // DMA channel reset of the RX channel in the middle of a frame
  // ===========================================================================
  task automatic reset_rx_channel();
    logic [31:0] value;
    logic [31:0] ctrl;
    bit          err;
    int unsigned writes_at_request;
    int unsigned errors_seen;
    int unsigned overflows;
    int          tries;
    longint      request_cycle;
    int unsigned gap_before;

    apb_write(tdm_reg(RX_PORT, `RDN_TDM_OVF_CNT), 32'h0);

    // a DMA write of sample 1 marks the middle of a frame
    do @(posedge clk);
    while (!(dma_req_valid === 1'b1 && dma_req_ready === 1'b1 && dma_req_write === 1'b1 &&
             {dma_req_addr, 3'b000} >= RX_BUF && {dma_req_addr, 3'b000} < RX_BUF + DESCS * BUF_STRIDE &&
             dma_req_mask == 8'hF0 && (({dma_req_addr, 3'b000} - RX_BUF) % (4 * WIDTH)) == 0));
    apb_write(dma_reg(RX_CH, `RDN_DMA_CH_CTRL), channel_ctrl(RX_CH) | (32'h1 << `RDN_DMA_CTRL_RESET));
    request_cycle     = last_ready_cycle;
    writes_at_request = rx_channel_writes;
    rx_dma_checking   = 0;

    // RESET reads 1 while anything of the channel is in flight
    errors_seen = 0;
    tries       = 0;
    do begin
      apb_read(dma_reg(RX_CH, `RDN_DMA_CH_CTRL), ctrl);
      if (ctrl[`RDN_DMA_CTRL_RESET]) begin
        apb_try(1'b0, dma_reg(RX_CH, `RDN_DMA_CH_STATUS), 32'h0, value, err);
        if (err) errors_seen++;
      end
      tries++;
    end while (ctrl[`RDN_DMA_CTRL_RESET] && tries < 200);
    check(!ctrl[`RDN_DMA_CTRL_RESET] && !ctrl[`RDN_DMA_CTRL_ENABLE],
          $sformatf("CH_CTRL %08h after the channel reset", ctrl));

    // first accesses after it: served, cleared
    apb_try(1'b0, dma_reg(RX_CH, `RDN_DMA_CH_STATUS), 32'h0, value, err);
    check(!err && value == 0, $sformatf("CH_STATUS first read after the reset: %08h, error %0d", value, err));
    apb_try(1'b0, dma_reg(RX_CH, `RDN_DMA_CH_FRAMES), 32'h0, value, err);
    check(!err && value == 0, $sformatf("CH_FRAMES after the reset: %08h, error %0d", value, err));
    apb_try(1'b0, dma_reg(RX_CH, `RDN_DMA_CH_SUBST), 32'h0, value, err);
    check(!err && value == 0, $sformatf("CH_SUBST after the reset: %08h, error %0d", value, err));
    apb_try(1'b0, dma_reg(RX_CH, `RDN_DMA_CH_DESC), 32'h0, value, err);
    check(!err, "CH_DESC after the reset answered with PSLVERR");

    // at most one write of the channel after the request, none afterwards;
    // seven frames fill the port's four and overflow it
    wait_cycles(7 * FRAME_CYCLES);
    check(rx_channel_writes - writes_at_request <= 1,
          $sformatf("%0d data memory writes of the RX channel after its reset request",
                    rx_channel_writes - writes_at_request));
    $display("tb_system_reset: RX channel reset: %0d writes after the request, %0d PSLVERR while resetting",
             rx_channel_writes - writes_at_request, errors_seen);

    // the port keeps four frames and drops the rest while nobody reads
    apb_read(tdm_reg(RX_PORT, `RDN_TDM_OVF_CNT), value);
    check(value != 0, "RX port never overflowed while its channel was reset");

    // restart from the first descriptor; the jump in the frames at the
    // endpoint must equal the port's overflow count
    restart_models(1, 0);
    gap_before = rx_gap_dropped;
    for (int d = 0; d < DESCS; d++) arm_descriptor(RX_RING, d, RX_BUF + BUF_STRIDE * d);
    rx_gaps_ok = 1;
    rx_dma_checking = 1;
    start_channel(RX_CH);
    wait_frames_flowing("after the RX channel reset");
    rx_gaps_ok = 0;
    apb_read(tdm_reg(RX_PORT, `RDN_TDM_OVF_CNT), overflows);
    check(rx_gap_dropped - gap_before == overflows,
          $sformatf("RX frames missing after the channel reset %0d, port overflows %0d", rx_gap_dropped - gap_before,
                    overflows));
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_OVF_CNT), 32'h0);
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
  endtask

  // ===========================================================================
  // DMA channel reset of the TX channel while it feeds the port
  // ===========================================================================
  int unsigned tx_resets_mid_frame;

  task automatic reset_tx_channel(input int offset);
    logic [31:0] value;
    logic [31:0] ctrl;
    bit          err;
    int          tries;
    int unsigned silent_before;
    int unsigned partial_before;
    bit          mid_frame;
    longint      push_cycle;

    // The channel pushes one frame a frame period, a few cycles after the
    // port frees a FIFO entry. The request is aimed at the next push, offset
    // by a few cycles each trial to cross its four cycles.
    tx_partial_ok = 1;
    tx_skip_ok    = 1;
    do @(posedge clk);
    while (ep_tx_valid !== 1'b1);
    push_cycle = cycle;
    while (cycle < push_cycle + FRAME_CYCLES + offset) @(posedge clk);
    mid_frame = 0;
    fork
      begin
        apb_write(dma_reg(TX_CH, `RDN_DMA_CH_CTRL), channel_ctrl(TX_CH) | (32'h1 << `RDN_DMA_CTRL_RESET));
      end
      begin
        while (!(s_apb_psel === 1'b1 && s_apb_penable === 1'b1 && s_apb_pready === 1'b1)) begin
          if (ep_tx_valid === 1'b1 && ep_tx_ready === 1'b1) mid_frame = 1;
          @(posedge clk);
        end
      end
    join
    if (mid_frame) tx_resets_mid_frame++;

    tries = 0;
    do begin
      apb_read(dma_reg(TX_CH, `RDN_DMA_CH_CTRL), ctrl);
      tries++;
    end while (ctrl[`RDN_DMA_CTRL_RESET] && tries < 200);
    check(!ctrl[`RDN_DMA_CTRL_RESET] && !ctrl[`RDN_DMA_CTRL_ENABLE],
          $sformatf("TX CH_CTRL %08h after the channel reset", ctrl));
    apb_try(1'b0, dma_reg(TX_CH, `RDN_DMA_CH_STATUS), 32'h0, value, err);
    check(!err && value == 0, $sformatf("TX CH_STATUS first read after the reset: %08h, error %0d", value, err));

    // the port plays what it holds, then underflows; nothing of the channel
    // reaches the sink after the reset
    wait_cycles(6 * FRAME_CYCLES);
    check(ep_tx_valid !== 1'b1, "TX channel still offers samples after its reset");

    // fresh ring; frames handed over before the reset and never sent are
    // passed over once the new ring plays
    for (int i = completions.size() - 1; i >= 0; i--) if (completions[i].channel == TX_CH) completions.delete(i);
    held_tx.delete();
    for (int d = 0; d < DESCS; d++) fill_tx(d);
    start_channel(TX_CH);
    wait_frames_flowing("after the TX channel reset");
    tx_partial_ok = 0;
    tx_skip_ok    = 0;
    apb_write(tdm_reg(TX_PORT, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
  endtask

  // ===========================================================================
  // Port reset of the slave port in the middle of a frame
  // ===========================================================================
  bit port_in_reset;

  always @(posedge clk) begin
    if (port_in_reset && cycle > last_ready_cycle + 1 && ep_rx_valid === 1'b1) begin
      fail("RX endpoint valid while its port is in reset");
    end
  end

  task automatic reset_port();
    logic [31:0] value;
    logic [31:0] ctrl;
    bit          err;
    int unsigned frame_low;
    int unsigned frame_high;
    int unsigned silent_before;
    int unsigned undriven_before;
    int          tries;

    silent_before   = tx_silent;
    undriven_before = tx_undriven;
    while (!(u_codec.bit_count >= 40 && u_codec.bit_count < 60)) @(negedge clk);
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_CTRL), 32'h1);
    port_in_reset = 1;

    // data path answers with errors, configuration only after SERIAL_RESET
    apb_try(1'b0, tdm_reg(RX_PORT, `RDN_TDM_STATUS), 32'h0, value, err);
    check(err, "STATUS of a port in reset answered without PSLVERR");
    apb_try(1'b0, tdm_reg(RX_PORT, `RDN_TDM_RX_FRAMES), 32'h0, value, err);
    check(err, "RX_FRAMES of a port in reset answered without PSLVERR");
    apb_read(tdm_reg(RX_PORT, `RDN_TDM_CTRL), ctrl);
    if (!ctrl[`RDN_TDM_CTRL_SERIAL_RESET]) begin
      apb_try(1'b1, tdm_reg(RX_PORT, `RDN_TDM_CFG), PORT_FORMAT, value, err);
      apb_read(tdm_reg(RX_PORT, `RDN_TDM_CTRL), ctrl);
      check(err || ctrl[`RDN_TDM_CTRL_SERIAL_RESET], "CFG write accepted before SERIAL_RESET");
    end
    wait_serial_reset(RX_PORT);
    configure_port(RX_PORT, 1'b0);

    // leave reset, then the first access after IN_RESET clears
    frame_low = u_codec.frames;
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_CTRL), 32'h0);
    tries = 0;
    do begin
      apb_read(tdm_reg(RX_PORT, `RDN_TDM_CTRL), ctrl);
      tries++;
    end while (ctrl[`RDN_TDM_CTRL_IN_RESET] && tries < 4000);
    port_in_reset = 0;
    frame_high = u_codec.frames;
    apb_try(1'b0, tdm_reg(RX_PORT, `RDN_TDM_STATUS), 32'h0, value, err);
    check(!err && value[`RDN_TDM_EVENTS] == 0,
          $sformatf("STATUS first read after the port reset: %08h, error %0d", value, err));
    apb_try(1'b0, tdm_reg(RX_PORT, `RDN_TDM_RX_FRAMES), 32'h0, value, err);
    check(!err && value == 0, $sformatf("RX_FRAMES after the port reset: %08h, error %0d", value, err));
    apb_try(1'b0, tdm_reg(RX_PORT, `RDN_TDM_PAR_CNT), 32'h0, value, err);
    check(!err && value == 0, $sformatf("PAR_CNT after the port reset: %08h, error %0d", value, err));

    // the serial side leaves reset between the two reads of the codec's
    // frame, and the two frames after the first FSYNC it sees are dropped
    rx_window(frame_low + 3, frame_high + 3);
    wait_frames_flowing("after the port reset");
    check(!rx_window_on, "no RX frame delivered after the port reset");
    check(tx_silent == silent_before && tx_undriven == undriven_before,
          "TX port disturbed by the reset of another port");
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_SYNC_CNT), 32'h0);
  endtask

  // ===========================================================================
  // mclk reset with audio flowing
  // ===========================================================================
  task automatic reset_mclk();
    logic [31:0] value;
    logic [31:0] status;
    bit          err;
    int unsigned frame_low;
    int unsigned frame_high;
    int unsigned silent_before;
    int unsigned undriven_before;
    int unsigned tx_edges;

    silent_before   = tx_silent;
    undriven_before = tx_undriven;
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_SYNC_CNT), 32'h0);
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
    while (!(u_codec.bit_count >= 40 && u_codec.bit_count < 60)) @(negedge clk);
    @(posedge mclk);
    mclk_rst_n <= 1'b0;
    repeat (8) @(posedge mclk);
    tx_edges = u_sink.bclk_edges;

    // registers kept and reachable while the serial sides have no clock
    apb_try(1'b0, tdm_reg(RX_PORT, `RDN_TDM_CFG), 32'h0, value, err);
    check(!err && value == PORT_FORMAT, $sformatf("CFG during mclk reset: %08h, error %0d", value, err));
    repeat (300) @(posedge mclk);
    check(u_sink.bclk_edges == tx_edges, "master port BCLK ran during mclk reset");

    // first access in the cycle the reset ends
    frame_low = u_codec.frames;
    @(posedge clk);
    mclk_rst_n <= 1'b1;
    apb_try(1'b0, tdm_reg(TX_PORT, `RDN_TDM_CFG), 32'h0, value, err);
    check(!err && value == (PORT_FORMAT | 32'h1), $sformatf("CFG after mclk reset: %08h, error %0d", value, err));
    wait_cycles(400);
    frame_high = u_codec.frames;

    // the slave port missed bits and resynchronizes; the master goes on
    rx_window(frame_low + 3, frame_high + 3);
    wait_frames_flowing("after mclk reset");
    check(!rx_window_on, "no RX frame delivered after mclk reset");
    check(tx_silent == silent_before && tx_undriven == undriven_before,
          $sformatf("master port lost its stream over mclk reset (%0d silent, %0d undriven frames)",
                    tx_silent - silent_before, tx_undriven - undriven_before));
    apb_read(tdm_reg(RX_PORT, `RDN_TDM_STATUS), status);
    check(status[`RDN_TDM_ST_SYNC_ERR] && !status[`RDN_TDM_ST_SYNC_LOST] && !status[`RDN_TDM_ST_CLK_LOST],
          $sformatf("slave STATUS %08h after a short mclk reset", status));
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_STATUS), 32'hFFFF_FFFF);
    apb_write(tdm_reg(RX_PORT, `RDN_TDM_SYNC_CNT), 32'h0);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    logic [31:0] value;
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
    wait_frames_flowing("at start");

    reset_rx_channel();
    for (int t = 0; t < 8; t++) reset_tx_channel(2 * t - 14);
    reset_port();
    reset_mclk();
    wait_frames_flowing("at the end");

    check(rx_samples_checked > 0 && tx_samples_checked > 0, "no sample was checked");
    $display("tb_system_reset: TX channel resets: %0d of 8 requested while the sink took samples, %0d frames cut short",
             tx_resets_mid_frame, tx_partial);
    $display("tb_system_reset: RX: %0d frames at the endpoint, %0d samples checked, %0d dropped by resync and reset",
             rx_frames_seen, rx_samples_checked, rx_frames_dropped + rx_gap_dropped);
    $display("tb_system_reset: TX: %0d frames, %0d samples checked, %0d passed over after channel resets, %0d silent",
             tx_frames_checked, tx_samples_checked, tx_skipped, tx_silent);
    $display("tb_system_reset: %0d checks, %0d cycles", checks, cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end

endmodule
