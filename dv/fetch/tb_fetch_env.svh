// =============================================================================
// tb_fetch_env.svh : fetch testbench models, walker and tests
// =============================================================================

localparam WATCHDOG_CYCLES = 400000;
localparam PHASE_CYCLES = 60000;
localparam L2_HIT_LATENCY = 6;
localparam REPAIR_LIMIT = 40;
localparam MISPREDICT_FETCH_CYCLES = 3;
localparam LOOP_W = `RDN_LOOP_ST_W;

// control kinds of the program table
localparam KIND_PLAIN = 0;
localparam KIND_BRANCH = 1;
localparam KIND_LOOP = 2;
localparam KIND_END = 3;

localparam POLICY_COUNT = 0;
localparam POLICY_PATTERN = 1;

// ===========================================================================
// Clock, reset, bookkeeping
// ===========================================================================
reg     clk = 1'b0;
reg     rst_n = 1'b0;
integer seed = 1;
integer errors = 0;
integer cycle = 0;

always #5 clk = !clk;

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > WATCHDOG_CYCLES) begin
    $error("watchdog expired at cycle %0d", cycle);
    $finish;
  end
end

task automatic fail(input string message);
  begin
    errors = errors + 1;
    $error("cycle %0d: %s", cycle, message);
    if (errors > 20) $finish;
  end
endtask

// ===========================================================================
// Design under test
// ===========================================================================
reg               core_run = 1'b0;
reg               core_soft_reset = 1'b0;
reg  [      31:0] core_boot_addr = 32'd0;

wire              fd_valid;
reg               fd_ready = 1'b0;
wire [      31:0] fd_pc;
wire [     127:0] fd_syl;
wire [       2:0] fd_count;
wire              fd_nostop;
wire [       1:0] fd_fault;
wire [      31:0] fd_next_pc;
wire              fd_pred_taken;
wire [LOOP_W-1:0] fd_loop_state;

reg               ex_redirect_valid = 1'b0;
reg  [      31:0] ex_redirect_pc = 32'd0;
reg               ex_redirect_seq = 1'b0;
reg  [LOOP_W-1:0] ex_redirect_loop = {LOOP_W{1'b0}};
reg               wb_redirect_valid = 1'b0;
reg  [      31:0] wb_redirect_pc = 32'd0;
reg  [LOOP_W-1:0] arch_loop_state = {LOOP_W{1'b0}};
reg               wb_bus_fault = 1'b0;
wire              l1_fault_valid;
wire [      25:0] l1_fault_line;

reg               btb_upd_valid = 1'b0;
reg  [      31:0] btb_upd_pc = 32'd0;
reg  [      31:0] btb_upd_target = 32'd0;
reg               btb_upd_taken = 1'b0;

wire              l1_req_valid;
reg               l1_req_ready = 1'b0;
wire [      25:0] l1_req_addr;
wire [       1:0] l1_req_kind;
reg               l1_rsp_valid = 1'b0;
reg               l1_rsp_beat = 1'b0;
reg  [     255:0] l1_rsp_data = 256'd0;
reg  [       1:0] l1_rsp_status = 2'd0;
reg               l1_cmd_valid = 1'b0;
wire              l1_cmd_ready;
reg  [       2:0] l1_cmd_op = 3'd0;
reg               l1_cmd_force = 1'b0;
reg  [      25:0] l1_cmd_addr = 26'd0;
wire              l1_cmd_done;

wire [       1:0] err_valid;
wire [       1:0] err_uncorr;
wire [      15:0] err_synd;
wire [      63:0] err_addr;

rdn_fetch dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .core_run         (core_run),
    .core_soft_reset  (core_soft_reset),
    .core_boot_addr   (core_boot_addr),
    .fd_valid         (fd_valid),
    .fd_ready         (fd_ready),
    .fd_pc            (fd_pc),
    .fd_syl           (fd_syl),
    .fd_count         (fd_count),
    .fd_nostop        (fd_nostop),
    .fd_fault         (fd_fault),
    .fd_next_pc       (fd_next_pc),
    .fd_pred_taken    (fd_pred_taken),
    .fd_loop_state    (fd_loop_state),
    .ex_redirect_valid(ex_redirect_valid),
    .ex_redirect_pc   (ex_redirect_pc),
    .ex_redirect_seq  (ex_redirect_seq),
    .ex_redirect_loop (ex_redirect_loop),
    .wb_redirect_valid(wb_redirect_valid),
    .wb_redirect_pc   (wb_redirect_pc),
    .arch_loop_state  (arch_loop_state),
    .wb_bus_fault     (wb_bus_fault),
    .btb_upd_valid    (btb_upd_valid),
    .btb_upd_pc       (btb_upd_pc),
    .btb_upd_target   (btb_upd_target),
    .btb_upd_taken    (btb_upd_taken),
    .l1_req_valid     (l1_req_valid),
    .l1_req_ready     (l1_req_ready),
    .l1_req_addr      (l1_req_addr),
    .l1_req_kind      (l1_req_kind),
    .l1_rsp_valid     (l1_rsp_valid),
    .l1_rsp_beat      (l1_rsp_beat),
    .l1_rsp_data      (l1_rsp_data),
    .l1_rsp_status    (l1_rsp_status),
    .l1_cmd_valid     (l1_cmd_valid),
    .l1_cmd_ready     (l1_cmd_ready),
    .l1_cmd_op        (l1_cmd_op),
    .l1_cmd_force     (l1_cmd_force),
    .l1_cmd_addr      (l1_cmd_addr),
    .l1_cmd_done      (l1_cmd_done),
    .l1_fault_valid   (l1_fault_valid),
    .l1_fault_line    (l1_fault_line),
    .err_valid        (err_valid),
    .err_uncorr       (err_uncorr),
    .err_synd         (err_synd),
    .err_addr         (err_addr)
);

// ===========================================================================
// Instruction memory
// ===========================================================================
bit [31:0] imem[int unsigned];

// Words never written read as one-syllable bundles, so prefetch past the
// program sees well-formed code.
function automatic bit [31:0] mem_word(input int unsigned word);
  if (imem.exists(word)) return imem[word];
  return 32'h8000_0000 | ((word * 32'h9E37_79B1) & 32'h7FFF_FFFF);
endfunction

// ===========================================================================
// Program builder
// ===========================================================================
int unsigned build_word;

int          ctl_kind     [int unsigned];
int unsigned ctl_target   [int unsigned];
int          ctl_policy   [int unsigned];
int          ctl_param    [int unsigned];
int          ctl_loop_n   [int unsigned];
int unsigned ctl_loop_cnt [int unsigned];
int unsigned ctl_loop_end [int unsigned];
bit          ctl_loop_fit [int unsigned];
bit          ctl_loop_long[int unsigned];
bit          ctl_btb_zero [int unsigned];
int          flush_pos    [int unsigned];
int          body_pos     [int unsigned];
int unsigned body_loop    [int unsigned];

function automatic int unsigned put_bundle(input int size, input bit nostop = 0);
  int unsigned pc;
  bit [31:0] word;
  pc = build_word * 4;
  for (int i = 0; i < size; i++) begin
    word = $urandom() & 32'h7FFF_FFFF;
    if ((i == size - 1) && !nostop) word[31] = 1'b1;
    imem[build_word+i] = word;
  end
  build_word = build_word + size;
  return pc;
endfunction

function automatic int random_size();
  int r;
  r = $urandom_range(0, 99);
  if (r < 30) return 1;
  if (r < 55) return 2;
  if (r < 78) return 3;
  return 4;
endfunction

function automatic void emit_plain(input int bundles);
  int unsigned pc;
  for (int i = 0; i < bundles; i++) begin
    if ($urandom_range(0, 99) < 2) pc = put_bundle(4, 1);
    else pc = put_bundle(random_size());
  end
endfunction

function automatic void pad_to(input int offset, input int modulus);
  int unsigned pc;
  while ((build_word % modulus) != offset) pc = put_bundle(1);
endfunction

function automatic int unsigned emit_branch(input int size, input int policy, input int param);
  int unsigned pc;
  pc             = put_bundle(size);
  ctl_kind[pc]   = KIND_BRANCH;
  ctl_policy[pc] = policy;
  ctl_param[pc]  = param;
  ctl_target[pc] = 0;
  return pc;
endfunction

function automatic int unsigned emit_loop(input int size, input int n, input int unsigned count);
  int unsigned pc;
  pc               = put_bundle(size);
  ctl_kind[pc]     = KIND_LOOP;
  ctl_loop_n[pc]   = n;
  ctl_loop_cnt[pc] = count;
  ctl_loop_end[pc] = 0;
  ctl_loop_fit[pc] = 0;
  return pc;
endfunction

function automatic void emit_end();
  int unsigned pc;
  pc = put_bundle(1);
  ctl_kind[pc] = KIND_END;
endfunction

function automatic void clear_program();
  ctl_kind.delete();
  ctl_target.delete();
  ctl_policy.delete();
  ctl_param.delete();
  ctl_loop_n.delete();
  ctl_loop_cnt.delete();
  ctl_loop_end.delete();
  ctl_loop_fit.delete();
  ctl_loop_long.delete();
  ctl_btb_zero.delete();
  flush_pos.delete();
  body_pos.delete();
  body_loop.delete();
endfunction

// forward branch over the next few bundles, taken by a bit pattern
function automatic void emit_if_skip(input int skipped);
  int unsigned pc;
  pc = emit_branch(random_size(), POLICY_PATTERN, $urandom());
  emit_plain(skipped);
  ctl_target[pc] = build_word * 4;
endfunction

// loop block; loop 1 may hold a loop 0
function automatic void emit_loop_block(input int n, input int depth);
  int unsigned pc;
  pc = emit_loop(random_size(), n, $urandom_range(0, 99) < 8 ? 0 : $urandom_range(1, 5));
  emit_plain($urandom_range(1, 5));
  if ($urandom_range(0, 99) < 30) begin
    emit_if_skip($urandom_range(1, 2));
    emit_plain(1);
  end
  if ((n == 1) && (depth == 0) && ($urandom_range(0, 99) < 60)) begin
    emit_loop_block(0, 1);
    emit_plain($urandom_range(1, 2));
  end
  ctl_loop_end[pc] = build_word * 4;
endfunction

// backward branch loop
function automatic void emit_branch_loop();
  int unsigned head;
  int unsigned pc;
  head = build_word * 4;
  emit_plain($urandom_range(1, 4));
  pc = emit_branch(random_size(), POLICY_COUNT, $urandom_range(1, 6));
  ctl_target[pc] = head;
endfunction

// ===========================================================================
// ISA program walker
// ===========================================================================
// The trace is the architectural bundle sequence. Branch outcomes follow
// the program table; loops follow the loop end rule of the instruction
// set, with loop 0 checked first and loop 1 unless loop 0 branched back.
int unsigned              tr_pc    [$];
int                       tr_count [$];
bit          [LOOP_W-1:0] tr_before[$];
bit          [LOOP_W-1:0] tr_after [$];
int unsigned              tr_next  [$];
int                       tr_kind  [$];
bit                       tr_taken [$];
bit                       tr_flush [$];
bit                       tr_gap1  [$];
bit                       tr_seq1  [$];

function automatic int bundle_length(input int unsigned pc);
  for (int i = 0; i < 4; i++) begin
    if (mem_word(pc / 4 + i) >> 31) return i + 1;
  end
  return 4;
endfunction

function automatic void isa_loop_rule(inout bit [LOOP_W-1:0] state, input int unsigned seq,
                                      output int unsigned next_pc, output bit back_edge,
                                      output bit ended);
  bit [31:0] ls0, le0, lc0, ls1, le1, lc1;
  ls0 = state[31:0];
  le0 = state[63:32];
  lc0 = state[95:64];
  ls1 = state[127:96];
  le1 = state[159:128];
  lc1 = state[191:160];
  next_pc = seq;
  back_edge = 0;
  ended = 0;
  if ((lc0 != 0) && (seq == le0)) begin
    if (lc0 > 1) begin
      next_pc   = ls0;
      back_edge = 1;
    end else ended = 1;
    lc0 = lc0 - 1;
  end
  if (!back_edge && (lc1 != 0) && (seq == le1)) begin
    if (lc1 > 1) begin
      next_pc   = ls1;
      back_edge = 1;
    end else ended = 1;
    lc1 = lc1 - 1;
  end
  state = {lc1, le1, ls1, lc0, le0, ls0};
endfunction

function automatic void build_trace(input int unsigned start, input int max_bundles);
  int unsigned              pc;
  int unsigned              seq;
  int unsigned              next_pc;
  bit          [LOOP_W-1:0] state;
  bit          [LOOP_W-1:0] entry_state;
  bit                       steady;
  bit                       back_edge;
  bit                       ended;
  bit                       taken;
  bit          [       1:0] fit;
  bit          [       1:0] long_body;
  int                       edges       [2];

  int                       count;
  int                       kind;
  int                       n;
  int                       left        [int unsigned];
  int                       visits      [int unsigned];
  int                       taken_n     [int unsigned];
  int                       passes      [int unsigned];

  tr_pc.delete();
  tr_count.delete();
  tr_before.delete();
  tr_after.delete();
  tr_next.delete();
  tr_kind.delete();
  tr_taken.delete();
  tr_flush.delete();
  tr_gap1.delete();
  tr_seq1.delete();
  pc        = start;
  state     = '0;
  steady    = 0;
  fit       = 2'b00;
  long_body = 2'b00;
  edges[0]  = 0;
  edges[1]  = 0;


  while (tr_pc.size() < max_bundles) begin
    count  = bundle_length(pc);
    seq    = pc + 4 * count;
    kind   = ctl_kind.exists(pc) ? ctl_kind[pc] : KIND_PLAIN;
    entry_state = state;
    taken  = 0;
    tr_gap1.push_back(steady);
    tr_seq1.push_back(0);

    // directed flush points, one per body position
    if (body_pos.exists(pc)) begin
      if (body_pos[pc] == 0)
        passes[body_loop[pc]] = passes.exists(body_loop[pc]) ? passes[body_loop[pc]] + 1 : 1;
      tr_flush.push_back(flush_pos.exists(body_loop[pc]
                         ) && (body_pos[pc] == passes[body_loop[pc]] - 2));
    end else tr_flush.push_back(0);

    case (kind)
      KIND_BRANCH: begin
        if (!visits.exists(pc)) begin
          visits[pc]  = 0;
          left[pc]    = ctl_param[pc];
          taken_n[pc] = 0;
        end
        if (ctl_policy[pc] == POLICY_COUNT) begin
          taken = left[pc] > 0;
          left[pc] = taken ? left[pc] - 1 : ctl_param[pc];
        end else begin
          taken = ctl_param[pc][visits[pc]%32];
        end
        visits[pc] = visits[pc] + 1;
        if (taken) begin
          taken_n[pc] = taken_n[pc] + 1;
          next_pc = ctl_target[pc];
          steady = ctl_btb_zero.exists(pc) && (taken_n[pc] >= 8);
        end else begin
          isa_loop_rule(state, seq, next_pc, back_edge, ended);
          steady = 0;
        end
      end
      KIND_LOOP: begin
        n = ctl_loop_n[pc];
        state[n*96+:32]    = seq;
        state[n*96+32+:32] = ctl_loop_end[pc];
        state[n*96+64+:32] = ctl_loop_cnt[pc];
        fit[n] = ctl_loop_fit[pc];
        long_body[n] = ctl_loop_long.exists(pc);
        edges[n] = 0;

        next_pc   = (ctl_loop_cnt[pc] == 0) ? ctl_loop_end[pc] : seq;
        steady = 0;
      end
      default: begin
        isa_loop_rule(state, seq, next_pc, back_edge, ended);
        // A body longer than the buffer is followed by F1, which may lag
        // behind a miss on the first pass, so its first back edge is not
        // timed.
        if (back_edge) begin
          n = (next_pc == state[31:0]) ? 0 : 1;
          edges[n] = edges[n] + 1;
          steady = fit[n] && (!long_body[n] || (edges[n] > 1));
        end
        if (ended) steady = 0;
      end
    endcase

    tr_pc.push_back(pc);
    tr_count.push_back(count);
    tr_before.push_back(entry_state);
    tr_after.push_back(state);
    tr_next.push_back(next_pc);
    tr_kind.push_back(kind);
    tr_taken.push_back(taken);
    if (kind == KIND_END) break;
    pc = next_pc;
  end
endfunction

// ===========================================================================
// L2 model
// ===========================================================================
// Answers one request at a time in order, two beats a line. Lines in the
// fault table answer poisoned or with a bus error a given number of times.
int                l2_latency_min = L2_HIT_LATENCY;
int                l2_latency_max = L2_HIT_LATENCY;
int                l2_ready_pct = 100;
int                l2_gap_pct = 0;
int                l2_corrected_pct = 0;
int                l2_fault_count                  [int unsigned];
bit          [1:0] l2_fault_kind                   [int unsigned];
bit                l2_faulted                      [int unsigned];
int                l2_requests = 0;
int unsigned       l2_last_line = 0;
int                l2_last_kind = 0;

bit                l2_busy = 0;
int                l2_due = 0;
int                l2_beat = 0;
int unsigned       l2_line = 0;
bit          [1:0] l2_status = 0;
int                l2_outstanding = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    l2_busy      <= 0;
    l1_rsp_valid <= 1'b0;
    l1_req_ready <= 1'b0;
    l2_outstanding = 0;
  end else begin
    l1_rsp_valid <= 1'b0;

    // request
    if (l1_req_valid && l1_req_ready) begin
      if (l2_outstanding != 0) fail("second L1 request entry_state the first fill ended");
      l2_outstanding = 1;
      l2_requests    = l2_requests + 1;
      l2_line        = l1_req_addr;
      l2_last_line   = l1_req_addr;
      l2_last_kind   = l1_req_kind;
      l2_busy <= 1;
      l2_beat <= 0;
      l2_due  <= cycle + $urandom_range(l2_latency_min, l2_latency_max) - 1;
      l2_status = ($urandom_range(0, 99) < l2_corrected_pct) ? `RDN_FILL_CORRECTED : `RDN_FILL_GOOD;
      if (l2_fault_count.exists(l1_req_addr) && (l2_fault_count[l1_req_addr] > 0)) begin
        l2_status = l2_fault_kind[l1_req_addr];
        l2_fault_count[l1_req_addr] = l2_fault_count[l1_req_addr] - 1;
        l2_faulted[l1_req_addr] = 1;
      end
    end
    l1_req_ready <= ($urandom_range(0, 99) < l2_ready_pct);

    // beats
    if (l2_busy && (cycle >= l2_due) && !($urandom_range(0, 99) < l2_gap_pct && l2_beat == 1)) begin
      l1_rsp_valid  <= 1'b1;
      l1_rsp_beat   <= l2_beat[0];
      l1_rsp_status <= l2_status;
      for (int i = 0; i < 8; i++) begin
        l1_rsp_data[i*32+:32] <= mem_word(l2_line * 16 + l2_beat * 8 + i);
      end
      if (l2_beat == 1) begin
        l2_busy <= 0;
        l2_outstanding = 0;
      end
      l2_beat <= l2_beat + 1;
    end
  end
end

// ===========================================================================
// Issue-side model
// ===========================================================================
// Stages 0 to 5 are D, IS, EX1, EX2, EX3 and WB. Accepted bundles are
// checked against the trace; a wrong prediction marks the bundles behind
// it as wrong path until its EX1 redirect.
localparam STAGES = 6;
localparam ST_EX1 = 2;
localparam ST_WB = 5;

bit                       st_valid              [STAGES];
int                       st_index              [STAGES];
bit                       st_mis                [STAGES];
int unsigned              st_rpc                [STAGES];
bit                       st_rseq               [STAGES];
bit          [LOOP_W-1:0] st_rloop              [STAGES];
bit                       st_btb                [STAGES];
bit                       st_taken              [STAGES];
bit          [       1:0] st_fault              [STAGES];
bit          [      25:0] st_fault_line         [STAGES];

bit                       model_on = 0;
bit                       show_bundles = 0;
int                       fetch_index = 0;
int                       commit_index = 0;
bit                       wrong_path = 0;
int                       ready_pct = 100;
int                       wb_flush_pct = 0;
bit                       check_gaps = 0;
bit                       flushed               [int];
int                       last_accept = -100;
int                       redirect_cycle = -1;
bit                       redirect_measure = 0;
int                       mis_hist              [    16];
int                       bubbles_seen = 0;
int                       machine_checks = 0;
int                       bus_errors = 0;
int                       bus_reports = 0;
bit          [      25:0] report_expect         [$];
int                       ex_redirects = 0;
int                       wb_redirects = 0;
int                       bundles_checked = 0;
int                       tag_single_events = 0;
int                       tag_double_events = 0;
int                       parity_events = 0;
int unsigned              watch_packet = 0;
bit                       watch_armed = 0;
int                       watch_detect = -1;
logic [               7:0] watch_synd = 8'd0;
int                       watch_leave = -1;

function automatic bit line_faulted(input int unsigned pc, input int count);
  int unsigned first;
  int unsigned last;
  first = pc >> 6;
  last  = (pc + 4 * count - 4) >> 6;
  return l2_faulted.exists(first) || l2_faulted.exists(last) || l2_faulted.exists(first + 1);
endfunction

task automatic model_reset();
  for (int s = 0; s < STAGES; s++) st_valid[s] = 0;
  fetch_index  = 0;
  commit_index = 0;
  wrong_path   = 0;
  flushed.delete();
  report_expect.delete();
  last_accept = -100;
endtask

task automatic accept_bundle();
  int                       j;
  int                       s;
  bit                       mis;
  int unsigned              rpc;
  bit                       rseq;
  bit          [LOOP_W-1:0] rloop;
  bit          [      31:0] word;

  for (s = STAGES - 1; s > 0; s--) begin
    st_valid[s] = st_valid[s-1];
    st_index[s] = st_index[s-1];
    st_mis[s]   = st_mis[s-1];
    st_rpc[s]   = st_rpc[s-1];
    st_rseq[s]  = st_rseq[s-1];
    st_rloop[s] = st_rloop[s-1];
    st_btb[s]   = st_btb[s-1];
    st_taken[s] = st_taken[s-1];
    st_fault[s] = st_fault[s-1];
    st_fault_line[s] = st_fault_line[s-1];
  end
  st_valid[0] = 0;
  if (!(fd_valid && fd_ready)) return;

  if (show_bundles) begin
    $display("%0d: bundle %h count %0d next %h pred %0d fault %0d lc0 %0d lc1 %0d %s", cycle,
             fd_pc, fd_count, fd_next_pc, fd_pred_taken, fd_fault, fd_loop_state[95:64],
             fd_loop_state[191:160], (!model_on || wrong_path) ? "wrong path" : "");
  end
  st_valid[0] = 1;
  st_index[0] = -1;
  st_mis[0]   = 0;
  st_btb[0]   = 0;
  st_fault[0] = fd_fault;
  // a faulted bundle ends in its faulted packet
  st_fault_line[0] = 26'((fd_pc + 4 * fd_count - 4) >> 6);
  if (!model_on || wrong_path || (fetch_index >= tr_pc.size())) return;

  j = fetch_index;
  st_index[0] = j;
  bundles_checked = bundles_checked + 1;
  if (fd_pc != tr_pc[j]) begin
    fail($sformatf("bundle %0d: pc %h, expected %h", j, fd_pc, tr_pc[j]));
    return;
  end

  // redirect measurement
  if (redirect_measure) begin
    if (cycle - 1 - redirect_cycle < 16) mis_hist[cycle-1-redirect_cycle]++;
    redirect_measure = 0;
  end

  // repair cost measurement
  if (watch_armed && (watch_detect >= 0) && (watch_leave < 0) &&
        ((fd_pc >> 5) <= watch_packet) && (((fd_pc + 4 * fd_count - 4) >> 5) >= watch_packet)) begin
    watch_leave = cycle - 1;
  end

  if (fd_fault != `RDN_FILL_GOOD) begin
    if (!line_faulted(fd_pc, tr_count[j]))
      fail($sformatf("bundle %0d: fault %0d on a good line", j, fd_fault));
    fetch_index = j + 1;
    wrong_path  = 1;
    last_accept = cycle - 1;
    return;
  end

  if (fd_count != tr_count[j])
    fail($sformatf("bundle %0d at %h: count %0d, expected %0d", j, fd_pc, fd_count, tr_count[j]));
  for (int i = 0; i < tr_count[j]; i++) begin
    word = mem_word(tr_pc[j] / 4 + i);
    if (fd_syl[i*32+:32] != word)
      fail($sformatf("bundle %0d: syllable %0d is %h, expected %h", j, i, fd_syl[i*32+:32], word));
  end
  if (fd_nostop != ((tr_count[j] == 4) && !mem_word(tr_pc[j] / 4 + 3) [31]))
    fail($sformatf("bundle %0d: nostop wrong", j));
  if (fd_loop_state != tr_before[j])
    fail($sformatf(
         "bundle %0d at %h: loop state %h, expected %h", j, fd_pc, fd_loop_state, tr_before[j]));

  // cycle gap
  if (check_gaps && tr_gap1[j] && (cycle - 1 - last_accept != 1)) begin
    bubbles_seen = bubbles_seen + 1;
    fail($sformatf(
         "bundle %0d at %h: %0d cycles after the previous one", j, fd_pc, cycle - 1 - last_accept));
  end
  last_accept = cycle - 1;

  // prediction check as EX1 will do it
  mis = 0;
  rpc = 0;
  rseq = 0;
  rloop = fd_loop_state;
  case (tr_kind[j])
    KIND_LOOP: begin
      mis   = 1;
      rpc   = tr_next[j];
      rloop = tr_after[j];
    end
    KIND_BRANCH: begin
      st_btb[0]   = 1;
      st_taken[0] = tr_taken[j];
      // A taken transfer that fetch did not predict taken redirects even
      // when the next pc agrees, because fetch then applied the loop end
      // rule to it.
      if (tr_taken[j] && (!fd_pred_taken || (fd_next_pc != tr_next[j]))) begin
        mis = 1;
        rpc = tr_next[j];
      end else if (!tr_taken[j] && fd_pred_taken) begin
        mis  = 1;
        rpc  = fd_pc + 4 * fd_count;
        rseq = 1;
      end else if (!tr_taken[j] && (fd_next_pc != tr_next[j])) begin
        fail($sformatf("bundle %0d at %h: next pc %h, expected %h", j, fd_pc, fd_next_pc, tr_next[j]
             ));
      end
    end
    default: begin
      if (fd_pred_taken) begin
        st_btb[0] = 1;
        st_taken[0] = 0;
        mis = 1;
        rpc = fd_pc + 4 * fd_count;
        rseq = 1;
      end else if (fd_next_pc != tr_next[j]) begin
        fail($sformatf("bundle %0d at %h: next pc %h, expected %h", j, fd_pc, fd_next_pc, tr_next[j]
             ));
      end
    end
  endcase
  st_mis[0]   = mis;
  st_rpc[0]   = rpc;
  st_rseq[0]  = rseq;
  st_rloop[0] = rloop;
  if (mis) wrong_path = 1;
  fetch_index = j + 1;
endtask

always @(posedge clk) begin
  if (show_bundles && rst_n) begin
    $display(
        "%0d:   f1 %h fire %0d hit %0d rdy %0d space %0d free %0d resteer %0d flush %0d wr %0d cur %0d pins %b btb %0d",
        cycle, dut.f1_word_reg * 4, dut.f1_fire, dut.u_l1i.f2_hit, dut.lk_ready, dut.space_ok,
        dut.free_slots, dut.resteer_valid, dut.flush, dut.u_align.wr_ptr_reg,
        dut.u_align.cur_ptr_reg, dut.u_align.pin_valid_reg, dut.use_btb);
  end
end

always @(posedge clk) begin
  int j;
  bit wb_flush;

  ex_redirect_valid <= 1'b0;
  wb_redirect_valid <= 1'b0;
  wb_bus_fault      <= 1'b0;
  btb_upd_valid     <= 1'b0;

  // bus error reports follow the machine check, in order
  if (rst_n && l1_fault_valid) begin
    bus_reports++;
    if (report_expect.size() == 0)
      fail($sformatf("bus error report for line %h without a machine check", l1_fault_line));
    else if (report_expect.pop_front() != l1_fault_line)
      fail($sformatf("bus error report for line %h, not the faulted line", l1_fault_line));
  end

  if (!rst_n || core_soft_reset) begin
    model_reset();
    fd_ready        <= 1'b0;
    arch_loop_state <= {LOOP_W{1'b0}};
  end else begin
    accept_bundle();

    if (err_valid[1] && err_uncorr[1]) tag_double_events++;
    if (err_valid[1] && !err_uncorr[1]) tag_single_events++;
    if (err_valid[0]) parity_events++;

    // repair detection time
    if (watch_armed && err_valid[0] && (watch_detect < 0)) begin
      watch_detect = cycle - 2;
      watch_synd   = err_synd[7:0];
    end

    // WB: commit, or flush for a fault or a chosen point
    wb_flush = 0;
    if (st_valid[ST_WB] && (st_index[ST_WB] >= 0)) begin
      j = st_index[ST_WB];
      if (st_fault[ST_WB] != `RDN_FILL_GOOD) begin
        wb_flush = 1;
        if (st_fault[ST_WB] == `RDN_FILL_BUS_ERROR) begin
          bus_errors++;
          wb_bus_fault <= 1'b1;
          report_expect.push_back(st_fault_line[ST_WB]);
        end else begin
          machine_checks++;
        end
      end else if (!flushed.exists(
              j
          ) && (tr_flush[j] || ($urandom_range(
              0, 999
          ) < wb_flush_pct))) begin
        wb_flush = 1;
      end
      if (wb_flush) begin
        flushed[j] = 1;
        wb_redirect_valid <= 1'b1;
        wb_redirect_pc    <= tr_pc[j];
        arch_loop_state   <= tr_before[j];
        for (int s = 0; s < STAGES; s++) st_valid[s] = 0;
        fetch_index = j;
        wrong_path  = 0;
        wb_redirects++;
        redirect_measure = 0;
      end else begin
        if (j != commit_index)
          fail($sformatf("commit of bundle %0d, expected %0d", j, commit_index));
        commit_index = j + 1;
      end
    end

    // EX1: redirect and branch target update
    if (!wb_flush && st_valid[ST_EX1] && (st_index[ST_EX1] >= 0)) begin
      j = st_index[ST_EX1];
      if (st_btb[ST_EX1]) begin
        btb_upd_valid  <= 1'b1;
        btb_upd_pc     <= tr_pc[j];
        btb_upd_target <= tr_next[j];
        btb_upd_taken  <= st_taken[ST_EX1];
      end
      if (st_mis[ST_EX1]) begin
        ex_redirect_valid <= 1'b1;
        ex_redirect_pc    <= st_rpc[ST_EX1];
        ex_redirect_seq   <= st_rseq[ST_EX1];
        ex_redirect_loop  <= st_rloop[ST_EX1];
        st_valid[0] = 0;
        st_valid[1] = 0;
        wrong_path  = 0;
        ex_redirects++;
        redirect_cycle   = cycle;
        redirect_measure = 1;
      end
    end

    fd_ready <= ($urandom_range(0, 99) < ready_pct);
  end
end

// ===========================================================================
// Cache commands and peeks
// ===========================================================================
task automatic send_cmd(input int op, input bit force_bit, input int unsigned line);
  begin
    @(posedge clk);
    l1_cmd_valid <= 1'b1;
    l1_cmd_op    <= op[2:0];
    l1_cmd_force <= force_bit;
    l1_cmd_addr  <= line[25:0];
    @(posedge clk);
    while (!l1_cmd_ready) @(posedge clk);
    l1_cmd_valid <= 1'b0;
    @(posedge clk);
    while (!l1_cmd_done) @(posedge clk);
  end
endtask

// tag word of a set: way 0 in bits 26:0, way 1 in bits 53:27, each
// {check, tag}, in one 128 x 64 register-file tile
`define L1_TAGS dut.u_l1i.u_tags.g_macros.g_tile_row[0].g_tile[0].g_m.u_macro.u_array.mem

function automatic int unsigned tag_of(input int way, input int set);
  logic [63:0] word;
  word = `L1_TAGS[set];
  return (way == 0) ? word[18:0] : word[45:27];
endfunction

function automatic int find_way(input int unsigned line);
  int set;
  set = line & 127;
  for (int w = 0; w < 2; w++) begin
    if (dut.u_l1i.valid_reg[w][set] && (tag_of(w, set) == (line >> 7))) return w;
  end
  return -1;
endfunction

function automatic int find_tag_way(input int unsigned line);
  int set;
  set = line & 127;
  for (int w = 0; w < 2; w++) begin
    if ((dut.u_l1i.valid_reg[w][set] || dut.u_l1i.lock_reg[w][set]) && (tag_of(
            w, set
        ) == (line >> 7)))
      return w;
  end
  return -1;
endfunction

task automatic flip_data(input int way, input int unsigned packet, input int bit_index);
  int addr;
  addr = packet & 255;
  if (way == 0) dut.u_l1i.g_way[0].u_data.flip_bit(addr, bit_index);
  else dut.u_l1i.g_way[1].u_data.flip_bit(addr, bit_index);
endtask

// check bits of syllable s at bits 7s + 6 to 7s of a packet row
task automatic flip_check(input int way, input int unsigned packet, input int bit_index);
  int addr;
  addr = packet & 255;
  if (way == 0) dut.u_l1i.g_way[0].u_check.flip_bit(addr, bit_index);
  else dut.u_l1i.g_way[1].u_check.flip_bit(addr, bit_index);
endtask

// two flips in one syllable: two data bits, or a data bit and a check bit
task automatic flip_syllable_twice(input int way, input int unsigned packet, input int syllable);
  int first;
  first = $urandom_range(0, 31);
  flip_data(way, packet, 32 * syllable + first);
  if ($urandom_range(0, 1) == 0) flip_data(way, packet, 32 * syllable + (first + 1 + $urandom_range(0, 30)) % 32);
  else flip_check(way, packet, 7 * syllable + $urandom_range(0, 6));
endtask

task automatic flip_tag(input int way, input int unsigned line, input int bit_index);
  int index;
  index = line & 127;
  dut.u_l1i.u_tags.flip_bit(index, 27 * way + bit_index);
endtask

// ===========================================================================
// Random error injection
// ===========================================================================
// Flips land in the data, check bit or tag arrays of valid ways, one or two
// in one syllable. Every one must be repaired without a visible effect.
bit inject_on = 0;
int injections = 0;
bit injected[int unsigned];

// The target is the packet of a bundle about to commit, which loops,
// flushes and branches are likely to fetch again.
always @(posedge clk) begin
  int unsigned pc;
  int          way;
  int          kind;
  if (inject_on && model_on && rst_n && (commit_index < tr_pc.size()) && ($urandom_range(
          0, 149
      ) == 0)) begin
    pc   = tr_pc[commit_index];
    way  = find_way(pc >> 6);
    kind = $urandom_range(0, 11);

    // One injection per packet and line, and one flip per tag, because a
    // double-bit tag error drops the line instead of repairing it.
    if ((way >= 0) && !injected.exists(pc >> 5) && !injected.exists(pc >> 6 | 32'h8000_0000)) begin
      injected[pc>>5] = 1;
      injected[pc>>6|32'h8000_0000] = 1;
      injections++;
      if (kind < 6) flip_data(way, pc >> 5, $urandom_range(0, 255));
      else if (kind < 9) flip_check(way, pc >> 5, $urandom_range(0, 55));
      else if (kind < 11) flip_syllable_twice(way, pc >> 5, $urandom_range(0, 7));
      else flip_tag(way, pc >> 6, $urandom_range(0, 26));
    end
  end
end

// ===========================================================================
// Background commands and stale branch targets
// ===========================================================================
// Cache commands race the fetch on lines of the running program. Bogus
// target updates leave BTB entries that point into bundles or at plain
// bundles, which fetch must recover from.
bit          background_on = 0;
int unsigned background_base = 0;
int          background_cmds = 0;

initial begin
  int          op;
  int unsigned line;
  forever begin
    @(posedge clk);
    if (background_on && rst_n && ($urandom_range(0, 199) == 0)) begin
      line = (background_base >> 6) + $urandom_range(0, 63);
      op   = $urandom_range(0, 9);
      background_cmds++;
      if (op < 5) send_cmd(`RDN_L1_CMD_LOCK_LINE, 0, line);
      else if (op < 7) send_cmd(`RDN_L1_CMD_INV_LINE, op == 6, line);
      else if (op < 8) send_cmd(`RDN_L1_CMD_INV_ALL, 0, 0);
      else send_cmd(`RDN_L1_CMD_UNLOCK_ALL, 0, 0);
    end
  end
end

always @(posedge clk) begin
  if (background_on && rst_n && !btb_upd_valid && ($urandom_range(0, 299) == 0)) begin
    btb_upd_valid  <= 1'b1;
    btb_upd_pc     <= background_base + 4 * $urandom_range(0, 1023);
    btb_upd_target <= background_base + 4 * $urandom_range(0, 1023);
    btb_upd_taken  <= 1'b1;
  end
end

// ===========================================================================
// Invalidates racing fills
// ===========================================================================
// An invalidate of the line just requested is sent 4 to 10 cycles after the
// request, so that over many requests it meets the fill in every cycle of
// its life, the completing one included.
bit          race_on = 0;
int          race_at = -1;
int unsigned race_line = 0;
int          races = 0;

initial begin
  forever begin
    @(posedge clk);
    if (race_on && rst_n) begin
      if (l1_cmd_valid && l1_cmd_ready) l1_cmd_valid <= 1'b0;
      else if ((race_at >= 0) && (cycle >= race_at) && !l1_cmd_valid) begin
        l1_cmd_valid <= 1'b1;
        l1_cmd_op    <= `RDN_L1_CMD_INV_LINE;
        l1_cmd_force <= 1'b0;
        l1_cmd_addr  <= race_line[25:0];
        race_at = -1;
        races++;
      end
      if (l1_req_valid && l1_req_ready && (race_at < 0) && !l1_cmd_valid) begin
        race_at   = cycle + $urandom_range(4, 10);
        race_line = l1_req_addr;
      end
    end
  end
end

// ===========================================================================
// Phase runner
// ===========================================================================
int unsigned phase_base;

task automatic start_core(input int unsigned boot);
  begin
    @(posedge clk);
    core_run        <= 1'b0;
    core_soft_reset <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    core_soft_reset <= 1'b0;
    core_boot_addr  <= boot;
    core_run        <= 1'b1;
    model_on = 1;
  end
endtask

task automatic wait_trace_done(input string name);
  int limit;
  begin
    limit = cycle + PHASE_CYCLES;
    while ((commit_index < tr_pc.size()) && (cycle < limit)) @(posedge clk);
    if (commit_index < tr_pc.size()) begin
      fail($sformatf("%s: %0d of %0d bundles committed", name, commit_index, tr_pc.size()));
    end
    model_on = 0;
    @(posedge clk);
    core_run <= 1'b0;
    repeat (4) @(posedge clk);
  end
endtask

task automatic run_trace(input string name, input int unsigned start, input int max_bundles);
  begin
    build_trace(start, max_bundles);
    start_core(start);
    wait_trace_done(name);
    $display("%s: %0d bundles, %0d EX1 and %0d WB redirects", name, tr_pc.size(), ex_redirects,
             wb_redirects);
  end
endtask

task automatic full_reset();
  begin
    rst_n <= 1'b0;
    core_run <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end
endtask

// ===========================================================================
// Tests
// ===========================================================================
// random programs with stalls, random latency, redirects and resets
task automatic test_random(input int blocks, input int unsigned base);
  int unsigned pc;
  begin
    clear_program();
    build_word = base / 4;
    emit_plain(3);
    for (int b = 0; b < blocks; b++) begin
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2: emit_loop_block($urandom_range(0, 1), 0);
        3, 4: emit_branch_loop();
        5, 6: emit_if_skip($urandom_range(1, 3));
        7: begin
          pc = emit_branch(random_size(), POLICY_COUNT, 1000000);
          build_word = (base + 32'h8000 + b * 32'h880 + 4 * $urandom_range(0, 15)) / 4;
          ctl_target[pc] = build_word * 4;
        end
        default: emit_plain($urandom_range(1, 8));
      endcase
      if ($urandom_range(0, 9) == 0) pad_to($urandom_range(0, 15), 16);
      if ($urandom_range(0, 19) == 0) begin
        l2_fault_count[build_word/16] = 1;
        l2_fault_kind[build_word/16] = $urandom_range(0, 1) ? `RDN_FILL_POISONED :
            `RDN_FILL_BUS_ERROR;
      end
    end
    emit_end();
  end
endtask

// always-taken jump to code that no fetch has touched yet
int unsigned far_count;

function automatic void jump_far(input int unsigned base);
  int unsigned pc;
  far_count = far_count + 1;
  pc = emit_branch(random_size(), POLICY_COUNT, 1000000);
  build_word = (base + 32'h0008_0000 + far_count * 32'h0000_1040) / 4;
  ctl_target[pc] = build_word * 4;
endfunction

// loop shapes at every alignment, zero-cost back edge
task automatic test_loop_shapes(input int unsigned base);
  int unsigned pc;
  int          size;
  begin
    clear_program();
    build_word = base / 4;
    emit_plain(2);
    for (int bundles = 1; bundles <= 4; bundles++) begin
      for (int offset = 0; offset < 16; offset++) begin
        size = random_size();
        pad_to((offset - size + 64) % 16, 16);
        pc = emit_loop(size, $urandom_range(0, 1), $urandom_range(2, 6));
        ctl_loop_fit[pc] = 1;
        emit_plain(bundles);
        ctl_loop_end[pc] = build_word * 4;
        emit_plain(1);
      end
    end

    // one-bundle body straddling two packets and two lines, the lines cold
    for (int offset = 5; offset < 16; offset++) begin
      jump_far(base);
      pad_to((offset - 1 + 16) % 16, 16);
      pc = emit_loop(1, 0, 5);
      ctl_loop_fit[pc] = 1;
      size = put_bundle(4);
      ctl_loop_end[pc] = build_word * 4;
      emit_plain(1);
    end

    // loop end on a bundle that straddles into a cold line
    for (int bundles = 1; bundles <= 3; bundles++) begin
      jump_far(base);
      pad_to(16 - bundles - 2, 16);
      pc = emit_loop(1, 1, 4);
      ctl_loop_fit[pc] = 1;
      for (int i = 1; i < bundles; i++) size = put_bundle(1);
      size = put_bundle(3);
      ctl_loop_end[pc] = build_word * 4;
      emit_plain(1);
    end

    // bodies longer than the buffer
    for (int i = 0; i < 3; i++) begin
      pc = emit_loop(random_size(), i & 1, 4);
      ctl_loop_fit[pc] = 1;
      ctl_loop_long[pc] = 1;
      emit_plain(20 + 4 * i);
      ctl_loop_end[pc] = build_word * 4;
      emit_plain(1);
    end
    emit_end();
  end
endtask

// loops with a mispredicted branch and a WB flush at every body position
task automatic test_loop_flush(input int unsigned base);
  int unsigned pc;
  int unsigned loop_pc;
  int unsigned branch_pc;
  int unsigned body[$];
  begin
    clear_program();
    build_word = base / 4;
    emit_plain(2);
    for (int bundles = 1; bundles <= 4; bundles++) begin
      for (int position = 0; position < bundles; position++) begin
        pad_to($urandom_range(0, 15), 16);
        loop_pc = emit_loop(random_size(), $urandom_range(0, 1), 4);
        flush_pos[loop_pc] = 1;
        body.delete();
        branch_pc = 0;
        for (int i = 0; i < bundles; i++) begin
          if (i == position) begin
            pc = emit_branch(random_size(), POLICY_PATTERN, 32'h5555_5555);
            branch_pc = pc;
          end else begin
            pc = put_bundle(random_size());
          end
          body.push_back(pc);
          body_pos[pc]  = i;
          body_loop[pc] = loop_pc;
        end
        ctl_loop_end[loop_pc] = build_word * 4;

        // the last bundle branches to the start, others skip forward
        if (position == bundles - 1) ctl_target[branch_pc] = body[0];
        else if (position == bundles - 2) ctl_target[branch_pc] = body[position+1];
        else ctl_target[branch_pc] = body[position+2];
        emit_plain(1);
      end
    end
    emit_end();
  end
endtask

// branch loops predicted by the BTB at every offset
task automatic test_btb(input int unsigned base);
  int unsigned head;
  int unsigned pc;
  int          packets;
  begin
    clear_program();
    build_word = base / 4;
    emit_plain(2);
    for (int bundles = 1; bundles <= 4; bundles++) begin
      for (int offset = 0; offset < 8; offset++) begin
        pad_to(offset, 8);
        head = build_word * 4;
        emit_plain(bundles - 1);
        pc = emit_branch(random_size(), POLICY_COUNT, 14);
        ctl_target[pc] = head;
        packets = ((build_word * 4 - 4) >> 5) - (head >> 5) + 1;
        if (packets <= bundles) ctl_btb_zero[pc] = 1;
        emit_plain(1);
      end
    end
    emit_end();
  end
endtask

// a long branch loop over code that the L1 keeps
task automatic build_repair_program(input int unsigned base, output int unsigned head);
  int unsigned pc;
  begin
    clear_program();
    build_word = base / 4;
    emit_plain(2);
    head = build_word * 4;
    emit_plain(60);
    pc = emit_branch(2, POLICY_COUNT, 3);
    ctl_target[pc] = head;
    emit_end();
  end
endtask

function automatic int second_visit(input int unsigned pc);
  int seen;
  seen = 0;
  for (int j = 0; j < tr_pc.size(); j++) begin
    if (tr_pc[j] == pc) begin
      seen++;
      if (seen == 2) return j;
    end
  end
  return 0;
endfunction

task automatic wait_commit(input int index);
  while ((commit_index <= index) && model_on) @(posedge clk);
endtask

// repair cost with the L2 answering at its hit latency, after one flip or
// two flips in one syllable
task automatic test_repair(input int unsigned base, input bit lock_it, input bit poison, input int flips);
  int unsigned head;
  int unsigned packet;
  int unsigned line;
  int          way;
  int          target;
  int          limit;
  int          requests_before;
  int          syllable;
  begin
    build_repair_program(base, head);
    build_trace(base, 100000);

    // The first packet of the loop is corrupted during the first pass and
    // read again after the EX1 redirect of the first taken branch, so the
    // aligner waits for it.
    target = second_visit(head) - 1;
    packet = head >> 5;
    line   = packet >> 1;

    if (lock_it) send_cmd(`RDN_L1_CMD_LOCK_LINE, 0, line);
    if (poison) begin
      l2_fault_count[line] = 1;
      l2_fault_kind[line]  = `RDN_FILL_POISONED;
    end
    start_core(base);
    wait_commit(2);
    way = find_way(line);
    if (way < 0) fail("repair: line not cached in the first pass");
    else if (lock_it && !dut.u_l1i.lock_reg[way][line&127]) fail("repair: line not locked");
    else begin
      watch_packet = packet;
      watch_detect = -1;
      watch_leave = -1;
      watch_armed = 1;
      requests_before = l2_requests;
      syllable = $urandom_range(0, 7);
      if (flips == 2) flip_syllable_twice(way, packet, syllable);
      else flip_data(way, packet, 32 * syllable + $urandom_range(0, 31));
      limit = cycle + 2000;
      while (((watch_detect < 0) || (watch_leave < 0)) && (cycle < limit)) @(posedge clk);
      if (watch_detect < 0) fail($sformatf("repair: %0d flips in syllable %0d not reported", flips, syllable));
      else if (watch_synd != 8'(1 << syllable))
        fail($sformatf("repair: syndrome %02h for syllable %0d", watch_synd, syllable));
      else if (watch_leave < 0) fail("repair: bundle never left fetch");
      else begin
        $display(
            "repair (lock %0d, poisoned refetch %0d, %0d flips): %0d cycles from detection to the bundle leaving fetch",
            lock_it, poison, flips, watch_leave - watch_detect);
        if (!poison && (watch_leave - watch_detect > REPAIR_LIMIT))
          fail("repair took more than 40 cycles");
      end
      if (l2_requests == requests_before) fail("repair: no refetch request");
      watch_armed = 0;
    end
    wait_trace_done("repair");
    way = find_way(line);
    if (lock_it) begin
      if ((way < 0) || !dut.u_l1i.lock_reg[way][line&127])
        fail("repair: locked line not back in its locked way");
      if (poison && (machine_checks == 0)) fail("repair: poisoned refetch raised no fault");
    end
    if (lock_it) send_cmd(`RDN_L1_CMD_UNLOCK_ALL, 0, 0);
  end
endtask

// tag errors, single and double
task automatic test_tag(input int unsigned base);
  int unsigned head;
  int unsigned line;
  int          way;
  int          target;
  begin
    build_repair_program(base, head);
    build_trace(base, 100000);
    target = second_visit(head);
    start_core(base);
    wait_commit(target);
    line = (head >> 6) + 1;
    way  = find_way(line);
    if (way < 0) fail("tag: line not cached");
    else flip_tag(way, line, $urandom_range(0, 26));
    line = line + 1;
    way  = find_way(line);
    if (way < 0) fail("tag: line not cached");
    else begin
      flip_tag(way, line, 3);
      flip_tag(way, line, 11);
    end
    wait_trace_done("tag");
    if (tag_single_events == 0) fail("tag: single-bit error not reported");
    if (tag_double_events == 0) fail("tag: double-bit error not reported");
  end
endtask

// commands racing the fetch
task automatic test_commands(input int unsigned base);
  int unsigned head;
  int unsigned line;
  int          way;
  begin
    build_repair_program(base, head);
    build_trace(base, 100000);
    line = (head >> 6) + 2;
    send_cmd(`RDN_L1_CMD_LOCK_LINE, 0, line);
    send_cmd(`RDN_L1_CMD_LOCK_LINE, 0, line + 1);
    way = find_way(line);
    if ((way < 0) || !dut.u_l1i.lock_reg[way][line&127]) fail("commands: preload did not lock");
    start_core(base);
    repeat (150) @(posedge clk);
    send_cmd(`RDN_L1_CMD_INV_ALL, 0, 0);
    if ((find_way(line) < 0) || (find_way(line + 1) < 0))
      fail("commands: locked line lost to invalidate-all");
    repeat (40) @(posedge clk);
    send_cmd(`RDN_L1_CMD_INV_LINE, 0, line);
    if (find_way(line) < 0) fail("commands: locked line lost to invalidate-line");
    send_cmd(`RDN_L1_CMD_INV_LINE, 0, line + 3);
    if (find_way(line + 3) >= 0) fail("commands: invalidate-line left the line");
    repeat (40) @(posedge clk);
    send_cmd(`RDN_L1_CMD_INV_LINE, 1, line + 1);
    way = find_tag_way(line + 1);
    if ((way >= 0) && dut.u_l1i.lock_reg[way][(line+1)&127])
      fail("commands: forced invalidate-line left the lock");
    repeat (30) @(posedge clk);
    send_cmd(`RDN_L1_CMD_INV_ALL, 1, 0);
    repeat (30) @(posedge clk);
    send_cmd(`RDN_L1_CMD_LOCK_LINE, 0, line + 5);
    send_cmd(`RDN_L1_CMD_UNLOCK_ALL, 0, 0);
    wait_trace_done("commands");

    // invalidates meeting fills of a running program
    test_random(60, base + 32'h0004_0000);
    build_trace(base + 32'h0004_0000, 3000);
    race_on = 1;
    start_core(base + 32'h0004_0000);
    wait_trace_done("invalidate races");
    race_on = 0;
    repeat (4) @(posedge clk);
    l1_cmd_valid <= 1'b0;
    $display("commands: %0d invalidates sent against fills", races);
  end
endtask

// bus error on a demand fill
task automatic test_bus_error(input int unsigned base);
  int unsigned head;
  begin
    build_repair_program(base, head);
    build_trace(base, 100000);
    l2_fault_count[(head>>6)+3] = 1;
    l2_fault_kind[(head>>6)+3]  = `RDN_FILL_BUS_ERROR;
    start_core(base);
    wait_trace_done("bus error");
    repeat (4) @(posedge clk);
    if (bus_errors == 0) fail("bus error: no faulted bundle");
    if (bus_reports != bus_errors)
      fail($sformatf("bus error: %0d reports for %0d machine checks", bus_reports, bus_errors));
  end
endtask

// resets in mid-traffic: the program starts over
task automatic test_resets(input int unsigned base);
  begin
    test_random(40, base);
    build_trace(base, 1500);
    l2_latency_min = 6;
    l2_latency_max = 30;
    ready_pct      = 70;
    start_core(base);
    repeat ($urandom_range(100, 400)) @(posedge clk);
    core_soft_reset <= 1'b1;
    model_on = 0;
    @(posedge clk);
    core_soft_reset <= 1'b0;
    model_on = 1;
    wait_trace_done("soft reset");

    start_core(base);
    repeat ($urandom_range(100, 400)) @(posedge clk);
    model_on = 0;
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    model_on = 1;

    // command in the first cycle after reset
    l1_cmd_valid <= 1'b1;
    l1_cmd_op    <= `RDN_L1_CMD_INV_ALL;
    l1_cmd_force <= 1'b1;
    @(posedge clk);
    while (!l1_cmd_ready) @(posedge clk);
    l1_cmd_valid <= 1'b0;
    wait_trace_done("reset");
  end
endtask

