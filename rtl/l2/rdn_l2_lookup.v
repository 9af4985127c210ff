// =============================================================================
// rdn_l2_lookup.v : L2 sources, MSHRs and lookup stages B and C
// =============================================================================

`include "rdn_defs.vh"

module rdn_l2_lookup #(
    parameter LINE_W = 26,
    parameter SET_W  = 9,
    parameter WAYS   = 4,
    parameter WAY_W  = 2,
    parameter MSHRS  = 4,
    parameter ID_W   = 2,
    parameter SLOT_W = 2,
    parameter PLRU_W = 3
) (
    input clk,
    input rst_n,
    input run,

    // L1 requests
    input               l1_req_valid,
    output              l1_req_ready,
    input  [LINE_W-1:0] l1_req_addr,
    input  [       1:0] l1_req_kind,
    input               l1_last_beat,
    output              l1_take,
    output              l1_lock,

    // AXI read
    output             l2_ar_valid,
    input              l2_ar_ready,
    output [ ID_W-1:0] l2_ar_id,
    output [     31:0] l2_ar_addr,
    input              l2_r_valid,
    output             l2_r_ready,
    input  [ ID_W-1:0] l2_r_id,
    input  [      1:0] l2_r_resp,
    input              l2_r_last,
    output             r_accept,
    output [SET_W-1:0] r_set,
    output [WAY_W-1:0] r_way,
    output [      1:0] r_beat,

    // control window
    input               prefetch_en,
    input               ctl_valid,
    input  [LINE_W-1:0] ctl_line,
    input               ctl_inv_all,
    input               ctl_inv_line,
    input               ctl_walk,
    input               ctl_force,
    input               ctl_pin,
    input  [SLOT_W-1:0] ctl_slot,
    output              grant_ctl,
    output              ctl_verdict,
    output              verdict_retry,
    output              verdict_locked,
    output              verdict_fill,
    output              verdict_refused,
    output              fill_notify,
    output [SLOT_W-1:0] fill_slot,
    output              fill_ok,
    output              fire_free,

    // A and B
    input  [WAYS*(LINE_W-SET_W)-1:0] tag_read,
    input  [               WAYS-1:0] tag_single,
    input  [               WAYS-1:0] tag_double,
    input  [             WAYS*8-1:0] tag_synd,
    output                           a_take,
    output [              SET_W-1:0] a_set,
    output [              SET_W-1:0] b_set,
    output                           b_load,
    output                           b_inv_all,
    output [               WAYS-1:0] tag_wr_en,
    output [              SET_W-1:0] tag_wr_set,
    output [WAYS*(LINE_W-SET_W)-1:0] tag_wr_tag,

    // C: line state
    input  [  WAYS-1:0] set_valid,
    input  [  WAYS-1:0] set_refetch,
    input  [  WAYS-1:0] set_lock,
    input  [  WAYS-1:0] set_pin,
    input  [PLRU_W-1:0] set_plru,
    input               state_double,
    output              c_go,
    output              c_inv_all,
    output [ SET_W-1:0] c_set,
    output [LINE_W-1:0] c_line,
    output [WAYS*8-1:0] c_synd,
    output [  WAYS-1:0] next_valid,
    output [  WAYS-1:0] next_refetch,
    output [  WAYS-1:0] next_lock,
    output [  WAYS-1:0] next_pin,
    output [PLRU_W-1:0] next_plru,

    // C: invalidate walk and MSHRs
    input                     walk_busy,
    input                     walk_done,
    input  [       MSHRS-1:0] walk_cancel,
    output                    walk_start,
    output                    walk_force,
    output                    walk_ack,
    output [       MSHRS-1:0] mshr_busy,
    output [MSHRS*LINE_W-1:0] mshr_line,
    output [ MSHRS*WAY_W-1:0] mshr_way,

    // C: L1 commands
    input               cmdq_full,
    output              push_valid,
    output [       2:0] push_op,
    output              push_force,
    output [LINE_W-1:0] push_addr,
    output              owe_inv_all,

    // C: events
    output                  fire_cpl,
    output     [LINE_W-1:0] cpl_line,
    output reg              cpl_bus_error,
    output                  cpl_prefetch,
    output reg              cpl_l1_wait,
    output                  cpl_walk_wait,
    output                  cpl_lock_wait,
    output                  cpl_pin_wait,
    output                  tag_error,
    output     [  WAYS-1:0] tag_bad,
    output     [ WAY_W-1:0] tag_event_way,
    output                  lock_lost,

    // D and E
    input                    e_hold,
    input                    e_wb_try,
    input                    poison_mark,
    input  [     LINE_W-1:0] poison_line,
    output                   do_rsp,
    output                   do_read,
    output                   rsp_bus,
    output [     LINE_W-1:0] rsp_line,
    output [      WAY_W-1:0] read_way,
    output                   data_rd_en,
    output [SET_W+WAY_W-1:0] data_rd_addr
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam TAG_W = LINE_W - SET_W;

  // ===========================================================================
  // Submodule wiring
  // ===========================================================================
  wire [       MSHRS-1:0] mshr_no_install;
  wire [       MSHRS-1:0] mshr_bus_error;
  wire [       MSHRS-1:0] mshr_prefetch;
  wire [       MSHRS-1:0] mshr_l1_wait;
  wire [       MSHRS-1:0] mshr_lock_wait;
  wire [       MSHRS-1:0] mshr_pin_wait;
  wire [       MSHRS-1:0] mshr_walk_wait;
  wire [MSHRS*SLOT_W-1:0] mshr_walk_slot;
  wire [       MSHRS-1:0] mshr_done;

  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    cpl_found;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        ID_W-1:0] cpl_pick;
  wire                    grant_cpl;
  wire                    grant_l1;
  wire                    grant_fix;
  wire                    grant_pf;
  wire                    grant;
  wire [      LINE_W-1:0] grant_line;
  wire                    a_open;
  wire                    l1_demand;

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================
  localparam SRC_W = 5;
  localparam SRC_CPL = 0;
  localparam SRC_L1 = 1;
  localparam SRC_FIX = 2;
  localparam SRC_CTL = 3;
  localparam SRC_PF = 4;

  reg              b_valid_reg;
  reg [ SRC_W-1:0] b_src_reg;
  reg [LINE_W-1:0] b_line_reg;
  reg [  ID_W-1:0] b_mshr_reg;
  reg              b_inv_all_reg;
  reg              b_inv_line_reg;
  reg              b_walk_reg;
  reg              b_force_reg;
  reg              b_pin_reg;
  reg [SLOT_W-1:0] b_slot_reg;
  reg              b_demand_reg;

  reg              c_valid_reg;
  reg [ SRC_W-1:0] c_src_reg;
  reg [LINE_W-1:0] c_line_reg;
  reg [  ID_W-1:0] c_mshr_reg;
  reg              c_inv_all_reg;
  reg              c_inv_line_reg;
  reg              c_walk_reg;
  reg              c_force_reg;
  reg              c_pin_reg;
  reg [SLOT_W-1:0] c_slot_reg;
  reg              c_demand_reg;
  reg [ TAG_W-1:0] c_tag_reg      [0:WAYS-1];
  reg [  WAYS-1:0] c_single_reg;
  reg [  WAYS-1:0] c_double_reg;
  reg [WAYS*8-1:0] c_synd_reg;

  assign c_set = c_line_reg[SET_W-1:0];

  // ===========================================================================
  // Stage advance
  // ===========================================================================
  wire c_may_read;
  wire c_free;
  wire b_free;
  wire tag_write_try;
  wire c_walk_hold;

  always @(*) begin
    cpl_l1_wait   = mshr_l1_wait[c_mshr_reg];
    cpl_bus_error = mshr_bus_error[c_mshr_reg];
  end

  assign c_may_read    = c_src_reg[SRC_L1] || (c_src_reg[SRC_CTL] && c_walk_reg) ||
                         (c_src_reg[SRC_CPL] && cpl_l1_wait && !cpl_bus_error);
  // an invalidate-all stays in C while its walk runs
  assign c_walk_hold = c_valid_reg && c_inv_all_reg && (walk_busy || (!cmdq_full && !walk_done));
  assign c_go = c_valid_reg && !e_hold && !(c_may_read && e_wb_try) && !c_walk_hold;
  assign c_free = !c_valid_reg || c_go;
  assign b_free = !b_valid_reg || c_free;
  assign tag_write_try = c_valid_reg && (c_src_reg[SRC_CPL] ||
                         ((c_single_reg & (set_valid | set_refetch)) != {WAYS{1'b0}}));
  assign a_open = run && b_free && !tag_write_try && !walk_busy;
  assign a_take = b_free && grant;
  assign a_set = grant_line[SET_W-1:0];

  // ===========================================================================
  // A to B
  // ===========================================================================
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

  assign b_set     = b_line_reg[SET_W-1:0];
  assign b_load    = c_free && b_valid_reg;
  assign b_inv_all = b_inv_all_reg;

  // ===========================================================================
  // B: tag decode, with C's tag writes forwarded
  // ===========================================================================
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
  wire                  do_alloc;
  wire [     WAY_W-1:0] alloc_way;
  wire [      ID_W-1:0] free_index;
  wire                  evict;
  wire [      ID_W-1:0] match_index;
  wire                  set_l1;
  wire                  set_lock_wait;
  wire                  set_pin_wait;
  wire                  set_walk;
  wire [    LINE_W-1:0] evict_line;
  wire                  do_join;
  wire                  do_prefetch;
  wire                  inv_push;
  wire                  inv_bulk;
  wire [     MSHRS-1:0] cancel;
  wire                  do_install;
  wire                  do_again;
  wire [      WAYS-1:0] tag_write;
  wire [WAYS*TAG_W-1:0] tag_write_tag;
  wire [WAYS*TAG_W-1:0] c_tag_flat;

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

  assign fire_alloc = c_go && do_alloc;
  assign fire_evict = c_go && evict;
  assign fire_tag_loss = c_go && ((tag_bad != {WAYS{1'b0}}) || state_double);
  assign fire_cpl = c_go && c_src_reg[SRC_CPL];
  assign fire_free = fire_cpl && !do_again;
  assign data_rd_en = c_go && do_read;
  assign data_rd_addr = {c_set, read_way};
  assign tag_wr_en = c_go ? tag_write : {WAYS{1'b0}};
  assign tag_wr_tag = tag_write_tag;
  assign tag_wr_set = c_set;

  assign c_inv_all = c_inv_all_reg;
  assign c_line = c_line_reg;
  assign c_synd = c_synd_reg;
  assign rsp_line = c_src_reg[SRC_CPL] ? cpl_line : c_line_reg;
  assign walk_start = c_valid_reg && c_inv_all_reg && !cmdq_full && !walk_busy && !walk_done;
  assign walk_force = c_force_reg;
  assign walk_ack = c_go && c_inv_all_reg;

  assign cpl_prefetch = mshr_prefetch[c_mshr_reg];
  assign cpl_walk_wait = mshr_walk_wait[c_mshr_reg];
  assign cpl_lock_wait = mshr_lock_wait[c_mshr_reg];
  assign cpl_pin_wait = mshr_pin_wait[c_mshr_reg];
  assign ctl_verdict = c_go && c_src_reg[SRC_CTL];
  assign fill_notify = fire_free && mshr_walk_wait[c_mshr_reg];
  assign fill_slot = mshr_walk_slot[c_mshr_reg*SLOT_W+:SLOT_W];
  assign fill_ok = do_install && (mshr_lock_wait[c_mshr_reg] || mshr_pin_wait[c_mshr_reg]);

  // An eviction that finds the queue full owes L1 an invalidate-all instead,
  // and so does a lost tag, whose line address is unknown.
  assign push_valid = (c_go && inv_push) || (fire_evict && !cmdq_full);
  assign push_op = (c_go && inv_push && inv_bulk) ? `RDN_L1_CMD_INV_ALL : `RDN_L1_CMD_INV_LINE;
  assign push_force = c_go && inv_push && c_force_reg;
  assign push_addr = (c_go && inv_push) ? c_line_reg : evict_line;
  assign owe_inv_all = fire_tag_loss || (fire_evict && cmdq_full);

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
      .run           (run),
      .a_open        (a_open),
      .l1_req_valid  (l1_req_valid),
      .l1_req_ready  (l1_req_ready),
      .l1_req_addr   (l1_req_addr),
      .l1_req_kind   (l1_req_kind),
      .l1_last_beat  (l1_last_beat),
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
      .poison_mark   (poison_mark),
      .poison_line   (poison_line),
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
  // Fill beats wait while E writes back or C may read the data array.
  assign l2_r_ready = run && !e_wb_try && !(c_valid_reg && c_may_read);
  assign r_accept   = l2_r_valid && l2_r_ready;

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

endmodule
