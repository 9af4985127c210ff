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
  wire [       SET_W-1:0] r_set;
  wire [       WAY_W-1:0] r_way;
  wire [             1:0] r_beat;
  wire                    r_accept;

  wire [  WAYS*TAG_W-1:0] tag_read;
  wire [        WAYS-1:0] tag_single;
  wire [        WAYS-1:0] tag_double;
  wire [      WAYS*8-1:0] tag_synd;
  wire [        WAYS-1:0] tag_wr_en;
  wire [       SET_W-1:0] tag_wr_set;
  wire [  WAYS*TAG_W-1:0] tag_wr_tag;

  wire                    data_rd_en;
  wire [ DATA_ADDR_W-1:0] data_rd_addr;
  wire [       BANKS-1:0] data_wr_en;
  wire [ DATA_ADDR_W-1:0] data_wr_addr;
  wire [   LINE_BITS-1:0] data_wr_data;
  wire [   LINE_BITS-1:0] data_read;
  wire [       BANKS-1:0] data_single;
  wire [       BANKS-1:0] data_double;
  wire [     BANKS*8-1:0] data_synd;

  wire                    cmdq_full;
  wire                    cmdq_idle;
  wire                    push_valid;
  wire [             2:0] push_op;
  wire                    push_force;
  wire [      LINE_W-1:0] push_addr;
  wire                    owe_inv_all;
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
  wire                    grant_ctl;
  wire                    ctl_verdict;
  wire                    verdict_retry;
  wire                    verdict_locked;
  wire                    verdict_fill;
  wire                    verdict_refused;
  wire                    fill_notify;
  wire [      SLOT_W-1:0] fill_slot;
  wire                    fill_ok;
  wire                    fire_free;
  wire                    l1_take;
  wire                    l1_lock;

  wire                    a_take;
  wire [       SET_W-1:0] a_set;
  wire [       SET_W-1:0] b_set;
  wire                    b_load;
  wire                    b_inv_all;
  wire                    c_go;
  wire                    c_inv_all;
  wire [       SET_W-1:0] c_set;
  wire [      LINE_W-1:0] c_line;
  wire [      WAYS*8-1:0] c_synd;
  wire [        WAYS-1:0] set_valid;
  wire [        WAYS-1:0] set_refetch;
  wire [        WAYS-1:0] set_lock;
  wire [        WAYS-1:0] set_pin;
  wire [      PLRU_W-1:0] set_plru;
  wire                    state_single;
  wire                    state_double;
  wire [             7:0] state_synd;
  wire [        WAYS-1:0] next_valid;
  wire [        WAYS-1:0] next_refetch;
  wire [        WAYS-1:0] next_lock;
  wire [        WAYS-1:0] next_pin;
  wire [      PLRU_W-1:0] next_plru;

  wire                    fire_cpl;
  wire [      LINE_W-1:0] cpl_line;
  wire                    cpl_bus_error;
  wire                    cpl_prefetch;
  wire                    cpl_l1_wait;
  wire                    cpl_walk_wait;
  wire                    cpl_lock_wait;
  wire                    cpl_pin_wait;
  wire                    tag_error;
  wire [        WAYS-1:0] tag_bad;
  wire [       WAY_W-1:0] tag_event_way;
  wire                    lock_lost;

  wire                    do_rsp;
  wire                    do_read;
  wire                    rsp_bus;
  wire [      LINE_W-1:0] rsp_line;
  wire [       WAY_W-1:0] read_way;
  wire [       SET_W-1:0] d_set;
  wire                    d_valid;
  wire                    e_hold;
  wire                    e_first;
  wire                    e_read;
  wire                    e_single;
  wire                    e_double;
  wire [             7:0] e_synd;
  wire                    e_wb_try;
  wire [       SET_W-1:0] e_set;
  wire [       WAY_W-1:0] e_way;
  wire [      LINE_W-1:0] e_line;
  wire                    e_poison_mark;
  wire                    e_write_back;

  wire                    walk_start;
  wire                    walk_force;
  wire                    walk_ack;
  wire                    walk_busy;
  wire                    walk_done;
  wire                    walk_visit;
  wire [       SET_W-1:0] walk_set;
  wire                    walk_single;
  wire                    walk_double;
  wire [             7:0] walk_synd;
  wire [       MSHRS-1:0] walk_cancel;

  // ===========================================================================
  // Sources, MSHRs, stages A to C
  // ===========================================================================
  rdn_l2_lookup #(
      .LINE_W(LINE_W),
      .SET_W (SET_W),
      .WAYS  (WAYS),
      .WAY_W (WAY_W),
      .MSHRS (MSHRS),
      .ID_W  (ID_W),
      .SLOT_W(SLOT_W),
      .PLRU_W(PLRU_W)
  ) u_lookup (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run_reg),
      .l1_req_valid   (l1_req_valid),
      .l1_req_ready   (l1_req_ready),
      .l1_req_addr    (l1_req_addr),
      .l1_req_kind    (l1_req_kind),
      .l1_last_beat   (l1_rsp_valid && l1_rsp_beat),
      .l1_take        (l1_take),
      .l1_lock        (l1_lock),
      .l2_ar_valid    (l2_ar_valid),
      .l2_ar_ready    (l2_ar_ready),
      .l2_ar_id       (l2_ar_id),
      .l2_ar_addr     (l2_ar_addr),
      .l2_r_valid     (l2_r_valid),
      .l2_r_ready     (l2_r_ready),
      .l2_r_id        (l2_r_id),
      .l2_r_resp      (l2_r_resp),
      .l2_r_last      (l2_r_last),
      .r_accept       (r_accept),
      .r_set          (r_set),
      .r_way          (r_way),
      .r_beat         (r_beat),
      .prefetch_en    (prefetch_en),
      .ctl_valid      (ctl_valid),
      .ctl_line       (ctl_line),
      .ctl_inv_all    (ctl_inv_all),
      .ctl_inv_line   (ctl_inv_line),
      .ctl_walk       (ctl_walk),
      .ctl_force      (ctl_force),
      .ctl_pin        (ctl_pin),
      .ctl_slot       (ctl_slot),
      .grant_ctl      (grant_ctl),
      .ctl_verdict    (ctl_verdict),
      .verdict_retry  (verdict_retry),
      .verdict_locked (verdict_locked),
      .verdict_fill   (verdict_fill),
      .verdict_refused(verdict_refused),
      .fill_notify    (fill_notify),
      .fill_slot      (fill_slot),
      .fill_ok        (fill_ok),
      .fire_free      (fire_free),
      .tag_read       (tag_read),
      .tag_single     (tag_single),
      .tag_double     (tag_double),
      .tag_synd       (tag_synd),
      .a_take         (a_take),
      .a_set          (a_set),
      .b_set          (b_set),
      .b_load         (b_load),
      .b_inv_all      (b_inv_all),
      .tag_wr_en      (tag_wr_en),
      .tag_wr_set     (tag_wr_set),
      .tag_wr_tag     (tag_wr_tag),
      .set_valid      (set_valid),
      .set_refetch    (set_refetch),
      .set_lock       (set_lock),
      .set_pin        (set_pin),
      .set_plru       (set_plru),
      .state_double   (state_double),
      .c_go           (c_go),
      .c_inv_all      (c_inv_all),
      .c_set          (c_set),
      .c_line         (c_line),
      .c_synd         (c_synd),
      .next_valid     (next_valid),
      .next_refetch   (next_refetch),
      .next_lock      (next_lock),
      .next_pin       (next_pin),
      .next_plru      (next_plru),
      .walk_busy      (walk_busy),
      .walk_done      (walk_done),
      .walk_cancel    (walk_cancel),
      .walk_start     (walk_start),
      .walk_force     (walk_force),
      .walk_ack       (walk_ack),
      .mshr_busy      (mshr_busy),
      .mshr_line      (mshr_line),
      .mshr_way       (mshr_way),
      .cmdq_full      (cmdq_full),
      .push_valid     (push_valid),
      .push_op        (push_op),
      .push_force     (push_force),
      .push_addr      (push_addr),
      .owe_inv_all    (owe_inv_all),
      .fire_cpl       (fire_cpl),
      .cpl_line       (cpl_line),
      .cpl_bus_error  (cpl_bus_error),
      .cpl_prefetch   (cpl_prefetch),
      .cpl_l1_wait    (cpl_l1_wait),
      .cpl_walk_wait  (cpl_walk_wait),
      .cpl_lock_wait  (cpl_lock_wait),
      .cpl_pin_wait   (cpl_pin_wait),
      .tag_error      (tag_error),
      .tag_bad        (tag_bad),
      .tag_event_way  (tag_event_way),
      .lock_lost      (lock_lost),
      .e_hold         (e_hold),
      .e_wb_try       (e_wb_try),
      .poison_mark    (e_poison_mark),
      .poison_line    (e_line),
      .do_rsp         (do_rsp),
      .do_read        (do_read),
      .rsp_bus        (rsp_bus),
      .rsp_line       (rsp_line),
      .read_way       (read_way),
      .data_rd_en     (data_rd_en),
      .data_rd_addr   (data_rd_addr)
  );

  // ===========================================================================
  // Tag arrays
  // ===========================================================================
  rdn_l2_tags #(
      .WAYS (WAYS),
      .SETS (SETS),
      .SET_W(SET_W),
      .TAG_W(TAG_W)
  ) u_tags (
      .clk       (clk),
      .rd_en     (a_take),
      .rd_set    (a_set),
      .wr_en     (tag_wr_en),
      .wr_set    (tag_wr_set),
      .wr_tag    (tag_wr_tag),
      .tag       (tag_read),
      .err_single(tag_single),
      .err_double(tag_double),
      .syndrome  (tag_synd)
  );

  // ===========================================================================
  // Line state and replacement
  // ===========================================================================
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
      .rd_en        (a_take),
      .rd_set       (a_set),
      .b_set        (b_set),
      .b_load       (b_load),
      .b_inv_all    (b_inv_all),
      .c_go         (c_go),
      .c_inv_all    (c_inv_all),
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
      .d_set        (d_set),
      .d_valid      (d_valid),
      .e_hold       (e_hold),
      .e_first      (e_first),
      .e_read       (e_read),
      .e_double     (e_double),
      .e_wb_try     (e_wb_try),
      .e_set        (e_set),
      .e_way        (e_way),
      .e_poison_mark(e_poison_mark),
      .e_write_back (e_write_back),
      .mshr_busy    (mshr_busy),
      .mshr_line    (mshr_line),
      .mshr_way     (mshr_way),
      .walk_start   (walk_start),
      .walk_force   (walk_force),
      .walk_ack     (walk_ack),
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
  // Data array, stages D and E
  // ===========================================================================
  rdn_l2_data #(
      .BANKS (BANKS),
      .DEPTH (SETS * WAYS),
      .ADDR_W(DATA_ADDR_W)
  ) u_data (
      .clk       (clk),
      .rd_en     (data_rd_en),
      .rd_addr   (data_rd_addr),
      .wr_en     (data_wr_en),
      .wr_addr   (data_wr_addr),
      .wr_data   (data_wr_data),
      .rd_data   (data_read),
      .err_single(data_single),
      .err_double(data_double),
      .syndrome  (data_synd)
  );

  rdn_l2_read #(
      .LINE_W(LINE_W),
      .SET_W (SET_W),
      .WAY_W (WAY_W),
      .BANKS (BANKS)
  ) u_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .c_go         (c_go),
      .do_rsp       (do_rsp),
      .do_read      (do_read),
      .rsp_bus      (rsp_bus),
      .rsp_line     (rsp_line),
      .read_way     (read_way),
      .l2_r_data    (l2_r_data),
      .r_accept     (r_accept),
      .r_set        (r_set),
      .r_way        (r_way),
      .r_beat       (r_beat),
      .e_write_back (e_write_back),
      .data_wr_en   (data_wr_en),
      .data_wr_addr (data_wr_addr),
      .data_wr_data (data_wr_data),
      .data_read    (data_read),
      .data_single  (data_single),
      .data_double  (data_double),
      .data_synd    (data_synd),
      .d_set        (d_set),
      .d_valid      (d_valid),
      .e_hold       (e_hold),
      .e_first      (e_first),
      .e_read       (e_read),
      .e_single     (e_single),
      .e_double     (e_double),
      .e_synd       (e_synd),
      .e_wb_try     (e_wb_try),
      .e_set        (e_set),
      .e_way        (e_way),
      .e_line       (e_line),
      .l1_rsp_valid (l1_rsp_valid),
      .l1_rsp_beat  (l1_rsp_beat),
      .l1_rsp_data  (l1_rsp_data),
      .l1_rsp_status(l1_rsp_status)
  );

  // ===========================================================================
  // L1 command queue
  // ===========================================================================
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
      .owe_inv_all (owe_inv_all),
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
      .fill_slot      (fill_slot),
      .fill_ok        (fill_ok),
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
      .cpl_bus_error  (cpl_bus_error),
      .cpl_prefetch   (cpl_prefetch),
      .cpl_l1_wait    (cpl_l1_wait),
      .cpl_walk_wait  (cpl_walk_wait),
      .cpl_lock_wait  (cpl_lock_wait),
      .cpl_pin_wait   (cpl_pin_wait),
      .l1_lock        (l1_lock),
      .l1_take        (l1_take),
      .l1_req_addr    (l1_req_addr),
      .l1_fault_valid (l1_fault_valid),
      .l1_fault_line  (l1_fault_line),
      .c_go           (c_go),
      .c_line         (c_line),
      .tag_error      (tag_error),
      .tag_bad        (tag_bad),
      .tag_event_way  (tag_event_way),
      .tag_synd       (c_synd),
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
      .e_read         (e_read),
      .e_single       (e_single),
      .e_double       (e_double),
      .e_synd         (e_synd),
      .e_line         (e_line),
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
