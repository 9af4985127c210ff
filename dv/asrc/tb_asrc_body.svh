// =============================================================================
// tb_asrc_body.svh : converter testbench body, shared by its test tops
// =============================================================================
// Script records (128 bits, written by asrc_stim.py):
//   127:120 op, 119:96 cycles to wait before the op, 95:64 a, 63:32 b, 31:0 c

  `include "tb_asrc_paths.svh"

  localparam int CLK_HALF = 1389;
  localparam logic [19:0] WIN = 20'h09000;
  localparam int MAX_RECORDS = 65536;
  localparam int MAX_SAMPLES = 32768;
  localparam int MAX_ERRORS = 256;
  localparam int CHANNELS = 16;
  localparam int DEPTH = 64;

  localparam logic [7:0] OP_END = 8'h00;
  localparam logic [7:0] OP_EVENT = 8'h01;
  localparam logic [7:0] OP_WRITE = 8'h02;
  localparam logic [7:0] OP_READ = 8'h03;
  localparam logic [7:0] OP_READ_ERR = 8'h04;
  localparam logic [7:0] OP_FLIP_RAM = 8'h05;
  localparam logic [7:0] OP_FEED = 8'h06;
  localparam logic [7:0] OP_DRAIN = 8'h07;
  localparam logic [7:0] OP_ACTIVE = 8'h08;
  localparam logic [7:0] OP_POLL = 8'h09;
  localparam logic [7:0] OP_IRQ = 8'h0C;
  localparam logic [7:0] OP_LOAD = 8'h0D;
  localparam logic [7:0] OP_FLIP_FIFO = 8'h0E;
  localparam logic [7:0] OP_MARK = 8'h0F;
  localparam logic [7:0] OP_AFTER_RESET = 8'h10;
  localparam logic [7:0] OP_FLIP_HB = 8'h11;
  localparam logic [7:0] OP_TAKEN = 8'h12;

  localparam logic [11:0] LANE_BUSY0 = 12'h020;
  localparam logic [11:0] LANE_BUSY1 = 12'h024;
  localparam logic [11:0] CYCLES = 12'h028;

  // ===========================================================================
  // Clock, reset, seed and failure count
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(CLK_HALF) clk = !clk;

  int unsigned seed = 1;
  int print_limit = 20;
  bit irq_log = 1'b0;
  int errors = 0;
  longint cycles = 0;
  longint max_cycles = 0;
  string stim_dir;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("print_limit=%d", print_limit));
    irq_log = $test$plusargs("irq_log");
    void'($urandom(seed));
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if ((max_cycles > 0) && (cycles > max_cycles)) begin
      errors++;
      $error("watchdog: no finish after %0d cycles", max_cycles);
      $finish;
    end
  end

  function automatic int rnd(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  task automatic fail(string text);
    errors++;
    if (errors <= print_limit) $display("ERROR at cycle %0d: %s", cycles, text);
  endtask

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

  logic [  3:0] s_in_valid = '0;
  logic [  3:0] s_in_ready;
  logic [  3:0] s_in_closed;
  logic [127:0] s_in_data;
  logic [  3:0] s_in_par;
  logic [  3:0] s_in_last;
  logic [  3:0] m_out_valid;
  logic [  3:0] m_out_ready = '0;
  logic [127:0] m_out_data;
  logic [  3:0] m_out_par;
  logic [  3:0] m_out_last;

  logic         err_valid;
  logic         err_uncorr;
  logic [  7:0] err_synd;
  logic [ 31:0] err_addr;
  logic         irq;

  // one sink payload for every group, as the DMA drives it
  logic [ 31:0] in_word = '0;
  logic         in_par = 1'b0;
  logic         in_last = 1'b0;
  assign s_in_data = {4{in_word}};
  assign s_in_par  = {4{in_par}};
  assign s_in_last = {4{in_last}};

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
  // Stimulus and expected results
  // ===========================================================================
  logic [127:0] script   [MAX_RECORDS];
  logic [ 32:0] in_data  [CHANNELS*MAX_SAMPLES];
  logic [ 32:0] exp_out  [CHANNELS*MAX_SAMPLES];
  logic [ 39:0] exp_err  [CHANNELS*MAX_ERRORS];
  logic [ 31:0] exp_cnt  [2*CHANNELS];

  int in_ptr [CHANNELS];
  int out_ptr[CHANNELS];
  int err_ptr[CHANNELS];
  bit active [CHANNELS];
  // a channel out of the endpoint whose sample stays on offer until taken
  bit held [CHANNELS];
  bit feed_on [4];
  bit drain_on[4];
  // the drain stops when it reaches a position of a frame
  bit drain_stop[4];
  int drain_stop_pos[4];
  int out_events[4];
  int irq_pulses = 0;
  int script_mark = 0;
  string dump_path;
  int dump_fd = 0;

  // ===========================================================================
  // Event pulses: the script process is their only driver
  // ===========================================================================
  logic [  3:0] ev_pend = '0;
  logic [127:0] ev_time = '0;

  task automatic tick();
    @(posedge clk);
    frame_event <= ev_pend;
    frame_time  <= ev_time;
    for (int p = 0; p < 4; p++) if (ev_pend[p]) out_events[p]++;
    ev_pend = '0;
  endtask

  // ===========================================================================
  // Register bus
  // ===========================================================================
  task automatic reg_access(input bit write, input logic [11:0] offset, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err, input logic [3:0] strobes = 4'hF);
    int waited = 0;
    tick();
    rb_req   <= 1'b1;
    rb_write <= write;
    rb_addr  <= WIN | {8'd0, offset};
    rb_wdata <= wdata;
    rb_wstrb <= write ? strobes : 4'h0;
    do begin
      tick();
      waited++;
    end while (!rb_ack && (waited < 64));
    if (!rb_ack) fail($sformatf("register 0x%03h: no acknowledge in 64 cycles", offset));
    rdata = rb_rdata;
    err   = rb_err;
    rb_req <= 1'b0;
  endtask

  // ===========================================================================
  // Input feed: one group at a time, whole frames, random gaps between them
  // ===========================================================================
  int in_group = 0;
  int in_pos = 0;
  bit in_busy = 1'b0;
  // frames sent at once whatever the feed's setting, and whether the frame
  // in progress is one of them
  int feed_frames[4];
  bit in_forced = 1'b0;

  function automatic logic [32:0] next_input(int channel);
    logic [31:0] word;
    if (active[channel]) return in_data[channel*MAX_SAMPLES+in_ptr[channel]];
    word = $urandom & 32'hFFFF_FF00;
    return {^word, word};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      s_in_valid <= '0;
      in_busy    <= 1'b0;
    end else if (in_busy) begin
      // a sink that closes drops the rest of the frame, as the DMA does
      if (s_in_closed[in_group]) begin
        s_in_valid <= '0;
        in_busy    <= 1'b0;
        if (in_forced) fail($sformatf("group %0d: closed in a forced frame", in_group));
      end else if (s_in_valid[in_group] && s_in_ready[in_group]) begin
        if (active[4*in_group+in_pos]) in_ptr[4*in_group+in_pos]++;
        if (in_pos == 3) begin
          s_in_valid <= '0;
          in_busy    <= 1'b0;
          if (in_forced) feed_frames[in_group]--;
        end else begin
          automatic logic [32:0] value = next_input(4 * in_group + in_pos + 1);
          in_pos  <= in_pos + 1;
          in_word <= value[31:0];
          in_par  <= value[32];
          in_last <= (in_pos + 1 == 3);
        end
      end
    end else begin
      automatic int g = 0;
      automatic bit forced = 1'b0;
      automatic bit start = 1'b0;
      for (int f = 0; f < 4; f++) begin
        if (!forced && (feed_frames[f] > 0) && s_in_ready[f]) begin
          g = f;
          forced = 1'b1;
        end
      end
      if (forced) begin
        start = 1'b1;
      end else if (rnd(0, 3) != 0) begin
        g = rnd(0, 3);
        start = feed_on[g] && s_in_ready[g];
      end
      if (start) begin
        automatic logic [32:0] value = next_input(4 * g);
        in_forced     <= forced;
        in_group      <= g;
        in_pos        <= 0;
        in_busy       <= 1'b1;
        s_in_valid    <= 4'(1 << g);
        in_word       <= value[31:0];
        in_par        <= value[32];
        in_last       <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Output drain: random ready, sample by sample against the model
  // ===========================================================================
  int out_pos[4];

  always @(posedge clk) begin
    if (!rst_n) begin
      m_out_ready <= '0;
    end else begin
      for (int g = 0; g < 4; g++) begin
        automatic int next_pos = out_pos[g];
        if (m_out_valid[g] && m_out_ready[g]) begin
          automatic int channel = 4 * g + out_pos[g];
          automatic logic [31:0] word = m_out_data[32*g+:32];
          automatic logic par = m_out_par[g];
          if (m_out_last[g] !== (out_pos[g] == 3))
            fail($sformatf("group %0d: last %0b at position %0d", g, m_out_last[g], out_pos[g]));
          if (par !== ^word) fail($sformatf("channel %0d: output parity wrong", channel));
          if (!active[channel] && !held[channel]) begin
            if (word !== 32'd0) fail($sformatf("channel %0d: inactive position carries %08h", channel, word));
          end else if (out_ptr[channel] >= exp_cnt[channel]) begin
            fail($sformatf("channel %0d: output sample %0d beyond the %0d expected", channel,
                           out_ptr[channel], exp_cnt[channel]));
          end else begin
            automatic logic [32:0] want = exp_out[channel*MAX_SAMPLES+out_ptr[channel]];
            if ({par, word} !== want)
              fail($sformatf("channel %0d: output sample %0d is %08h, model %08h", channel,
                             out_ptr[channel], word, want[31:0]));
            if (dump_fd != 0) $fdisplay(dump_fd, "%0d %0d", channel, $signed(word[31:8]));
            out_ptr[channel]++;
            held[channel] = 1'b0;
          end
          next_pos = (out_pos[g] + 1) % 4;
          out_pos[g] <= next_pos;
        end
        if (drain_stop[g] && (next_pos == drain_stop_pos[g])) begin
          drain_on[g]   = 1'b0;
          drain_stop[g] = 1'b0;
        end
        m_out_ready[g] <= drain_on[g] && (rnd(0, 3) != 0);
      end
    end
  end

  // ===========================================================================
  // Error events and interrupt
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && err_valid && !err_uncorr) begin
`ifdef ASRC_EDC
      edc_corrected(err_synd, err_addr);
`else
      fail($sformatf("corrected error %02h/%08h with no flip injected", err_synd, err_addr));
`endif
    end else if (rst_n && err_valid) begin
      automatic int channel = int'(err_addr[11:8]);
      if (err_ptr[channel] >= exp_cnt[CHANNELS+channel]) begin
        fail($sformatf("channel %0d: unexpected error syndrome %02h address %08h", channel, err_synd,
                       err_addr));
      end else begin
        automatic logic [39:0] want = exp_err[channel*MAX_ERRORS+err_ptr[channel]];
        if ({err_synd, err_addr} !== want)
          fail($sformatf("channel %0d: error %0d is %02h/%08h, model %02h/%08h", channel,
                         err_ptr[channel], err_synd, err_addr, want[39:32], want[31:0]));
      end
      err_ptr[channel]++;
    end
    if (rst_n && irq) begin
      irq_pulses++;
      if (irq_log)
        $display("irq: output events %0d %0d %0d %0d", out_events[0], out_events[1], out_events[2],
                 out_events[3]);
    end
  end

  // ===========================================================================
  // Backdoor flips
  // ===========================================================================
  // A script flip is an error that the converter detects and cannot correct,
  // as the model treats it, so it lands as two flips in one entry.
  task automatic flip_buffer(int word, int bit_index);
`ifdef ASRC_BUFFER_RAM
    `ASRC_BUFFER_RAM.flip_bit(word, bit_index);
    `ASRC_BUFFER_RAM.flip_bit(word, (bit_index + 1) % `ASRC_BUFFER_BITS);
`else
    fail("no path to the sample buffer RAM");
`endif
  endtask

  task automatic flip_halfband(int channel, int entry, int bit_index);
`ifdef ASRC_HB_FLIP
    `ASRC_HB_FLIP(channel, entry, bit_index);
    `ASRC_HB_FLIP(channel, entry, (bit_index + 1) % `ASRC_BUFFER_BITS);
`else
    fail("no path to the half-band buffer RAM");
`endif
  endtask

  task automatic flip_out_fifo(int channel, int slot);
`ifdef ASRC_OUT_FIFO_FLIP
    `ASRC_OUT_FIFO_FLIP(channel, slot);
`else
    fail("no path to the output FIFO storage");
`endif
  endtask

  // ===========================================================================
  // Script
  // ===========================================================================
  logic [31:0] busy0_read;
  logic [31:0] busy1_read;
  logic [31:0] cycles_read;

  task automatic run_script();
    int index = 0;
    forever begin
      automatic logic [127:0] rec = script[index];
      automatic logic [7:0] op = rec[127:120];
      automatic int delay = int'(rec[119:96]);
      automatic logic [31:0] a = rec[95:64];
      automatic logic [31:0] b = rec[63:32];
      automatic logic [31:0] c = rec[31:0];
      logic [31:0] rdata;
      bit err;
      if ($isunknown(rec)) begin
        fail($sformatf("script record %0d is missing", index));
        return;
      end
      repeat (delay) tick();
      case (op)
        OP_END: return;
        OP_EVENT: begin
          ev_pend[a[1:0]] = 1'b1;
          ev_time[32*a[1:0]+:32] = b;
        end
        OP_WRITE: begin
          reg_access(1'b1, a[11:0], b, rdata, err, (c[7:4] != 4'h0) ? c[7:4] : 4'hF);
          if (err !== c[0]) fail($sformatf("write 0x%03h: rb_err %0b", a[11:0], err));
        end
        OP_READ: begin
          reg_access(1'b0, a[11:0], 32'd0, rdata, err);
          if (err) fail($sformatf("read 0x%03h: rb_err", a[11:0]));
          else if ((rdata & c) !== b)
            fail($sformatf("read 0x%03h: %08h, model %08h under mask %08h", a[11:0], rdata, b, c));
        end
        OP_POLL: begin
          automatic int polls = 0;
          do begin
            reg_access(1'b0, a[11:0], 32'd0, rdata, err);
            polls++;
          end while (((rdata & c) !== b) && (polls < 100));
          if ((rdata & c) !== b)
            fail($sformatf("read 0x%03h: %08h after %0d polls, waited for %08h under mask %08h", a[11:0],
                           rdata, polls, b, c));
        end
        OP_READ_ERR: begin
          reg_access(1'b0, a[11:0], 32'd0, rdata, err);
          if (!err) fail($sformatf("read 0x%03h: no rb_err", a[11:0]));
        end
        OP_FLIP_RAM: flip_buffer(int'(a), int'(b));
        OP_FLIP_FIFO: flip_out_fifo(int'(a), int'(b));
        OP_FLIP_HB: flip_halfband(int'(a), int'(b), int'(c));
        OP_FEED: begin
          if (b[1]) begin
            automatic int waited = 0;
            feed_frames[a[1:0]] = int'(c);
            while ((feed_frames[a[1:0]] > 0) && (waited < 48)) begin
              tick();
              waited++;
            end
            if (feed_frames[a[1:0]] > 0)
              fail($sformatf("group %0d: %0d frames not accepted in 48 cycles", a, feed_frames[a[1:0]]));
            feed_frames[a[1:0]] = 0;
          end else begin
            feed_on[a[1:0]] = b[0];
          end
        end
        OP_DRAIN: begin
          if (b[1]) begin
            drain_stop[a[1:0]] = 1'b1;
            drain_stop_pos[a[1:0]] = int'(c[1:0]);
          end else begin
            drain_on[a[1:0]] = b[0];
          end
        end
        OP_ACTIVE: begin
          active[a[3:0]] = b[0];
          held[a[3:0]]   = b[1];
        end
        OP_IRQ: begin
          if ((irq_pulses < int'(a)) || (irq_pulses > int'(b)))
            fail($sformatf("%0d interrupt pulses, model allows %0d to %0d", irq_pulses, a, b));
          irq_pulses = 0;
        end
        OP_LOAD: begin
          if (a == 0) begin
            reg_access(1'b1, LANE_BUSY0, 32'd0, rdata, err);
            reg_access(1'b1, LANE_BUSY1, 32'd0, rdata, err);
            reg_access(1'b1, CYCLES, 32'd0, rdata, err);
          end else begin
            reg_access(1'b0, LANE_BUSY0, 32'd0, busy0_read, err);
            reg_access(1'b0, LANE_BUSY1, 32'd0, busy1_read, err);
            reg_access(1'b0, CYCLES, 32'd0, cycles_read, err);
            $display("lane load: LANE_BUSY0 %0d LANE_BUSY1 %0d CYCLES %0d, %0.2f %% of two lanes",
                     busy0_read, busy1_read, cycles_read,
                     100.0 * (real'(busy0_read) + real'(busy1_read)) / (2.0 * real'(cycles_read)));
            if ((cycles_read == 0) || (busy0_read + busy1_read == 0))
              fail("lane load: counters did not count");
            else if ((longint'(busy0_read) + longint'(busy1_read)) > longint'(cycles_read))
              fail("lane load above half of two lanes");
          end
        end
        OP_MARK: begin
          script_mark = int'(a);
          $display("mark %0d: output events %0d %0d %0d %0d", a, out_events[0], out_events[1],
                   out_events[2], out_events[3]);
        end
        OP_AFTER_RESET: begin
          automatic logic [11:0] ctrl_offset = 12'h100 + 12'(a) * 12'h20;
          automatic int polls = 0;
          // the clearing lasts 64 cycles, so this access falls inside it
          reg_access(1'b0, b[11:0], 32'd0, rdata, err);
          if (!err) fail($sformatf("channel %0d: register served while clearing", a));
          do begin
            reg_access(1'b0, ctrl_offset, 32'd0, rdata, err);
            polls++;
          end while (rdata[1] && (polls < 100));
          if (rdata[1]) fail($sformatf("channel %0d: RESET still reads 1", a));
          // next access starts in the first cycle the bus allows
          reg_access(1'b0, b[11:0], 32'd0, rdata, err);
          if (err) fail($sformatf("channel %0d: rb_err in the first access after reset", a));
          else if ((rdata & 32'h75) !== (c & 32'h75))
            fail($sformatf("channel %0d: status %08h after reset, model %08h", a, rdata, c));
        end
        OP_TAKEN: begin
          if (out_ptr[a[3:0]] != int'(b))
            fail($sformatf("channel %0d: %0d output samples taken, model %0d (case %0d)", a, out_ptr[a[3:0]],
                           b, c));
        end
        default: fail($sformatf("unknown script op %02h", op));
      endcase
      index++;
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    longint total;
    total = 0;
    if (!$value$plusargs("stim=%s", stim_dir)) begin
      $display("no stimulus folder (+stim=)");
      $display("TEST FAILED");
      $finish;
    end
    for (int i = 0; i < 2 * CHANNELS; i++) exp_cnt[i] = 32'hFFFF_FFFF;
    $readmemh({stim_dir, "/script.hex"}, script);
    $readmemh({stim_dir, "/in_data.hex"}, in_data);
    $readmemh({stim_dir, "/exp_out.hex"}, exp_out);
    $readmemh({stim_dir, "/exp_err.hex"}, exp_err);
    $readmemh({stim_dir, "/exp_cnt.hex"}, exp_cnt);
    if ($value$plusargs("dump=%s", dump_path)) dump_fd = $fopen(dump_path, "w");
    for (int i = 0; i < MAX_RECORDS; i++) begin
      if ($isunknown(script[i])) break;
      total += longint'(script[i][119:96]) + 80;
      if (script[i][127:120] == OP_END) break;
    end
    max_cycles = total + 100_000;
    for (int i = 0; i < 2 * CHANNELS; i++)
      if (exp_cnt[i] == 32'hFFFF_FFFF) begin
        $display("expected counts are missing from %s", stim_dir);
        $display("TEST FAILED");
        $finish;
      end
    for (int c = 0; c < CHANNELS; c++) begin
      in_ptr[c]  = 0;
      out_ptr[c] = 0;
      err_ptr[c] = 0;
      active[c]  = 1'b0;
      held[c]    = 1'b0;
    end
    for (int g = 0; g < 4; g++) begin
      feed_on[g]    = 1'b1;
      feed_frames[g] = 0;
      drain_on[g]   = 1'b1;
      drain_stop[g] = 1'b0;
      out_pos[g]    = 0;
      out_events[g] = 0;
    end

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    run_script();
    repeat (200) tick();

    for (int c = 0; c < CHANNELS; c++) begin
      if (out_ptr[c] != int'(exp_cnt[c]))
        fail($sformatf("channel %0d: %0d output samples, model %0d", c, out_ptr[c], exp_cnt[c]));
      if (err_ptr[c] != int'(exp_cnt[CHANNELS+c]))
        fail($sformatf("channel %0d: %0d parity errors, model %0d", c, err_ptr[c],
                       exp_cnt[CHANNELS+c]));
    end
`ifdef ASRC_EDC
    edc_final();
`endif
`ifdef ASRC_FINAL
    tb_final();
`endif
    if (dump_fd != 0) $fclose(dump_fd);
    $display("%0d cycles, %0d errors", cycles, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
