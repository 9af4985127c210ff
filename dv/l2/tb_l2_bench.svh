// =============================================================================
// tb_l2_bench.svh : L2 bench with a timed AXI slave and one-set model
// =============================================================================

`define TB_FAIL(args) begin errors++; $error args; end

localparam int        AXI_LATENCY = 8;
localparam bit [19:0] WIN = {4'h0, `RDN_WIN_CACHE, 12'h000};

longint cycle;
int     errors;
int     seed;

// =============================================================================
// Clock, reset, watchdog
// =============================================================================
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

function automatic bit [25:0] line_of(int set, int tag);
  return {17'(tag), 9'(set)};
endfunction

// =============================================================================
// Design under test
// =============================================================================
logic         l1_req_valid = 1'b0;
logic         l1_req_ready;
logic [ 25:0] l1_req_addr = 26'd0;
logic [  1:0] l1_req_kind = 2'd0;
logic         l1_rsp_valid;
logic         l1_rsp_beat;
logic [255:0] l1_rsp_data;
logic [  1:0] l1_rsp_status;
logic         l1_cmd_valid;
logic         l1_cmd_ready;
logic [  2:0] l1_cmd_op;
logic         l1_cmd_force;
logic [ 25:0] l1_cmd_addr;
logic         l1_cmd_done;

logic         rb_req = 1'b0;
logic         rb_write = 1'b0;
logic [ 19:0] rb_addr = 20'd0;
logic [ 31:0] rb_wdata = 32'd0;
logic         rb_ack;
logic [ 31:0] rb_rdata;
logic         rb_err;

logic err_data_valid, err_data_uncorr, err_tag_valid, err_tag_uncorr;
logic err_bus_valid, err_bus_uncorr, err_lock_valid, err_lock_uncorr;
logic [7:0] err_data_synd, err_tag_synd, err_bus_synd, err_lock_synd;
logic [31:0] err_data_addr, err_tag_addr, err_bus_addr, err_lock_addr;

logic         dma_ar_ready, dma_r_valid, dma_r_last, dma_aw_ready, dma_w_ready, dma_b_valid;
logic [  1:0] dma_r_id, dma_r_resp, dma_b_id, dma_b_resp;
logic [127:0] dma_r_data;

logic [  3:0] awid;
logic [ 31:0] awaddr;
logic [  7:0] awlen;
logic [  2:0] awsize;
logic [  1:0] awburst;
logic         awlock;
logic [  3:0] awcache;
logic [  2:0] awprot;
logic         awvalid;
logic [127:0] wdata;
logic [ 15:0] wstrb;
logic         wlast;
logic         wvalid;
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
logic         arready = 1'b0;
logic [  3:0] rid = 4'd0;
logic [127:0] rdata = 128'd0;
logic [  1:0] rresp = 2'd0;
logic         rlast = 1'b0;
logic         rvalid = 1'b0;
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
    .l1_fault_valid (1'b0),
    .l1_fault_line  (26'd0),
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
    .rb_wstrb       (4'hF),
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
    .dma_ar_valid   (1'b0),
    .dma_ar_ready   (dma_ar_ready),
    .dma_ar_id      (2'd0),
    .dma_ar_addr    (32'd0),
    .dma_ar_len     (8'd0),
    .dma_r_valid    (dma_r_valid),
    .dma_r_ready    (1'b1),
    .dma_r_id       (dma_r_id),
    .dma_r_data     (dma_r_data),
    .dma_r_resp     (dma_r_resp),
    .dma_r_last     (dma_r_last),
    .dma_aw_valid   (1'b0),
    .dma_aw_ready   (dma_aw_ready),
    .dma_aw_id      (2'd0),
    .dma_aw_addr    (32'd0),
    .dma_aw_len     (8'd0),
    .dma_w_valid    (1'b0),
    .dma_w_ready    (dma_w_ready),
    .dma_w_data     (128'd0),
    .dma_w_strb     (16'd0),
    .dma_w_last     (1'b0),
    .dma_b_valid    (dma_b_valid),
    .dma_b_ready    (1'b1),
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
    .m_axi_awready  (1'b1),
    .m_axi_wdata    (wdata),
    .m_axi_wstrb    (wstrb),
    .m_axi_wlast    (wlast),
    .m_axi_wvalid   (wvalid),
    .m_axi_wready   (1'b1),
    .m_axi_bid      (4'd0),
    .m_axi_bresp    (2'd0),
    .m_axi_bvalid   (1'b0),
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

// =============================================================================
// AXI slave
// =============================================================================
// Each burst starts AXI_LATENCY cycles after its address, one beat a cycle.
// A held line sends its first three beats and keeps the last one until the
// test releases it for a chosen cycle, so two fills can end one cycle apart.
typedef struct {
  bit [3:0]  id;
  bit [25:0] line;
  longint    ready_at;
  int        beat;
} burst_t;

burst_t    burst_q      [$];
int        line_reads   [bit [25:0]];
longint    line_ar_at   [bit [25:0]];
longint    line_last_at [bit [25:0]];
bit        line_hold    [bit [25:0]];
longint    line_release [bit [25:0]];
bit [25:0] last_order   [$];
bit        r_pending;
bit [25:0] r_line;

function automatic int reads_of(bit [25:0] line);
  return line_reads.exists(line) ? line_reads[line] : 0;
endfunction

always @(negedge clk) arready <= rst_n;

always @(posedge clk) begin
  if (!rst_n) begin
    burst_q.delete();
    r_pending = 1'b0;
  end else begin
    if (rvalid && rready) begin
      for (int index = 0; index < burst_q.size(); index++) begin
        if (burst_q[index].line == r_line) begin
          burst_q[index].beat++;
          if (rlast) begin
            line_last_at[r_line] = cycle;
            last_order.push_back(r_line);
            line_hold.delete(r_line);
            line_release.delete(r_line);
            burst_q.delete(index);
          end
          break;
        end
      end
      r_pending = 1'b0;
    end
    if (arvalid && arready) begin
      burst_t burst;
      burst.id       = arid;
      burst.line     = araddr[31:6];
      burst.ready_at = cycle + AXI_LATENCY;
      burst.beat     = 0;
      if (arid[2]) `TB_FAIL(("DMA read issued with DMA idle"))
      if (arlen != 8'd3) `TB_FAIL(("line read of %0d beats", arlen + 1))
      line_reads[burst.line] = reads_of(burst.line) + 1;
      line_ar_at[burst.line] = cycle;
      burst_q.push_back(burst);
    end
  end
end

// at a negedge, `cycle` already holds the number of the next posedge
function automatic bit beat_free(int index);
  bit [25:0] line;
  line = burst_q[index].line;
  if (burst_q[index].ready_at > cycle) return 1'b0;
  if ((burst_q[index].beat < 3) || !line_hold.exists(line)) return 1'b1;
  return line_release.exists(line) && (line_release[line] <= cycle);
endfunction

always @(negedge clk) begin
  if (!rst_n) begin
    rvalid <= 1'b0;
  end else if (!r_pending) begin
    int pick;
    pick = -1;
    // a released last beat goes first, so its cycle is kept
    for (int index = 0; index < burst_q.size(); index++)
    if ((pick < 0) && (burst_q[index].beat == 3) && line_hold.exists(burst_q[index].line) &&
        beat_free(index))
      pick = index;
    for (int index = 0; index < burst_q.size(); index++)
    if ((pick < 0) && beat_free(index)) pick = index;
    rvalid <= 1'b0;
    if (pick >= 0) begin
      bit [31:0] at;
      at = {burst_q[pick].line, 6'd0} + 32'(burst_q[pick].beat * 16);
      rvalid <= 1'b1;
      rid    <= burst_q[pick].id;
      rdata  <= mem_beat(at);
      rresp  <= `RDN_AXI_RESP_OKAY;
      rlast  <= (burst_q[pick].beat == 3);
      r_line = burst_q[pick].line;
      r_pending = 1'b1;
    end
  end
end

function automatic bit axi_idle();
  return (burst_q.size() == 0) && !rvalid;
endfunction

// =============================================================================
// L1 model
// =============================================================================
// One request outstanding, beats checked against memory, commands taken at
// once and done in the next cycle.
bit        l1_open;
bit [25:0] l1_open_line;
longint    l1_accept_at;
longint    l1_beat0_at;
bit [1:0]  l1_last_status;
int        l1_responses;
bit        l1_beat0_seen;
bit        l1_port_busy;

typedef struct {
  bit [2:0]  op;
  bit        force_bit;
  bit [25:0] line;
  longint    at;
} l1_cmd_t;

l1_cmd_t   cmd_log[$];

always @(posedge clk) begin
  if (!rst_n) begin
    l1_open = 1'b0;
    l1_beat0_seen = 1'b0;
  end else if (l1_rsp_valid) begin
    if (!l1_open) begin
      `TB_FAIL(("L1 response beat with no request open"))
    end else begin
      if (!l1_rsp_beat) begin
        if (l1_beat0_seen) `TB_FAIL(("two first beats for line %h", l1_open_line))
        l1_beat0_seen = 1'b1;
        l1_beat0_at = cycle;
      end else if (!l1_beat0_seen) begin
        `TB_FAIL(("second beat without the first for line %h", l1_open_line))
      end
      if ((l1_rsp_status != `RDN_FILL_GOOD) ||
          (l1_rsp_data !== line_half(l1_open_line, l1_rsp_beat)))
        `TB_FAIL(("line %h beat %0d: status %0d or wrong data", l1_open_line, l1_rsp_beat,
                  l1_rsp_status))
      if (l1_rsp_beat) begin
        l1_last_status = l1_rsp_status;
        l1_responses++;
        l1_open = 1'b0;
        l1_beat0_seen = 1'b0;
      end
    end
  end
end

bit        cmd_taken;
bit        lock_due;
bit [25:0] lock_due_line;
bit        lock_done;

always @(negedge clk) begin
  l1_cmd_ready <= rst_n && !lock_due;
  l1_cmd_done  <= rst_n && ((cmd_taken && !lock_due) || lock_done);
  cmd_taken = 1'b0;
  lock_done = 1'b0;
end

// a lock command is served by a lock request of L1's own, and done when
// its answer has arrived
initial begin
  lock_due = 1'b0;
  forever begin
    @(posedge clk);
    if (lock_due && rst_n) begin
      longint taken;
      l1_request_at(lock_due_line, `RDN_L1_REQ_LOCK, 0, taken);
      wait_response();
      lock_done = 1'b1;
      lock_due  = 1'b0;
    end
  end
end

always @(posedge clk) begin
  if (rst_n && l1_cmd_valid && l1_cmd_ready) begin
    l1_cmd_t entry;
    cmd_taken = 1'b1;
    entry.op = l1_cmd_op;
    entry.force_bit = l1_cmd_force;
    entry.line = l1_cmd_addr;
    entry.at = cycle;
    cmd_log.push_back(entry);
    if (l1_cmd_op == `RDN_L1_CMD_LOCK_LINE) begin
      lock_due      = 1'b1;
      lock_due_line = l1_cmd_addr;
    end
  end
end

// a request driven for the posedge of cycle `at` at the earliest, and the
// cycle it was taken
task automatic l1_request_at(bit [25:0] line, bit [1:0] kind, longint at, output longint taken);
  @(negedge clk);
  while (l1_open || l1_port_busy || (cycle < at)) @(negedge clk);
  l1_port_busy = 1'b1;
  l1_req_valid = 1'b1;
  l1_req_addr  = line;
  l1_req_kind  = kind;
  forever begin
    @(posedge clk);
    if (l1_req_ready) break;
  end
  taken        = cycle;
  l1_open      = 1'b1;
  l1_open_line = line;
  l1_accept_at = cycle;
  @(negedge clk);
  l1_req_valid = 1'b0;
  l1_port_busy = 1'b0;
endtask

task automatic wait_response(int limit = 4000);
  longint start;
  start = cycle;
  while (l1_open && (cycle - start < limit)) @(posedge clk);
  if (l1_open) begin
    `TB_FAIL(("no response for line %h", l1_open_line))
    l1_open = 1'b0;
  end
  @(negedge clk);
endtask

task automatic fetch(bit [25:0] line);
  longint taken;
  l1_request_at(line, `RDN_L1_REQ_DEMAND, 0, taken);
  wait_response();
endtask

// =============================================================================
// Register bus
// =============================================================================
task automatic reg_write(bit [11:0] offset, bit [31:0] data, output bit err);
  @(negedge clk);
  rb_req   = 1'b1;
  rb_write = 1'b1;
  rb_addr  = WIN | 20'(offset);
  rb_wdata = data;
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

task automatic set_prefetch(bit on);
  bit err;
  reg_write(`RDN_L2_REG_CTRL, {31'd0, on}, err);
endtask

// START and END first, then the CMD write is put on the bus so that its
// request is seen at the posedge of cycle `at`
task automatic cmd_start_at(bit [1:0] op, bit force_bit, bit [25:0] first, bit [25:0] last,
                            longint at, output longint started);
  bit err;
  reg_write(`RDN_L2_REG_START, {first, 6'd0}, err);
  reg_write(`RDN_L2_REG_END, {last, 6'h3F}, err);
  @(negedge clk);
  while (cycle < at) @(negedge clk);
  rb_req   = 1'b1;
  rb_write = 1'b1;
  rb_addr  = WIN | 20'(`RDN_L2_REG_CMD);
  rb_wdata = {27'd0, force_bit, 2'd0, op};
  @(posedge clk);
  started = cycle;
  while (!rb_ack) @(posedge clk);
  err = rb_err;
  @(negedge clk);
  rb_req = 1'b0;
  if (err) `TB_FAIL(("command %0d refused by the register bus", op))
endtask

task automatic wait_idle(output bit [31:0] status);
  longint start;
  start = cycle;
  do begin
    repeat (2) @(posedge clk);
    reg_read(`RDN_L2_REG_STATUS, status);
  end while (status[`RDN_L2_STATUS_BUSY] && (cycle - start < 20000));
  if (status[`RDN_L2_STATUS_BUSY]) `TB_FAIL(("command still busy after 20000 cycles"))
endtask

task automatic cache_cmd(bit [1:0] op, bit force_bit, bit [25:0] first, bit [25:0] last,
                         output bit [31:0] status);
  longint started;
  cmd_start_at(op, force_bit, first, last, 0, started);
  wait_idle(status);
endtask

// everything answered, every burst returned, no command open
task automatic quiesce();
  int quiet;
  quiet = 0;
  while (quiet < 12) begin
    @(posedge clk);
    if (l1_open || !axi_idle() || l1_cmd_valid || l1_cmd_done) quiet = 0;
    else quiet++;
  end
endtask

// =============================================================================
// Error events
// =============================================================================
int ev_lock_lost;
int ev_lock_refused;
int ev_other;

always @(posedge clk) begin
  if (rst_n) begin
    if (err_lock_valid) begin
      if (err_lock_synd == 8'h01) ev_lock_lost++;
      else ev_lock_refused++;
    end
    if (err_data_valid || err_tag_valid || err_bus_valid) ev_other++;
  end
end

// =============================================================================
// Calibration
// =============================================================================
// Each source is timed alone on a quiet set against the demand, which
// enters stage A in the cycle it is taken. A source enters stage A `lead`
// cycles after its trigger.
int hit_beat0;
int lead_p;
int lead_w;
int lead_i;
int lead_f;
int miss_ar;
int evict_cmd;

function automatic longint cmd_time(bit [2:0] op, bit [25:0] line, longint after);
  foreach (cmd_log[index])
  if ((cmd_log[index].op == op) && (cmd_log[index].line == line) && (cmd_log[index].at >= after))
    return cmd_log[index].at;
  return -1;
endfunction

task automatic calibrate();
  bit     [31:0] status;
  bit     [25:0] line;
  longint        taken;
  longint        started;

  cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);
  set_prefetch(1'b0);

  // demand miss: address and completion; demand hit: first beat
  line = line_of(480, 1);
  l1_request_at(line, `RDN_L1_REQ_DEMAND, 0, taken);
  wait_response();
  miss_ar = int'(line_ar_at[line] - taken);
  lead_f  = int'(l1_beat0_at - line_last_at[line]);
  l1_request_at(line, `RDN_L1_REQ_DEMAND, 0, taken);
  wait_response();
  hit_beat0 = int'(l1_beat0_at - taken);
  lead_f    = lead_f - hit_beat0;

  // prefetch armed by a demand hit in the set before
  set_prefetch(1'b1);
  l1_request_at(line_of(480, 1), `RDN_L1_REQ_DEMAND, 0, taken);
  wait_response();
  quiesce();
  if (!line_ar_at.exists(line_of(481, 1))) begin
    `TB_FAIL(("calibration: no prefetch of the next line"))
    lead_p = 1;
  end else begin
    lead_p = int'(line_ar_at[line_of(481, 1)] - taken) - miss_ar;
  end
  set_prefetch(1'b0);

  // walker miss
  line = line_of(482, 1);
  cmd_start_at(`RDN_L2_OP_LOCK_L2, 1'b0, line, line, 0, started);
  wait_idle(status);
  lead_w = int'(line_ar_at[line] - started) - miss_ar;

  // a miss that evicts, against an invalidate that hits
  for (int tag = 1; tag <= 4; tag++) fetch(line_of(483, tag));
  quiesce();
  l1_request_at(line_of(483, 5), `RDN_L1_REQ_DEMAND, 0, taken);
  wait_response();
  evict_cmd = int'(cmd_time(`RDN_L1_CMD_INV_LINE, line_of(483, 1), taken) - taken);
  cmd_start_at(`RDN_L2_OP_INV_RANGE, 1'b0, line_of(483, 2), line_of(483, 2), 0, started);
  wait_idle(status);
  lead_i = int'(cmd_time(`RDN_L1_CMD_INV_LINE, line_of(483, 2), started) - started) - evict_cmd;

  cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);
  quiesce();
  $display("calibration: hit beat 0 at %0d, miss address at %0d, eviction command at %0d",
           hit_beat0, miss_ar, evict_cmd);
  $display("calibration: stage A after trigger: prefetch %0d, walker %0d, invalidate %0d, completion %0d",
           lead_p, lead_w, lead_i, lead_f);
  if (hit_beat0 != 5) `TB_FAIL(("hit returns beat 0 %0d cycles after the request", hit_beat0))
endtask

// =============================================================================
// Reference model of one set
// =============================================================================
// Ways, tree and the fills in flight of one set, from the rules of the L2
// Instruction Cache document (Normal operation, Replacement order, Line
// states, Collisions and order).
typedef struct {
  bit        valid;
  bit        lock;
  bit        pin;
  bit        reserved;
  bit [25:0] line;
} way_t;

typedef struct {
  bit        busy;
  bit [25:0] line;
  int        way;
  bit        lock_req;
  bit        cancel;
  bit        l1_waits;
} fill_t;

way_t      m_way      [4];
bit  [2:0] m_plru;
fill_t     m_fill     [4];
int        m_reads    [bit [25:0]];
bit [25:0] m_evict    [$];

function automatic void model_clear(bit [2:0] plru);
  for (int way = 0; way < 4; way++) begin
    m_way[way] = '{default: 0};
    m_fill[way] = '{default: 0};
  end
  m_plru = plru;
  m_reads.delete();
  m_evict.delete();
endfunction

function automatic void model_touch(int way);
  m_plru[0] = (way < 2);
  if (way < 2) m_plru[1] = (way == 0);
  else m_plru[2] = (way == 2);
endfunction

function automatic bit replaceable(int way);
  return !m_way[way].lock && !m_way[way].pin && !m_way[way].reserved;
endfunction

function automatic int model_victim();
  bit pair0;
  bit pair1;
  for (int way = 0; way < 4; way++) if (!m_way[way].valid && replaceable(way)) return way;
  pair0 = replaceable(0) || replaceable(1);
  pair1 = replaceable(2) || replaceable(3);
  if (!pair0 && !pair1) return -1;
  if (!pair1 || (pair0 && !m_plru[0])) begin
    if (!replaceable(1)) return 0;
    if (!replaceable(0)) return 1;
    return m_plru[1] ? 1 : 0;
  end
  if (!replaceable(3)) return 2;
  if (!replaceable(2)) return 3;
  return m_plru[2] ? 3 : 2;
endfunction

function automatic int model_find(bit [25:0] line);
  for (int way = 0; way < 4; way++) if (m_way[way].valid && (m_way[way].line == line)) return way;
  return -1;
endfunction

function automatic int model_fill_of(bit [25:0] line);
  for (int index = 0; index < 4; index++)
  if (m_fill[index].busy && (m_fill[index].line == line) && !m_fill[index].cancel) return index;
  return -1;
endfunction

function automatic int model_owners();
  int count;
  count = 0;
  for (int way = 0; way < 4; way++) if (m_way[way].lock || m_way[way].pin) count++;
  for (int index = 0; index < 4; index++) if (m_fill[index].busy && m_fill[index].lock_req) count++;
  return count;
endfunction

// a miss: victim reserved and touched, an evicted line told to L1
function automatic int model_allocate(bit [25:0] line, bit lock_req, bit l1_waits);
  int way;
  int index;
  way = model_victim();
  if (way < 0) return -1;
  for (index = 0; index < 4; index++) if (!m_fill[index].busy) break;
  if (m_way[way].valid) m_evict.push_back(m_way[way].line);
  m_way[way].valid = 1'b0;
  m_way[way].reserved = 1'b1;
  m_way[way].line = line;
  m_fill[index] = '{busy: 1, line: line, way: way, lock_req: lock_req, cancel: 0,
                    l1_waits: l1_waits};
  m_reads[line] = (m_reads.exists(line) ? m_reads[line] : 0) + 1;
  model_touch(way);
  return index;
endfunction

function automatic void model_demand(bit [25:0] line);
  int way;
  int index;
  way = model_find(line);
  if (way >= 0) begin
    model_touch(way);
    return;
  end
  index = model_fill_of(line);
  if (index >= 0) begin
    m_fill[index].l1_waits = 1'b1;
    return;
  end
  void'(model_allocate(line, 1'b0, 1'b1));
endfunction

function automatic void model_prefetch(bit [25:0] line);
  if ((model_find(line) >= 0) || (model_fill_of(line) >= 0)) return;
  void'(model_allocate(line, 1'b0, 1'b0));
endfunction

function automatic void model_lock(bit [25:0] line);
  int way;
  int index;
  way = model_find(line);
  if (way >= 0) begin
    if (!m_way[way].lock && (model_owners() < 3)) m_way[way].lock = 1'b1;
    return;
  end
  index = model_fill_of(line);
  if (index >= 0) begin
    if (!m_fill[index].lock_req && (model_owners() < 3)) m_fill[index].lock_req = 1'b1;
    return;
  end
  if (model_owners() < 3) void'(model_allocate(line, 1'b1, 1'b0));
endfunction

function automatic void model_invalidate(bit [25:0] line, bit force_bit);
  int way;
  int index;
  way = model_find(line);
  if ((way >= 0) && (force_bit || (!m_way[way].lock && !m_way[way].pin))) begin
    m_way[way].valid = 1'b0;
    m_way[way].lock  = 1'b0;
    m_way[way].pin   = 1'b0;
  end
  index = model_fill_of(line);
  if (index >= 0) m_fill[index].cancel = 1'b1;
endfunction

function automatic void model_invalidate_all(bit force_bit);
  for (int way = 0; way < 4; way++) begin
    if (m_way[way].valid && (force_bit || (!m_way[way].lock && !m_way[way].pin))) begin
      m_way[way].valid = 1'b0;
      m_way[way].lock  = 1'b0;
      m_way[way].pin   = 1'b0;
    end
  end
  for (int index = 0; index < 4; index++) if (m_fill[index].busy) m_fill[index].cancel = 1'b1;
endfunction

// the completion of the fill of `line`
function automatic void model_complete(bit [25:0] line);
  for (int index = 0; index < 4; index++) begin
    if (m_fill[index].busy && (m_fill[index].line == line)) begin
      int way;
      way = m_fill[index].way;
      m_way[way].reserved = 1'b0;
      if (!m_fill[index].cancel) begin
        m_way[way].valid = 1'b1;
        m_way[way].line  = line;
        if (m_fill[index].lock_req) m_way[way].lock = 1'b1;
        model_touch(way);
      end
      m_fill[index].busy = 1'b0;
      return;
    end
  end
endfunction

function automatic string model_text();
  string text;
  text = $sformatf("tree %b", m_plru);
  for (int way = 0; way < 4; way++)
  text = {text, $sformatf(" | w%0d %s%s%s %h", way, m_way[way].valid ? "V" : "-",
                          m_way[way].lock ? "L" : "-", m_way[way].pin ? "P" : "-",
                          m_way[way].line)};
  return text;
endfunction
