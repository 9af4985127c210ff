// =============================================================================
// tb_cover_asrc.sv : converter range refusal and event loss in ACQ
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_asrc_regs.vh"

module tb_cover_asrc;

  localparam int CLK_HALF = 1389;
  localparam int WATCHDOG_CYCLES = 2_000_000;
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
                           output logic [31:0] value);
    @(posedge clk);
    rb_req   <= 1'b1;
    rb_write <= write;
    rb_addr  <= WIN | {8'd0, offset};
    rb_wdata <= data;
    rb_wstrb <= write ? 4'hF : 4'h0;
    do @(posedge clk); while (!rb_ack);
    value = rb_rdata;
    if (rb_err) begin
      errors++;
      $display("ERROR: access to 0x%03x answered with an error", offset);
    end
    rb_req <= 1'b0;
  endtask

  task automatic wr(input logic [11:0] offset, input logic [31:0] data);
    logic [31:0] value;
    rb_access(1'b1, offset, data, value);
  endtask

  task automatic rd(input logic [11:0] offset, output logic [31:0] value);
    rb_access(1'b0, offset, 32'd0, value);
  endtask

  function automatic logic [11:0] ch_reg(input int channel, input logic [4:0] register);
    return `RDN_ASRC_CH_BASE + 12'(channel) * `RDN_ASRC_CH_STRIDE + {7'd0, register};
  endfunction

  // ===========================================================================
  // Frame events of port 0 (input) and port 1 (output), each side stoppable
  // ===========================================================================
  logic   ports_run = 1'b0;
  logic   in_stop = 1'b0;
  logic   out_stop = 1'b0;
  longint in_next;
  longint out_next;
  longint in_period;
  longint out_period;

  always @(posedge clk) begin
    frame_event <= 4'd0;
    if (ports_run) begin
      if (cycles == in_next) begin
        if (!in_stop) begin
          frame_event[0]   <= 1'b1;
          frame_time[31:0] <= 32'(cycles);
        end
        in_next <= in_next + in_period;
      end
      if (cycles == out_next) begin
        if (!out_stop) begin
          frame_event[1]    <= 1'b1;
          frame_time[63:32] <= 32'(cycles);
        end
        out_next <= out_next + out_period;
      end
    end
  end

  // ===========================================================================
  // Endpoints always offer and take whole frames
  // ===========================================================================
  logic [31:0] in_word = {24'h100000, 8'h00};
  logic [ 1:0] in_pos[4] = '{default: 2'd0};
  logic [ 1:0] out_pos = 2'd0;

  assign s_in_valid  = 4'hF;
  assign s_in_data   = {4{in_word}};
  assign m_out_ready = 4'hF;

  genvar group;
  generate
    for (group = 0; group < 4; group++) begin : g_in
      assign s_in_par[group]  = ^in_word;
      assign s_in_last[group] = in_pos[group] == 2'd3;

      always @(posedge clk) begin
        if (rst_n && s_in_ready[group]) in_pos[group] <= in_pos[group] + 2'd1;
      end
    end
  endgenerate

  // samples out of channel 0 are zero in WAIT and ACQ
  always @(posedge clk) begin
    if (rst_n && m_out_valid[0]) begin
      out_pos <= out_pos + 2'd1;
      if (out_pos == 2'd0 && m_out_data[31:0] != 32'd0) begin
        errors++;
        $display("ERROR: channel 0 sent 0x%08x, expected zero, cycle %0d", m_out_data[31:0],
                 cycles);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      errors++;
      $display("ERROR: error logged, syndrome 0x%02x, cycle %0d", err_synd, cycles);
    end
  end

  // ===========================================================================
  // State of channel 0 as it is written back
  // ===========================================================================
  logic [2:0] state;
  logic       acq_seen = 1'b0;
  logic       hold_seen = 1'b0;

  assign state = dut.ch_state[2:0];

  always @(posedge clk) begin
    if (rst_n && state == `RDN_ASRC_ACQ) acq_seen <= 1'b1;
    if (rst_n && state == `RDN_ASRC_HOLD) hold_seen <= 1'b1;
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  localparam logic [31:0] CH_RUN_PORTS = (32'd1 << 8) | (32'd0 << 4) | 32'h1;
  localparam logic [31:0] ST_EVENTS = 32'hFF00;

  task automatic start(input longint input_period, input longint output_period);
    ports_run = 1'b0;
    in_stop   = 1'b0;
    out_stop  = 1'b0;
    wr(ch_reg(0, `RDN_ASRC_CH_CTRL), 32'h0);
    wr(ch_reg(0, `RDN_ASRC_CH_CTRL), CH_RUN_PORTS);
    repeat (2) @(posedge clk);
    while (dut.ch_clearing[0]) @(posedge clk);
    wr(ch_reg(0, `RDN_ASRC_CH_STATUS), ST_EVENTS);
    in_period  = input_period;
    out_period = output_period;
    in_next    = cycles + 20;
    out_next   = cycles + 10;
    acq_seen   = 1'b0;
    hold_seen  = 1'b0;
    ports_run  = 1'b1;
  endtask

  task automatic wait_state(input logic [2:0] code, input longint bound, input string what);
    longint first = cycles;
    while (state != code && cycles - first < bound) @(posedge clk);
    if (state != code) begin
      errors++;
      $display("ERROR: %s: state %0d after %0d cycles, expected %0d", what, state, bound, code);
    end
  endtask

  task automatic expect_status(input logic [31:0] mask, input logic [31:0] value,
                               input string what);
    logic [31:0] status;
    rd(ch_reg(0, `RDN_ASRC_CH_STATUS), status);
    if ((status & mask) !== value) begin
      errors++;
      $display("ERROR: %s: CH_STATUS 0x%08x, expected 0x%08x under mask 0x%08x", what, status,
               value, mask);
    end
  endtask

  localparam logic [31:0] ST_RANGE = 32'h1 << `RDN_ASRC_ST_RANGE;
  localparam logic [31:0] ST_LOSS = 32'h1 << `RDN_ASRC_ST_LOSS;
  localparam logic [31:0] ST_LOCK = 32'h1 << `RDN_ASRC_ST_LOCK;
  localparam logic [31:0] ST_STATE = 32'h7 << 4;

  // ===========================================================================
  // Cases
  // ===========================================================================
  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // -------------------------------------------------------------------------
    // A 4,500-cycle output against a 1,000-cycle input is a ratio of 0.22,
    // below the rated 1/4. Every form choice must set RANGE and stay in WAIT.
    // -------------------------------------------------------------------------
    start(1000, 4500);
    repeat (20 * 4500) @(posedge clk);
    if (acq_seen) begin
      errors++;
      $display("ERROR: range refusal: channel entered ACQ at a ratio of 0.22");
    end
    expect_status(ST_RANGE | ST_LOCK | ST_STATE, ST_RANGE | (32'(`RDN_ASRC_WAIT) << 4),
                  "range refusal");
    $display("range refusal: case ended at cycle %0d", cycles);

    // -------------------------------------------------------------------------
    // Input events stop in ACQ. The next output event that finds them lost
    // enters HOLD with the gain at zero, so the channel is back in WAIT at
    // the end of that event and HOLD is never written back.
    // -------------------------------------------------------------------------
    start(6000, 7500);
    wait_state(`RDN_ASRC_ACQ, 100_000, "input loss: entry to ACQ");
    in_stop = 1'b1;
    wait_state(`RDN_ASRC_WAIT, 4 * 7500 + 2 * 6000, "input loss in ACQ");
    if (hold_seen) begin
      errors++;
      $display("ERROR: input loss in ACQ: HOLD written back");
    end
    expect_status(ST_LOSS | ST_LOCK | ST_STATE, ST_LOSS | (32'(`RDN_ASRC_WAIT) << 4),
                  "input loss in ACQ");
    $display("input loss in ACQ: case ended at cycle %0d", cycles);

    // -------------------------------------------------------------------------
    // Output events stop in ACQ. The next input event that finds them lost
    // returns the channel to WAIT with LOSS.
    // -------------------------------------------------------------------------
    start(6000, 7500);
    wait_state(`RDN_ASRC_ACQ, 100_000, "output loss: entry to ACQ");
    out_stop = 1'b1;
    wait_state(`RDN_ASRC_WAIT, 4 * 6000 + 2 * 7500, "output loss in ACQ");
    if (hold_seen) begin
      errors++;
      $display("ERROR: output loss in ACQ: HOLD written back");
    end
    expect_status(ST_LOSS | ST_LOCK | ST_STATE, ST_LOSS | (32'(`RDN_ASRC_WAIT) << 4),
                  "output loss in ACQ");
    $display("output loss in ACQ: case ended at cycle %0d", cycles);

    ports_run = 1'b0;
    repeat (100) @(posedge clk);
    $display("errors %0d, cycles %0d", errors, cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
