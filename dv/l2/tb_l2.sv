// =============================================================================
// tb_l2.sv : L2 cache and AXI master against memory and L1 models
// =============================================================================

`include "rdn_defs.vh"
`include "rdn_l2_regs.vh"

`define TB_FAIL(args) begin errors++; $error args; end

module tb_l2;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int CYCLE_LIMIT = 600000;
  localparam int RSP_LIMIT = 4000;
  localparam int REPAIR_LIMIT = 12;
  localparam bit [31:0] DMA_READ_BASE = 32'h8000_0000;
  localparam bit [31:0] DMA_WRITE_BASE = 32'hC000_0000;
  localparam bit [19:0] WIN = {4'h0, `RDN_WIN_CACHE, 12'h000};

  int unsigned seed;
  int unsigned rng_state;
  longint cycle;
  int errors;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    return low + (rnd() % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  // system memory content, a fixed function of the byte address
  function automatic bit [31:0] mem_word(bit [31:0] addr);
    bit [31:0] value;
    value = {addr[31:2], 2'b00} * 32'h9E37_79B1;
    value = value ^ (value >> 15) ^ 32'h5BD1_E995;
    return value;
  endfunction

  function automatic bit [127:0] mem_beat(bit [31:0] addr);
    return {mem_word(addr + 12), mem_word(addr + 8), mem_word(addr + 4), mem_word(addr)};
  endfunction

  function automatic bit [255:0] line_half(bit [25:0] line, bit half);
    bit [31:0] base;
    base = {line, 6'd0} + (half ? 32'd32 : 32'd0);
    return {mem_beat(base + 16), mem_beat(base)};
  endfunction

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      `TB_FAIL(("watchdog: %0d cycles without finishing", cycle))
      $finish;
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic         l1_req_valid;
  logic         l1_req_ready;
  logic [ 25:0] l1_req_addr;
  logic [  1:0] l1_req_kind;
  logic         l1_rsp_valid;
  logic         l1_rsp_beat;
  logic [255:0] l1_rsp_data;
  logic [  1:0] l1_rsp_status;
  logic         l1_fault_valid;
  logic [ 25:0] l1_fault_line;
  logic         l1_cmd_valid;
  logic         l1_cmd_ready;
  logic [  2:0] l1_cmd_op;
  logic         l1_cmd_force;
  logic [ 25:0] l1_cmd_addr;
  logic         l1_cmd_done;

  logic         l2_ar_valid;
  logic         l2_ar_ready;
  logic [  1:0] l2_ar_id;
  logic [ 31:0] l2_ar_addr;
  logic         l2_r_valid;
  logic         l2_r_ready;
  logic [  1:0] l2_r_id;
  logic [127:0] l2_r_data;
  logic [  1:0] l2_r_resp;
  logic         l2_r_last;

  logic         rb_req;
  logic         rb_write;
  logic [ 19:0] rb_addr;
  logic [ 31:0] rb_wdata;
  logic [  3:0] rb_wstrb;
  logic         rb_ack;
  logic [ 31:0] rb_rdata;
  logic         rb_err;

  logic         err_data_valid;
  logic         err_data_uncorr;
  logic [  7:0] err_data_synd;
  logic [ 31:0] err_data_addr;
  logic         err_tag_valid;
  logic         err_tag_uncorr;
  logic [  7:0] err_tag_synd;
  logic [ 31:0] err_tag_addr;
  logic         err_bus_valid;
  logic         err_bus_uncorr;
  logic [  7:0] err_bus_synd;
  logic [ 31:0] err_bus_addr;
  logic         err_lock_valid;
  logic         err_lock_uncorr;
  logic [  7:0] err_lock_synd;
  logic [ 31:0] err_lock_addr;

  logic         dma_ar_valid;
  logic         dma_ar_ready;
  logic [  1:0] dma_ar_id;
  logic [ 31:0] dma_ar_addr;
  logic [  7:0] dma_ar_len;
  logic         dma_r_valid;
  logic         dma_r_ready;
  logic [  1:0] dma_r_id;
  logic [127:0] dma_r_data;
  logic [  1:0] dma_r_resp;
  logic         dma_r_last;
  logic         dma_aw_valid;
  logic         dma_aw_ready;
  logic [  1:0] dma_aw_id;
  logic [ 31:0] dma_aw_addr;
  logic [  7:0] dma_aw_len;
  logic         dma_w_valid;
  logic         dma_w_ready;
  logic [127:0] dma_w_data;
  logic [ 15:0] dma_w_strb;
  logic         dma_w_last;
  logic         dma_b_valid;
  logic         dma_b_ready;
  logic [  1:0] dma_b_id;
  logic [  1:0] dma_b_resp;

  logic [  3:0] awid;
  logic [ 31:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic         awready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 31:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arlock;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [127:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;

  l2_axi_dut dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .l1_req_valid   (l1_req_valid),
      .l1_req_ready   (l1_req_ready),
      .l1_req_addr    (l1_req_addr),
      .l1_req_kind    (l1_req_kind),
      .l1_rsp_valid   (l1_rsp_valid),
      .l1_rsp_beat    (l1_rsp_beat),
      .l1_rsp_data    (l1_rsp_data),
      .l1_rsp_status  (l1_rsp_status),
      .l1_fault_valid (l1_fault_valid),
      .l1_fault_line  (l1_fault_line),
      .l1_cmd_valid   (l1_cmd_valid),
      .l1_cmd_ready   (l1_cmd_ready),
      .l1_cmd_op      (l1_cmd_op),
      .l1_cmd_force   (l1_cmd_force),
      .l1_cmd_addr    (l1_cmd_addr),
      .l1_cmd_done    (l1_cmd_done),
      .rb_req         (rb_req),
      .rb_write       (rb_write),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_wstrb       (rb_wstrb),
      .rb_ack         (rb_ack),
      .rb_rdata       (rb_rdata),
      .rb_err         (rb_err),
      .err_data_valid (err_data_valid),
      .err_data_uncorr(err_data_uncorr),
      .err_data_synd  (err_data_synd),
      .err_data_addr  (err_data_addr),
      .err_tag_valid  (err_tag_valid),
      .err_tag_uncorr (err_tag_uncorr),
      .err_tag_synd   (err_tag_synd),
      .err_tag_addr   (err_tag_addr),
      .err_bus_valid  (err_bus_valid),
      .err_bus_uncorr (err_bus_uncorr),
      .err_bus_synd   (err_bus_synd),
      .err_bus_addr   (err_bus_addr),
      .err_lock_valid (err_lock_valid),
      .err_lock_uncorr(err_lock_uncorr),
      .err_lock_synd  (err_lock_synd),
      .err_lock_addr  (err_lock_addr),
      .dma_ar_valid   (dma_ar_valid),
      .dma_ar_ready   (dma_ar_ready),
      .dma_ar_id      (dma_ar_id),
      .dma_ar_addr    (dma_ar_addr),
      .dma_ar_len     (dma_ar_len),
      .dma_r_valid    (dma_r_valid),
      .dma_r_ready    (dma_r_ready),
      .dma_r_id       (dma_r_id),
      .dma_r_data     (dma_r_data),
      .dma_r_resp     (dma_r_resp),
      .dma_r_last     (dma_r_last),
      .dma_aw_valid   (dma_aw_valid),
      .dma_aw_ready   (dma_aw_ready),
      .dma_aw_id      (dma_aw_id),
      .dma_aw_addr    (dma_aw_addr),
      .dma_aw_len     (dma_aw_len),
      .dma_w_valid    (dma_w_valid),
      .dma_w_ready    (dma_w_ready),
      .dma_w_data     (dma_w_data),
      .dma_w_strb     (dma_w_strb),
      .dma_w_last     (dma_w_last),
      .dma_b_valid    (dma_b_valid),
      .dma_b_ready    (dma_b_ready),
      .dma_b_id       (dma_b_id),
      .dma_b_resp     (dma_b_resp),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awlock   (awlock),
      .m_axi_awcache  (awcache),
      .m_axi_awprot   (awprot),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_bid      (bid),
      .m_axi_bresp    (bresp),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   (bready),
      .m_axi_arid     (arid),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arsize   (arsize),
      .m_axi_arburst  (arburst),
      .m_axi_arlock   (arlock),
      .m_axi_arcache  (arcache),
      .m_axi_arprot   (arprot),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (arready),
      .m_axi_rid      (rid),
      .m_axi_rdata    (rdata),
      .m_axi_rresp    (rresp),
      .m_axi_rlast    (rlast),
      .m_axi_rvalid   (rvalid),
      .m_axi_rready   (rready)
  );

  // ===========================================================================
  // AXI memory model
  // ===========================================================================
  // Random ready, random latency, out of order across IDs with beats of
  // different IDs interleaved, and SLVERR on demand. Writes land in a sparse
  // store that only the DMA region uses.
  typedef struct {
    bit [3:0]  id;
    bit [31:0] addr;
    int        beats;
    int        beat;
    bit        err;
    longint    ready_at;
  } burst_t;

  typedef struct {
    bit [3:0]  id;
    bit [31:0] addr;
    int        beats;
  } wburst_t;

  burst_t              read_q                   [$];
  wburst_t             aw_q                     [$];
  bit          [144:0] w_q                      [$];
  bit          [  3:0] b_q                      [$];
  longint              b_at                     [$];
  bit          [127:0] store                    [bit [31:0]];
  int                  w_beat;

  int unsigned         ar_ready_pct = 70;
  int unsigned         aw_ready_pct = 70;
  int unsigned         w_ready_pct = 70;
  int unsigned         r_valid_pct = 70;
  int unsigned         b_valid_pct = 70;
  int unsigned         err_pct = 0;
  int unsigned         lat_min = 2;
  int unsigned         lat_max = 24;
  bit          [ 25:0] slow_line = 26'h3FF_FFFF;

  int unsigned         line_reads               [bit [25:0]];
  int unsigned         line_fail                [bit [25:0]];
  longint              line_err_at              [bit [25:0]];
  bit                  line_open                [bit [25:0]];
  int                  l2_reads;

  bit                  rready_seen;
  bit                  bready_seen;

  always @(negedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
    end else begin
      arready <= chance(ar_ready_pct);
      awready <= chance(aw_ready_pct);
      wready  <= chance(w_ready_pct);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_q.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      b_at.delete();
      line_open.delete();
      w_beat = 0;
    end else begin
      // read address
      if (arvalid && arready) begin
        burst_t burst;
        burst.id = arid;
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        burst.beat = 0;
        burst.err = chance(err_pct);
        if (line_fail.exists(araddr[31:6]) && (line_fail[araddr[31:6]] != 0)) begin
          burst.err = 1'b1;
          line_fail[araddr[31:6]]--;
        end
        burst.ready_at = cycle + rnd_range(lat_min, lat_max) +
            ((araddr[31:6] == slow_line) ? 200 : 0);
        if (!arid[2]) begin
          l2_reads++;
          if (line_reads.exists(araddr[31:6])) line_reads[araddr[31:6]]++;
          else line_reads[araddr[31:6]] = 1;
          if (line_open.exists(araddr[31:6])) `TB_FAIL(("line %h read twice at once", araddr[31:6]))
          line_open[araddr[31:6]] = 1'b1;
          if (burst.err) line_err_at[araddr[31:6]] = cycle;
        end else begin
          burst.err = 1'b0;
        end
        read_q.push_back(burst);
      end

      // write address and data
      if (awvalid && awready) begin
        wburst_t wb;
        wb.id    = awid;
        wb.addr  = awaddr;
        wb.beats = int'(awlen) + 1;
        aw_q.push_back(wb);
      end
      // W may run ahead of its AW, so beats wait in their own queue
      if (wvalid && wready) w_q.push_back({wlast, wstrb, wdata});
      while ((aw_q.size() != 0) && (w_q.size() != 0)) begin
        bit [144:0] beat;
        bit [127:0] old;
        bit [ 31:0] at;
        beat = w_q.pop_front();
        at   = aw_q[0].addr + 32'(w_beat * 16);
        old  = store.exists(at) ? store[at] : mem_beat(at);
        for (int lane = 0; lane < 16; lane++) if (beat[128+lane]) old[lane*8+:8] = beat[lane*8+:8];
        store[at] = old;
        w_beat++;
        if (beat[144] != (w_beat == aw_q[0].beats))
          `TB_FAIL(("WLAST on beat %0d of %0d", w_beat, aw_q[0].beats))
        if (beat[144]) begin
          b_q.push_back(aw_q[0].id);
          b_at.push_back(cycle + rnd_range(1, 8));
          void'(aw_q.pop_front());
          w_beat = 0;
        end
      end
    end
  end

  // read data: pick any ready burst whose ID has no older burst waiting
  always @(negedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      bvalid <= 1'b0;
    end else begin
      if (!rvalid || rready_seen) begin
        int pick;
        int candidates[$];
        candidates.delete();
        rvalid <= 1'b0;
        for (int index = 0; index < read_q.size(); index++) begin
          bit older;
          older = 1'b0;
          for (int other = 0; other < index; other++)
          if (read_q[other].id == read_q[index].id) older = 1'b1;
          if (!older && (read_q[index].ready_at <= cycle)) candidates.push_back(index);
        end
        if ((candidates.size() != 0) && chance(r_valid_pct)) begin
          bit [31:0] at;
          pick = candidates[rnd()%candidates.size()];
          at   = read_q[pick].addr + 32'(read_q[pick].beat * 16);
          rvalid <= 1'b1;
          rid    <= read_q[pick].id;
          rdata  <= store.exists(at) ? store[at] : mem_beat(at);
          rresp  <= read_q[pick].err ? `RDN_AXI_RESP_SLVERR : `RDN_AXI_RESP_OKAY;
          rlast  <= (read_q[pick].beat + 1 == read_q[pick].beats);
          read_q[pick].beat++;
          if (read_q[pick].beat == read_q[pick].beats) begin
            if (!read_q[pick].id[2]) line_open.delete(read_q[pick].addr[31:6]);
            read_q.delete(pick);
          end
        end
      end
      if (!bvalid || bready_seen) begin
        bvalid <= 1'b0;
        if ((b_q.size() != 0) && (b_at[0] <= cycle) && chance(b_valid_pct)) begin
          bvalid <= 1'b1;
          bid    <= b_q[0];
          bresp  <= `RDN_AXI_RESP_OKAY;
          void'(b_q.pop_front());
          void'(b_at.pop_front());
        end
      end
    end
  end

  // the handshake of the edge before this negedge
  always @(posedge clk) begin
    rready_seen <= rvalid && rready;
    bready_seen <= bvalid && bready;
  end

  // ===========================================================================
  // DMA traffic through the shared master
  // ===========================================================================
  bit         dma_on;
  bit [ 31:0] dma_read_addr_q   [4]          [$];
  int         dma_read_beat     [4];
  int         dma_reads_done;
  int         dma_writes_done;
  int         dma_w_left;
  bit [ 31:0] dma_w_addr;
  bit [127:0] dma_expect        [bit [31:0]];
  int         dma_open_writes;
  bit         dma_ar_ready_seen;
  bit         dma_aw_ready_seen;
  bit         dma_w_ready_seen;

  always @(negedge clk) begin
    if (!rst_n) begin
      dma_ar_valid <= 1'b0;
      dma_aw_valid <= 1'b0;
      dma_w_valid  <= 1'b0;
      dma_r_ready  <= 1'b0;
      dma_b_ready  <= 1'b0;
      dma_w_left = 0;
      dma_open_writes = 0;
      dma_expect.delete();
      for (int id = 0; id < 4; id++) begin
        dma_read_addr_q[id].delete();
        dma_read_beat[id] = 0;
      end
    end else begin
      dma_r_ready <= chance(80);
      dma_b_ready <= chance(80);
      if (dma_ar_valid && dma_ar_ready_seen) dma_ar_valid <= 1'b0;
      if (dma_aw_valid && dma_aw_ready_seen) dma_aw_valid <= 1'b0;
      if ((!dma_ar_valid || dma_ar_ready_seen) && dma_on && chance(5)) begin
        bit [ 1:0] id;
        bit [ 7:0] len;
        bit [31:0] addr;
        id   = 2'(rnd());
        len  = 8'(rnd_range(0, 7));
        addr = DMA_READ_BASE + (rnd() % 64) * 4096 + rnd_range(0, 247) * 16;
        dma_ar_valid <= 1'b1;
        dma_ar_id    <= id;
        dma_ar_len   <= len;
        dma_ar_addr  <= addr;
        for (int beat = 0; beat <= int'(len); beat++)
        dma_read_addr_q[id].push_back(addr + 32'(beat * 16));
      end
      if ((!dma_aw_valid || dma_aw_ready_seen) && (dma_w_left == 0) && dma_on &&
          (dma_open_writes < 2) && chance(
              3
          )) begin
        bit [7:0] len;
        len = 8'(rnd_range(0, 3));
        dma_w_addr = DMA_WRITE_BASE + rnd_range(0, 255) * 64;
        dma_aw_valid <= 1'b1;
        dma_aw_id    <= 2'(rnd());
        dma_aw_len   <= len;
        dma_aw_addr  <= dma_w_addr;
        dma_w_left = int'(len) + 1;
        dma_open_writes++;
      end
      if (dma_w_valid && !dma_w_ready_seen) begin
        // hold the beat
      end else if (dma_w_left != 0) begin
        bit [127:0] data;
        data = {dma_w_addr, dma_w_addr ^ 32'hFFFF_0000, 32'(cycle), 32'h600D_DA7A};
        dma_w_valid <= 1'b1;
        dma_w_data  <= data;
        dma_w_strb  <= 16'hFFFF;
        dma_w_last  <= (dma_w_left == 1);
        dma_expect[dma_w_addr] = data;
        dma_w_addr = dma_w_addr + 16;
        dma_w_left--;
      end else begin
        dma_w_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    dma_ar_ready_seen <= dma_ar_valid && dma_ar_ready;
    dma_aw_ready_seen <= dma_aw_valid && dma_aw_ready;
    dma_w_ready_seen  <= dma_w_valid && dma_w_ready;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dma_r_valid && dma_r_ready) begin
        if (dma_read_addr_q[dma_r_id].size() == 0) begin
          `TB_FAIL(("DMA read data for idle ID %0d", dma_r_id))
        end else begin
          bit [31:0] at;
          at = dma_read_addr_q[dma_r_id].pop_front();
          if (dma_r_data !== mem_beat(at)) `TB_FAIL(("DMA read at %h: data %h", at, dma_r_data))
          if (dma_r_resp != `RDN_AXI_RESP_OKAY)
            `TB_FAIL(("DMA read at %h: response %0d", at, dma_r_resp))
          if (dma_r_last) dma_reads_done++;
        end
      end
      if (dma_b_valid && dma_b_ready) begin
        if (dma_b_resp != `RDN_AXI_RESP_OKAY) `TB_FAIL(("DMA write response %0d", dma_b_resp))
        dma_writes_done++;
        dma_open_writes--;
      end
    end
  end

  // ===========================================================================
  // Bus error reports
  // ===========================================================================
  // A report stands for a bundle that took a faulted packet and raised the
  // machine check. In auto mode half of the bus error answers to demand and
  // refetch requests are reported, the others stand for a flushed path.
  bit        report_auto;
  bit        report_due;
  bit [25:0] report_due_line;
  longint    report_due_at;
  int        reports_sent;
  bit [25:0] report_expect[$];

  task automatic report_fault(bit [25:0] line);
    @(negedge clk);
    l1_fault_valid = 1'b1;
    l1_fault_line  = line;
    reports_sent++;
    @(negedge clk);
    l1_fault_valid = 1'b0;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      l1_fault_valid = 1'b0;
      report_due     = 1'b0;
    end else if (report_due && (cycle >= report_due_at)) begin
      l1_fault_valid = 1'b1;
      l1_fault_line  = report_due_line;
      report_expect.push_back(report_due_line);
      reports_sent++;
      report_due = 1'b0;
    end else if (report_auto) begin
      l1_fault_valid = 1'b0;
    end
  end

  // ===========================================================================
  // L1 model
  // ===========================================================================
  // One request outstanding, beats checked against memory, lines kept until an
  // invalidate, and commands answered like the L1 does.
  bit            l1_open;
  bit     [25:0] l1_open_line;
  bit     [ 1:0] l1_open_kind;
  longint        l1_open_at;
  bit            l1_no_install;
  bit            l1_beat0_seen;
  bit     [ 1:0] l1_beat0_status;
  bit     [ 1:0] l1_last_status;
  longint        l1_last_latency;
  int            l1_responses;
  bit            l1_port_busy;
  bit            l1_held         [bit   [25:0]];
  bit            l1_locked       [bit   [25:0]];
  int            status_count    [4];
  int            cmd_count       [8];
  longint        l1_good_at      [bit   [25:0]];

  bit            allow_corrected [int];
  bit            allow_poisoned  [int];

  function automatic int set_of(bit [25:0] line);
    return int'(line[8:0]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      l1_open       = 1'b0;
      l1_beat0_seen = 1'b0;
    end else if (l1_rsp_valid) begin
      if (!l1_open) begin
        `TB_FAIL(("L1 response beat with no request open"))
      end else if (!l1_rsp_beat) begin
        if (l1_beat0_seen) `TB_FAIL(("two first beats for line %h", l1_open_line))
        l1_beat0_seen   = 1'b1;
        l1_beat0_status = l1_rsp_status;
        check_beat(1'b0);
      end else begin
        if (!l1_beat0_seen) `TB_FAIL(("second beat without the first for line %h", l1_open_line))
        if (l1_rsp_status != l1_beat0_status) `TB_FAIL(("status changed between beats"))
        check_beat(1'b1);
        status_count[l1_rsp_status]++;
        if ((l1_rsp_status == `RDN_FILL_BUS_ERROR) && (l1_open_kind != `RDN_L1_REQ_LOCK) &&
            report_auto && !report_due && chance(50)) begin
          report_due      = 1'b1;
          report_due_line = l1_open_line;
          report_due_at   = cycle + longint'(rnd_range(1, 30));
        end
        if (l1_rsp_status == `RDN_FILL_GOOD) l1_good_at[l1_open_line] = cycle;
        l1_last_status  = l1_rsp_status;
        l1_last_latency = cycle - l1_open_at;
        l1_responses++;
        if (((l1_rsp_status == `RDN_FILL_GOOD) || (l1_rsp_status == `RDN_FILL_CORRECTED)) &&
            !l1_no_install) begin
          l1_held[l1_open_line] = 1'b1;
          if (l1_open_kind == `RDN_L1_REQ_LOCK) l1_locked[l1_open_line] = 1'b1;
        end
        l1_open       = 1'b0;
        l1_beat0_seen = 1'b0;
      end
    end
    if (rst_n && l1_open && (cycle - l1_open_at > RSP_LIMIT)) begin
      `TB_FAIL(("no response for line %h after %0d cycles", l1_open_line, RSP_LIMIT))
      l1_open = 1'b0;
    end
  end

  task automatic check_beat(bit half);
    case (l1_rsp_status)
      `RDN_FILL_GOOD, `RDN_FILL_CORRECTED: begin
        if (l1_rsp_data !== line_half(l1_open_line, half))
          `TB_FAIL(("line %h beat %0d: wrong data", l1_open_line, half))
        if ((l1_rsp_status == `RDN_FILL_CORRECTED) && !allow_corrected.exists(set_of(l1_open_line)))
          `TB_FAIL(("line %h: corrected without an injected error", l1_open_line))
      end
      `RDN_FILL_POISONED: begin
        if (!allow_poisoned.exists(set_of(l1_open_line)))
          `TB_FAIL(("line %h: poisoned without an injected error", l1_open_line))
      end
      default: begin
        if (!line_err_at.exists(
                l1_open_line
            ) || (l1_good_at.exists(
                l1_open_line
            ) && (line_err_at[l1_open_line] < l1_good_at[l1_open_line])))
          `TB_FAIL(("line %h: bus error without an error response", l1_open_line))
      end
    endcase
  endtask

  // commands
  int        cmd_wait;
  bit        cmd_busy;
  bit        cmd_lock_pending;
  bit [25:0] cmd_lock_line;
  bit [25:0] inv_line_seen[$];

  always @(negedge clk) begin
    if (!rst_n) begin
      l1_cmd_ready <= 1'b0;
      l1_cmd_done  <= 1'b0;
      cmd_busy = 1'b0;
      cmd_wait = 0;
    end else begin
      l1_cmd_done <= 1'b0;
      if (cmd_busy && !cmd_lock_pending) begin
        if (cmd_wait == 0) begin
          l1_cmd_done <= 1'b1;
          cmd_busy = 1'b0;
        end else begin
          cmd_wait--;
        end
      end
      l1_cmd_ready <= !cmd_busy && chance(60);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) cmd_lock_pending = 1'b0;
    if (rst_n && l1_cmd_valid && l1_cmd_ready) begin
      cmd_count[l1_cmd_op]++;
      cmd_busy = 1'b1;
      cmd_wait = rnd_range(0, 3);
      case (l1_cmd_op)
        `RDN_L1_CMD_INV_ALL: begin
          bit [25:0] drop[$];
          drop.delete();
          foreach (l1_held[line]) if (l1_cmd_force || !l1_locked.exists(line)) drop.push_back(line);
          foreach (drop[index]) begin
            l1_held.delete(drop[index]);
            l1_locked.delete(drop[index]);
          end
          if (l1_open) l1_no_install = 1'b1;
        end
        `RDN_L1_CMD_INV_LINE: begin
          inv_line_seen.push_back(l1_cmd_addr);
          if (l1_held.exists(l1_cmd_addr) && (l1_cmd_force || !l1_locked.exists(l1_cmd_addr))) begin
            l1_held.delete(l1_cmd_addr);
            l1_locked.delete(l1_cmd_addr);
          end
          if (l1_open && (l1_open_line == l1_cmd_addr)) l1_no_install = 1'b1;
        end
        `RDN_L1_CMD_LOCK_LINE: begin
          cmd_lock_pending = 1'b1;
          cmd_lock_line    = l1_cmd_addr;
        end
        default: `TB_FAIL(("unknown L1 command %0d", l1_cmd_op))
      endcase
    end
  end

  // a lock command is served by a lock request of L1's own
  initial begin
    cmd_lock_pending = 1'b0;
    forever begin
      @(posedge clk);
      if (cmd_lock_pending && rst_n) begin
        l1_request(cmd_lock_line, `RDN_L1_REQ_LOCK);
        wait_response();
        cmd_lock_pending = 1'b0;
      end
    end
  end

  task automatic l1_request(bit [25:0] line, bit [1:0] kind);
    while (l1_port_busy || l1_open || !rst_n) @(posedge clk);
    l1_port_busy = 1'b1;
    @(negedge clk);
    l1_req_valid = 1'b1;
    l1_req_addr  = line;
    l1_req_kind  = kind;
    forever begin
      @(posedge clk);
      if (!rst_n) break;
      if (l1_req_ready) begin
        l1_open       = 1'b1;
        l1_open_line  = line;
        l1_open_kind  = kind;
        l1_open_at    = cycle;
        l1_no_install = 1'b0;
        break;
      end
    end
    @(negedge clk);
    l1_req_valid = 1'b0;
    l1_port_busy = 1'b0;
  endtask

  task automatic wait_response();
    while (l1_open && rst_n) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic fetch(bit [25:0] line, bit [1:0] kind);
    l1_request(line, kind);
    wait_response();
  endtask

  // ===========================================================================
  // Register bus
  // ===========================================================================
  task automatic reg_write(bit [11:0] offset, bit [31:0] data, output bit err);
    @(negedge clk);
    rb_req   = 1'b1;
    rb_write = 1'b1;
    rb_addr  = WIN | 20'(offset);
    rb_wdata = data;
    rb_wstrb = 4'hF;
    do @(posedge clk); while (!rb_ack);
    err = rb_err;
    @(negedge clk);
    rb_req = 1'b0;
  endtask

  task automatic reg_read(bit [11:0] offset, output bit [31:0] data);
    @(negedge clk);
    rb_req   = 1'b1;
    rb_write = 1'b0;
    rb_addr  = WIN | 20'(offset);
    do @(posedge clk); while (!rb_ack);
    data = rb_rdata;
    @(negedge clk);
    rb_req = 1'b0;
  endtask

  task automatic cache_cmd(bit [1:0] op, bit force_bit, bit [25:0] first, bit [25:0] last,
                           output bit [31:0] status);
    bit err;
    reg_write(`RDN_L2_REG_START, {first, 6'd0}, err);
    reg_write(`RDN_L2_REG_END, {last, 6'h3F}, err);
    reg_write(`RDN_L2_REG_CMD, {27'd0, force_bit, 2'd0, op}, err);
    if (err) `TB_FAIL(("command %0d refused by the register bus", op))
    do begin
      repeat (4) @(posedge clk);
      reg_read(`RDN_L2_REG_STATUS, status);
    end while (status[`RDN_L2_STATUS_BUSY]);
  endtask

  // ===========================================================================
  // Error injection and events
  // ===========================================================================
  int ev_data_corr;
  int ev_data_uncorr;
  int ev_tag_corr;
  int ev_tag_uncorr;
  int ev_bus;
  bit [25:0] ev_bus_addr[$];
  int ev_lock_lost;
  int ev_lock_refused;

  always @(posedge clk) begin
    if (rst_n) begin
      if (err_data_valid) begin
        if (err_data_uncorr) ev_data_uncorr++;
        else ev_data_corr++;
      end
      if (err_tag_valid) begin
        if (err_tag_uncorr) ev_tag_uncorr++;
        else ev_tag_corr++;
      end
      if (err_bus_valid) begin
        ev_bus++;
        ev_bus_addr.push_back(err_bus_addr[31:6]);
        if (report_auto) begin
          if (report_expect.size() == 0)
            `TB_FAIL(("bus error event for line %h with no report", err_bus_addr[31:6]))
          else if (report_expect.pop_front() != err_bus_addr[31:6])
            `TB_FAIL(("bus error event for line %h, not the reported line", err_bus_addr[31:6]))
        end
      end
      if (err_lock_valid) begin
        if (err_lock_synd == 8'h01) ev_lock_lost++;
        else ev_lock_refused++;
      end
    end
  end

  task automatic flip_data(int set, int way, int bank, int bit_index);
    int word;
    word = set * 4 + way;
    case (bank)
      0: dut.u_l2.u_data.g_bank[0].u_ram.flip_bit(word, bit_index);
      1: dut.u_l2.u_data.g_bank[1].u_ram.flip_bit(word, bit_index);
      2: dut.u_l2.u_data.g_bank[2].u_ram.flip_bit(word, bit_index);
      3: dut.u_l2.u_data.g_bank[3].u_ram.flip_bit(word, bit_index);
      4: dut.u_l2.u_data.g_bank[4].u_ram.flip_bit(word, bit_index);
      5: dut.u_l2.u_data.g_bank[5].u_ram.flip_bit(word, bit_index);
      6: dut.u_l2.u_data.g_bank[6].u_ram.flip_bit(word, bit_index);
      default: dut.u_l2.u_data.g_bank[7].u_ram.flip_bit(word, bit_index);
    endcase
  endtask

  task automatic flip_tag(int set, int way, int bit_index);
    case (way)
      0: dut.u_l2.u_tags.g_way[0].u_ram.flip_bit(set, bit_index);
      1: dut.u_l2.u_tags.g_way[1].u_ram.flip_bit(set, bit_index);
      2: dut.u_l2.u_tags.g_way[2].u_ram.flip_bit(set, bit_index);
      default: dut.u_l2.u_tags.g_way[3].u_ram.flip_bit(set, bit_index);
    endcase
  endtask

  task automatic flip_state(int set, int bit_index);
    dut.u_l2.u_sets.u_state.u_ram.flip_bit(set, bit_index);
  endtask

  // every way of a set, so the error lands on whichever way holds the line
  task automatic inject_data(int set, bit two);
    int bank;
    int bit_index;
    bank      = rnd_range(0, 7);
    bit_index = rnd_range(0, 63);
    for (int way = 0; way < 4; way++) begin
      flip_data(set, way, bank, bit_index);
      if (two) flip_data(set, way, bank, (bit_index + 1 + rnd_range(0, 62)) % 64);
    end
    if (two) allow_poisoned[set] = 1'b1;
    else allow_corrected[set] = 1'b1;
  endtask

  task automatic inject_tag(int set, bit two);
    int bit_index;
    bit_index = rnd_range(0, 16);
    for (int way = 0; way < 4; way++) begin
      flip_tag(set, way, bit_index);
      if (two) flip_tag(set, way, (bit_index + 1) % 17);
    end
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  // Lines of a few sets, more of them than ways, so that sets overflow.
  function automatic bit [25:0] conflict_line(int set, int index);
    return {17'(index + 1), 9'(set)};
  endfunction

  function automatic bit [25:0] random_line();
    int set;
    set = rnd_range(0, 7) * 61;
    return conflict_line(set, rnd_range(0, 6));
  endfunction

  bit traffic_stop;

  // Random lines, and straight runs that meet their own prefetches in flight.
  task automatic random_traffic(int requests);
    for (int count = 0; (count < requests) && !traffic_stop; count++) begin
      if (chance(15)) begin
        bit [25:0] line;
        line = {17'(rnd_range(64, 71)), 9'(rnd_range(0, 511))};
        for (int step = 0; (step < 6) && !traffic_stop; step++)
        fetch(line + 26'(step), `RDN_L1_REQ_DEMAND);
      end else begin
        fetch(random_line(), chance(20) ? `RDN_L1_REQ_REFETCH : `RDN_L1_REQ_DEMAND);
      end
      if (chance(10)) repeat (rnd_range(1, 20)) @(posedge clk);
    end
  endtask

  task automatic expect_status(bit [25:0] line, bit [1:0] kind, bit [1:0] status, string what);
    fetch(line, kind);
    if (l1_last_status != status)
      `TB_FAIL(("%s: line %h status %0d, expected %0d", what, line, l1_last_status, status))
  endtask

  // the one line of a set that L1 was told to drop, all ones if not one
  function automatic bit [25:0] set_evictions(int set);
    bit [25:0] found[$];
    foreach (inv_line_seen[index]) if (set_of(inv_line_seen[index]) == set) found.push_back(inv_line_seen[index]);
    return (found.size() == 1) ? found[0] : {26{1'b1}};
  endfunction

  function automatic int reads_of(bit [25:0] line);
    return line_reads.exists(line) ? int'(line_reads[line]) : 0;
  endfunction

  // wait until no L1 command has been seen for eight cycles
  task automatic quiet_commands();
    int quiet;
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (l1_cmd_valid || cmd_busy) quiet = 0;
      else quiet++;
    end
  endtask

  task automatic settle();
    repeat (200) @(posedge clk);
  endtask

  task automatic clear_allowances();
    allow_corrected.delete();
    allow_poisoned.delete();
  endtask

  task automatic pulse_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  bit [31:0] status;
  bit        reg_err;
  int        reads_before_final;
  int        repair_min;
  int        repair_max;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = seed * 32'h2545_F491 + 32'h1234_5677;
    if (rng_state == 0) rng_state = 1;
    l1_req_valid = 1'b0;
    l1_req_addr  = 26'd0;
    l1_req_kind  = 2'd0;
    l1_port_busy = 1'b0;
    l1_fault_valid = 1'b0;
    l1_fault_line  = 26'd0;
    report_auto  = 1'b0;
    rb_req       = 1'b0;
    rb_write     = 1'b0;
    rb_addr      = 20'd0;
    rb_wdata     = 32'd0;
    rb_wstrb     = 4'd0;
    dma_on       = 1'b0;
    traffic_stop = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // -------------------------------------------------------------------------
    // 1. random traffic with prefetch, backpressure and DMA beside it
    // -------------------------------------------------------------------------
    $display("phase 1 at cycle %0d", cycle);
    dma_on = 1'b1;
    random_traffic(600);
    if (status_count[`RDN_FILL_GOOD] < 500)
      `TB_FAIL(("only %0d good responses", status_count[`RDN_FILL_GOOD]))

    // -------------------------------------------------------------------------
    // 2. joins: a line missing in L2 is read once for every requester
    // -------------------------------------------------------------------------
    $display("phase 2 at cycle %0d", cycle);
    begin
      bit [25:0] line;
      int reads_before;
      line = conflict_line(400, 40);
      reads_before = reads_of(line);
      lat_min = 60;
      lat_max = 80;
      fork
        fetch(line - 1, `RDN_L1_REQ_DEMAND);
        begin
          repeat (3) @(posedge clk);
          cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, line, line, status);
        end
      join
      fetch(line, `RDN_L1_REQ_DEMAND);
      if (reads_of(line) - reads_before != 1)
        `TB_FAIL(("joined line %h read %0d times", line, reads_of(line) - reads_before))

      // L1 joins the prefetch of the next line while it is still in flight
      line         = conflict_line(401, 40);
      reads_before = reads_of(line);
      lat_min      = 60;
      lat_max      = 80;
      fetch(line - 1, `RDN_L1_REQ_DEMAND);
      fetch(line, `RDN_L1_REQ_DEMAND);
      if (l1_last_latency < 20) `TB_FAIL(("line %h was not in flight", line))
      if (reads_of(line) - reads_before != 1)
        `TB_FAIL(("joined line %h read %0d times", line, reads_of(line) - reads_before))
      lat_min = 2;
      lat_max = 24;
      cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);
    end

    // -------------------------------------------------------------------------
    // 3. bus errors on fills
    // -------------------------------------------------------------------------
    $display("phase 3 at cycle %0d", cycle);
    begin
      int bus_before;
      int reports_before;
      bus_before     = ev_bus;
      reports_before = reports_sent;
      report_auto    = 1'b1;
      err_pct        = 15;
      random_traffic(300);
      err_pct = 0;
      settle();
      report_auto = 1'b0;
      if (status_count[`RDN_FILL_BUS_ERROR] == 0) `TB_FAIL(("no bus error response seen"))
      if (reports_sent == reports_before) `TB_FAIL(("no bus error reported"))
      if (ev_bus - bus_before != reports_sent - reports_before)
        `TB_FAIL(("%0d bus error events for %0d reports", ev_bus - bus_before,
                  reports_sent - reports_before))
      if (report_expect.size() != 0) `TB_FAIL(("%0d reports not logged", report_expect.size()))
    end

    // -------------------------------------------------------------------------
    // 4. data errors: single corrected in flight, double poisoned and refetched
    // -------------------------------------------------------------------------
    $display("phase 4 at cycle %0d", cycle);
    begin
      bit [25:0] line;
      int corr_before;
      line = conflict_line(100, 1);
      fetch(line, `RDN_L1_REQ_DEMAND);
      fetch(line, `RDN_L1_REQ_DEMAND);
      corr_before = ev_data_corr;
      inject_data(100, 1'b0);
      expect_status(line, `RDN_L1_REQ_DEMAND, `RDN_FILL_CORRECTED, "single data error");
      settle();
      if (ev_data_corr == corr_before) `TB_FAIL(("no correctable data event"))
      expect_status(line, `RDN_L1_REQ_DEMAND, `RDN_FILL_GOOD, "after write-back");

      // L2 cannot tell a wrong-path read, so it logs and refetches on its own
      inject_data(100, 1'b1);
      corr_before = ev_data_uncorr;
      reads_before_final = reads_of(line);
      expect_status(line, `RDN_L1_REQ_DEMAND, `RDN_FILL_POISONED, "double data error");
      settle();
      if (ev_data_uncorr != corr_before + 1) `TB_FAIL(("%0d uncorrectable data events", ev_data_uncorr - corr_before))
      if (reads_of(line) != reads_before_final + 1)
        `TB_FAIL(("poisoned line read %0d times without a request", reads_of(line) - reads_before_final))
      expect_status(line, `RDN_L1_REQ_DEMAND, `RDN_FILL_GOOD, "after refetch");
      if (reads_of(line) != reads_before_final + 1) `TB_FAIL(("refetched line missed"))
      cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);
      clear_allowances();
    end

    // -------------------------------------------------------------------------
    // 5. tag errors: single corrected, double drops the way and invalidates L1
    // -------------------------------------------------------------------------
    $display("phase 5 at cycle %0d", cycle);
    begin
      bit [25:0] line;
      int inv_all_before;
      line = conflict_line(200, 2);
      fetch(line, `RDN_L1_REQ_DEMAND);
      inject_tag(200, 1'b0);
      expect_status(line, `RDN_L1_REQ_DEMAND, `RDN_FILL_GOOD, "single tag error");
      if (ev_tag_corr == 0) `TB_FAIL(("no correctable tag event"))

      inv_all_before = cmd_count[`RDN_L1_CMD_INV_ALL];
      inject_tag(200, 1'b1);
      expect_status(line, `RDN_L1_REQ_DEMAND, `RDN_FILL_GOOD, "double tag error");
      settle();
      if (ev_tag_uncorr == 0) `TB_FAIL(("no uncorrectable tag event"))
      if (cmd_count[`RDN_L1_CMD_INV_ALL] == inv_all_before)
        `TB_FAIL(("lost tag did not invalidate L1"))
      if (l1_held.exists(line) && (l1_held.size() > 1))
        `TB_FAIL(("L1 kept lines after the lost tag"))

      // a lost tag on a locked way reports the lock as lost
      line = conflict_line(210, 3);
      cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, line, line, status);
      inject_tag(210, 1'b1);
      fetch(line, `RDN_L1_REQ_DEMAND);
      settle();
      if (ev_lock_lost == 0) `TB_FAIL(("lost lock not reported"))
      cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);
    end

    // -------------------------------------------------------------------------
    // 6. preload and lock in L2: three ways kept, a fourth refused
    // -------------------------------------------------------------------------
    $display("phase 6 at cycle %0d", cycle);
    begin
      int reads_before[3];
      cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, conflict_line(300, 0), conflict_line(300, 0), status);
      cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, conflict_line(300, 1), conflict_line(300, 1), status);
      cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, conflict_line(300, 2), conflict_line(300, 2), status);
      if (status[`RDN_L2_STATUS_REFUSED]) `TB_FAIL(("third lock refused"))
      cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, conflict_line(300, 3), conflict_line(300, 3), status);
      if (!status[`RDN_L2_STATUS_REFUSED]) `TB_FAIL(("fourth lock in a set accepted"))
      settle();
      if (ev_lock_refused == 0) `TB_FAIL(("no event for the refused lock"))
      for (int index = 0; index < 3; index++)
      reads_before[index] = reads_of(conflict_line(300, index));
      for (int count = 0; count < 40; count++)
      fetch(conflict_line(300, 3 + (count % 6)), `RDN_L1_REQ_DEMAND);
      cache_cmd(`RDN_L2_OP_INV_ALL, 1'b0, 0, 0, status);
      for (int index = 0; index < 3; index++) begin
        fetch(conflict_line(300, index), `RDN_L1_REQ_DEMAND);
        if (reads_of(conflict_line(300, index)) != reads_before[index])
          `TB_FAIL(("locked line %h read again", conflict_line(300, index)))
      end

      // a double data error on a locked line refetches it into its way
      inject_data(300, 1'b1);
      fetch(conflict_line(300, 0), `RDN_L1_REQ_DEMAND);
      settle();
      for (int count = 0; count < 20; count++)
      fetch(conflict_line(300, 3 + (count % 6)), `RDN_L1_REQ_DEMAND);
      reads_before[0] = reads_of(conflict_line(300, 0));
      expect_status(conflict_line(300, 0), `RDN_L1_REQ_DEMAND, `RDN_FILL_GOOD,
                    "locked after refetch");
      if (reads_of(conflict_line(300, 0)) != reads_before[0])
        `TB_FAIL(("refetched locked line lost its lock"))

      // a refetch that ends in a bus error keeps the lock and is tried again
      inject_data(300, 1'b1);
      err_pct = 100;
      fetch(conflict_line(300, 1), `RDN_L1_REQ_DEMAND);
      settle();
      err_pct = 0;
      expect_status(conflict_line(300, 1), `RDN_L1_REQ_DEMAND, `RDN_FILL_GOOD,
                    "locked after failed refetch");
      for (int count = 0; count < 20; count++)
      fetch(conflict_line(300, 3 + (count % 6)), `RDN_L1_REQ_DEMAND);
      reads_before[1] = reads_of(conflict_line(300, 1));
      expect_status(conflict_line(300, 1), `RDN_L1_REQ_DEMAND, `RDN_FILL_GOOD,
                    "lock kept after failed refetch");
      if (reads_of(conflict_line(300, 1)) != reads_before[1])
        `TB_FAIL(("failed refetch lost the lock"))

      // the walker locks a refetch-pending locked line by refetching it
      inject_data(300, 1'b1);
      err_pct = 100;
      fetch(conflict_line(300, 1), `RDN_L1_REQ_DEMAND);
      settle();
      err_pct = 0;
      cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, conflict_line(300, 1), conflict_line(300, 1), status);
      if (status[`RDN_L2_STATUS_REFUSED])
        `TB_FAIL(("lock of a refetch-pending locked line refused"))
      expect_status(conflict_line(300, 1), `RDN_L1_REQ_DEMAND, `RDN_FILL_GOOD, "walker refetch");
      clear_allowances();

      cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);
      reads_before[0] = reads_of(conflict_line(300, 0));
      fetch(conflict_line(300, 0), `RDN_L1_REQ_DEMAND);
      if (reads_of(conflict_line(300, 0)) == reads_before[0])
        `TB_FAIL(("forced invalidate kept a locked line"))
    end

    // every choice of one to three locked lines among four held ones, so that
    // locks sit in every way position when the set thrashes
    begin
      int set;
      int reads_before[4];
      for (int choice = 1; choice < 15; choice++) begin
        set = 100 + 2 * choice;
        for (int index = 0; index < 4; index++)
        fetch(conflict_line(set, index), `RDN_L1_REQ_DEMAND);
        for (int index = 0; index < 4; index++) begin
          if (choice[index]) begin
            cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, conflict_line(set, index),
                      conflict_line(set, index), status);
            if (status[`RDN_L2_STATUS_REFUSED])
              `TB_FAIL(("lock %0d of set %0d refused", index, set))
          end
          reads_before[index] = reads_of(conflict_line(set, index));
        end
        for (int count = 0; count < 24; count++)
        fetch(conflict_line(set, 4 + (count % 5)), `RDN_L1_REQ_DEMAND);
        for (int index = 0; index < 4; index++) begin
          if (choice[index]) begin
            fetch(conflict_line(set, index), `RDN_L1_REQ_DEMAND);
            if (reads_of(conflict_line(set, index)) != reads_before[index])
              `TB_FAIL(("locked line %h of set %0d evicted, locks %b", conflict_line(set, index),
                        set, choice[3:0]))
          end
        end
      end
      cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);
    end

    // -------------------------------------------------------------------------
    // 7. L1 preload and lock pins the line in L2; the parity repair of a locked
    //    line whose L2 copy is poisoned
    // -------------------------------------------------------------------------
    $display("phase 7 at cycle %0d", cycle);
    begin
      bit [25:0] line;
      int reads_before;
      line = conflict_line(310, 0);
      cache_cmd(`RDN_L2_OP_LOCK_L1, 1'b0, line, line, status);
      settle();
      if (!l1_locked.exists(line)) `TB_FAIL(("L1 did not lock line %h", line))
      for (int count = 0; count < 30; count++)
      fetch(conflict_line(310, 2 + (count % 6)), `RDN_L1_REQ_DEMAND);
      reads_before = reads_of(line);
      expect_status(line, `RDN_L1_REQ_REFETCH, `RDN_FILL_GOOD, "pinned line");
      if (reads_of(line) != reads_before) `TB_FAIL(("pinned line %h read again", line))

      inject_data(310, 1'b1);
      expect_status(line, `RDN_L1_REQ_REFETCH, `RDN_FILL_POISONED, "pinned line poisoned");
      settle();
      expect_status(line, `RDN_L1_REQ_REFETCH, `RDN_FILL_GOOD, "pinned line refetched");
      for (int count = 0; count < 30; count++)
      fetch(conflict_line(310, 2 + (count % 6)), `RDN_L1_REQ_DEMAND);
      reads_before = reads_of(line);
      expect_status(line, `RDN_L1_REQ_REFETCH, `RDN_FILL_GOOD, "pin kept after refetch");
      if (reads_of(line) != reads_before) `TB_FAIL(("pin lost after the refetch"))
      clear_allowances();
      cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);
    end

    // -------------------------------------------------------------------------
    // 8. inclusion: every line L1 holds is an L2 hit, so a parity repair never
    //    goes to memory
    // -------------------------------------------------------------------------
    $display("phase 8 at cycle %0d", cycle);
    begin
      int repairs;
      int slow;
      repairs = 0;
      slow    = 0;
      for (int round = 0; round < 200; round++) begin
        fetch(random_line(), `RDN_L1_REQ_DEMAND);
        if (chance(30) && (l1_held.size() != 0)) begin
          bit [25:0] held;
          int pick;
          int reads_before;
          pick = rnd_range(0, l1_held.size() - 1);
          foreach (l1_held[line]) begin
            if (pick == 0) held = line;
            pick--;
          end
          quiet_commands();
          if (!l1_held.exists(held)) continue;
          reads_before = reads_of(held);
          fetch(held, `RDN_L1_REQ_REFETCH);
          repairs++;
          if (l1_last_latency > repair_max) repair_max = int'(l1_last_latency);
          if ((repair_min == 0) || (l1_last_latency < repair_min))
            repair_min = int'(l1_last_latency);
          if ((reads_of(held) != reads_before) || (l1_last_latency > REPAIR_LIMIT)) begin
            slow++;
            `TB_FAIL(("repair of held line %h took %0d cycles", held, l1_last_latency))
          end
        end
      end
      if (repairs == 0) `TB_FAIL(("no repair exercised"))
      $display("repairs %0d, L2 answer %0d to %0d cycles from request to last beat", repairs,
               repair_min, repair_max);
    end

    // -------------------------------------------------------------------------
    // 9. an invalidate that meets a fill lets it finish without installing
    // -------------------------------------------------------------------------
    $display("phase 9 at cycle %0d", cycle);
    begin
      bit [25:0] line;
      int reads_before;
      line = conflict_line(450, 9);
      lat_min = 80;
      lat_max = 90;
      fork
        fetch(line, `RDN_L1_REQ_DEMAND);
        begin
          repeat (20) @(posedge clk);
          cache_cmd(`RDN_L2_OP_INV_RANGE, 1'b0, line, line, status);
        end
      join
      lat_min = 2;
      lat_max = 24;
      if (l1_last_status != `RDN_FILL_GOOD) `TB_FAIL(("fill met by an invalidate not delivered"))
      if (l1_held.exists(line)) `TB_FAIL(("L1 installed a fill met by an invalidate"))
      reads_before = reads_of(line);
      fetch(line, `RDN_L1_REQ_DEMAND);
      if (reads_of(line) == reads_before) `TB_FAIL(("L2 installed a fill met by an invalidate"))

      // a request for a line whose fill was cancelled waits for it and then
      // reads the line again instead of joining it
      line         = conflict_line(460, 30);
      slow_line    = line;
      reads_before = reads_of(line);
      fetch(line - 1, `RDN_L1_REQ_DEMAND);
      cache_cmd(`RDN_L2_OP_INV_RANGE, 1'b0, line, line, status);
      slow_line = '1;
      fetch(line, `RDN_L1_REQ_DEMAND);
      if (reads_of(line) - reads_before != 2)
        `TB_FAIL(("request joined a cancelled fill (%0d reads)", reads_of(line) - reads_before))
    end

    // -------------------------------------------------------------------------
    // 10. reset in mid-traffic, then a request in the first cycle after it
    // -------------------------------------------------------------------------
    $display("phase 10 at cycle %0d", cycle);
    for (int round = 0; round < 3; round++) begin
      traffic_stop = 1'b0;
      fork
        random_traffic(40);
        begin
          repeat (rnd_range(50, 300)) @(posedge clk);
          pulse_reset(rnd_range(1, 6));
          traffic_stop = 1'b1;
        end
      join
      traffic_stop = 1'b0;
      l1_held.delete();
      l1_locked.delete();
      @(negedge clk);
      l1_port_busy = 1'b0;
    end
    begin
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n        = 1'b1;
      l1_req_valid = 1'b1;
      l1_req_addr  = conflict_line(7, 7);
      l1_req_kind  = `RDN_L1_REQ_DEMAND;
      do @(posedge clk); while (!l1_req_ready);
      l1_open       = 1'b1;
      l1_open_line  = conflict_line(7, 7);
      l1_open_kind  = `RDN_L1_REQ_DEMAND;
      l1_open_at    = cycle;
      l1_no_install = 1'b0;
      @(negedge clk);
      l1_req_valid = 1'b0;
      wait_response();
      if (l1_last_status != `RDN_FILL_GOOD) `TB_FAIL(("request after reset failed"))
    end
    random_traffic(200);

    // -------------------------------------------------------------------------
    // 11. full sets and full MSHRs: requests wait and are then served
    // -------------------------------------------------------------------------
    $display("phase 11 at cycle %0d", cycle);
    begin
      bit [25:0] line;
      // The traffic above may have left lines in set 320, and the tree order
      // could then evict one of the four lines below, so the cache starts
      // empty.
      cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);
      // locks by hit, a refused lock by hit, and a pin by hit
      for (int index = 0; index < 4; index++) fetch(conflict_line(320, index), `RDN_L1_REQ_DEMAND);
      for (int index = 0; index < 3; index++) begin
        reads_before_final = reads_of(conflict_line(320, index));
        cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, conflict_line(320, index), conflict_line(320, index),
                  status);
        if (reads_of(conflict_line(320, index)) != reads_before_final)
          `TB_FAIL(("lock of a present line read it again"))
      end
      cache_cmd(`RDN_L2_OP_LOCK_L1, 1'b0, conflict_line(320, 3), conflict_line(320, 3), status);
      if (!status[`RDN_L2_STATUS_REFUSED]) `TB_FAIL(("fourth owner by hit accepted"))
      fetch(conflict_line(330, 0), `RDN_L1_REQ_DEMAND);
      cache_cmd(`RDN_L2_OP_LOCK_L1, 1'b0, conflict_line(330, 0), conflict_line(330, 0), status);
      settle();
      if (!l1_locked.exists(conflict_line(330, 0))) `TB_FAIL(("pin by hit not locked in L1"))

      // the one free way of set 320 is reserved by a slow prefetch, so a miss
      // in that set waits for it
      slow_line = conflict_line(320, 5);
      fetch(conflict_line(319, 5), `RDN_L1_REQ_DEMAND);
      fetch(conflict_line(320, 6), `RDN_L1_REQ_DEMAND);
      if (l1_last_latency < 150)
        `TB_FAIL(("miss did not wait for a way (%0d cycles)", l1_last_latency))
      slow_line = '1;

      // four slow walker misses take every MSHR, and an L1 miss waits
      lat_min   = 150;
      lat_max   = 160;
      fork
        cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, conflict_line(340, 50), conflict_line(340, 50) + 26'd5,
                  status);
        begin
          repeat (40) @(posedge clk);
          fetch(conflict_line(350, 50), `RDN_L1_REQ_DEMAND);
          if (l1_last_latency < 200)
            `TB_FAIL(("miss did not wait for an MSHR (%0d cycles)", l1_last_latency))
        end
      join
      lat_min = 2;
      lat_max = 24;

      // a forced invalidate that meets a fill
      line = conflict_line(360, 50);
      lat_min = 80;
      lat_max = 90;
      fork
        fetch(line, `RDN_L1_REQ_DEMAND);
        begin
          repeat (20) @(posedge clk);
          cache_cmd(`RDN_L2_OP_INV_RANGE, 1'b1, line, line, status);
        end
      join
      lat_min = 2;
      lat_max = 24;
      if (l1_held.exists(line)) `TB_FAIL(("L1 installed a fill met by a forced invalidate"))
      cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);
    end

    // -------------------------------------------------------------------------
    // 12. register bus: fields, unknown offset and command while busy
    // -------------------------------------------------------------------------
    $display("phase 12 at cycle %0d", cycle);
    reg_write(`RDN_L2_REG_CTRL, 32'd0, reg_err);
    reg_read(`RDN_L2_REG_CTRL, status);
    if (status != 32'd0) `TB_FAIL(("CTRL reads %h", status))
    reg_write(`RDN_L2_REG_CTRL, 32'd1, reg_err);
    reg_write(`RDN_L2_REG_START, 32'h1234_5678, reg_err);
    reg_read(`RDN_L2_REG_START, status);
    if (status != 32'h1234_5678) `TB_FAIL(("START reads %h", status))
    reg_write(`RDN_L2_REG_END, 32'h0000_0000, reg_err);
    reg_read(`RDN_L2_REG_END, status);
    if (status != 32'd0) `TB_FAIL(("END reads %h", status))
    reg_read(`RDN_L2_REG_CMD, status);
    if (status[1:0] != `RDN_L2_OP_INV_ALL) `TB_FAIL(("CMD reads %h", status))
    reg_write(12'h0FC, 32'd0, reg_err);
    if (!reg_err) `TB_FAIL(("write to an unknown offset accepted"))
    reg_write(`RDN_L2_REG_START, {conflict_line(20, 20), 6'd0}, reg_err);
    reg_write(`RDN_L2_REG_END, {conflict_line(20, 20) + 26'd63, 6'd0}, reg_err);
    reg_write(`RDN_L2_REG_CMD, {30'd0, `RDN_L2_OP_LOCK_L2}, reg_err);
    if (reg_err) `TB_FAIL(("preload refused"))
    reg_write(`RDN_L2_REG_CMD, {30'd0, `RDN_L2_OP_INV_ALL}, reg_err);
    if (!reg_err) `TB_FAIL(("command accepted while busy"))
    do begin
      repeat (4) @(posedge clk);
      reg_read(`RDN_L2_REG_STATUS, status);
    end while (status[`RDN_L2_STATUS_BUSY]);
    for (int index = 0; index < 64; index += 9) begin
      reads_before_final = reads_of(conflict_line(20, 20) + 26'(index));
      fetch(conflict_line(20, 20) + 26'(index), `RDN_L1_REQ_DEMAND);
      if (reads_of(conflict_line(20, 20) + 26'(index)) != reads_before_final)
        `TB_FAIL(("preloaded line %h missed", conflict_line(20, 20) + 26'(index)))
    end
    cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);

    // -------------------------------------------------------------------------
    // 13. replacement order: only L1 hits, allocations and installs move it
    // -------------------------------------------------------------------------
    // Four lines fill the empty ways of set 300 in order, which leaves way 0
    // as the victim. A prefetch that hits way 1 must not change that. An L1
    // hit on way 2 after the next eviction makes way 1 the victim. Evictions
    // of the prefetches in set 301 are left out.
    $display("phase 13 at cycle %0d", cycle);
    begin
      bit [25:0] order_line[6];
      for (int index = 0; index < 6; index++) order_line[index] = {17'(200 + index), 9'd300};
      quiet_commands();
      for (int index = 0; index < 4; index++) fetch(order_line[index], `RDN_L1_REQ_DEMAND);
      fetch(order_line[1] - 26'd1, `RDN_L1_REQ_DEMAND);
      repeat (40) @(posedge clk);
      reads_before_final = reads_of(order_line[1]);
      quiet_commands();
      inv_line_seen.delete();
      fetch(order_line[4], `RDN_L1_REQ_DEMAND);
      quiet_commands();
      if (set_evictions(300) != order_line[0])
        `TB_FAIL(("first eviction after a prefetch hit: %h, expected %h", set_evictions(300),
                  order_line[0]))
      if (reads_of(order_line[1]) != reads_before_final)
        `TB_FAIL(("prefetch of a held line read AXI"))
      inv_line_seen.delete();
      fetch(order_line[2], `RDN_L1_REQ_DEMAND);
      fetch(order_line[5], `RDN_L1_REQ_DEMAND);
      quiet_commands();
      if (set_evictions(300) != order_line[1])
        `TB_FAIL(("eviction after an L1 hit: %h, expected %h", set_evictions(300), order_line[1]))
    end

    // -------------------------------------------------------------------------
    // 14. bus error on a prefetch: dropped unlogged, joined requesters read again
    // -------------------------------------------------------------------------
    $display("phase 14 at cycle %0d", cycle);
    begin
      bit [25:0] line;
      int reads_before;
      int bus_before;
      int bus_status_before;
      bit err;
      reg_write(`RDN_L2_REG_CTRL, 32'h1, err);
      quiet_commands();

      // nobody joins: the line is dropped and a later demand reads it again
      line = conflict_line(320, 90);
      reads_before = reads_of(line);
      bus_before = ev_bus;
      line_fail[line] = 1;
      fetch(line - 1, `RDN_L1_REQ_DEMAND);
      settle();
      if (reads_of(line) != reads_before + 1) `TB_FAIL(("prefetch of line %h not made", line))
      expect_status(line, `RDN_L1_REQ_DEMAND, `RDN_FILL_GOOD, "demand after a failed prefetch");
      if (reads_of(line) != reads_before + 2) `TB_FAIL(("line %h not read again", line))
      if (ev_bus != bus_before) `TB_FAIL(("failed prefetch logged"))

      // L1 joins the prefetch in flight: it gets the second read
      line = conflict_line(330, 90);
      slow_line = line;
      reads_before = reads_of(line);
      bus_status_before = status_count[`RDN_FILL_BUS_ERROR];
      line_fail[line] = 1;
      fetch(line - 1, `RDN_L1_REQ_DEMAND);
      expect_status(line, `RDN_L1_REQ_DEMAND, `RDN_FILL_GOOD, "demand joined to a failed prefetch");
      if (l1_last_latency < 300) `TB_FAIL(("line %h answered after %0d cycles, not joined", line, l1_last_latency))
      if (reads_of(line) != reads_before + 2) `TB_FAIL(("joined line %h read %0d times", line, reads_of(line) - reads_before))
      if (ev_bus != bus_before) `TB_FAIL(("failed prefetch logged"))

      // the second read fails too: its error reaches L1 and is logged once
      line = conflict_line(340, 90);
      slow_line = line;
      reads_before = reads_of(line);
      line_fail[line] = 2;
      fetch(line - 1, `RDN_L1_REQ_DEMAND);
      expect_status(line, `RDN_L1_REQ_DEMAND, `RDN_FILL_BUS_ERROR, "second read of a failed prefetch");
      if (reads_of(line) != reads_before + 2) `TB_FAIL(("joined line %h read %0d times", line, reads_of(line) - reads_before))
      settle();
      if (ev_bus != bus_before) `TB_FAIL(("demand bus error logged before a bundle took it"))
      report_fault(line);
      settle();
      if (ev_bus != bus_before + 1) `TB_FAIL(("%0d bus error events, expected 1", ev_bus - bus_before))
      else if (ev_bus_addr[$] != line) `TB_FAIL(("bus error logged for line %h, not %h", ev_bus_addr[$], line))
      expect_status(line, `RDN_L1_REQ_DEMAND, `RDN_FILL_GOOD, "demand after a failed demand");

      // the lock walker joins a prefetch in flight and still locks the line
      line = conflict_line(350, 90);
      slow_line = line;
      line_fail[line] = 1;
      fork
        fetch(line - 1, `RDN_L1_REQ_DEMAND);
        begin
          repeat (30) @(posedge clk);
          cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, line, line, status);
        end
      join
      if (status[`RDN_L2_STATUS_FAILED] || status[`RDN_L2_STATUS_REFUSED])
        `TB_FAIL(("lock joined to a failed prefetch: status %h", status))
      reads_before = reads_of(line);
      expect_status(line, `RDN_L1_REQ_DEMAND, `RDN_FILL_GOOD, "locked line after a failed prefetch");
      if (reads_of(line) != reads_before) `TB_FAIL(("locked line %h missed", line))
      if (ev_bus != bus_before + 1) `TB_FAIL(("failed prefetch logged"))
      if (status_count[`RDN_FILL_BUS_ERROR] != bus_status_before + 1)
        `TB_FAIL(("%0d bus error answers, expected 1", status_count[`RDN_FILL_BUS_ERROR] - bus_status_before))
      slow_line = 26'h3FF_FFFF;
      cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);
    end

    // -------------------------------------------------------------------------
    // 15. demand bus errors: logged when a bundle takes them, once
    // -------------------------------------------------------------------------
    $display("phase 15 at cycle %0d", cycle);
    begin
      bit [25:0] line;
      bit [25:0] other;
      int bus_before;
      bit err;
      bit collided;
      reg_write(`RDN_L2_REG_CTRL, 32'h0, err);
      quiet_commands();

      // a flushed path: answered, never logged, read again by the next demand
      line = conflict_line(360, 90);
      bus_before = ev_bus;
      line_fail[line] = 1;
      expect_status(line, `RDN_L1_REQ_DEMAND, `RDN_FILL_BUS_ERROR, "demand on a flushed path");
      settle();
      if (ev_bus != bus_before) `TB_FAIL(("bus error of an untaken demand logged"))
      expect_status(line, `RDN_L1_REQ_DEMAND, `RDN_FILL_GOOD, "demand after an untaken bus error");
      settle();
      if (ev_bus != bus_before) `TB_FAIL(("bus error of an untaken demand logged"))

      // taken demand and refetch answers are logged by the report, once
      for (int kind = 0; kind < 2; kind++) begin
        line = conflict_line(361 + kind, 90);
        bus_before = ev_bus;
        line_fail[line] = 1;
        expect_status(line, 2'(kind), `RDN_FILL_BUS_ERROR, "taken bus error");
        settle();
        if (ev_bus != bus_before) `TB_FAIL(("kind %0d bus error logged before the report", kind))
        report_fault(line);
        settle();
        if (ev_bus != bus_before + 1) `TB_FAIL(("kind %0d: %0d events, expected 1", kind, ev_bus - bus_before))
        else if (ev_bus_addr[$] != line) `TB_FAIL(("bus error logged for line %h, not %h", ev_bus_addr[$], line))
      end

      // an L1 lock preload is not on any path and is logged at completion
      line = conflict_line(363, 90);
      bus_before = ev_bus;
      line_fail[line] = 1;
      expect_status(line, `RDN_L1_REQ_LOCK, `RDN_FILL_BUS_ERROR, "failed L1 lock preload");
      settle();
      if (ev_bus != bus_before + 1) `TB_FAIL(("failed lock preload: %0d events, expected 1", ev_bus - bus_before))

      // L1 joins a walker fill that fails: one event, the report is dropped
      line = conflict_line(364, 90);
      slow_line = line;
      bus_before = ev_bus;
      line_fail[line] = 1;
      fork
        cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, line, line, status);
        begin
          repeat (60) @(posedge clk);
          expect_status(line, `RDN_L1_REQ_DEMAND, `RDN_FILL_BUS_ERROR, "demand joined to a failed walker fill");
        end
      join
      slow_line = 26'h3FF_FFFF;
      if (reads_of(line) != 1) `TB_FAIL(("line %h read %0d times, not joined", line, reads_of(line)))
      if (!status[`RDN_L2_STATUS_FAILED]) `TB_FAIL(("failed walker fill not reported in STATUS"))
      settle();
      if (ev_bus != bus_before + 1) `TB_FAIL(("failed walker fill: %0d events, expected 1", ev_bus - bus_before))
      report_fault(line);
      settle();
      if (ev_bus != bus_before + 1) `TB_FAIL(("shared bus error logged twice"))

      // a new demand reads the line again, and its own error is logged when taken
      line_fail[line] = 1;
      expect_status(line, `RDN_L1_REQ_DEMAND, `RDN_FILL_BUS_ERROR, "demand after a shared bus error");
      report_fault(line);
      settle();
      if (ev_bus != bus_before + 2) `TB_FAIL(("new read after a shared error: %0d events, expected 2", ev_bus - bus_before))

      // A report that meets a completion event waits a cycle and is not
      // lost. Delay -1 drives the report in the cycle of the completion
      // event, the others count from the last beat of the failed burst.
      collided = 1'b0;
      for (int delay = -1; delay < 12; delay++) begin
        other = conflict_line(365, 90);
        line_fail[other] = 1;
        expect_status(other, `RDN_L1_REQ_DEMAND, `RDN_FILL_BUS_ERROR, "demand to report");
        line = conflict_line(367 + delay, 90);
        line_fail[line] = 1;
        bus_before = ev_bus;
        fork
          cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, line, line, status);
          if (delay < 0) begin
            do @(negedge clk); while (dut.u_l2.u_events.cpl_log !== 1'b1);
            l1_fault_valid = 1'b1;
            l1_fault_line  = other;
            reports_sent++;
            @(negedge clk);
            l1_fault_valid = 1'b0;
          end else begin
            do @(posedge clk); while (!(rvalid && rready && rlast && (rresp != `RDN_AXI_RESP_OKAY)));
            repeat (delay) @(posedge clk);
            report_fault(other);
          end
          begin
            repeat (400) begin
              @(posedge clk);
              if (dut.u_l2.u_events.report_pend_reg) collided = 1'b1;
            end
          end
        join
        settle();
        if (ev_bus != bus_before + 2)
          `TB_FAIL(("delay %0d: %0d events, expected 2", delay, ev_bus - bus_before))
        else if (!(((ev_bus_addr[$] == line) && (ev_bus_addr[$-1] == other)) ||
                   ((ev_bus_addr[$] == other) && (ev_bus_addr[$-1] == line))))
          `TB_FAIL(("delay %0d: events for lines %h and %h", delay, ev_bus_addr[$-1], ev_bus_addr[$]))
      end
      if (!collided) `TB_FAIL(("no report met a completion event"))
      cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);
    end

    // -------------------------------------------------------------------------
    // 16. back-to-back accesses to one set: L1 demand and refetch, prefetches
    //     into the set, lock walker, invalidate by line and completions meet
    //     within a few cycles, and the three locked lines are never evicted
    // -------------------------------------------------------------------------
    $display("phase 16 at cycle %0d", cycle);
    begin
      int set;
      int reads_before[3];
      bit stop;
      set     = 130;
      lat_min = 2;
      lat_max = 6;
      reg_write(`RDN_L2_REG_CTRL, 32'h1, reg_err);
      for (int index = 0; index < 3; index++) begin
        cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, conflict_line(set, index), conflict_line(set, index),
                  status);
        if (status[`RDN_L2_STATUS_REFUSED]) `TB_FAIL(("back-to-back: lock %0d refused", index))
      end
      for (int index = 0; index < 3; index++) reads_before[index] = reads_of(conflict_line(set, index));
      stop = 1'b0;
      fork
        begin
          for (int count = 0; count < 300; count++) begin
            bit [25:0] line;
            line = chance(30) ? conflict_line(set - 1, rnd_range(3, 12)) :
                                conflict_line(set, rnd_range(3, 12));
            fetch(line, chance(20) ? `RDN_L1_REQ_REFETCH : `RDN_L1_REQ_DEMAND);
          end
          stop = 1'b1;
        end
        while (!stop) begin
          bit [25:0] line;
          line = conflict_line(set, rnd_range(3, 12));
          if (chance(50)) cache_cmd(`RDN_L2_OP_INV_RANGE, 1'b0, line, line, status);
          else cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, conflict_line(set, rnd_range(0, 2)),
                         conflict_line(set, rnd_range(0, 2)), status);
        end
      join
      for (int index = 0; index < 3; index++) begin
        fetch(conflict_line(set, index), `RDN_L1_REQ_DEMAND);
        if (reads_of(conflict_line(set, index)) != reads_before[index])
          `TB_FAIL(("back-to-back: locked line %h of set %0d evicted", conflict_line(set, index), set))
      end
      lat_min = 2;
      lat_max = 24;
      cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);
    end

    // -------------------------------------------------------------------------
    // 17. invalidate walk: its length, an L1 access and a prefetch fill during
    //     it, the first cycles after it, a locked line kept
    // -------------------------------------------------------------------------
    $display("phase 17 at cycle %0d", cycle);
    begin
      bit [25:0] plain;
      bit [25:0] locked;
      bit [25:0] pending;
      int        reads_plain;
      int        reads_locked;
      int        inv_all_before;
      longint    walk_end;
      longint    cpl_at;
      longint    l1_at;
      int        held;
      plain   = conflict_line(40, 3);
      locked  = conflict_line(450, 3);
      pending = conflict_line(260, 3);
      fetch(plain, `RDN_L1_REQ_DEMAND);
      cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, locked, locked, status);
      reads_plain    = reads_of(plain);
      reads_locked   = reads_of(locked);
      inv_all_before = cmd_count[`RDN_L1_CMD_INV_ALL];

      // the prefetch of the pending line is slow and ends in the walk
      slow_line = pending;
      lat_min   = 2;
      lat_max   = 2;
      fetch(pending - 1, `RDN_L1_REQ_DEMAND);
      fork
        cache_cmd(`RDN_L2_OP_INV_ALL, 1'b0, 0, 0, status);
        begin
          do @(negedge clk); while (!(dut.u_l2.u_lookup.c_valid_reg && dut.u_l2.u_lookup.c_inv_all_reg));
          held = 0;
          while (dut.u_l2.u_lookup.c_valid_reg && dut.u_l2.u_lookup.c_inv_all_reg) begin
            held++;
            @(negedge clk);
          end
          walk_end = cycle;
          if (held != 515) `TB_FAIL(("walk: command held in C for %0d cycles, not 515", held))
        end
        begin
          do @(negedge clk); while (!dut.u_l2.walk_busy);
          repeat (100) @(posedge clk);
          fetch(plain, `RDN_L1_REQ_DEMAND);
          if (l1_open_at > walk_end) `TB_FAIL(("walk: access not made during the walk"))
          if (reads_of(plain) != reads_plain + 1)
            `TB_FAIL(("walk: line %h not read again after the walk", plain))
        end
      join
      slow_line = '1;
      if (reads_of(pending) != 1) `TB_FAIL(("walk: pending line read %0d times", reads_of(pending)))
      fetch(pending, `RDN_L1_REQ_DEMAND);
      if (reads_of(pending) != 2) `TB_FAIL(("walk: a fill cancelled by the walk was installed"))
      fetch(locked, `RDN_L1_REQ_DEMAND);
      if (reads_of(locked) != reads_locked) `TB_FAIL(("walk: locked line %h dropped", locked))
      if (cmd_count[`RDN_L1_CMD_INV_ALL] != inv_all_before + 1)
        `TB_FAIL(("walk: %0d L1 invalidate-all commands", cmd_count[`RDN_L1_CMD_INV_ALL] - inv_all_before))

      // A completion that waited and an L1 request that waited: the
      // completion is granted in the cycle the command leaves C, the L1
      // request in the next, and both see every set walked.
      fetch(plain, `RDN_L1_REQ_DEMAND);
      reads_plain = reads_of(plain);
      pending     = conflict_line(262, 3);
      slow_line   = pending;
      fetch(pending - 1, `RDN_L1_REQ_DEMAND);
      cpl_at = 0;
      l1_at  = 0;
      fork
        cache_cmd(`RDN_L2_OP_INV_ALL, 1'b0, 0, 0, status);
        begin
          do @(negedge clk); while (!dut.u_l2.walk_busy);
          repeat (300) @(posedge clk);
          fetch(plain, `RDN_L1_REQ_DEMAND);
        end
        begin
          do @(negedge clk); while (!(dut.u_l2.u_lookup.c_valid_reg && dut.u_l2.u_lookup.c_inv_all_reg));
          while (dut.u_l2.u_lookup.c_valid_reg && dut.u_l2.u_lookup.c_inv_all_reg) begin
            if (dut.u_l2.c_go) walk_end = cycle;
            @(negedge clk);
          end
        end
        begin
          do @(negedge clk); while (!dut.u_l2.walk_busy);
          while ((cpl_at == 0) || (l1_at == 0)) begin
            @(negedge clk);
            if (dut.u_l2.u_lookup.grant_cpl && (cpl_at == 0)) cpl_at = cycle;
            if (dut.u_l2.u_lookup.grant_l1 && (l1_at == 0)) l1_at = cycle;
          end
        end
      join
      slow_line = '1;
      if ((cpl_at != walk_end) || (l1_at != walk_end + 1))
        `TB_FAIL(("walk: completion granted at %0d and L1 at %0d, walk left C at %0d", cpl_at,
                  l1_at, walk_end))
      if (reads_of(plain) != reads_plain + 1)
        `TB_FAIL(("walk: access right after the walk hit line %h", plain))
      if (reads_of(pending) != 1) `TB_FAIL(("walk: second pending line read %0d times", reads_of(pending)))
      fetch(pending, `RDN_L1_REQ_DEMAND);
      if (reads_of(pending) != 2) `TB_FAIL(("walk: second cancelled fill was installed"))
      lat_min = 2;
      lat_max = 24;
      cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);
    end

    // -------------------------------------------------------------------------
    // 18. line state errors: one bit corrected and written back, two bits
    //     lose the set with its lock, also when found by the walk
    // -------------------------------------------------------------------------
    $display("phase 18 at cycle %0d", cycle);
    begin
      bit [25:0] line;
      int tag_corr_before;
      int tag_uncorr_before;
      int lost_before;
      int reads_before;
      int inv_all_before;
      line = conflict_line(220, 1);
      fetch(line, `RDN_L1_REQ_DEMAND);
      tag_corr_before = ev_tag_corr;
      reads_before = reads_of(line);
      flip_state(220, rnd_range(0, 22));
      expect_status(line, `RDN_L1_REQ_REFETCH, `RDN_FILL_GOOD, "line state single-bit error");
      settle();
      if (ev_tag_corr != tag_corr_before + 1)
        `TB_FAIL(("line state single-bit error: %0d events", ev_tag_corr - tag_corr_before))
      expect_status(line, `RDN_L1_REQ_REFETCH, `RDN_FILL_GOOD, "line state written back");
      settle();
      if (ev_tag_corr != tag_corr_before + 1) `TB_FAIL(("line state single-bit error not written back"))
      if (reads_of(line) != reads_before) `TB_FAIL(("line state single-bit error: line read again"))

      // two bits: the set is lost with its lock, L1 invalidated, line read again
      line = conflict_line(221, 1);
      cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, line, line, status);
      tag_uncorr_before = ev_tag_uncorr;
      lost_before = ev_lock_lost;
      inv_all_before = cmd_count[`RDN_L1_CMD_INV_ALL];
      reads_before = reads_of(line);
      begin
        int bit_index;
        bit_index = rnd_range(0, 22);
        flip_state(221, bit_index);
        flip_state(221, (bit_index + 1 + rnd_range(0, 21)) % 23);
      end
      fetch(line, `RDN_L1_REQ_DEMAND);
      settle();
      if (ev_tag_uncorr != tag_uncorr_before + 1) `TB_FAIL(("line state double-bit error not reported"))
      if (ev_lock_lost != lost_before + 1) `TB_FAIL(("line state double-bit error: lock loss not reported"))
      if (cmd_count[`RDN_L1_CMD_INV_ALL] != inv_all_before + 1)
        `TB_FAIL(("line state double-bit error: L1 not invalidated"))
      if (reads_of(line) != reads_before + 1) `TB_FAIL(("line state double-bit error: line not read again"))

      // two bits and one bit found by the same walk
      line = conflict_line(222, 1);
      cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, line, line, status);
      cache_cmd(`RDN_L2_OP_LOCK_L2, 1'b0, conflict_line(223, 1), conflict_line(223, 1), status);
      tag_corr_before = ev_tag_corr;
      tag_uncorr_before = ev_tag_uncorr;
      lost_before = ev_lock_lost;
      flip_state(222, 3);
      flip_state(222, 17);
      flip_state(223, rnd_range(0, 22));
      cache_cmd(`RDN_L2_OP_INV_ALL, 1'b0, 0, 0, status);
      settle();
      if ((ev_tag_uncorr != tag_uncorr_before + 1) || (ev_lock_lost != lost_before + 1))
        `TB_FAIL(("walk: line state double-bit error reported %0d and %0d times",
                  ev_tag_uncorr - tag_uncorr_before, ev_lock_lost - lost_before))
      if (ev_tag_corr != tag_corr_before + 1) `TB_FAIL(("walk: line state single-bit error not reported"))
      reads_before = reads_of(line);
      fetch(line, `RDN_L1_REQ_DEMAND);
      if (reads_of(line) != reads_before + 1) `TB_FAIL(("walk: lost line %h still held", line))
      reads_before = reads_of(conflict_line(223, 1));
      fetch(conflict_line(223, 1), `RDN_L1_REQ_DEMAND);
      settle();
      if (reads_of(conflict_line(223, 1)) != reads_before) `TB_FAIL(("walk: corrected locked line dropped"))
      if (ev_tag_corr != tag_corr_before + 1) `TB_FAIL(("walk: corrected line state not written back"))
      cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);
    end

    dma_on = 1'b0;
    repeat (2000) @(posedge clk);
    if (dma_reads_done == 0) `TB_FAIL(("no DMA read finished"))
    if (dma_writes_done == 0) `TB_FAIL(("no DMA write finished"))
    foreach (dma_expect[at]) begin
      if (!store.exists(at) || (store[at] !== dma_expect[at]))
        `TB_FAIL(("DMA write at %h lost", at))
    end

    $display("responses %0d (good %0d, corrected %0d, poisoned %0d, bus error %0d), L2 reads %0d",
             l1_responses, status_count[0], status_count[1], status_count[2], status_count[3],
             l2_reads);
    $display("DMA reads %0d, writes %0d, cycles %0d", dma_reads_done, dma_writes_done, cycle);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
