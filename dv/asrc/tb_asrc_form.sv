// =============================================================================
// tb_asrc_form.sv : converter form kept through a ratio of one
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_asrc_regs.vh"

module tb_asrc_form;

  localparam int CLK_HALF = 1389;
  localparam int WATCHDOG_CYCLES = 24_000_000;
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

  // A mute or a glitch moves a sample far more than this. The transposed
  // form does not pass a constant exactly while its step is still settling
  // after a drift, by about 1e-4 of full scale.
  localparam int TOLERANCE = 1024;

  task automatic check_kept(input logic form, input int count);
    logic [31:0] value;
    int first;
    out_samples.delete();
    wait_samples(count);
    rd(ch_reg(0, `RDN_ASRC_CH_STATUS), value);
    if (value[`RDN_ASRC_ST_FORM] !== form || value[6:4] !== `RDN_ASRC_LOCKED ||
        value[`RDN_ASRC_ST_UNLOCK] || value[`RDN_ASRC_ST_RANGE] || value[`RDN_ASRC_ST_LOSS]) begin
      errors++;
      $display("ERROR: status 0x%08x, expected LOCKED in form %0d with no unlock", value, form);
    end
    for (first = 0; first < count; first++) begin
      if ($signed(out_samples[first]) - $signed(in_sample) > TOLERANCE ||
          $signed(in_sample) - $signed(out_samples[first]) > TOLERANCE) begin
        errors++;
        $display("ERROR: sample %0d is 0x%06x, expected near 0x%06x", first, out_samples[first],
                 in_sample);
        break;
      end
    end
  endtask

  task automatic start_channel(input logic [31:0] in_period, input logic [31:0] out_period);
    wr(`RDN_ASRC_CTRL, 32'h0);
    wr(ch_reg(0, `RDN_ASRC_CH_CTRL), 32'h0);
    wr(`RDN_ASRC_GEN_PERIOD, in_period);
    wr(`RDN_ASRC_GEN_PERIOD + 12'h4, out_period);
    wr(ch_reg(0, `RDN_ASRC_CH_CTRL), (32'd5 << 8) | (32'd4 << 4) | 32'h1);
    wr(`RDN_ASRC_CTRL, 32'h3);
    out_samples.delete();
    wait_samples(260);
    wr(ch_reg(0, `RDN_ASRC_CH_STATUS), 32'hFF00);
  endtask

  // The output period moves by step/256 cycle every 16 output samples, a
  // slow drift like that of two crystals, and crosses a ratio of one.
  task automatic drift(input logic [31:0] from, input logic [31:0] to, input logic [31:0] step);
    logic [31:0] period;
    period = from;
    out_samples.delete();
    while (period != to) begin
      if (to > from) period = (to - period > step) ? period + step : to;
      else period = (period - to > step) ? period - step : to;
      wr(`RDN_ASRC_GEN_PERIOD + 12'h4, period);
      wait_samples(out_samples.size() + 16);
    end
  endtask

  task automatic check_samples();
    int first;
    for (first = 0; first < out_samples.size(); first++) begin
      if ($signed(out_samples[first]) - $signed(in_sample) > TOLERANCE ||
          $signed(in_sample) - $signed(out_samples[first]) > TOLERANCE) begin
        errors++;
        $display("ERROR: sample %0d is 0x%06x, expected near 0x%06x", first, out_samples[first],
                 in_sample);
        break;
      end
    end
  endtask

  // periods with eight fractional bits, 1,100 cycles and half a cycle
  // either side. The transposed form is taken near one only below an input
  // of 40 kHz, so its case runs at 9,100 cycles and 1.5 cycles either side.
  localparam logic [31:0] NOMINAL = 32'd1100 << 8;
  localparam logic [31:0] SHORT = (32'd1100 << 8) - 32'd128;
  localparam logic [31:0] LONG = (32'd1100 << 8) + 32'd128;
  localparam logic [31:0] SLOW = 32'd9100 << 8;
  localparam logic [31:0] SLOW_SHORT = (32'd9100 << 8) - 32'd384;
  localparam logic [31:0] SLOW_LONG = (32'd9100 << 8) + 32'd384;

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // direct form, acquired just below one, drifting above one
    start_channel(NOMINAL, SHORT);
    check_kept(1'b0, 20);
    drift(SHORT, LONG, 32'd1);
    check_samples();
    check_kept(1'b0, 20);

    // transposed form, acquired just below one, drifting above one
    start_channel(SLOW, SLOW_LONG);
    check_kept(1'b1, 20);
    drift(SLOW_LONG, SLOW_SHORT, 32'd16);
    check_samples();
    check_kept(1'b1, 20);

    $display("errors %0d, cycles %0d", errors, cycles);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
