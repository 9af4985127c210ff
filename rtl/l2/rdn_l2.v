// =============================================================================
// rdn_l2.v : L2 instruction cache, lookup pipeline and line state
// =============================================================================

`include "rdn_defs.vh"

module rdn_l2 #(
    parameter SET_W = 9
) (
    input clk,
    input rst_n,

    // L1 requests and fills
    input          l1_req_valid,
    output         l1_req_ready,
    input  [ 25:0] l1_req_addr,
    input  [  1:0] l1_req_kind,
    output         l1_rsp_valid,
    output         l1_rsp_beat,
    output [255:0] l1_rsp_data,
    output [  1:0] l1_rsp_status,

    // bus error taken by a committed bundle
    input        l1_fault_valid,
    input [25:0] l1_fault_line,

    // L1 commands
    output        l1_cmd_valid,
    input         l1_cmd_ready,
    output [ 2:0] l1_cmd_op,
    output        l1_cmd_force,
    output [25:0] l1_cmd_addr,
    input         l1_cmd_done,

    // AXI master
    output         l2_ar_valid,
    input          l2_ar_ready,
    output [  1:0] l2_ar_id,
    output [ 31:0] l2_ar_addr,
    input          l2_r_valid,
    output         l2_r_ready,
    input  [  1:0] l2_r_id,
    input  [127:0] l2_r_data,
    input  [  1:0] l2_r_resp,
    input          l2_r_last,

    // register bus, window RDN_WIN_CACHE
    input                       rb_req,
    input                       rb_write,
    input  [`RDN_RB_ADDR_W-1:0] rb_addr,
    input  [              31:0] rb_wdata,
    input  [               3:0] rb_wstrb,
    output                      rb_ack,
    output [              31:0] rb_rdata,
    output                      rb_err,

    // error events: RDN_ERR_L2_DATA, _L2_TAG, _L2_BUS and _LOCK
    output        err_data_valid,
    output        err_data_uncorr,
    output [ 7:0] err_data_synd,
    output [31:0] err_data_addr,
    output        err_tag_valid,
    output        err_tag_uncorr,
    output [ 7:0] err_tag_synd,
    output [31:0] err_tag_addr,
    output        err_bus_valid,
    output        err_bus_uncorr,
    output [ 7:0] err_bus_synd,
    output [31:0] err_bus_addr,
    output        err_lock_valid,
    output        err_lock_uncorr,
    output [ 7:0] err_lock_synd,
    output [31:0] err_lock_addr
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam LINE_W = 26;
  localparam SETS = 1 << SET_W;
  localparam TAG_W = LINE_W - SET_W;
  localparam WAYS = 4;
  localparam WAY_W = 2;
  localparam MSHRS = 4;
  localparam ID_W = 2;
  localparam BANKS = 8;
  localparam DATA_ADDR_W = SET_W + WAY_W;
  localparam LINE_BITS = BANKS * 64;
  localparam SLOT_W = 2;
  localparam PLRU_W = 3;


  // ===========================================================================
  // Run flag
  // ===========================================================================
  // Ready outputs come from this flop, which is low during rst_n and the cycle
  // after it, so no transfer is taken while the cache is in reset.
  reg run_reg;
  always @(posedge clk) begin
    if (!rst_n) run_reg <= 1'b0;
    else run_reg <= 1'b1;
  end


  // ===========================================================================
  // Submodule wiring
  // ===========================================================================
  wire [       MSHRS-1:0] mshr_busy;
  wire [MSHRS*LINE_W-1:0] mshr_line;
  wire [ MSHRS*WAY_W-1:0] mshr_way;
  wire [       MSHRS-1:0] mshr_no_install;
  wire [       MSHRS-1:0] mshr_bus_error;
  wire [       MSHRS-1:0] mshr_prefetch;
  wire [       MSHRS-1:0] mshr_l1_wait;
  wire [       MSHRS-1:0] mshr_lock_wait;
  wire [       MSHRS-1:0] mshr_pin_wait;
  wire [       MSHRS-1:0] mshr_walk_wait;
  wire [MSHRS*SLOT_W-1:0] mshr_walk_slot;
  wire [       MSHRS-1:0] mshr_done;
  wire [       SET_W-1:0] r_set;
  wire [       WAY_W-1:0] r_way;
  wire [             1:0] r_beat;

  wire [  WAYS*TAG_W-1:0] tag_read;
  wire [        WAYS-1:0] tag_single;
  wire [        WAYS-1:0] tag_double;
  wire [      WAYS*8-1:0] tag_synd;

  wire [   LINE_BITS-1:0] data_read;
  wire [       BANKS-1:0] data_single;
  wire [       BANKS-1:0] data_double;
  wire [     BANKS*8-1:0] data_synd;

  wire                    cmdq_full;
  wire                    cmdq_idle;
  wire                    lock_valid;
  wire [      LINE_W-1:0] lock_addr;
  wire                    lock_ready;
  wire                    lock_done;

  wire                    prefetch_en;
  wire                    ctl_valid;
  wire                    ctl_inv_all;
  wire                    ctl_inv_line;
  wire                    ctl_walk;
  wire [      LINE_W-1:0] ctl_line;
  wire                    ctl_force;
  wire                    ctl_pin;
  wire [      SLOT_W-1:0] ctl_slot;

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================
  // stages A to E, one request in each
  localparam SRC_W = 5;
  localparam SRC_CPL = 0;
  localparam SRC_L1 = 1;
  localparam SRC_FIX = 2;
  localparam SRC_CTL = 3;
  localparam SRC_PF = 4;

  reg                  b_valid_reg;
  reg  [    SRC_W-1:0] b_src_reg;
  reg  [   LINE_W-1:0] b_line_reg;
  reg  [     ID_W-1:0] b_mshr_reg;
  reg                  b_inv_all_reg;
  reg                  b_inv_line_reg;
  reg                  b_walk_reg;
  reg                  b_force_reg;
  reg                  b_pin_reg;
  reg  [   SLOT_W-1:0] b_slot_reg;
  reg                  b_demand_reg;

  reg                  c_valid_reg;
  reg  [    SRC_W-1:0] c_src_reg;
  reg  [   LINE_W-1:0] c_line_reg;
  reg  [     ID_W-1:0] c_mshr_reg;
  reg                  c_inv_all_reg;
  reg                  c_inv_line_reg;
  reg                  c_walk_reg;
  reg                  c_force_reg;
  reg                  c_pin_reg;
  reg  [   SLOT_W-1:0] c_slot_reg;
  reg                  c_demand_reg;
  reg  [    TAG_W-1:0] c_tag_reg      [0:WAYS-1];
  reg  [     WAYS-1:0] c_single_reg;
  reg  [     WAYS-1:0] c_double_reg;
  reg  [   WAYS*8-1:0] c_synd_reg;

  reg                  d_valid_reg;
  reg                  d_rsp_reg;
  reg                  d_read_reg;
  reg                  d_bus_reg;
  reg  [   LINE_W-1:0] d_line_reg;
  reg  [    WAY_W-1:0] d_way_reg;

  reg                  e_valid_reg;
  reg                  e_phase_reg;
  reg                  e_rsp_reg;
  reg                  e_read_reg;
  reg                  e_bus_reg;
  reg  [   LINE_W-1:0] e_line_reg;
  reg  [    WAY_W-1:0] e_way_reg;
  reg  [LINE_BITS-1:0] e_data_reg;
  reg                  e_single_reg;
  reg                  e_double_reg;
  reg  [          7:0] e_synd_reg;

  // set state of the request in C, read in B
  wire [    SET_W-1:0] c_set;
  wire [     WAYS-1:0] set_valid;
  wire [     WAYS-1:0] set_refetch;
  wire [     WAYS-1:0] set_lock;
  wire [     WAYS-1:0] set_pin;
  wire [   PLRU_W-1:0] set_plru;

  assign c_set = c_line_reg[SET_W-1:0];
  wire       state_single;
  wire       state_double;
  wire [7:0] state_synd;

  // ===========================================================================
  // Stage advance
  // ===========================================================================
  wire       e_hold;
  wire       e_wb_try;
  wire       c_may_read;
  wire       c_go;
  wire       c_free;
  wire       b_free;
  wire       tag_write_try;
  wire       a_open;
  wire       walk_busy;
  wire       walk_done;
  wire       c_walk_hold;

  reg        cpl_l1_wait;
  reg        cpl_bus_error;

  always @(*) begin
    cpl_l1_wait   = mshr_l1_wait[c_mshr_reg];
    cpl_bus_error = mshr_bus_error[c_mshr_reg];
  end

  // E holds for the second beat of an L1 response.
  assign e_hold = e_valid_reg && e_rsp_reg && !e_phase_reg;
  assign e_wb_try = e_valid_reg && !e_phase_reg && e_read_reg && e_single_reg && !e_double_reg;
  assign c_may_read    = c_src_reg[SRC_L1] || (c_src_reg[SRC_CTL] && c_walk_reg) ||
                         (c_src_reg[SRC_CPL] && cpl_l1_wait && !cpl_bus_error);
  // an invalidate-all stays in C while its walk runs
  assign c_walk_hold = c_valid_reg && c_inv_all_reg && (walk_busy || (!cmdq_full && !walk_done));
  assign c_go = c_valid_reg && !e_hold && !(c_may_read && e_wb_try) && !c_walk_hold;
  assign c_free = !c_valid_reg || c_go;
  assign b_free = !b_valid_reg || c_free;
  assign tag_write_try = c_valid_reg && (c_src_reg[SRC_CPL] ||
                         ((c_single_reg & (set_valid | set_refetch)) != {WAYS{1'b0}}));
  assign a_open = run_reg && b_free && !tag_write_try && !walk_busy;

  // ===========================================================================
  // A: sources and arbitration
  // ===========================================================================
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire              cpl_found;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  ID_W-1:0] cpl_pick;
  wire              grant_cpl;
  wire              grant_l1;
  wire              grant_fix;
  wire              grant_ctl;
  wire              grant_pf;
  wire              grant;
  wire [LINE_W-1:0] grant_line;
  wire              l1_take;
  wire              l1_demand;
  wire              l1_lock;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else if (b_free) begin
      b_valid_reg <= grant;
    end
  end

  always @(posedge clk) begin
    if (b_free && grant) begin
      b_src_reg      <= {grant_pf, grant_ctl, grant_fix, grant_l1, grant_cpl};
      b_line_reg     <= grant_line;
      b_mshr_reg     <= cpl_pick;
      b_inv_all_reg  <= grant_ctl && ctl_inv_all;
      b_inv_line_reg <= grant_ctl && ctl_inv_line;
      b_walk_reg     <= grant_ctl && ctl_walk;
      b_force_reg    <= ctl_force;
      b_pin_reg      <= ctl_pin;
      b_slot_reg     <= ctl_slot;
      b_demand_reg   <= grant_l1 && l1_demand;
    end
  end

  // ===========================================================================
  // B: tag decode, with C's tag writes forwarded
  // ===========================================================================
  wire [WAYS-1:0] tag_wr_en;
  wire [SET_W-1:0] tag_wr_set;
  wire [WAYS*TAG_W-1:0] tag_wr_tag;

  rdn_l2_tags #(
      .WAYS (WAYS),
      .SETS (SETS),
      .SET_W(SET_W),
      .TAG_W(TAG_W)
  ) u_tags (
      .clk       (clk),
      .rd_en     (b_free && grant),
      .rd_set    (grant_line[SET_W-1:0]),
      .wr_en     (tag_wr_en),
      .wr_set    (tag_wr_set),
      .wr_tag    (tag_wr_tag),
      .tag       (tag_read),
      .err_single(tag_single),
      .err_double(tag_double),
      .syndrome  (tag_synd)
  );

  integer way_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
    end else if (c_free) begin
      c_valid_reg <= b_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (c_free && b_valid_reg) begin
      c_src_reg      <= b_src_reg;
      c_line_reg     <= b_line_reg;
      c_mshr_reg     <= b_mshr_reg;
      c_inv_all_reg  <= b_inv_all_reg;
      c_inv_line_reg <= b_inv_line_reg;
      c_walk_reg     <= b_walk_reg;
      c_force_reg    <= b_force_reg;
      c_pin_reg      <= b_pin_reg;
      c_slot_reg     <= b_slot_reg;
      c_demand_reg   <= b_demand_reg;
      c_synd_reg     <= tag_synd;
      for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
        if (tag_wr_en[way_index] && (tag_wr_set == b_line_reg[SET_W-1:0])) begin
          c_tag_reg[way_index]    <= tag_wr_tag[way_index*TAG_W+:TAG_W];
          c_single_reg[way_index] <= 1'b0;
          c_double_reg[way_index] <= 1'b0;
        end else begin
          c_tag_reg[way_index] <= tag_read[way_index*TAG_W+:TAG_W];
          c_single_reg[way_index] <= tag_single[way_index] && !b_src_reg[SRC_CPL] && !b_inv_all_reg;
          c_double_reg[way_index] <= tag_double[way_index] && !b_src_reg[SRC_CPL] && !b_inv_all_reg;
        end
      end
    end
  end

  // ===========================================================================
  // C: decision
  // ===========================================================================
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      WAYS-1:0] reserved;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      WAYS-1:0] tag_bad;
  wire                  do_alloc;
  wire [     WAY_W-1:0] alloc_way;
  wire [      ID_W-1:0] free_index;
  wire                  evict;
  wire [    LINE_W-1:0] evict_line;
  wire                  do_join;
  wire [      ID_W-1:0] match_index;
  wire                  set_l1;
  wire                  set_lock_wait;
  wire                  set_pin_wait;
  wire                  set_walk;
  wire                  do_read;
  wire [     WAY_W-1:0] read_way;
  wire                  do_rsp;
  wire                  rsp_bus;
  wire                  verdict_retry;
  wire                  verdict_locked;
  wire                  verdict_fill;
  wire                  verdict_refused;
  wire                  do_prefetch;
  wire                  inv_push;
  wire                  inv_bulk;
  wire [     MSHRS-1:0] cancel;
  wire                  do_install;
  wire                  do_again;
  wire [      WAYS-1:0] tag_write;
  wire [WAYS*TAG_W-1:0] tag_write_tag;
  wire                  tag_error;
  wire [     WAY_W-1:0] tag_event_way;
  wire                  lock_lost;
  wire [      WAYS-1:0] next_valid;
  wire [      WAYS-1:0] next_refetch;
  wire [      WAYS-1:0] next_lock;
  wire [      WAYS-1:0] next_pin;
  wire [    PLRU_W-1:0] next_plru;
  wire [WAYS*TAG_W-1:0] c_tag_flat;
  wire [    LINE_W-1:0] cpl_line;

  assign cpl_line = mshr_line[c_mshr_reg*LINE_W+:LINE_W];

  genvar g_way;
  generate
    for (g_way = 0; g_way < WAYS; g_way = g_way + 1) begin : g_c_tag
      assign c_tag_flat[g_way*TAG_W+:TAG_W] = c_tag_reg[g_way];
    end
  endgenerate

  rdn_l2_decide #(
      .LINE_W(LINE_W),
      .SET_W (SET_W),
      .WAYS  (WAYS),
      .WAY_W (WAY_W),
      .MSHRS (MSHRS),
      .ID_W  (ID_W),
      .PLRU_W(PLRU_W)
  ) u_decide (
      .src            (c_src_reg),
      .line           (c_line_reg),
      .mshr_index     (c_mshr_reg),
      .inv_all        (c_inv_all_reg),
      .inv_line       (c_inv_line_reg),
      .walk           (c_walk_reg),
      .forced         (c_force_reg),
      .pin            (c_pin_reg),
      .demand         (c_demand_reg),
      .tag            (c_tag_flat),
      .tag_single     (c_single_reg),
      .tag_double     (c_double_reg),
      .set_valid      (set_valid),
      .set_refetch    (set_refetch),
      .set_lock       (set_lock),
      .set_pin        (set_pin),
      .set_plru       (set_plru),
      .mshr_busy      (mshr_busy),
      .mshr_line      (mshr_line),
      .mshr_way       (mshr_way),
      .mshr_no_install(mshr_no_install),
      .mshr_bus_error (mshr_bus_error),
      .mshr_l1_wait   (mshr_l1_wait),
      .mshr_lock_wait (mshr_lock_wait),
      .mshr_pin_wait  (mshr_pin_wait),
      .mshr_walk_wait (mshr_walk_wait),
      .mshr_prefetch  (mshr_prefetch),
      .cmdq_full      (cmdq_full),
      .reserved       (reserved),
      .tag_bad        (tag_bad),
      .do_alloc       (do_alloc),
      .alloc_way      (alloc_way),
      .free_index     (free_index),
      .evict          (evict),
      .evict_line     (evict_line),
      .do_join        (do_join),
      .match_index    (match_index),
      .set_l1         (set_l1),
      .set_lock_wait  (set_lock_wait),
      .set_pin_wait   (set_pin_wait),
      .set_walk       (set_walk),
      .do_read        (do_read),
      .read_way       (read_way),
      .do_rsp         (do_rsp),
      .rsp_bus        (rsp_bus),
      .verdict_retry  (verdict_retry),
      .verdict_locked (verdict_locked),
      .verdict_fill   (verdict_fill),
      .verdict_refused(verdict_refused),
      .do_prefetch    (do_prefetch),
      .inv_push       (inv_push),
      .inv_bulk       (inv_bulk),
      .cancel         (cancel),
      .do_install     (do_install),
      .do_again       (do_again),
      .tag_write      (tag_write),
      .tag_write_tag  (tag_write_tag),
      .tag_error      (tag_error),
      .tag_event_way  (tag_event_way),
      .lock_lost      (lock_lost),
      .next_valid     (next_valid),
      .next_refetch   (next_refetch),
      .next_lock      (next_lock),
      .next_pin       (next_pin),
      .next_plru      (next_plru)
  );

  // ===========================================================================
  // C: effects
  // ===========================================================================
  wire fire_alloc;
  wire fire_evict;
  wire fire_tag_loss;
  wire fire_cpl;
  wire fire_free;
  wire pipe_read;

  assign fire_alloc    = c_go && do_alloc;
  assign fire_evict    = c_go && evict;
  assign fire_tag_loss = c_go && ((tag_bad != {WAYS{1'b0}}) || state_double);
  assign fire_cpl      = c_go && c_src_reg[SRC_CPL];
  assign fire_free     = fire_cpl && !do_again;
  assign pipe_read     = c_go && do_read;
  assign tag_wr_en     = c_go ? tag_write : {WAYS{1'b0}};
  assign tag_wr_tag    = tag_write_tag;
  assign tag_wr_set    = c_set;

  // ===========================================================================
  // Line state and replacement
  // ===========================================================================
  wire             e_first;
  wire [SET_W-1:0] e_set;
  wire             e_poison_mark;
  wire             e_write_back;
  wire             walk_visit;
  wire [SET_W-1:0] walk_set;
  wire             walk_single;
  wire             walk_double;
  wire [      7:0] walk_synd;
  wire [MSHRS-1:0] walk_cancel;

  assign e_first = e_valid_reg && !e_phase_reg;
  assign e_set   = e_line_reg[SET_W-1:0];

  rdn_l2_sets #(
      .LINE_W(LINE_W),
      .SETS  (SETS),
      .SET_W (SET_W),
      .WAYS  (WAYS),
      .WAY_W (WAY_W),
      .MSHRS (MSHRS),
      .PLRU_W(PLRU_W)
  ) u_sets (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_en        (b_free && grant),
      .rd_set       (grant_line[SET_W-1:0]),
      .b_set        (b_line_reg[SET_W-1:0]),
      .b_load       (c_free && b_valid_reg),
      .b_inv_all    (b_inv_all_reg),
      .c_go         (c_go),
      .c_inv_all    (c_inv_all_reg),
      .c_set        (c_set),
      .next_valid   (next_valid),
      .next_refetch (next_refetch),
      .next_lock    (next_lock),
      .next_pin     (next_pin),
      .next_plru    (next_plru),
      .set_valid    (set_valid),
      .set_refetch  (set_refetch),
      .set_lock     (set_lock),
      .set_pin      (set_pin),
      .set_plru     (set_plru),
      .state_single (state_single),
      .state_double (state_double),
      .state_synd   (state_synd),
      .d_set        (d_line_reg[SET_W-1:0]),
      .d_valid      (d_valid_reg),
      .e_hold       (e_hold),
      .e_first      (e_first),
      .e_read       (e_read_reg),
      .e_double     (e_double_reg),
      .e_wb_try     (e_wb_try),
      .e_set        (e_set),
      .e_way        (e_way_reg),
      .e_poison_mark(e_poison_mark),
      .e_write_back (e_write_back),
      .mshr_busy    (mshr_busy),
      .mshr_line    (mshr_line),
      .mshr_way     (mshr_way),
      .walk_start   (c_valid_reg && c_inv_all_reg && !cmdq_full && !walk_busy && !walk_done),
      .walk_force   (c_force_reg),
      .walk_ack     (c_go && c_inv_all_reg),
      .walk_busy    (walk_busy),
      .walk_done    (walk_done),
      .walk_visit   (walk_visit),
      .walk_set     (walk_set),
      .walk_single  (walk_single),
      .walk_double  (walk_double),
      .walk_synd    (walk_synd),
      .walk_cancel  (walk_cancel)
  );

  // ===========================================================================
  // Data array port
  // ===========================================================================
  // E write-back, then C reads, then fill beats, which wait on l2_r_ready.
  wire                      r_accept;
  reg     [      BANKS-1:0] data_wr_en;
  reg     [DATA_ADDR_W-1:0] data_wr_addr;
  reg     [  LINE_BITS-1:0] data_wr_data;
  integer                   bank;

  assign l2_r_ready = run_reg && !e_wb_try && !(c_valid_reg && c_may_read);
  assign r_accept   = l2_r_valid && l2_r_ready;

  always @(*) begin
    data_wr_en   = {BANKS{1'b0}};
    data_wr_addr = {r_set, r_way};
    data_wr_data = {4{l2_r_data}};
    if (e_write_back) begin
      data_wr_en   = {BANKS{1'b1}};
      data_wr_addr = {e_set, e_way_reg};
      data_wr_data = e_data_reg;
    end else if (r_accept) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        data_wr_en[bank] = (bank[2:1] == r_beat);
      end
    end
  end

  rdn_l2_data #(
      .BANKS (BANKS),
      .DEPTH (SETS * WAYS),
      .ADDR_W(DATA_ADDR_W)
  ) u_data (
      .clk       (clk),
      .rd_en     (pipe_read),
      .rd_addr   ({c_set, read_way}),
      .wr_en     (data_wr_en),
      .wr_addr   (data_wr_addr),
      .wr_data   (data_wr_data),
      .rd_data   (data_read),
      .err_single(data_single),
      .err_double(data_double),
      .syndrome  (data_synd)
  );

  // ===========================================================================
  // D and E
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= 1'b0;
    end else if (!e_hold) begin
      d_valid_reg <= c_go && (do_rsp || do_read);
    end
  end

  always @(posedge clk) begin
    if (!e_hold && c_go) begin
      d_rsp_reg  <= do_rsp;
      d_read_reg <= do_read;
      d_bus_reg  <= rsp_bus;
      d_line_reg <= c_src_reg[SRC_CPL] ? cpl_line : c_line_reg;
      d_way_reg  <= read_way;
    end
  end

  reg [7:0] first_synd;
  always @(*) begin
    first_synd = 8'd0;
    for (bank = BANKS - 1; bank >= 0; bank = bank - 1) begin
      if (data_single[bank] || data_double[bank]) first_synd = data_synd[bank*8+:8];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      e_valid_reg <= 1'b0;
      e_phase_reg <= 1'b0;
    end else if (e_hold) begin
      e_phase_reg <= 1'b1;
    end else begin
      e_valid_reg <= d_valid_reg;
      e_phase_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!e_hold && d_valid_reg) begin
      e_rsp_reg    <= d_rsp_reg;
      e_read_reg   <= d_read_reg;
      e_bus_reg    <= d_bus_reg;
      e_line_reg   <= d_line_reg;
      e_way_reg    <= d_way_reg;
      e_data_reg   <= data_read;
      e_single_reg <= d_read_reg && (data_single != {BANKS{1'b0}});
      e_double_reg <= d_read_reg && (data_double != {BANKS{1'b0}});
      e_synd_reg   <= first_synd;
    end
  end

  assign l1_rsp_valid = e_valid_reg && e_rsp_reg;
  assign l1_rsp_beat = e_phase_reg;
  assign l1_rsp_data   = e_phase_reg ? e_data_reg[LINE_BITS-1:LINE_BITS/2] :
                                       e_data_reg[LINE_BITS/2-1:0];
  assign l1_rsp_status = e_bus_reg    ? `RDN_FILL_BUS_ERROR :
                         e_double_reg ? `RDN_FILL_POISONED :
                         e_single_reg ? `RDN_FILL_CORRECTED : `RDN_FILL_GOOD;

  // ===========================================================================
  // Sources
  // ===========================================================================
  rdn_l2_front #(
      .LINE_W(LINE_W),
      .MSHRS (MSHRS),
      .ID_W  (ID_W)
  ) u_front (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run_reg),
      .a_open        (a_open),
      .l1_req_valid  (l1_req_valid),
      .l1_req_ready  (l1_req_ready),
      .l1_req_addr   (l1_req_addr),
      .l1_req_kind   (l1_req_kind),
      .l1_last_beat  (l1_rsp_valid && e_phase_reg),
      .l1_take       (l1_take),
      .l1_demand     (l1_demand),
      .l1_lock       (l1_lock),
      .mshr_done     (mshr_done),
      .mshr_line     (mshr_line),
      .ctl_valid     (ctl_valid),
      .ctl_line      (ctl_line),
      .prefetch_en   (prefetch_en),
      .prefetch_valid(c_go && do_prefetch),
      .prefetch_line (c_line_reg + 1'b1),
      .poison_mark   (e_poison_mark),
      .poison_line   (e_line_reg),
      .verdict_valid (c_go),
      .verdict_l1    (c_src_reg[SRC_L1]),
      .verdict_fix   (c_src_reg[SRC_FIX]),
      .verdict_retry (verdict_retry),
      .mshr_freed    (fire_free),
      .cpl_found     (cpl_found),
      .cpl_pick      (cpl_pick),
      .grant_cpl     (grant_cpl),
      .grant_l1      (grant_l1),
      .grant_fix     (grant_fix),
      .grant_ctl     (grant_ctl),
      .grant_pf      (grant_pf),
      .grant         (grant),
      .grant_line    (grant_line)
  );

  // ===========================================================================
  // MSHRs
  // ===========================================================================
  rdn_l2_mshr #(
      .MSHRS (MSHRS),
      .LINE_W(LINE_W),
      .SET_W (SET_W),
      .WAY_W (WAY_W),
      .ID_W  (ID_W),
      .SLOT_W(SLOT_W)
  ) u_mshr (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (fire_alloc),
      .alloc_index (free_index),
      .alloc_line  (c_line_reg),
      .alloc_way   (alloc_way),
      .join_valid  (c_go && do_join),
      .join_index  (match_index),
      .set_l1      (set_l1),
      .set_lock    (set_lock_wait),
      .set_pin     (set_pin_wait),
      .set_walk    (set_walk),
      .set_prefetch(c_src_reg[SRC_PF]),
      .set_slot    (c_slot_reg),
      .cancel      (c_go ? cancel : walk_cancel),
      .free_valid  (fire_free),
      .free_index  (c_mshr_reg),
      .again_valid (fire_cpl && do_again),
      .again_index (c_mshr_reg),
      .done        (mshr_done),
      .done_take   (grant_cpl),
      .done_index  (cpl_pick),
      .busy        (mshr_busy),
      .line        (mshr_line),
      .way         (mshr_way),
      .no_install  (mshr_no_install),
      .bus_error   (mshr_bus_error),
      .prefetch    (mshr_prefetch),
      .l1_wait     (mshr_l1_wait),
      .lock_wait   (mshr_lock_wait),
      .pin_wait    (mshr_pin_wait),
      .walk_wait   (mshr_walk_wait),
      .walk_slot   (mshr_walk_slot),
      .ar_valid    (l2_ar_valid),
      .ar_ready    (l2_ar_ready),
      .ar_id       (l2_ar_id),
      .ar_addr     (l2_ar_addr),
      .r_accept    (r_accept),
      .r_id        (l2_r_id),
      .r_resp      (l2_r_resp),
      .r_last      (l2_r_last),
      .r_set       (r_set),
      .r_way       (r_way),
      .r_beat      (r_beat)
  );

  // ===========================================================================
  // L1 command queue
  // ===========================================================================
  // An eviction that finds the queue full owes L1 an invalidate-all instead,
  // and so does a lost tag, whose line address is unknown.
  wire              push_valid;
  wire [       2:0] push_op;
  wire              push_force;
  wire [LINE_W-1:0] push_addr;

  assign push_valid = (c_go && inv_push) || (fire_evict && !cmdq_full);
  assign push_op    = (c_go && inv_push && inv_bulk) ? `RDN_L1_CMD_INV_ALL : `RDN_L1_CMD_INV_LINE;
  assign push_force = c_go && inv_push && c_force_reg;
  assign push_addr  = (c_go && inv_push) ? c_line_reg : evict_line;

  rdn_l2_cmdq #(
      .LINE_W(LINE_W)
  ) u_cmdq (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (push_valid),
      .push_op     (push_op),
      .push_force  (push_force),
      .push_addr   (push_addr),
      .full        (cmdq_full),
      .owe_inv_all (fire_tag_loss || (fire_evict && cmdq_full)),
      .lock_valid  (lock_valid),
      .lock_addr   (lock_addr),
      .lock_ready  (lock_ready),
      .lock_done   (lock_done),
      .idle        (cmdq_idle),
      .l1_cmd_valid(l1_cmd_valid),
      .l1_cmd_ready(l1_cmd_ready),
      .l1_cmd_op   (l1_cmd_op),
      .l1_cmd_force(l1_cmd_force),
      .l1_cmd_addr (l1_cmd_addr),
      .l1_cmd_done (l1_cmd_done)
  );

  // ===========================================================================
  // Control window and walkers
  // ===========================================================================
  wire ctl_verdict;
  wire fill_notify;

  assign ctl_verdict = c_go && c_src_reg[SRC_CTL];
  assign fill_notify = fire_free && mshr_walk_wait[c_mshr_reg];

  rdn_l2_ctrl #(
      .LINE_W(LINE_W),
      .SLOT_W(SLOT_W)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .rb_req         (rb_req),
      .rb_write       (rb_write),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_wstrb       (rb_wstrb),
      .rb_ack         (rb_ack),
      .rb_rdata       (rb_rdata),
      .rb_err         (rb_err),
      .prefetch_en    (prefetch_en),
      .req_valid      (ctl_valid),
      .req_inv_all    (ctl_inv_all),
      .req_inv_line   (ctl_inv_line),
      .req_walk       (ctl_walk),
      .req_line       (ctl_line),
      .req_force      (ctl_force),
      .req_pin        (ctl_pin),
      .req_slot       (ctl_slot),
      .req_grant      (grant_ctl),
      .verdict_valid  (ctl_verdict),
      .verdict_done   (!verdict_retry && !verdict_locked && !verdict_fill && !verdict_refused),
      .verdict_retry  (verdict_retry),
      .verdict_locked (verdict_locked),
      .verdict_fill   (verdict_fill),
      .verdict_refused(verdict_refused),
      .fill_valid     (fill_notify),
      .fill_slot      (mshr_walk_slot[c_mshr_reg*SLOT_W+:SLOT_W]),
      .fill_ok        (do_install && (mshr_lock_wait[c_mshr_reg] || mshr_pin_wait[c_mshr_reg])),
      .lock_valid     (lock_valid),
      .lock_addr      (lock_addr),
      .lock_ready     (lock_ready),
      .lock_done      (lock_done),
      .cmdq_idle      (cmdq_idle),
      .mshr_freed     (fire_free)
  );

  // ===========================================================================
  // Error events
  // ===========================================================================
  rdn_l2_events #(
      .LINE_W(LINE_W),
      .SET_W (SET_W),
      .WAYS  (WAYS),
      .WAY_W (WAY_W)
  ) u_events (
      .clk            (clk),
      .rst_n          (rst_n),
      .fire_cpl       (fire_cpl),
      .cpl_line       (cpl_line),
      .cpl_bus_error  (mshr_bus_error[c_mshr_reg]),
      .cpl_prefetch   (mshr_prefetch[c_mshr_reg]),
      .cpl_l1_wait    (mshr_l1_wait[c_mshr_reg]),
      .cpl_walk_wait  (mshr_walk_wait[c_mshr_reg]),
      .cpl_lock_wait  (mshr_lock_wait[c_mshr_reg]),
      .cpl_pin_wait   (mshr_pin_wait[c_mshr_reg]),
      .l1_lock        (l1_lock),
      .l1_take        (l1_take),
      .l1_req_addr    (l1_req_addr),
      .l1_fault_valid (l1_fault_valid),
      .l1_fault_line  (l1_fault_line),
      .c_go           (c_go),
      .c_line         (c_line_reg),
      .tag_error      (tag_error),
      .tag_bad        (tag_bad),
      .tag_event_way  (tag_event_way),
      .tag_synd       (c_synd_reg),
      .state_single   (state_single),
      .state_double   (state_double),
      .state_synd     (state_synd),
      .lock_lost      (lock_lost),
      .verdict_refused(verdict_refused),
      .walk_visit     (walk_visit),
      .walk_set       (walk_set),
      .walk_single    (walk_single),
      .walk_double    (walk_double),
      .walk_synd      (walk_synd),
      .e_first        (e_first),
      .e_read         (e_read_reg),
      .e_single       (e_single_reg),
      .e_double       (e_double_reg),
      .e_synd         (e_synd_reg),
      .e_line         (e_line_reg),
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
      .err_lock_addr  (err_lock_addr)
  );

endmodule
