// =============================================================================
// tb_asrc_smoke.sv : converter directed bring-up test
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_asrc_regs.vh"

module tb_asrc_smoke;

  localparam int CLK_HALF = 1389;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam logic [19:0] WIN = 20'h09000;

  // ===========================================================================
  // Clock, reset and failure count
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(CLK_HALF) clk = !clk;

  int errors = 0;
  longint cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic         rb_req = 1'b0;
  logic         rb_write = 1'b0;
  logic [ 19:0] rb_addr = '0;
  logic [ 31:0] rb_wdata = '0;
  logic [  3:0] rb_wstrb = '0;
  logic         rb_ack;
  logic [ 31:0] rb_rdata;
  logic         rb_err;
  logic [  3:0] frame_event = '0;
  logic [127:0] frame_time = '0;
  logic [  3:0] s_in_valid;
  logic [  3:0] s_in_ready;
  logic [  3:0] s_in_closed;
  logic [127:0] s_in_data;
  logic [  3:0] s_in_par;
  logic [  3:0] s_in_last;
  logic [  3:0] m_out_valid;
  logic [  3:0] m_out_ready;
  logic [127:0] m_out_data;
  logic [  3:0] m_out_par;
  logic [  3:0] m_out_last;
  logic         err_valid;
  logic         err_uncorr;
  logic [  7:0] err_synd;
  logic [ 31:0] err_addr;
  logic         irq;

  rdn_asrc dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .rb_req     (rb_req),
      .rb_write   (rb_write),
      .rb_addr    (rb_addr),
      .rb_wdata   (rb_wdata),
      .rb_wstrb   (rb_wstrb),
      .rb_ack     (rb_ack),
      .rb_rdata   (rb_rdata),
      .rb_err     (rb_err),
      .frame_event(frame_event),
      .frame_time (frame_time),
      .s_in_valid (s_in_valid),
      .s_in_ready (s_in_ready),
      .s_in_closed(s_in_closed),
      .s_in_data  (s_in_data),
      .s_in_par   (s_in_par),
      .s_in_last  (s_in_last),
      .m_out_valid(m_out_valid),
      .m_out_ready(m_out_ready),
      .m_out_data (m_out_data),
      .m_out_par  (m_out_par),
      .m_out_last (m_out_last),
      .err_valid  (err_valid),
      .err_uncorr (err_uncorr),
      .err_synd   (err_synd),
      .err_addr   (err_addr),
      .irq        (irq)
  );

  // ===========================================================================
  // Register access
  // ===========================================================================
  task automatic rb_access(input logic write, input logic [11:0] offset, input logic [31:0] data,
                           output logic [31:0] value, output logic error);
    @(posedge clk);
    rb_req   <= 1'b1;
    rb_write <= write;
    rb_addr  <= WIN | {8'd0, offset};
    rb_wdata <= data;
    rb_wstrb <= write ? 4'hF : 4'h0;
    do @(posedge clk); while (!rb_ack);
    value = rb_rdata;
    error = rb_err;
    rb_req <= 1'b0;
  endtask

  task automatic wr(input logic [11:0] offset, input logic [31:0] data);
    logic [31:0] value;
    logic error;
    rb_access(1'b1, offset, data, value, error);
    if (error) begin
      errors++;
      $display("ERROR: write to 0x%03x answered with an error", offset);
    end
  endtask

  task automatic rd(input logic [11:0] offset, output logic [31:0] value);
    logic error;
    rb_access(1'b0, offset, 32'd0, value, error);
    if (error) begin
      errors++;
      $display("ERROR: read of 0x%03x answered with an error", offset);
    end
  endtask

  task automatic expect_reg(input logic [11:0] offset, input logic [31:0] expected);
    logic [31:0] value;
    rd(offset, value);
    if (value !== expected) begin
      errors++;
      $display("ERROR: register 0x%03x reads 0x%08x, expected 0x%08x", offset, value, expected);
    end
  endtask

  task automatic expect_err(input logic write, input logic [11:0] offset);
    logic [31:0] value;
    logic error;
    rb_access(write, offset, 32'd0, value, error);
    if (!error) begin
      errors++;
      $display("ERROR: access to 0x%03x was not answered with an error", offset);
    end
  endtask

  function automatic logic [11:0] ch_reg(input int channel, input logic [4:0] register);
    return `RDN_ASRC_CH_BASE + 12'(channel) * `RDN_ASRC_CH_STRIDE + {7'd0, register};
  endfunction

  // ===========================================================================
  // Input frames of every group with one sample value, and a deliberate
  // parity error on channel 0 when asked
  // ===========================================================================
  logic [23:0] in_sample = 24'h100000;
  logic        bad_parity = 1'b0;
  logic [ 1:0] in_pos[4] = '{default: 2'd0};
  logic [31:0] in_word;

  assign in_word    = {in_sample, 8'h00};
  assign s_in_valid = 4'b1111;
  assign s_in_data  = {4{in_word}};

  genvar group;
  generate
    for (group = 0; group < 4; group++) begin : g_in
      assign s_in_par[group] = (^in_word) ^ (bad_parity && (group == 0) && (in_pos[group] == 2'd0));
      assign s_in_last[group] = in_pos[group] == 2'd3;

      // a closed sink drops the frame in progress
      always @(posedge clk) begin
        if (rst_n && s_in_closed[group]) begin
          in_pos[group] <= 2'd0;
        end else if (rst_n && s_in_valid[group] && s_in_ready[group]) begin
          in_pos[group] <= in_pos[group] + 2'd1;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Output frames of group 0, channel 0 collected
  // ===========================================================================
  assign m_out_ready = 4'b1111;
  logic [1:0] out_pos = 2'd0;
  logic [23:0] out_samples[$];

  always @(posedge clk) begin
    if (rst_n && m_out_valid[0] && m_out_ready[0]) begin
      out_pos <= out_pos + 2'd1;
      if (m_out_last[0] != (out_pos == 2'd3)) begin
        errors++;
        $display("ERROR: output frame last flag at position %0d", out_pos);
      end
      if (m_out_par[0] != ^m_out_data[31:0]) begin
        errors++;
        $display("ERROR: output sample with bad parity");
      end
      if (out_pos == 2'd0) begin
        out_samples.push_back(m_out_data[31:8]);
      end
    end
  end

  // ===========================================================================
  // Error events and interrupts
  // ===========================================================================
  int err_count = 0;
  logic [7:0] last_synd;
  logic [31:0] last_addr;
  int irq_count = 0;

  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      err_count++;
      last_synd = err_synd;
      last_addr = err_addr;
      if (!err_uncorr) begin
        errors++;
        $display("ERROR: parity error logged as correctable");
      end
    end
    if (rst_n && irq) irq_count++;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  // ===========================================================================
  // Latency from an output event of generator 1 to the sample pushed
  // ===========================================================================
  longint out_event_cycle = 0;
  longint latency_max = 0;
  logic   measure_latency = 1'b0;

  always @(posedge clk) begin
    if (rst_n && dut.u_events.gen_fire[1]) out_event_cycle <= cycles;
    if (rst_n && measure_latency) begin
      for (int ch = 0; ch < 16; ch++) begin
        if (dut.u_fifo.out_pushed[ch] && (cycles - out_event_cycle > latency_max)) begin
          latency_max = cycles - out_event_cycle;
        end
      end
    end
  end

  task automatic wait_samples(input int count);
    while (out_samples.size() < count) @(posedge clk);
  endtask

  initial begin
    logic [31:0] value;
    int first;
    int ramp;
    logic [23:0] sample;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // reset values and error answers
    expect_reg(`RDN_ASRC_LOCK_CFG, 32'h0004_0A40);
    expect_reg(`RDN_ASRC_GAIN_CFG, 32'h1008_0602);
    expect_reg(`RDN_ASRC_RAMP_CFG, 32'h0000_0100);
    expect_reg(`RDN_ASRC_CTRL, 32'h0);
    expect_err(1'b0, 12'h034);
    expect_err(1'b0, 12'h300);
    wr(ch_reg(3, `RDN_ASRC_CH_CTRL), 32'h2);
    expect_err(1'b0, ch_reg(3, `RDN_ASRC_CH_STATUS));
    expect_reg(ch_reg(3, `RDN_ASRC_CH_CTRL), 32'h2);
    wr(ch_reg(3, `RDN_ASRC_CH_CTRL), 32'h0);
    repeat (80) @(posedge clk);
    expect_reg(ch_reg(3, `RDN_ASRC_CH_CTRL), 32'h0);

    // ------------------------------------------------------------------------
    // Equal rates: direct form, a DC input passes once locked, within the
    // half-band's gain of 1 - 2.1e-6 (two steps of the sample)
    // ------------------------------------------------------------------------
    wr(`RDN_ASRC_GEN_PERIOD, 32'd1100 << 8);
    wr(`RDN_ASRC_GEN_PERIOD + 12'h4, 32'd1100 << 8);
    wr(ch_reg(0, `RDN_ASRC_CH_IRQ_EN), 32'h0000_FF00);
    wr(ch_reg(0, `RDN_ASRC_CH_CTRL), (32'd5 << 8) | (32'd4 << 4) | 32'h1);
    wr(`RDN_ASRC_CTRL, 32'h3);

    // WAIT and ACQ give zero; 90 inputs of history to lock, 128 to ramp up
    wait_samples(300);
    for (first = 0; first < 60; first++) begin
      if (out_samples[first] !== 24'd0) begin
        errors++;
        $display("ERROR: sample %0d is 0x%06x before lock, expected zero", first, out_samples[first]);
        break;
      end
    end
    ramp = 0;
    for (first = 1; first < 300; first++) begin
      sample = out_samples[first];
      if ($signed(sample) < $signed(out_samples[first-1]) &&
          $signed(out_samples[first-1]) < $signed(in_sample) - 4) begin
        errors++;
        $display("ERROR: ramp falls at sample %0d", first);
        break;
      end
      if (sample != 24'd0 && $signed(sample) < $signed(in_sample) - 4) ramp++;
    end
    if (ramp != 127) begin
      errors++;
      $display("ERROR: ramp has %0d intermediate samples, expected 127", ramp);
    end
    for (first = 280; first < 300; first++) begin
      if ($signed(out_samples[first]) - $signed(in_sample) > 4 ||
          $signed(in_sample) - $signed(out_samples[first]) > 4) begin
        errors++;
        $display("ERROR: sample %0d is 0x%06x, expected 0x%06x", first, out_samples[first], in_sample);
        break;
      end
    end
    rd(ch_reg(0, `RDN_ASRC_CH_STATUS), value);
    if (value[6:0] !== {3'd2, 1'b0, 1'b0, 1'b0, 1'b1} || !value[`RDN_ASRC_ST_LOCK]) begin
      errors++;
      $display("ERROR: status 0x%08x, expected LOCKED in the direct form with LOCK set", value);
    end
    expect_reg(ch_reg(0, `RDN_ASRC_CH_RATIO), 32'h4000_0000);
    expect_reg(ch_reg(0, `RDN_ASRC_CH_PHASE), 32'h0);
    expect_reg(ch_reg(0, `RDN_ASRC_CH_GAIN), 32'd32768);
    if (irq_count == 0) begin
      errors++;
      $display("ERROR: no interrupt for LOCK");
    end
    expect_reg(`RDN_ASRC_IRQ_SUMMARY, 32'h1);
    wr(ch_reg(0, `RDN_ASRC_CH_STATUS), 32'hFF00);
    expect_reg(`RDN_ASRC_IRQ_SUMMARY, 32'h0);
    rd(`RDN_ASRC_LANE_BUSY0, value);
    first = value;
    rd(`RDN_ASRC_LANE_BUSY1, value);
    if (first + value < 54 * 150) begin
      errors++;
      $display("ERROR: lanes counted %0d multiplications", first + value);
    end

    // ------------------------------------------------------------------------
    // Input FIFO parity error: zero sample, syndrome 2, channel 0
    // ------------------------------------------------------------------------
    bad_parity = 1'b1;
    repeat (3000) @(posedge clk);
    bad_parity = 1'b0;
    repeat (6000) @(posedge clk);
    if (err_count == 0 || last_synd !== `RDN_ASRC_SYND_IN || last_addr[31:8] !== 24'd0) begin
      errors++;
      $display("ERROR: input parity error not logged (count %0d, syndrome 0x%02x)", err_count, last_synd);
    end
    rd(ch_reg(0, `RDN_ASRC_CH_STATUS), value);
    if (!value[`RDN_ASRC_ST_PAR_ERR]) begin
      errors++;
      $display("ERROR: PAR_ERR not set");
    end
    rd(`RDN_ASRC_PAR_CNT, value);
    if (value == 32'd0) begin
      errors++;
      $display("ERROR: PAR_CNT did not count");
    end

    // ------------------------------------------------------------------------
    // Half the rate out: transposed form, DC passes within a few steps
    // ------------------------------------------------------------------------
    wr(`RDN_ASRC_CTRL, 32'h0);
    wr(ch_reg(0, `RDN_ASRC_CH_CTRL), 32'h0);
    wr(`RDN_ASRC_GEN_PERIOD + 12'h4, 32'd2200 << 8);
    wr(ch_reg(0, `RDN_ASRC_CH_CTRL), (32'd5 << 8) | (32'd4 << 4) | 32'h1);
    out_samples.delete();
    wr(`RDN_ASRC_CTRL, 32'h3);
    wait_samples(260);
    rd(ch_reg(0, `RDN_ASRC_CH_STATUS), value);
    if (value[6:0] !== {3'd2, 1'b0, 1'b0, 1'b1, 1'b1}) begin
      errors++;
      $display("ERROR: status 0x%08x, expected LOCKED in the transposed form", value);
    end
    expect_reg(ch_reg(0, `RDN_ASRC_CH_RATIO), 32'h2000_0000);
    for (first = 240; first < 260; first++) begin
      sample = out_samples[first];
      if ($signed(sample) - $signed(in_sample) > 16 || $signed(in_sample) - $signed(sample) > 16) begin
        errors++;
        $display("ERROR: transposed sample %0d is 0x%06x, expected near 0x%06x", first, sample, in_sample);
        break;
      end
    end

    // ------------------------------------------------------------------------
    // Source-rate change: unlock, mute, acquire again and lock within 4,096
    // output samples
    // ------------------------------------------------------------------------
    wr(ch_reg(0, `RDN_ASRC_CH_STATUS), 32'hFF00);
    wr(ch_reg(0, `RDN_ASRC_CH_COUNT), 32'h0);
    wr(`RDN_ASRC_GEN_PERIOD, 32'd1320 << 8);
    out_samples.delete();
    value = 32'd0;
    while (!value[`RDN_ASRC_ST_LOCK] && out_samples.size() < 4096) begin
      repeat (2000) @(posedge clk);
      rd(ch_reg(0, `RDN_ASRC_CH_STATUS), value);
    end
    $display("relock after a rate change: %0d output samples", out_samples.size());
    if (!value[`RDN_ASRC_ST_LOCK] || !value[`RDN_ASRC_ST_UNLOCK]) begin
      errors++;
      $display("ERROR: no unlock and relock after the rate change (status 0x%08x)", value);
    end
    expect_reg(ch_reg(0, `RDN_ASRC_CH_COUNT), 32'h0000_0001);
    // An output of 0.6 times the input lies above the form threshold at
    // these rates, so the channel acquires again in the direct form, with a
    // step of 2,200 / 1,320 input samples per output sample.
    rd(ch_reg(0, `RDN_ASRC_CH_STATUS), value);
    if (value[`RDN_ASRC_ST_FORM] !== 1'b0) begin
      errors++;
      $display("ERROR: status 0x%08x after relock, expected the direct form", value);
    end
    rd(ch_reg(0, `RDN_ASRC_CH_RATIO), value);
    if ((value > 32'h6AAA_AAAA + 32'd64) || (value < 32'h6AAA_AAAA - 32'd64)) begin
      errors++;
      $display("ERROR: ratio 0x%08x after relock, expected near 0x6aaaaaaa", value);
    end

    // ------------------------------------------------------------------------
    // Sixteen channels at 96 kHz on both sides: lane load and latency
    // ------------------------------------------------------------------------
    wr(`RDN_ASRC_CTRL, 32'h0);
    wr(`RDN_ASRC_GEN_PERIOD, 32'd3750 << 8);
    wr(`RDN_ASRC_GEN_PERIOD + 12'h4, 32'd3750 << 8);
    for (int ch = 0; ch < 16; ch++) begin
      wr(ch_reg(ch, `RDN_ASRC_CH_CTRL), 32'h0);
      wr(ch_reg(ch, `RDN_ASRC_CH_CTRL), (32'd5 << 8) | (32'd4 << 4) | 32'h1);
    end
    wr(`RDN_ASRC_CTRL, 32'h3);
    // the lock waits for 90 inputs of new history
    repeat (3750 * 160) @(posedge clk);
    for (int ch = 0; ch < 16; ch++) begin
      rd(ch_reg(ch, `RDN_ASRC_CH_STATUS), value);
      if (value[6:4] !== `RDN_ASRC_LOCKED) begin
        errors++;
        $display("ERROR: channel %0d in state %0d, expected LOCKED", ch, value[6:4]);
      end
    end
    wr(`RDN_ASRC_LANE_BUSY0, 32'h0);
    wr(`RDN_ASRC_LANE_BUSY1, 32'h0);
    wr(`RDN_ASRC_CYCLES, 32'h0);
    measure_latency = 1'b1;
    repeat (3750 * 40) @(posedge clk);
    measure_latency = 1'b0;
    begin
      logic [31:0] busy0;
      logic [31:0] busy1;
      logic [31:0] total;
      rd(`RDN_ASRC_LANE_BUSY0, busy0);
      rd(`RDN_ASRC_LANE_BUSY1, busy1);
      rd(`RDN_ASRC_CYCLES, total);
      $display("lane load, 16 channels at 96 kHz: lane 0 %0.2f %%, lane 1 %0.2f %%, both %0.2f %%",
               100.0 * busy0 / total, 100.0 * busy1 / total, 50.0 * (busy0 + busy1) / total);
      if (busy0 + busy1 > total) begin
        errors++;
        $display("ERROR: lanes loaded above one half");
      end
    end
    $display("latency, output event to sample pushed: %0d cycles at most", latency_max);
    if (latency_max > 2500) begin
      errors++;
      $display("ERROR: latency above 2,500 cycles");
    end

    $display("errors %0d, parity events %0d, interrupts %0d, cycles %0d", errors, err_count,
             irq_count, cycles);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
