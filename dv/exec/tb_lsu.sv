// =============================================================================
// tb_lsu.sv : load-store unit against memory and register models
// =============================================================================

`include "rdn_defs.vh"

module tb_lsu;

  localparam integer WORD_W = 32;
  localparam integer DATA_W = 64;
  localparam integer WORD_ADDR_W = 15;
  localparam integer MEM_WORDS = 1 << WORD_ADDR_W;
  localparam integer MMIO_REGS = 256;
  localparam integer WATCHDOG_CYCLES = 2000000;
  localparam integer STALL_LIMIT = 400;

  // test window in DMEM
  localparam [WORD_W-1:0] WINDOW_BASE = 32'h0000_1000;
  localparam integer WINDOW_BYTES = 256;

  // syllable kinds
  localparam integer KIND_NONE = 0;
  localparam integer KIND_LOAD = 1;
  localparam integer KIND_STORE = 2;
  localparam integer KIND_AREG = 3;

  typedef struct {
    bit                valid;
    logic [WORD_W-1:0] syl;
    logic [WORD_W-1:0] p;
    logic [WORD_W-1:0] m;
    logic [WORD_W-1:0] b;
    logic [WORD_W-1:0] l;
    logic [WORD_W-1:0] gpr;
    logic [DATA_W-1:0] sdata;
    integer            kind;
    logic [WORD_W-1:0] ea;
    logic [4:0]        exc;
    bit                mmio;
    bit                aux_we;
    logic [4:0]        aux_idx;
    logic [WORD_W-1:0] aux_data;
    logic [WORD_W-1:0] gpr_data;
    logic [DATA_W-1:0] got_data;
    bit                got_mc;
  } syl_t;

  typedef struct {
    bit                valid;
    integer            id;
    syl_t              slot[2];
    bit                mmio_seen;
    logic [WORD_W-1:0] mmio_rdata;
    bit                mmio_err;
  } bundle_t;

  typedef struct {
    integer            word;
    logic [7:0]        mask;
    logic [DATA_W-1:0] data;
  } store_t;

  // ===========================================================================
  // Signals
  // ===========================================================================
  reg                      clk = 1'b0;
  reg                      rst_n = 1'b0;
  reg                      soft_reset = 1'b0;
  reg  [              1:0] ex1_valid = '0;
  reg  [     2*WORD_W-1:0] ex1_syl = '0;
  reg  [     2*WORD_W-1:0] ex1_p = '0;
  reg  [     2*WORD_W-1:0] ex1_m = '0;
  reg  [     2*WORD_W-1:0] ex1_b = '0;
  reg  [     2*WORD_W-1:0] ex1_l = '0;
  reg  [     2*WORD_W-1:0] ex1_gpr = '0;
  reg  [     2*DATA_W-1:0] ex1_sdata = '0;
  wire [              1:0] ex1_aux_we;
  wire [              9:0] ex1_aux_idx;
  wire [     2*WORD_W-1:0] ex1_aux_data;
  wire [     2*WORD_W-1:0] ex1_gpr_data;
  wire [              9:0] ex1_exc;
  wire [     2*WORD_W-1:0] ex1_badaddr;
  wire [              1:0] ex1_mmio;
  reg                      adv_ex2 = 1'b0;
  reg                      adv_ex3 = 1'b0;
  reg                      adv_wb = 1'b0;
  reg                      flush_all = 1'b0;
  reg                      wb_commit = 1'b0;
  wire                     stall_ex2;
  wire [     2*DATA_W-1:0] ex3_ld_data;
  wire [              1:0] ex3_mc;
  reg                      wb_mmio_go = 1'b0;
  wire                     wb_stall;
  wire [       WORD_W-1:0] wb_mmio_rdata;
  wire                     wb_mmio_err;
  wire                     sb_empty;
  wire [              1:0] ld_req_valid;
  wire [2*WORD_ADDR_W-1:0] ld_req_addr;
  wire [              1:0] ld_gnt;
  reg  [              1:0] ld_rsp_valid = '0;
  reg  [     2*DATA_W-1:0] ld_rsp_data = '0;
  reg  [              3:0] ld_rsp_err = '0;
  wire                     sb_req_valid;
  reg                      sb_req_ready = 1'b0;
  wire [  WORD_ADDR_W-1:0] sb_req_addr;
  wire [       DATA_W-1:0] sb_req_data;
  wire [              7:0] sb_req_mask;
  wire                     sb_req_urgent;
  wire                     mmio_req;
  wire                     mmio_write;
  wire [             19:0] mmio_addr;
  wire [       WORD_W-1:0] mmio_wdata;
  wire [              3:0] mmio_wstrb;
  reg                      mmio_ack = 1'b0;
  reg  [       WORD_W-1:0] mmio_rdata = '0;
  reg                      mmio_err = 1'b0;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  rdn_lsu dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_reset   (soft_reset),
      .ex1_valid    (ex1_valid),
      .ex1_syl      (ex1_syl),
      .ex1_p        (ex1_p),
      .ex1_m        (ex1_m),
      .ex1_b        (ex1_b),
      .ex1_l        (ex1_l),
      .ex1_gpr      (ex1_gpr),
      .ex1_sdata    (ex1_sdata),
      .ex1_aux_we   (ex1_aux_we),
      .ex1_aux_idx  (ex1_aux_idx),
      .ex1_aux_data (ex1_aux_data),
      .ex1_gpr_data (ex1_gpr_data),
      .ex1_exc      (ex1_exc),
      .ex1_badaddr  (ex1_badaddr),
      .ex1_mmio     (ex1_mmio),
      .adv_ex2      (adv_ex2),
      .adv_ex3      (adv_ex3),
      .adv_wb       (adv_wb),
      .flush_all    (flush_all),
      .wb_commit    (wb_commit),
      .stall_ex2    (stall_ex2),
      .ex3_ld_data  (ex3_ld_data),
      .ex3_mc       (ex3_mc),
      .wb_mmio_go   (wb_mmio_go),
      .wb_stall     (wb_stall),
      .wb_mmio_rdata(wb_mmio_rdata),
      .wb_mmio_err  (wb_mmio_err),
      .sb_empty     (sb_empty),
      .ld_req_valid (ld_req_valid),
      .ld_req_addr  (ld_req_addr),
      .ld_gnt       (ld_gnt),
      .ld_rsp_valid (ld_rsp_valid),
      .ld_rsp_data  (ld_rsp_data),
      .ld_rsp_err   (ld_rsp_err),
      .sb_req_valid (sb_req_valid),
      .sb_req_ready (sb_req_ready),
      .sb_req_addr  (sb_req_addr),
      .sb_req_data  (sb_req_data),
      .sb_req_mask  (sb_req_mask),
      .sb_req_urgent(sb_req_urgent),
      .mmio_req     (mmio_req),
      .mmio_write   (mmio_write),
      .mmio_addr    (mmio_addr),
      .mmio_wdata   (mmio_wdata),
      .mmio_wstrb   (mmio_wstrb),
      .mmio_ack     (mmio_ack),
      .mmio_rdata   (mmio_rdata),
      .mmio_err     (mmio_err)
  );

  always #5 clk = !clk;

  // ===========================================================================
  // Test state
  // ===========================================================================
  integer               seed = 1;
  integer               random_cycles = 6000;
  integer               errors = 0;
  integer               cycles = 0;
  integer               next_id = 0;
  integer               stall_run = 0;

  logic    [DATA_W-1:0] phys_mem              [MEM_WORDS];
  bit                   phys_bad              [MEM_WORDS];
  logic    [DATA_W-1:0] arch_mem              [MEM_WORDS];
  bit                   arch_bad              [MEM_WORDS];
  logic    [WORD_W-1:0] mmio_regs             [MMIO_REGS];
  store_t               pending_stores        [        $];

  bundle_t              stage_ex1;
  bundle_t              stage_ex2;
  bundle_t              stage_ex3;
  bundle_t              stage_wb;
  bundle_t              issue_queue           [        $];

  // environment knobs
  integer               gnt_percent = 75;
  integer               drain_percent = 50;
  integer               irq_percent = 0;
  integer               hold_percent = 3;
  integer               bubble_percent = 15;
  bit                   random_issue = 0;
  bit                   rsp_garbage = 1;

  // DMEM model state
  bit                   rsp_due               [        2];
  logic    [DATA_W-1:0] rsp_data_due          [        2];
  logic    [       1:0] rsp_err_due           [        2];
  bit                   gnt_allow             [        2];

  // port values sampled before the clock edge
  bit                   edge_gnt              [        2];
  integer               edge_ld_word          [        2];
  bit                   edge_drain;
  integer               edge_drain_word;
  logic    [DATA_W-1:0] edge_drain_data;
  logic    [       7:0] edge_drain_mask;

  // register-space model state
  integer               mmio_delay = -1;
  integer               mmio_seen_count = 0;
  integer               mmio_owner = -1;
  integer               mmio_fixed_delay = 0;
  bit                   flush_at_mmio = 0;
  bit                   go_with_flush = 0;

  // coverage counters
  integer               cover_forward = 0;
  integer               cover_hazard = 0;
  integer               cover_mc = 0;
  integer               cover_mmio = 0;
  integer               cover_urgent = 0;
  integer               cover_drains = 0;
  integer               cover_commits = 0;
  integer               cover_flushes = 0;
  integer               cover_loads = 0;
  integer               cover_circ_wrap = 0;
  integer               cover_space_stall = 0;
  integer               cover_soft_orphan = 0;

  always @(posedge clk) begin
    cycles = cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      errors++;
      $error("watchdog expired after %0d cycles", cycles);
      $finish;
    end
  end

  // ===========================================================================
  // Reference model of the address generation
  // ===========================================================================
  function automatic logic [WORD_W-1:0] rev32(input logic [WORD_W-1:0] value);
    logic [WORD_W-1:0] result;
    for (int i = 0; i < WORD_W; i++) result[i] = value[WORD_W-1-i];
    return result;
  endfunction

  function automatic logic [WORD_W-1:0] circ(input logic [WORD_W-1:0] p, input logic [WORD_W-1:0] m,
                                             input logic [WORD_W-1:0] b,
                                             input logic [WORD_W-1:0] l);
    logic [WORD_W-1:0] q;
    q = p + m;
    if (l == 0) return q;
    if (!m[WORD_W-1] && (q >= b + l)) return q - l;
    if (m[WORD_W-1] && (q < b)) return q + l;
    return q;
  endfunction

  function automatic integer size_bytes(input logic [2:0] size);
    case (size)
      `RDN_LS_B, `RDN_LS_BU: return 1;
      `RDN_LS_H, `RDN_LS_HU: return 2;
      `RDN_LS_W: return 4;
      default: return 8;
    endcase
  endfunction

  function automatic bit in_mmio(input logic [WORD_W-1:0] ea);
    return (ea >= `RDN_MMIO_BASE) && (ea < `RDN_MMIO_BASE + `RDN_MMIO_BYTES);
  endfunction

  function automatic bit in_dmem(input logic [WORD_W-1:0] ea);
    return ea < `RDN_DMEM_BYTES;
  endfunction

  // The model of one bundle's EX1 results: effective address, exception,
  // register-space flag and address-register updates.
  task automatic model_bundle(inout bundle_t bundle);
    bit space_used;
    space_used = 0;
    for (int k = 0; k < 2; k++) begin
      logic [4:0] op;
      logic [1:0] mode;
      logic [2:0] size;
      logic signed [12:0] imm13;
      logic signed [13:0] imm14;
      logic [WORD_W-1:0] ea;
      logic [WORD_W-1:0] areg;
      syl_t s;
      s = bundle.slot[k];
      s.kind = KIND_NONE;
      s.exc = 0;
      s.mmio = 0;
      s.aux_we = 0;
      s.aux_idx = 0;
      s.aux_data = 0;
      s.gpr_data = 0;
      s.ea = 0;
      if (s.valid) begin
        op = s.syl[30:26];
        mode = s.syl[20:19];
        size = s.syl[15:13];
        imm13 = s.syl[12:0];
        imm14 = s.syl[15:2];
        if (op == `RDN_OP_LD) s.kind = KIND_LOAD;
        else if (op == `RDN_OP_ST) s.kind = KIND_STORE;
        else s.kind = KIND_AREG;
        if (s.kind == KIND_AREG) begin
          case (mode)
            0: areg = s.p;
            1: areg = s.m;
            2: areg = s.b;
            default: areg = s.l;
          endcase
          s.aux_idx = {mode, s.syl[18:16]};
          case (s.syl[1:0])
            0: begin
              s.aux_we   = 1;
              s.aux_data = s.gpr;
            end
            1: s.gpr_data = areg;
            default: begin
              s.aux_we   = 1;
              s.aux_data = areg + WORD_W'(imm14);
            end
          endcase
        end else begin
          ea = (mode == `RDN_AM_OFFSET) ? s.p + WORD_W'(imm13) : s.p;
          s.ea = ea;
          s.aux_idx = {2'b00, s.syl[18:16]};
          s.aux_we = (mode != `RDN_AM_OFFSET);
          case (mode)
            `RDN_AM_POSTINC: s.aux_data = s.p + WORD_W'(imm13);
            `RDN_AM_CIRC: s.aux_data = circ(s.p, s.m, s.b, s.l);
            `RDN_AM_BITREV: s.aux_data = rev32(rev32(s.p) + rev32(s.m));
            default: s.aux_data = 0;
          endcase
          if (ea % size_bytes(size) != 0) s.exc = `RDN_CAUSE_MISALIGN;
          else if (!in_dmem(ea) && !in_mmio(ea)) s.exc = `RDN_CAUSE_ACCESS;
          else if (in_mmio(ea) && size != `RDN_LS_W) s.exc = `RDN_CAUSE_ACCESS;
          else if (in_mmio(ea) && space_used) s.exc = `RDN_CAUSE_ACCESS;
          if (in_mmio(ea)) space_used = 1;
          s.mmio = in_mmio(ea) && (s.exc == 0);
        end
      end
      bundle.slot[k] = s;
    end
  endtask

  // ===========================================================================
  // Memory helpers
  // ===========================================================================
  function automatic logic [7:0] access_mask(input logic [WORD_W-1:0] ea, input logic [2:0] size);
    return 8'((1 << size_bytes(size)) - 1) << ea[2:0];
  endfunction

  function automatic logic [DATA_W-1:0] lane_data(
      input logic [DATA_W-1:0] sdata, input logic [WORD_W-1:0] ea, input logic [2:0] size);
    return sdata << (8 * ea[2:0]);
  endfunction

  function automatic logic [DATA_W-1:0] merge(
      input logic [DATA_W-1:0] old_word, input logic [DATA_W-1:0] new_word, input logic [7:0] mask);
    logic [DATA_W-1:0] result;
    result = old_word;
    for (int i = 0; i < 8; i++) if (mask[i]) result[8*i+:8] = new_word[8*i+:8];
    return result;
  endfunction

  function automatic logic [DATA_W-1:0] load_value(
      input logic [DATA_W-1:0] word, input logic [WORD_W-1:0] ea, input logic [2:0] size);
    logic [DATA_W-1:0] shifted;
    shifted = word >> (8 * ea[2:0]);
    case (size)
      `RDN_LS_B: return DATA_W'(signed'(shifted[7:0]));
      `RDN_LS_BU: return DATA_W'(shifted[7:0]);
      `RDN_LS_H: return DATA_W'(signed'(shifted[15:0]));
      `RDN_LS_HU: return DATA_W'(shifted[15:0]);
      `RDN_LS_W: return DATA_W'(shifted[31:0]);
      default: return word;
    endcase
  endfunction

  function automatic bit is_partial(input syl_t s);
    return (s.kind == KIND_STORE) && (s.syl[15:13] != `RDN_LS_D);
  endfunction

  // ===========================================================================
  // Bundle construction
  // ===========================================================================
  function automatic logic [WORD_W-1:0] enc_ls(input integer kind, input logic [4:0] reg_index,
                                               input logic [1:0] mode, input logic [2:0] preg,
                                               input logic [2:0] size, input integer offset);
    logic [4:0] op;
    op = (kind == KIND_LOAD) ? `RDN_OP_LD : `RDN_OP_ST;
    return {1'b1, op, reg_index, mode, preg, size, 13'(offset)};
  endfunction

  function automatic logic [WORD_W-1:0] enc_areg(input logic [1:0] func, input logic [1:0] kind,
                                                 input logic [2:0] index, input integer imm);
    return {1'b1, `RDN_OP_AGU, 5'd7, kind, index, 14'(imm), func};
  endfunction

  function automatic syl_t empty_syl();
    syl_t s;
    s.valid = 0;
    s.syl = $urandom;
    s.p = $urandom;
    s.m = $urandom;
    s.b = $urandom;
    s.l = $urandom;
    s.gpr = $urandom;
    s.sdata = {$urandom, $urandom};
    s.kind = KIND_NONE;
    s.got_data = 0;
    s.got_mc = 0;
    return s;
  endfunction

  function automatic syl_t ls_syl(input integer kind, input logic [1:0] mode,
                                  input logic [2:0] size, input logic [WORD_W-1:0] p,
                                  input integer offset, input logic [WORD_W-1:0] m,
                                  input logic [WORD_W-1:0] b, input logic [WORD_W-1:0] l);
    syl_t s;
    logic [4:0] reg_index;
    s = empty_syl();
    reg_index = 5'($urandom_range(0, 15) * 2);
    s.valid = 1;
    s.syl = enc_ls(kind, reg_index, mode, 3'($urandom), size, offset);
    s.p = p;
    s.m = m;
    s.b = b;
    s.l = l;
    return s;
  endfunction

  task automatic push_bundle(input syl_t s0, input syl_t s1);
    bundle_t bundle;
    bundle.valid = 1;
    bundle.id = next_id++;
    bundle.slot[0] = s0;
    bundle.slot[1] = s1;
    bundle.mmio_seen = 0;
    bundle.mmio_rdata = 0;
    bundle.mmio_err = 0;
    model_bundle(bundle);
    issue_queue.push_back(bundle);
  endtask

  function automatic logic [2:0] pick_size(input integer kind);
    logic [2:0] sizes_ld[6] = '{`RDN_LS_B, `RDN_LS_BU, `RDN_LS_H, `RDN_LS_HU, `RDN_LS_W, `RDN_LS_D};
    logic [2:0] sizes_st[4] = '{`RDN_LS_B, `RDN_LS_H, `RDN_LS_W, `RDN_LS_D};
    if (kind == KIND_LOAD) return sizes_ld[$urandom_range(0, 5)];
    return sizes_st[$urandom_range(0, 3)];
  endfunction

  function automatic syl_t random_syl();
    integer pick;
    integer kind;
    integer bytes;
    logic [2:0] size;
    logic [WORD_W-1:0] p;
    integer offset;
    integer entries;
    syl_t s;
    pick = $urandom_range(0, 99);
    if (pick < 12) begin
      s = empty_syl();
      s.valid = 1;
      s.syl =
          enc_areg(2'($urandom_range(0, 2)), 2'($urandom), 3'($urandom), $urandom_range(0, 16383));
      return s;
    end
    kind = (pick < 55) ? KIND_LOAD : KIND_STORE;
    size = pick_size(kind);
    bytes = size_bytes(size);
    p = WINDOW_BASE + WORD_W'($urandom_range(0, WINDOW_BYTES / bytes - 1) * bytes);
    offset = ($urandom_range(0, 8) - 4) * bytes;
    pick = $urandom_range(0, 99);
    if (pick < 3) offset = offset + 1 + $urandom_range(0, bytes > 1 ? bytes - 2 : 0);
    if (pick >= 3 && pick < 5) begin
      case ($urandom_range(
          0, 3
      ))
        0: p = 32'h0004_0000;
        1: p = 32'h3FFF_FFF8;
        2: p = 32'h4001_0000;
        default: p = 32'hFFFF_FFF0;
      endcase
      offset = 0;
    end
    if (pick >= 5 && pick < 10) begin
      p = `RDN_MMIO_BASE + WORD_W'($urandom_range(0, 300) * 4);
      if ($urandom_range(0, 9) == 0) p = `RDN_MMIO_BASE + 32'h8000;
      offset = 0;
      if ($urandom_range(0, 4) != 0) size = `RDN_LS_W;
    end
    pick = $urandom_range(0, 99);
    if (pick < 50) begin
      s = ls_syl(kind, `RDN_AM_OFFSET, size, p, offset, $urandom, $urandom, $urandom);
    end else if (pick < 70) begin
      s = ls_syl(kind, `RDN_AM_POSTINC, size, p, offset, $urandom, $urandom, $urandom);
    end else if (pick < 90) begin
      logic [WORD_W-1:0] b;
      logic [WORD_W-1:0] l;
      logic [WORD_W-1:0] m;
      entries = $urandom_range(1, 8);
      b = WINDOW_BASE + WORD_W'($urandom_range(0, 7) * 8);
      l = WORD_W'(entries * bytes);
      m = WORD_W'($urandom_range(0, entries) * bytes);
      if ($urandom_range(0, 1)) m = -m;
      if ($urandom_range(0, 9) == 0) l = 0;
      s = ls_syl(kind, `RDN_AM_CIRC, size, b + WORD_W'($urandom_range(0, entries - 1) * bytes), 0,
                 m, b, l);
    end else begin
      s = ls_syl(kind, `RDN_AM_BITREV, size, p, 0, WORD_W'(8 << $urandom_range(0, 3)), $urandom,
                 $urandom);
    end
    s.sdata = {$urandom, $urandom};
    return s;
  endfunction

  task automatic push_random_bundle();
    syl_t s0;
    syl_t s1;
    s0 = empty_syl();
    s1 = empty_syl();
    case ($urandom_range(
        0, 9
    ))
      0: ;
      1, 2, 3: s0 = random_syl();
      4: s1 = random_syl();
      default: begin
        s0 = random_syl();
        s1 = random_syl();
      end
    endcase
    push_bundle(s0, s1);
  endtask

  // ===========================================================================
  // DMEM port model
  // ===========================================================================
  // Slot 1 loses a bank conflict to slot 0, and either slot is refused at
  // random.
  wire same_bank = ld_req_valid[0] && ld_req_valid[1] &&
                   (ld_req_addr[2:0] == ld_req_addr[WORD_ADDR_W+:3]);
  assign ld_gnt[0] = ld_req_valid[0] && gnt_allow[0];
  assign ld_gnt[1] = ld_req_valid[1] && gnt_allow[1] && !same_bank;

  function automatic bit store_is_noop(input store_t st);
    if (st.mask == 8'hFF && phys_bad[st.word]) return 0;
    return merge(phys_mem[st.word], st.data, st.mask) == phys_mem[st.word];
  endfunction

  task automatic skip_noop_stores();
    while (pending_stores.size() > 0 && store_is_noop(
        pending_stores[0]
    ))
      void'(pending_stores.pop_front());
  endtask

  // A drain must leave memory in the state after some longer prefix of the
  // committed stores, which holds only if entries drain in allocation order
  // and coalesce with their own neighbours alone.
  task automatic check_drain(input integer word, input logic [DATA_W-1:0] data,
                             input logic [7:0] mask);
    logic [DATA_W-1:0] new_word;
    logic [DATA_W-1:0] replay;
    integer used;
    new_word = merge(phys_mem[word], data, mask);
    skip_noop_stores();
    used   = 0;
    replay = phys_mem[word];
    for (int j = 0; j < pending_stores.size(); j++) begin
      if (pending_stores[j].word != word) break;
      replay = merge(replay, pending_stores[j].data, pending_stores[j].mask);
      if (replay == new_word) begin
        used = j + 1;
        break;
      end
    end
    // a drain that changes nothing matches the current prefix
    if (used == 0 && new_word == phys_mem[word] && !(mask == 8'hFF && phys_bad[word])) return;
    if (used == 0) begin
      for (int j = 0; j < pending_stores.size() && j < 6; j++) begin
        $display("  pending %0d: word %h mask %h data %h", j, pending_stores[j].word,
                 pending_stores[j].mask, pending_stores[j].data);
      end
      errors++;
      $error(
          "drain of word %h data %h mask %h matches no prefix of the committed stores (head %0s)",
          word, data, mask, pending_stores.size() ? $sformatf("%h", pending_stores[0].word)
          : "none");
    end
    repeat (used) void'(pending_stores.pop_front());
  endtask

  task automatic sample_ports();
    for (int k = 0; k < 2; k++) begin
      edge_gnt[k] = ld_gnt[k];
      edge_ld_word[k] = int'(ld_req_addr[k*WORD_ADDR_W+:WORD_ADDR_W]);
    end
    edge_drain = sb_req_valid && sb_req_ready;
    edge_drain_word = int'(sb_req_addr);
    edge_drain_data = sb_req_data;
    edge_drain_mask = sb_req_mask;
  endtask

  task automatic dmem_edge();
    // loads read before the drain write of the same cycle
    for (int k = 0; k < 2; k++) begin
      integer word;
      rsp_due[k] = 0;
      if (edge_gnt[k]) begin
        word = edge_ld_word[k];
        rsp_due[k] = 1;
        rsp_data_due[k] = phys_bad[word] ? {$urandom, $urandom} : phys_mem[word];
        rsp_err_due[k] = phys_bad[word] ? `RDN_DMEM_ERR_UNCORR : ($urandom_range(0, 9) == 0) ?
            `RDN_DMEM_ERR_CORR : `RDN_DMEM_ERR_NONE;
      end
    end
    if (edge_drain) begin
      cover_drains++;
      if ($test$plusargs("trace"))
        $display(
            "cycle %0d: drain word %h mask %h data %h",
            cycles,
            edge_drain_word,
            edge_drain_mask,
            edge_drain_data
        );
      check_drain(edge_drain_word, edge_drain_data, edge_drain_mask);
      phys_mem[edge_drain_word] =
          merge(phys_mem[edge_drain_word], edge_drain_data, edge_drain_mask);
      if (edge_drain_mask == 8'hFF) phys_bad[edge_drain_word] = 0;
    end
  endtask

  task automatic dmem_drive();
    for (int k = 0; k < 2; k++) begin
      ld_rsp_valid[k] = rsp_due[k];
      ld_rsp_data[k*DATA_W+:DATA_W] = rsp_due[k] ? rsp_data_due[k] :
                                      (rsp_garbage ? {$urandom, $urandom} : '0);
      ld_rsp_err[k*2+:2] = rsp_due[k] ? rsp_err_due[k] : 2'($urandom);
      gnt_allow[k] = ($urandom_range(0, 99) < gnt_percent);
    end
    sb_req_ready = ($urandom_range(0, 99) < drain_percent);
  endtask

  // ===========================================================================
  // Register-space model
  // ===========================================================================
  function automatic integer wb_mmio_slot();
    for (int k = 0; k < 2; k++) if (stage_wb.valid && stage_wb.slot[k].mmio) return k;
    return -1;
  endfunction

  task automatic mmio_drive();
    mmio_ack   = 0;
    mmio_rdata = $urandom;
    mmio_err   = $urandom;
    if (rst_n && !mmio_req && mmio_delay > 0) begin
      errors++;
      $error("register-space request withdrawn before its acknowledge");
    end
    if (!mmio_req || !rst_n) begin
      mmio_delay = -1;
      return;
    end
    if (mmio_delay < 0) begin
      integer k;
      // a new request: it must belong to the WB bundle and follow every store
      mmio_seen_count++;
      cover_mmio++;
      k = wb_mmio_slot();
      skip_noop_stores();
      if (pending_stores.size() != 0) begin
        errors++;
        $error("register-space access started with %0d committed stores not in memory",
               pending_stores.size());
      end
      if (k < 0 || stage_wb.mmio_seen) begin
        errors++;
        $error("register-space request without a register-space access at WB");
      end else begin
        syl_t s;
        s = stage_wb.slot[k];
        stage_wb.mmio_seen = 1;
        mmio_owner = stage_wb.id;
        if (mmio_addr !== 20'(s.ea - `RDN_MMIO_BASE) || mmio_write !== (s.kind == KIND_STORE) ||
            (s.kind == KIND_STORE && mmio_wdata !== s.sdata[31:0]) ||
            mmio_wstrb !== ((s.kind == KIND_STORE) ? 4'hF : 4'h0)) begin
          errors++;
          $error(
              "register-space request %h write %b data %h strobes %h, expected EA %h data %h kind %0d",
              mmio_addr, mmio_write, mmio_wdata, mmio_wstrb, s.ea, s.sdata[31:0], s.kind);
        end
      end
      mmio_delay = (mmio_fixed_delay > 0) ? mmio_fixed_delay : $urandom_range(1, 4);
    end
    mmio_delay--;
    if (mmio_delay == 0) begin
      integer index;
      bit fail;
      index = int'(mmio_addr[9:2]);
      fail = mmio_addr[15];
      mmio_ack = 1;
      mmio_err = fail;
      mmio_rdata = fail ? 32'h0 : mmio_regs[index];
      if (stage_wb.valid && stage_wb.id == mmio_owner) begin
        stage_wb.mmio_rdata = mmio_rdata;
        stage_wb.mmio_err   = fail;
      end
      if (mmio_write && !fail) mmio_regs[index] = mmio_wdata;
      mmio_delay = -2;
    end
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================
  task automatic check_ex1();
    for (int k = 0; k < 2; k++) begin
      syl_t s;
      s = stage_ex1.slot[k];
      if (!stage_ex1.valid || !s.valid) continue;
      if (ex1_exc[k*5+:5] !== s.exc || ex1_mmio[k] !== s.mmio || ex1_aux_we[k] !== s.aux_we) begin
        errors++;
        $error("bundle %0d slot %0d syl %h p %h: exc %0d mmio %b aux_we %b, expected %0d %b %b",
               stage_ex1.id, k, s.syl, s.p, ex1_exc[k*5+:5], ex1_mmio[k], ex1_aux_we[k], s.exc,
               s.mmio, s.aux_we);
      end
      if (s.kind != KIND_AREG && ex1_badaddr[k*WORD_W+:WORD_W] !== s.ea) begin
        errors++;
        $error("bundle %0d slot %0d: EA %h, expected %h", stage_ex1.id, k,
               ex1_badaddr[k*WORD_W+:WORD_W], s.ea);
      end
      if (s.aux_we && (ex1_aux_idx[k*5+:5] !== s.aux_idx ||
                       ex1_aux_data[k*WORD_W+:WORD_W] !== s.aux_data)) begin
        errors++;
        $error("bundle %0d slot %0d syl %h p %h m %h b %h l %h: aux %h = %h, expected %h = %h",
               stage_ex1.id, k, s.syl, s.p, s.m, s.b, s.l, ex1_aux_idx[k*5+:5],
               ex1_aux_data[k*WORD_W+:WORD_W], s.aux_idx, s.aux_data);
      end
      if (s.kind == KIND_AREG && s.syl[1:0] == `RDN_AGU_MOVRA &&
          ex1_gpr_data[k*WORD_W+:WORD_W] !== s.gpr_data) begin
        errors++;
        $error("bundle %0d slot %0d: MOVRA %h, expected %h", stage_ex1.id, k,
               ex1_gpr_data[k*WORD_W+:WORD_W], s.gpr_data);
      end
    end
  endtask

  // exceptions the bundle raises at WB, from the model
  function automatic bit wb_exception();
    for (int k = 0; k < 2; k++) begin
      syl_t s;
      s = stage_wb.slot[k];
      if (!s.valid) continue;
      if (s.exc != 0) return 1;
      if ((s.kind == KIND_LOAD || is_partial(s)) && !s.mmio && arch_bad[s.ea[17:3]]) return 1;
    end
    return 0;
  endfunction

  // results of the WB bundle against the architectural memory
  task automatic check_wb_results(input bit check_mmio);
    for (int k = 0; k < 2; k++) begin
      syl_t s;
      bit   expect_mc;
      s = stage_wb.slot[k];
      if (!s.valid || s.exc != 0 || s.kind == KIND_AREG) continue;
      if (s.mmio) begin
        if (!check_mmio) continue;
        if (!stage_wb.mmio_seen) begin
          errors++;
          $error("bundle %0d: register-space access never performed", stage_wb.id);
        end
        if (wb_mmio_err !== stage_wb.mmio_err ||
            (s.kind == KIND_LOAD && !stage_wb.mmio_err && wb_mmio_rdata !== stage_wb.mmio_rdata)) begin
          errors++;
          $error("bundle %0d: register-space result %h err %b, expected %h err %b", stage_wb.id,
                 wb_mmio_rdata, wb_mmio_err, stage_wb.mmio_rdata, stage_wb.mmio_err);
        end
        continue;
      end
      expect_mc = (s.kind == KIND_LOAD || is_partial(s)) && arch_bad[s.ea[17:3]];
      if (s.got_mc !== expect_mc) begin
        errors++;
        $error("bundle %0d slot %0d EA %h: machine check %b, expected %b", stage_wb.id, k, s.ea,
               s.got_mc, expect_mc);
      end
      if (expect_mc) cover_mc++;
      if (s.kind == KIND_LOAD && !expect_mc) begin
        logic [DATA_W-1:0] expect_data;
        cover_loads++;
        expect_data = load_value(arch_mem[s.ea[17:3]], s.ea, s.syl[15:13]);
        if (s.got_data !== expect_data) begin
          errors++;
          $error("bundle %0d slot %0d syl %h EA %h: load %h, expected %h", stage_wb.id, k, s.syl,
                 s.ea, s.got_data, expect_data);
        end
      end
    end
  endtask

  task automatic commit_wb();
    cover_commits++;
    for (int k = 0; k < 2; k++) begin
      syl_t   s;
      store_t st;
      s = stage_wb.slot[k];
      if (!s.valid || s.kind != KIND_STORE || s.exc != 0 || s.mmio) continue;
      st.word = int'(s.ea[17:3]);
      st.mask = access_mask(s.ea, s.syl[15:13]);
      st.data = lane_data(s.sdata, s.ea, s.syl[15:13]);
      arch_mem[st.word] = merge(arch_mem[st.word], st.data, st.mask);
      if (st.mask == 8'hFF) arch_bad[st.word] = 0;
      pending_stores.push_back(st);
      if ($test$plusargs("trace"))
        $display(
            "cycle %0d: commit bundle %0d slot %0d word %h mask %h data %h",
            cycles,
            stage_wb.id,
            k,
            st.word,
            st.mask,
            st.data
        );
    end
  endtask

  // ===========================================================================
  // Cycle
  // ===========================================================================
  function automatic bundle_t no_bundle();
    bundle_t bundle;
    bundle.valid = 0;
    bundle.id = -1;
    bundle.slot[0] = empty_syl();
    bundle.slot[1] = empty_syl();
    bundle.mmio_seen = 0;
    bundle.mmio_rdata = 0;
    bundle.mmio_err = 0;
    return bundle;
  endfunction

  task automatic drive_ex1();
    if (!stage_ex1.valid && rst_n && !soft_reset && ($urandom_range(0, 99) >= bubble_percent)) begin
      if (issue_queue.size() == 0 && random_issue) push_random_bundle();
      if (issue_queue.size() > 0) stage_ex1 = issue_queue.pop_front();
    end
    for (int k = 0; k < 2; k++) begin
      syl_t s;
      s = stage_ex1.slot[k];
      ex1_valid[k] = stage_ex1.valid && s.valid;
      ex1_syl[k*WORD_W+:WORD_W] = s.syl;
      ex1_p[k*WORD_W+:WORD_W] = s.p;
      ex1_m[k*WORD_W+:WORD_W] = s.m;
      ex1_b[k*WORD_W+:WORD_W] = s.b;
      ex1_l[k*WORD_W+:WORD_W] = s.l;
      ex1_gpr[k*WORD_W+:WORD_W] = s.gpr;
      ex1_sdata[k*DATA_W+:DATA_W] = s.sdata;
    end
  endtask

  // One process runs every cycle for all callers. Verilator copies a task
  // into each place that calls it, and the copies of this one made the
  // build take over ten minutes.
  bit cycle_asked;

  task automatic cycle();
    cycle_asked = 1'b1;
    wait (!cycle_asked);
  endtask

  initial begin
    forever begin
      wait (cycle_asked);
      run_cycle();
      cycle_asked = 1'b0;
    end
  end

  task automatic run_cycle();
    bit commit;
    bit flush;
    bit hold;
    bit go;

    // after the edge: inputs of this cycle
    dmem_drive();
    mmio_drive();
    drive_ex1();
    #2;

    // pipeline control, from the settled stall outputs
    check_ex1();
    commit = 0;
    flush = 0;
    go = 0;
    if (go_with_flush && wb_mmio_slot() >= 0 && sb_empty && !mmio_req) begin
      // go and a flush in one cycle, also outside the issue-unit rule
      go = 1;
      flush = 1;
      go_with_flush = 0;
    end else if (flush_at_mmio && stage_wb.valid && mmio_req) begin
      // breaks the issue-unit rule on purpose to leave a request orphaned
      flush = 1;
      flush_at_mmio = 0;
    end else if (stage_wb.valid) begin
      if (wb_exception()) begin
        flush = 1;
      end else if (wb_mmio_slot() >= 0) begin
        go = 1;
        if (!wb_stall) begin
          if (stage_wb.mmio_err) flush = 1;
          else commit = 1;
        end
      end else if ($urandom_range(0, 99) < irq_percent) begin
        flush = 1;
      end else if (!wb_stall) begin
        commit = 1;
      end
    end
    if (!rst_n || soft_reset) begin
      commit = 0;
      flush = 0;
      go = 0;
    end
    hold = (stage_wb.valid && !commit && !flush) || ($urandom_range(0, 99) < hold_percent) ||
        !rst_n || soft_reset;
    if (wb_stall && !mmio_req && sb_space_stall_seen()) cover_space_stall++;
    if (stall_ex2 && !hold) stall_run++;
    else stall_run = 0;
    if (stall_run > STALL_LIMIT) begin
      errors++;
      $error("stall_ex2 held for %0d cycles", stall_run);
      stall_run = 0;
    end

    flush_all  = flush;
    wb_commit  = commit;
    wb_mmio_go = go;
    if (flush) begin
      adv_wb  = $urandom;
      adv_ex3 = $urandom;
      adv_ex2 = $urandom;
    end else begin
      adv_wb  = !hold;
      adv_ex3 = !hold && !stall_ex2;
      // with EX1 empty, EX2 may empty without a new bundle behind it
      adv_ex2 = !hold && !stall_ex2 && (stage_ex1.valid || $urandom_range(0, 1));
    end
    if (stage_wb.valid && (commit || flush))
      check_wb_results(commit || (stage_wb.mmio_seen && !wb_stall));
    if (sb_req_urgent) cover_urgent++;
    #1;

    // results leaving EX3
    if (!flush && adv_wb && stage_ex3.valid) begin
      for (int k = 0; k < 2; k++) begin
        stage_ex3.slot[k].got_data = ex3_ld_data[k*DATA_W+:DATA_W];
        stage_ex3.slot[k].got_mc   = ex3_mc[k];
      end
    end
    cover_count();
    sample_ports();

    @(posedge clk);
    dmem_edge();
    if (flush || soft_reset) begin
      cover_flushes++;
      stage_ex1 = no_bundle();
      stage_ex2 = no_bundle();
      stage_ex3 = no_bundle();
      stage_wb  = no_bundle();
    end else begin
      if (commit) begin
        commit_wb();
        stage_wb = no_bundle();
      end
      if (adv_wb) begin
        stage_wb  = stage_ex3;
        stage_ex3 = no_bundle();
      end
      if (adv_ex3) begin
        stage_ex3 = stage_ex2;
        stage_ex2 = no_bundle();
      end
      if (adv_ex2) begin
        stage_ex2 = stage_ex1;
        stage_ex1 = no_bundle();
      end
    end
    #1;
  endtask

  function automatic bit sb_space_stall_seen();
    return dut.sb_space_stall;
  endfunction

  task automatic cover_count();
    for (int k = 0; k < 2; k++) begin
      if (k == 0 && dut.g_slot[0].u_slot.grant_ok && dut.g_slot[0].u_slot.load_hit) cover_forward++;
      if (k == 1 && dut.g_slot[1].u_slot.grant_ok && dut.g_slot[1].u_slot.load_hit) cover_forward++;
    end
    if (dut.g_slot[0].u_slot.load_hazard || dut.g_slot[1].u_slot.load_hazard) cover_hazard++;
  endtask

  function automatic bit pipeline_empty();
    return !stage_ex1.valid && !stage_ex2.valid && !stage_ex3.valid && !stage_wb.valid &&
           issue_queue.size() == 0;
  endfunction

  task automatic run_until_idle(input integer limit);
    integer count;
    count = 0;
    while (!pipeline_empty() && count < limit) begin
      cycle();
      count++;
    end
    if (!pipeline_empty()) begin
      errors++;
      $error("pipeline did not empty within %0d cycles", limit);
    end
  endtask

  task automatic run_until_drained(input integer limit);
    integer count;
    integer saved;
    saved = drain_percent;
    drain_percent = 60;
    run_until_idle(limit);
    count = 0;
    while (!sb_empty && count < limit) begin
      cycle();
      count++;
    end
    drain_percent = saved;
    if (!sb_empty) begin
      errors++;
      $error("store buffer did not drain within %0d cycles", limit);
    end
  endtask

  task automatic reset_dut(input integer length);
    rst_n = 0;
    repeat (length) cycle();
    rst_n = 1;
    stage_ex1 = no_bundle();
    stage_ex2 = no_bundle();
    stage_ex3 = no_bundle();
    stage_wb = no_bundle();
    pending_stores.delete();
    for (int i = 0; i < MEM_WORDS; i++) begin
      arch_mem[i] = phys_mem[i];
      arch_bad[i] = phys_bad[i];
    end
  endtask

  // The core soft reset empties the pipeline and keeps the committed stores,
  // which must still reach memory.
  task automatic soft_reset_dut(input integer length);
    soft_reset = 1;
    repeat (length) cycle();
    soft_reset = 0;
    stage_ex1 = no_bundle();
    stage_ex2 = no_bundle();
    stage_ex3 = no_bundle();
    stage_wb = no_bundle();
  endtask

  // ===========================================================================
  // Directed sequences
  // ===========================================================================
  task automatic push_alone(input syl_t s0, input syl_t s1);
    push_bundle(s0, s1);
    run_until_idle(1000);
  endtask

  task automatic directed_circular();
    logic [WORD_W-1:0] p;
    logic [WORD_W-1:0] b;
    logic [WORD_W-1:0] l;
    logic [WORD_W-1:0] m;
    integer offset;
    integer strides[4] = '{4, -4, 12, -28};
    b = WINDOW_BASE + 32'h40;
    l = 40;
    foreach (strides[i]) begin
      p = b + 8;
      m = WORD_W'(strides[i]);
      offset = 8;
      for (int n = 0; n < 30; n++) begin
        syl_t s;
        logic [WORD_W-1:0] next_p;
        s = ls_syl(KIND_LOAD, `RDN_AM_CIRC, `RDN_LS_W, p, 0, m, b, l);
        push_bundle(s, empty_syl());
        next_p = circ(p, m, b, l);
        offset = ((offset + strides[i]) % 40 + 40) % 40;
        if (next_p != b + WORD_W'(offset)) begin
          errors++;
          $error("circular model step %h to %h, expected offset %0d", p, next_p, offset);
        end
        if (next_p != p + m) cover_circ_wrap++;
        p = next_p;
      end
    end
    run_until_idle(2000);
  endtask

  task automatic directed_bitrev();
    logic [WORD_W-1:0] p;
    logic [WORD_W-1:0] base;
    base = WINDOW_BASE + 32'h80;
    p = base;
    for (int n = 0; n < 32; n++) begin
      syl_t s;
      integer index;
      logic [3:0] rev_index;
      index = n % 16;
      if (index == 0) p = base;
      for (int i = 0; i < 4; i++) rev_index[i] = index[3-i];
      if (p != base + 4 * rev_index) begin
        errors++;
        $error("bit-reversed model step %0d at %h, expected %h", n, p, base + 4 * rev_index);
      end
      s = ls_syl(KIND_LOAD, `RDN_AM_BITREV, `RDN_LS_W, p, 0, 32'd32, 0, 0);
      push_bundle(s, empty_syl());
      p = rev32(rev32(p) + rev32(32'd32));
    end
    run_until_idle(2000);
  endtask

  function automatic syl_t store_at(input logic [WORD_W-1:0] ea, input logic [2:0] size);
    syl_t s;
    s = ls_syl(KIND_STORE, `RDN_AM_OFFSET, size, ea, 0, 0, 0, 0);
    s.sdata = {$urandom, $urandom};
    return s;
  endfunction

  function automatic syl_t load_at(input logic [WORD_W-1:0] ea, input logic [2:0] size);
    return ls_syl(KIND_LOAD, `RDN_AM_OFFSET, size, ea, 0, 0, 0, 0);
  endfunction

  task automatic directed_forwarding();
    logic [WORD_W-1:0] x;
    integer hits;
    integer hazards;
    x = WINDOW_BASE + 32'h20;
    hits = cover_forward;
    hazards = cover_hazard;
    bubble_percent = 0;

    // from the pipeline: full cover, then a covered byte
    push_bundle(store_at(x, `RDN_LS_W), empty_syl());
    push_bundle(load_at(x, `RDN_LS_W), load_at(x + 1, `RDN_LS_BU));
    push_bundle(store_at(x + 8, `RDN_LS_D), load_at(x + 8, `RDN_LS_H));
    push_bundle(load_at(x + 8, `RDN_LS_D), load_at(x + 12, `RDN_LS_W));

    // partial overlap behind a byte store in the pipeline
    push_bundle(store_at(x + 16, `RDN_LS_B), empty_syl());
    push_bundle(load_at(x + 16, `RDN_LS_W), empty_syl());
    run_until_idle(500);

    // from the buffer while the drain is blocked, then a partial overlap
    drain_percent = 0;
    push_bundle(store_at(x + 24, `RDN_LS_D), store_at(x + 32, `RDN_LS_H));
    repeat (3) push_bundle(empty_syl(), empty_syl());
    push_bundle(load_at(x + 24, `RDN_LS_W), load_at(x + 28, `RDN_LS_HU));
    push_bundle(load_at(x + 32, `RDN_LS_W), empty_syl());
    repeat (30) cycle();
    drain_percent = 50;
    run_until_drained(1000);
    bubble_percent = 15;

    if (cover_forward - hits < 5) begin
      errors++;
      $error("directed forwarding: %0d forwarded loads", cover_forward - hits);
    end
    if (cover_hazard - hazards < 2) begin
      errors++;
      $error("directed forwarding: %0d partial-overlap cycles", cover_hazard - hazards);
    end
  endtask

  task automatic directed_drain_order();
    logic [WORD_W-1:0] w0;
    integer drains;
    w0 = WINDOW_BASE + 32'h60;
    run_until_drained(1000);

    // Entries: w5, w0 (two coalesced bytes), w1, w0 again. The last byte store
    // must not join the older w0 entry, because w1 lies between them.
    drain_percent = 0;
    push_bundle(store_at(w0 + 40, `RDN_LS_D), empty_syl());
    push_bundle(store_at(w0, `RDN_LS_B), empty_syl());
    push_bundle(store_at(w0 + 1, `RDN_LS_B), empty_syl());
    push_bundle(store_at(w0 + 8, `RDN_LS_W), empty_syl());
    push_bundle(store_at(w0 + 2, `RDN_LS_B), empty_syl());
    run_until_idle(200);
    if (dut.u_sb.count_reg !== 4) begin
      errors++;
      $error("drain order: %0d entries, expected 4", dut.u_sb.count_reg);
    end
    drains = cover_drains;
    run_until_drained(200);
    if (cover_drains - drains != 4) begin
      errors++;
      $error("drain order: %0d drains, expected 4", cover_drains - drains);
    end

    // a full buffer raises the drain request and stalls WB
    drain_percent = 0;
    for (int i = 0; i < 12; i++)
      push_bundle(store_at(WINDOW_BASE + 8 * i, `RDN_LS_W), store_at(
                  WINDOW_BASE + 8 * i + 128, `RDN_LS_H));
    repeat (60) cycle();
    if (!sb_req_urgent) begin
      errors++;
      $error("full store buffer without sb_req_urgent");
    end
    drain_percent = 50;
    run_until_drained(2000);
  endtask

  task automatic directed_errors();
    integer z;
    integer z2;
    integer mcs;
    logic [WORD_W-1:0] za;
    logic [WORD_W-1:0] z2a;
    za  = WINDOW_BASE + 32'hA0;
    z2a = WINDOW_BASE + 32'hB0;
    z   = int'(za[17:3]);
    z2  = int'(z2a[17:3]);
    run_until_drained(1000);
    phys_bad[z] = 1;
    arch_bad[z] = 1;
    phys_bad[z2] = 1;
    arch_bad[z2] = 1;
    mcs = cover_mc;

    // partial store and load on a poisoned word, full store clears it
    push_alone(store_at(za + 3, `RDN_LS_B), empty_syl());
    push_alone(load_at(za, `RDN_LS_W), empty_syl());
    push_alone(store_at(za, `RDN_LS_D), empty_syl());
    push_alone(load_at(za + 4, `RDN_LS_W), store_at(za + 6, `RDN_LS_H));

    // an older full store in flight hides the error from a younger access
    push_bundle(store_at(z2a, `RDN_LS_D), empty_syl());
    push_bundle(store_at(z2a + 1, `RDN_LS_B), load_at(z2a, `RDN_LS_H));
    run_until_drained(1000);
    if (phys_bad[z] || phys_bad[z2]) begin
      errors++;
      $error("full-word stores left a poisoned word");
    end
  endtask

  task automatic directed_mmio();
    integer count;
    run_until_drained(1000);
    count = mmio_seen_count;
    drain_percent = 0;
    push_bundle(store_at(WINDOW_BASE, `RDN_LS_D), store_at(WINDOW_BASE + 8, `RDN_LS_W));
    push_bundle(store_at(WINDOW_BASE + 16, `RDN_LS_B), empty_syl());
    push_bundle(empty_syl(), store_at(`RDN_MMIO_BASE + 32'h10, `RDN_LS_W));
    repeat (40) cycle();
    if (mmio_seen_count != count) begin
      errors++;
      $error("register-space store overtook buffered stores");
    end
    drain_percent = 50;
    run_until_drained(1000);
    push_alone(load_at(`RDN_MMIO_BASE + 32'h10, `RDN_LS_W), load_at(WINDOW_BASE, `RDN_LS_W));
    push_alone(load_at(`RDN_MMIO_BASE + 32'h8004, `RDN_LS_W), empty_syl());
    push_alone(load_at(`RDN_MMIO_BASE + 32'h20, `RDN_LS_W), load_at(
               `RDN_MMIO_BASE + 32'h24, `RDN_LS_W));
    push_alone(store_at(`RDN_MMIO_BASE + 32'h20, `RDN_LS_H), empty_syl());
    run_until_drained(1000);
    if (mmio_seen_count - count != 3) begin
      errors++;
      $error("register-space accesses: %0d, expected 3", mmio_seen_count - count);
    end
  endtask

  task automatic directed_mmio_orphan();
    integer count;
    run_until_drained(1000);
    count = mmio_seen_count;
    mmio_fixed_delay = 6;
    flush_at_mmio = 1;
    push_alone(load_at(`RDN_MMIO_BASE + 32'h40, `RDN_LS_W), empty_syl());
    if (flush_at_mmio) begin
      errors++;
      $error("orphan test: the register-space request never started");
    end
    push_alone(empty_syl(), load_at(`RDN_MMIO_BASE + 32'h44, `RDN_LS_W));
    push_alone(store_at(`RDN_MMIO_BASE + 32'h48, `RDN_LS_W), empty_syl());
    go_with_flush = 1;
    push_alone(load_at(`RDN_MMIO_BASE + 32'h4C, `RDN_LS_W), empty_syl());
    push_alone(load_at(`RDN_MMIO_BASE + 32'h48, `RDN_LS_W), empty_syl());
    mmio_fixed_delay = 0;
    if (mmio_seen_count - count != 4) begin
      errors++;
      $error("orphan test: %0d register-space accesses, expected 4", mmio_seen_count - count);
    end
  endtask

  task automatic directed_faults();
    logic [WORD_W-1:0] bad_ea[6] = '{
        32'h0004_0000,
        32'h3FFF_FFFC,
        32'h4001_0000,
        32'hFFFF_FFF8,
        32'h0003_FFF8,
        32'h4000_FFFC
    };
    foreach (bad_ea[i]) push_alone(load_at(bad_ea[i], `RDN_LS_W), store_at(bad_ea[i], `RDN_LS_W));
    push_alone(load_at(WINDOW_BASE + 1, `RDN_LS_H), load_at(WINDOW_BASE + 2, `RDN_LS_W));
    push_alone(load_at(WINDOW_BASE + 4, `RDN_LS_D), store_at(WINDOW_BASE + 3, `RDN_LS_H));
    push_alone(load_at(`RDN_MMIO_BASE + 2, `RDN_LS_W), load_at(`RDN_MMIO_BASE + 8, `RDN_LS_D));
    run_until_drained(1000);
  endtask

  task automatic check_stores_landed(input string name);
    run_until_drained(2000);
    skip_noop_stores();
    if (pending_stores.size() != 0) begin
      errors++;
      $error("%s: %0d committed stores never reached memory", name, pending_stores.size());
    end
    for (int i = 0; i < MEM_WORDS; i++) begin
      if (phys_mem[i] !== arch_mem[i]) begin
        errors++;
        $error("%s: word %h holds %h, committed %h", name, i, phys_mem[i], arch_mem[i]);
        break;
      end
    end
  endtask

  // soft reset with committed stores buffered and loads in flight
  task automatic directed_soft_reset_stores();
    logic [WORD_W-1:0] x;
    x = WINDOW_BASE + 32'h40;
    run_until_drained(1000);

    // held in the buffer through the whole reset
    drain_percent = 0;
    bubble_percent = 0;
    push_bundle(store_at(x, `RDN_LS_D), store_at(x + 8, `RDN_LS_W));
    push_bundle(store_at(x + 17, `RDN_LS_B), store_at(x + 24, `RDN_LS_H));
    push_bundle(store_at(x + 32, `RDN_LS_D), empty_syl());
    run_until_idle(200);
    push_bundle(load_at(x, `RDN_LS_W), store_at(x + 40, `RDN_LS_D));
    push_bundle(load_at(x + 8, `RDN_LS_D), load_at(x + 16, `RDN_LS_W));
    repeat (3) cycle();
    soft_reset_dut(4);
    drain_percent = 50;
    check_stores_landed("soft reset with the drain blocked");

    // draining while the reset is held, then a bundle in its first cycle
    drain_percent = 0;
    for (int i = 0; i < 4; i++)
      push_bundle(store_at(x + 8 * i, `RDN_LS_W), store_at(x + 8 * i + 64, `RDN_LS_B));
    run_until_idle(200);
    drain_percent = 50;
    soft_reset_dut(8);
    push_bundle(load_at(x + 8, `RDN_LS_W), store_at(x + 72, `RDN_LS_D));
    cycle();
    bubble_percent = 15;
    check_stores_landed("soft reset while draining");
  endtask

  // soft reset with a register-space request outstanding
  task automatic directed_soft_reset_mmio();
    integer count;
    integer delays[3] = '{12, 3, 6};
    integer lengths[3] = '{3, 8, 2};
    run_until_drained(1000);
    count = mmio_seen_count;
    foreach (delays[i]) begin
      mmio_fixed_delay = delays[i];
      push_bundle(load_at(`RDN_MMIO_BASE + 32'h50 + 4 * i, `RDN_LS_W), empty_syl());
      for (int n = 0; n < 200 && !mmio_req; n++) cycle();
      if (!mmio_req) begin
        errors++;
        $error("soft reset test: the register-space request never started");
      end
      cycle();
      soft_reset_dut(lengths[i]);
      if (mmio_req) cover_soft_orphan++;

      // the next access waits for the old acknowledge and gets its own answer
      push_alone(store_at(`RDN_MMIO_BASE + 32'h60, `RDN_LS_W), empty_syl());
      push_alone(load_at(`RDN_MMIO_BASE + 32'h60, `RDN_LS_W), empty_syl());
    end
    mmio_fixed_delay = 0;

    // an access waiting at WB for the buffer to drain is never made
    drain_percent = 0;
    push_bundle(store_at(WINDOW_BASE, `RDN_LS_D), empty_syl());
    push_bundle(store_at(`RDN_MMIO_BASE + 32'h64, `RDN_LS_W), empty_syl());
    repeat (20) cycle();
    soft_reset_dut(3);
    drain_percent = 50;
    run_until_drained(1000);
    if (mmio_seen_count - count != 9) begin
      errors++;
      $error("soft reset test: %0d register-space accesses, expected 9", mmio_seen_count - count);
    end
    if (cover_soft_orphan == 0) begin
      errors++;
      $error("soft reset test: no request outlived the soft reset");
    end
    check_stores_landed("soft reset with a register-space access");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 6000;
    void'($urandom(seed));
    for (int i = 0; i < MEM_WORDS; i++) begin
      phys_mem[i] = {$urandom, $urandom};
      arch_mem[i] = phys_mem[i];
      phys_bad[i] = 0;
      arch_bad[i] = 0;
    end
    for (int i = 0; i < MMIO_REGS; i++) mmio_regs[i] = $urandom;
    for (int k = 0; k < 2; k++) rsp_due[k] = 0;
    stage_ex1 = no_bundle();
    stage_ex2 = no_bundle();
    stage_ex3 = no_bundle();
    stage_wb  = no_bundle();

    reset_dut(3);

    // the first bundle enters EX1 in the first cycle after reset
    bubble_percent = 0;
    push_bundle(store_at(WINDOW_BASE, `RDN_LS_W), load_at(WINDOW_BASE + 8, `RDN_LS_W));
    cycle();
    bubble_percent = 15;
    run_until_drained(1000);

    $display("cycle %0d: directed_circular", cycles);
    directed_circular();
    $display("cycle %0d: directed_bitrev", cycles);
    directed_bitrev();
    $display("cycle %0d: directed_forwarding", cycles);
    directed_forwarding();
    $display("cycle %0d: directed_drain_order", cycles);
    directed_drain_order();
    $display("cycle %0d: directed_errors", cycles);
    directed_errors();
    $display("cycle %0d: directed_mmio", cycles);
    directed_mmio();
    $display("cycle %0d: directed_faults", cycles);
    directed_faults();
    $display("cycle %0d: directed_mmio_orphan", cycles);
    directed_mmio_orphan();
    $display("cycle %0d: directed_soft_reset_stores", cycles);
    directed_soft_reset_stores();
    $display("cycle %0d: directed_soft_reset_mmio", cycles);
    directed_soft_reset_mmio();

    // random traffic with backpressure, interrupts and a reset in mid-traffic
    random_issue = 1;
    irq_percent  = 1;
    for (int i = 0; i < random_cycles; i++) begin
      cycle();
      if (i == random_cycles / 4) soft_reset_dut($urandom_range(1, 8));
      if (i == random_cycles / 2) begin
        reset_dut(2);
        push_bundle(load_at(WINDOW_BASE + 8, `RDN_LS_D), store_at(WINDOW_BASE + 16, `RDN_LS_H));
        bubble_percent = 0;
        cycle();
        bubble_percent = 15;
      end
      if (i % 1000 == 250) begin
        integer word;
        random_issue = 0;
        run_until_drained(2000);
        repeat (2) begin
          word = int'(WINDOW_BASE[17:3]) + $urandom_range(0, WINDOW_BYTES / 8 - 1);
          phys_bad[word] = 1;
          arch_bad[word] = 1;
        end
        random_issue = 1;
      end
      if (i % 1000 == 500) gnt_percent = 30;
      if (i % 1000 == 800) gnt_percent = 75;
    end
    random_issue = 0;
    run_until_drained(5000);

    // memory must now match the architectural state
    skip_noop_stores();
    if (pending_stores.size() != 0) begin
      errors++;
      $error("%0d committed stores never reached memory", pending_stores.size());
    end
    for (int i = 0; i < MEM_WORDS; i++) begin
      if (phys_mem[i] !== arch_mem[i] || phys_bad[i] !== arch_bad[i]) begin
        errors++;
        $error("word %h: memory %h, architectural %h", i, phys_mem[i], arch_mem[i]);
        break;
      end
    end

    $display("commits %0d, loads %0d, flushes %0d, drains %0d, forwards %0d, hazards %0d",
             cover_commits, cover_loads, cover_flushes, cover_drains, cover_forward, cover_hazard);
    $display(
        "machine checks %0d, register accesses %0d, urgent cycles %0d, space stalls %0d, wraps %0d",
        cover_mc, cover_mmio, cover_urgent, cover_space_stall, cover_circ_wrap);
    if (cover_mc == 0 || cover_mmio == 0 || cover_urgent == 0 || cover_forward == 0 ||
        cover_hazard == 0 || cover_space_stall == 0) begin
      errors++;
      $error("a cover point was not reached");
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
