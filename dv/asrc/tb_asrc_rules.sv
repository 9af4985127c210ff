// =============================================================================
// tb_asrc_rules.sv : converter form at lock and channel reset
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_asrc_regs.vh"

module tb_asrc_rules;

  localparam int CLK_HALF = 1389;
  localparam int WATCHDOG_CYCLES = 16_000_000;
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

  function automatic logic [11:0] ch_reg(input int channel, input logic [4:0] register);
    return `RDN_ASRC_CH_BASE + 12'(channel) * `RDN_ASRC_CH_STRIDE + {7'd0, register};
  endfunction

  // ===========================================================================
  // Port frame events with a timestamp, one input event left out on request
  // ===========================================================================
  logic   ports_run = 1'b0;
  longint in_next;
  longint out_next;
  longint in_period;
  longint out_period;
  int     in_index;
  int     skip_index = -1;

  always @(posedge clk) begin
    frame_event <= 4'd0;
    if (ports_run) begin
      if (cycles == in_next) begin
        if (in_index != skip_index) begin
          frame_event[0]     <= 1'b1;
          frame_time[31:0]   <= 32'(cycles);
        end
        in_index <= in_index + 1;
        in_next  <= in_next + in_period;
      end
      if (cycles == out_next) begin
        frame_event[1]    <= 1'b1;
        frame_time[63:32] <= 32'(cycles);
        out_next          <= out_next + out_period;
      end
    end
  end

  // ===========================================================================
  // Input frames: one sample value everywhere, group 0 stopped on request
  // ===========================================================================
  logic [23:0] in_sample = 24'h100000;
  logic        in_valid0 = 1'b1;
  logic [ 1:0] in_pos[4] = '{default: 2'd0};
  logic [31:0] in_word;

  assign in_word    = {in_sample, 8'h00};
  assign s_in_valid = {3'b111, in_valid0 || (in_pos[0] != 2'd0)};
  assign s_in_data  = {4{in_word}};

  genvar group;
  generate
    for (group = 0; group < 4; group++) begin : g_in
      assign s_in_par[group]  = ^in_word;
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
  // Output frames of group 0, held at position 1 on request
  // ===========================================================================
  logic        hold_one = 1'b0;
  logic [ 1:0] out_pos = 2'd0;
  logic [23:0] taken[4];
  int          frames_out = 0;

  assign m_out_ready = {3'b111, !(hold_one && (out_pos == 2'd1))};

  always @(posedge clk) begin
    if (rst_n && m_out_valid[0] && m_out_ready[0]) begin
      out_pos <= out_pos + 2'd1;
      taken[out_pos] <= m_out_data[31:8];
      if (out_pos == 2'd3) frames_out <= frames_out + 1;
      if (m_out_last[0] != (out_pos == 2'd3)) begin
        errors++;
        $display("ERROR: output frame last flag at position %0d", out_pos);
      end
      if (m_out_par[0] != ^m_out_data[31:0]) begin
        errors++;
        $display("ERROR: output sample with bad parity");
      end
    end
  end

  // a position must not pop while armed
  logic [3:0] no_pop = 4'd0;
  always @(posedge clk) begin
    if (rst_n && ((dut.u_fifo.out_pop[3:0] & no_pop) != 4'd0)) begin
      errors++;
      $display("ERROR: output FIFO popped at a position that carries no sample, cycle %0d", cycles);
    end
  end

  // group 1 has no active channel, so its sink stays closed and takes nothing
  int group1_taken = 0;
  int group1_closed = 0;
  always @(posedge clk) begin
    if (rst_n && s_in_valid[1] && s_in_ready[1]) group1_taken++;
    if (rst_n && s_in_closed[1]) group1_closed++;
  end

  int err_count = 0;
  always @(posedge clk) begin
    if (rst_n && err_valid) err_count++;
  end

  // ===========================================================================
  // Channel 0 must never lock in the direct form while armed
  // ===========================================================================
  logic no_direct_lock = 1'b0;
  logic direct_lock_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && no_direct_lock && !direct_lock_seen && (dut.ch_state[2:0] == `RDN_ASRC_LOCKED) &&
        !dut.ch_form[0]) begin
      direct_lock_seen <= 1'b1;
      errors++;
      $display("ERROR: channel 0 locked in the direct form, CH_RATIO 0x%08x", dut.ch_ratio[31:0]);
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // a channel keeps its old state record until its clearing has ended
  task automatic wait_cleared(input int channel);
    repeat (2) @(posedge clk);
    while (dut.ch_clearing[channel]) @(posedge clk);
    @(posedge clk);
  endtask

  // wait for a channel to reach LOCKED in the given form, within a bound
  task automatic wait_locked(input int channel, input logic form, input longint bound,
                             input string what);
    longint start = cycles;
    while (!((dut.ch_state[channel*3+:3] == `RDN_ASRC_LOCKED) && (dut.ch_form[channel] == form)) &&
           (cycles - start < bound)) begin
      @(posedge clk);
    end
    if (cycles - start >= bound) begin
      errors++;
      $display("ERROR: %s: channel %0d not LOCKED in form %0d after %0d cycles (state %0d, form %0d)",
               what, channel, form, bound, dut.ch_state[channel*3+:3], dut.ch_form[channel]);
    end
  endtask

  task automatic expect_status(input int channel, input logic [31:0] mask, input logic [31:0] value,
                               input string what);
    logic [31:0] status;
    rd(ch_reg(channel, `RDN_ASRC_CH_STATUS), status);
    if ((status & mask) !== value) begin
      errors++;
      $display("ERROR: %s: CH_STATUS 0x%08x, expected 0x%08x under mask 0x%08x", what, status,
               value, mask);
    end
  endtask

  // output period of generator 1 moved by step/256 cycle every four samples
  task automatic drift(input logic [31:0] from, input logic [31:0] to, input logic [31:0] step);
    logic [31:0] period;
    int samples;
    period = from;
    while (period != to) begin
      period = (to - period > step) ? period + step : to;
      wr(`RDN_ASRC_GEN_PERIOD + 12'h4, period);
      samples = dut.u_regs.samples_reg[0];
      while (dut.u_regs.samples_reg[0] - samples < 4) @(posedge clk);
    end
  endtask

  // ===========================================================================
  // Endpoint checks of the channel reset cases
  // ===========================================================================
  logic        watch_offer = 1'b0;
  logic [31:0] offer_data;
  logic        offer_par;
  logic        offer_last;

  always @(posedge clk) begin
    if (rst_n && watch_offer && m_out_valid[0] && (m_out_data[31:0] !== offer_data ||
        m_out_par[0] !== offer_par || m_out_last[0] !== offer_last)) begin
      errors++;
      $display("ERROR: payload on offer changed from 0x%08x to 0x%08x at cycle %0d", offer_data,
               m_out_data[31:0], cycles);
    end
  end

  logic watch_clearing = 1'b0;
  int   accepts_in_reset = 0;
  int   accepts_clearing = 0;
  logic began = 1'b0;

  always @(posedge clk) begin
    if (rst_n && watch_clearing) begin
      if (dut.ch_clear_req[1] && !began) begin
        began <= 1'b1;
        if (dut.u_fifo.in_count_reg[1] != 3'd0 || dut.u_fifo.out_count_reg[1] != 3'd0) begin
          errors++;
          $display("ERROR: channel 1 FIFOs not empty in the acknowledge cycle");
        end
      end
      if (s_in_valid[0] && s_in_ready[0] && (in_pos[0] == 2'd1)) begin
        if (!dut.ch_active[1]) begin
          accepts_in_reset++;
          if (dut.u_fifo.in_push[1]) begin
            errors++;
            $display("ERROR: channel 1 in reset took an input sample, cycle %0d", cycles);
          end
        end else if (dut.ch_clear_req[1] || dut.ch_clearing[1]) begin
          accepts_clearing++;
          if (!dut.u_fifo.in_push[1]) begin
            errors++;
            $display("ERROR: channel 1 discarded an input sample while clearing, cycle %0d", cycles);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Cases
  // ===========================================================================
  localparam logic [31:0] CH_RUN_PORTS = (32'd1 << 8) | (32'd0 << 4) | 32'h1;
  localparam logic [31:0] CH_RUN_GENS = (32'd5 << 8) | (32'd4 << 4) | 32'h1;
  localparam logic [31:0] ST_LOCK_FORM_RANGE = (32'h1 << `RDN_ASRC_ST_LOCKED) |
      (32'h1 << `RDN_ASRC_ST_FORM) | (32'h1 << `RDN_ASRC_ST_RANGE);
  localparam logic [31:0] ST_LOCK_FORM_UNLOCK = (32'h1 << `RDN_ASRC_ST_LOCKED) |
      (32'h1 << `RDN_ASRC_ST_FORM) | (32'h1 << `RDN_ASRC_ST_UNLOCK);

  initial begin
    logic [31:0] value;
    longint start;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // -------------------------------------------------------------------------
    // An 88.2 kHz input (4,082 cycles) and a 48 kHz output lose the second
    // input event while in WAIT. The doubled input period picks the direct
    // form, and the loop settles at a step of 1.84, past the locked
    // threshold. The lock decision must send the channel back to WAIT with
    // RANGE, and it must lock in the transposed form.
    // -------------------------------------------------------------------------
    wr(ch_reg(0, `RDN_ASRC_CH_CTRL), CH_RUN_PORTS);
    wait_cleared(0);
    repeat (200) @(posedge clk);
    in_period  = 4082;
    out_period = 7500;
    out_next   = cycles + 10;
    in_next    = cycles + 20;
    in_index   = 0;
    skip_index = 1;
    no_direct_lock = 1'b1;
    ports_run  = 1'b1;
    repeat (10_000) @(posedge clk);
    if (dut.ch_state[2:0] != `RDN_ASRC_ACQ || dut.ch_form[0] != 1'b0) begin
      errors++;
      $display("ERROR: lost input event: expected ACQ in the direct form, state %0d form %0d",
               dut.ch_state[2:0], dut.ch_form[0]);
    end
    wait_locked(0, 1'b1, 4_000_000, "lost input event");
    expect_status(0, ST_LOCK_FORM_RANGE, ST_LOCK_FORM_RANGE, "lost input event");
    no_direct_lock = 1'b0;
    ports_run = 1'b0;
    wr(ch_reg(0, `RDN_ASRC_CH_CTRL), 32'h0);
    $display("lost input event: case ended at cycle %0d", cycles);

    // -------------------------------------------------------------------------
    // Direct form locked at 1,100 to 1,950 cycles, with the acquisition gains
    // for tracking so that it follows a drift. Past the acquisition edge
    // (1,960.4 cycles) it stays locked, past the locked edge (1,975.7) it is
    // muted with one unlock and acquires the transposed form.
    // -------------------------------------------------------------------------
    wr(`RDN_ASRC_GAIN_CFG, 32'h0602_0602);
    wr(`RDN_ASRC_GEN_PERIOD, 32'd1100 << 8);
    wr(`RDN_ASRC_GEN_PERIOD + 12'h4, 32'd1950 << 8);
    wr(ch_reg(0, `RDN_ASRC_CH_CTRL), CH_RUN_GENS);
    wr(ch_reg(1, `RDN_ASRC_CH_CTRL), CH_RUN_GENS);
    wr(`RDN_ASRC_CTRL, 32'h3);
    wait_cleared(0);
    wait_cleared(1);
    wait_locked(0, 1'b0, 3_000_000, "locked threshold");
    repeat (100_000) @(posedge clk);
    wr(ch_reg(0, `RDN_ASRC_CH_STATUS), 32'hFF00);
    wr(ch_reg(0, `RDN_ASRC_CH_COUNT), 32'h0);
    drift(32'd1950 << 8, 32'd1968 << 8, 32'd64);
    repeat (100_000) @(posedge clk);
    expect_status(0, ST_LOCK_FORM_UNLOCK, 32'h1 << `RDN_ASRC_ST_LOCKED, "inside the hysteresis");
    drift(32'd1968 << 8, 32'd1990 << 8, 32'd64);
    wait_locked(0, 1'b1, 3_000_000, "past the locked threshold");
    expect_status(0, ST_LOCK_FORM_UNLOCK, ST_LOCK_FORM_UNLOCK, "past the locked threshold");
    rd(ch_reg(0, `RDN_ASRC_CH_COUNT), value);
    if (value[15:0] != 16'd1) begin
      errors++;
      $display("ERROR: past the locked threshold: %0d unlocks counted, expected 1", value[15:0]);
    end

    // -------------------------------------------------------------------------
    // Channel 1 put in reset while its sample is on offer at group 0, and
    // released before the DMA takes it: the payload stays until taken, the
    // take pops nothing, and the frames after it carry zero for channel 1
    // until its first sample.
    // -------------------------------------------------------------------------
    wr(`RDN_ASRC_GEN_PERIOD + 12'h4, 32'd1100 << 8);
    wait_locked(1, 1'b0, 3_000_000, "reset on offer");
    start = frames_out;
    while (frames_out - start < 200) @(posedge clk);
    hold_one <= 1'b1;
    while (!(m_out_valid[0] && out_pos == 2'd1)) @(posedge clk);
    repeat (5) @(posedge clk);
    offer_data  = m_out_data[31:0];
    offer_par   = m_out_par[0];
    offer_last  = m_out_last[0];
    watch_offer <= 1'b1;
    if (offer_data[31:8] == 24'd0) begin
      errors++;
      $display("ERROR: reset on offer: channel 1 offers zero, case not arranged");
    end
    wr(ch_reg(1, `RDN_ASRC_CH_CTRL), CH_RUN_GENS | 32'h2);
    repeat (50) @(posedge clk);
    if (m_out_data[31:0] !== offer_data) begin
      errors++;
      $display("ERROR: reset on offer: payload 0x%08x in reset", m_out_data[31:0]);
    end
    wr(ch_reg(1, `RDN_ASRC_CH_CTRL), CH_RUN_GENS);
    repeat (10) @(posedge clk);
    no_pop <= 4'b0010;
    watch_offer <= 1'b0;
    hold_one <= 1'b0;
    while (out_pos == 2'd1) @(posedge clk);
    @(posedge clk);
    no_pop <= 4'b0000;
    if (taken[1] != offer_data[31:8]) begin
      errors++;
      $display("ERROR: reset on offer: 0x%06x taken, 0x%06x offered", taken[1], offer_data[31:8]);
    end
    if (dut.u_fifo.out_count_reg[1] > 3'd4) begin
      errors++;
      $display("ERROR: reset on offer: channel 1 output count %0d", dut.u_fifo.out_count_reg[1]);
    end
    wr(ch_reg(1, `RDN_ASRC_CH_CTRL), CH_RUN_GENS | 32'h2);
    start = frames_out;
    while (frames_out - start < 2) @(posedge clk);
    if (taken[1] != 24'd0) begin
      errors++;
      $display("ERROR: reset on offer: channel 1 in reset sends 0x%06x", taken[1]);
    end
    if (err_count != 0) begin
      errors++;
      $display("ERROR: reset on offer: %0d errors logged", err_count);
    end

    // -------------------------------------------------------------------------
    // Channel 2 enabled while a frame of group 0 waits at position 1, and
    // held there until channel 2 has pushed its first sample: the frame does
    // not carry channel 2, so position 2 is zero and pops nothing.
    // -------------------------------------------------------------------------
    hold_one <= 1'b1;
    while (!(m_out_valid[0] && out_pos == 2'd1)) @(posedge clk);
    wr(ch_reg(2, `RDN_ASRC_CH_CTRL), CH_RUN_GENS);
    start = cycles;
    while (dut.u_fifo.out_count_reg[2] == 3'd0 && cycles - start < 20_000) @(posedge clk);
    if (dut.u_fifo.out_count_reg[2] == 3'd0) begin
      errors++;
      $display("ERROR: enable inside a frame: channel 2 pushed no sample, case not arranged");
    end
    no_pop <= 4'b0100;
    hold_one <= 1'b0;
    while (out_pos != 2'd3) @(posedge clk);
    @(posedge clk);
    no_pop <= 4'b0000;
    if (taken[2] != 24'd0) begin
      errors++;
      $display("ERROR: enable inside a frame: position 2 carries 0x%06x", taken[2]);
    end
    wr(ch_reg(2, `RDN_ASRC_CH_CTRL), 32'h0);

    // -------------------------------------------------------------------------
    // Channel 1 leaves reset while group 0 runs, with input frames accepted
    // just before the write and during its clearing: its FIFOs are empty in
    // the acknowledge cycle, the position is discarded before it and pushed
    // from it on.
    // -------------------------------------------------------------------------
    in_valid0 <= 1'b0;
    repeat (4000) @(posedge clk);
    watch_clearing <= 1'b1;
    in_valid0 <= 1'b1;
    repeat (3) @(posedge clk);
    in_valid0 <= 1'b0;
    repeat (2000) @(posedge clk);
    wr(ch_reg(1, `RDN_ASRC_CH_CTRL), CH_RUN_GENS);
    in_valid0 <= 1'b1;
    rd(ch_reg(1, `RDN_ASRC_CH_CTRL), value);
    if (!value[`RDN_ASRC_CTRL_RESET]) begin
      errors++;
      $display("ERROR: leaving reset: CH_CTRL.RESET reads 0 during the clearing");
    end
    wait_cleared(1);
    watch_clearing <= 1'b0;
    if (accepts_in_reset == 0 || accepts_clearing == 0) begin
      errors++;
      $display("ERROR: leaving reset: %0d frames accepted in reset, %0d while clearing, case not arranged",
               accepts_in_reset, accepts_clearing);
    end
    wait_locked(1, 1'b0, 3_000_000, "leaving reset");

    // -------------------------------------------------------------------------
    // Direct-form channels at a 32 kHz output, one at a ratio of one and one
    // from 28 kHz, lock and stay locked: the locked threshold needs a step
    // above 2^32 + H_LOCK.
    // -------------------------------------------------------------------------
    wr(`RDN_ASRC_GAIN_CFG, `RDN_ASRC_GAIN_CFG_RESET);
    wr(`RDN_ASRC_GEN_PERIOD + 12'h8, 32'd11250 << 8);
    wr(`RDN_ASRC_GEN_PERIOD + 12'hC, 32'd3291429);
    wr(ch_reg(8, `RDN_ASRC_CH_CTRL), (32'd6 << 8) | (32'd6 << 4) | 32'h1);
    wr(ch_reg(9, `RDN_ASRC_CH_CTRL), (32'd6 << 8) | (32'd7 << 4) | 32'h1);
    wr(`RDN_ASRC_CTRL, 32'hF);
    wait_cleared(9);
    wait_locked(8, 1'b0, 6_000_000, "32 kHz at a ratio of one");
    wait_locked(9, 1'b0, 6_000_000, "28 to 32 kHz");
    wr(ch_reg(8, `RDN_ASRC_CH_STATUS), 32'hFF00);
    wr(ch_reg(9, `RDN_ASRC_CH_STATUS), 32'hFF00);
    repeat (11250 * 100) @(posedge clk);
    expect_status(8, ST_LOCK_FORM_UNLOCK | (32'h1 << `RDN_ASRC_ST_RANGE),
                  32'h1 << `RDN_ASRC_ST_LOCKED, "32 kHz at a ratio of one");
    expect_status(9, ST_LOCK_FORM_UNLOCK | (32'h1 << `RDN_ASRC_ST_RANGE),
                  32'h1 << `RDN_ASRC_ST_LOCKED, "28 to 32 kHz");

    if (group1_taken != 0 || group1_closed < cycles - 8) begin
      errors++;
      $display("ERROR: group 1 without an active channel took %0d input samples, closed %0d of %0d cycles",
               group1_taken, group1_closed, cycles);
    end

    $display("errors %0d, cycles %0d", errors, cycles);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
