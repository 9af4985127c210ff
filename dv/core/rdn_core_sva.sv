// =============================================================================
// rdn_core_sva.sv : pipeline, commit and scoreboard assertions
// =============================================================================
`include "rdn_defs.vh"

module rdn_core_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        fd_valid,
    input wire        fd_ready,
    input wire [31:0] fd_pc,
    input wire        is_valid,
    input wire        is_adv,
    input wire [ 7:0] is_src_en,
    input wire [ 7:0] rf_rd_gpr_ready,
    input wire [ 1:0] is_acc_rd_en,
    input wire [ 1:0] rf_rd_acc_ready,
    input wire        interlock,
    input wire        ex1_valid,
    input wire        ex2_valid,
    input wire        ex3_valid,
    input wire        wb_valid,
    input wire        wb_hold,
    input wire        wb_finish,
    input wire        wb_commit,
    input wire        wb_flush,
    input wire        wb_exc,
    input wire        ex_redirect_valid,
    input wire        lsu_stall_ex2,
    input wire [ 1:0] lsu_ex1_valid,
    input wire [ 1:0] lsu_ex1_aux_we,
    input wire [ 9:0] lsu_ex1_aux_idx,
    input wire [ 1:0] ex1_areg_we,
    input wire [ 9:0] ex1_areg_idx,
    input wire [ 5:0] rf_wr_gpr_we,
    input wire [31:0] div_pend_reg,
    input wire        div_active_reg,
    input wire        lsu_wb_mmio_go,
    input wire        lsu_sb_empty,
    input wire        trace_valid,
    input wire        trace_exc,
    input wire        core_irq,
    input wire        wb_barrier,
    input wire        wb_wait,
    input wire        wb_has_mmio,
    input wire        status_ie,
    input wire [ 4:0] wb_exc_cause
);

  // ===========================================================================
  // Fetch handshake
  // ===========================================================================
  property p_fd_hold;
    @(posedge clk) disable iff (!rst_n || ex_redirect_valid || wb_flush)
    fd_valid && !fd_ready |=> fd_valid && $stable(
        fd_pc
    );
  endproperty
  a_fd_hold :
  assert property (p_fd_hold);

  // ===========================================================================
  // Commit
  // ===========================================================================
  // one finish per bundle: a finished WB stage is refilled or emptied
  a_finish_once :
  assert property (@(posedge clk) disable iff (!rst_n) wb_finish |-> !wb_hold);
  a_commit_or_exc :
  assert property (@(posedge clk) disable iff (!rst_n) wb_finish |-> (wb_commit != wb_exc));
  a_commit_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (wb_commit || wb_exc) |-> wb_valid);
  a_trace_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    trace_valid |-> wb_finish && (trace_exc == wb_exc));

  // the bundle at WB when the pipeline reset arrives is cleared, not finished
  a_reset_no_finish :
  assert property (@(posedge clk) !rst_n |-> !wb_finish && !trace_valid);

  // no write by a killed or excepting bundle
  a_gpr_write :
  assert property (@(posedge clk) disable iff (!rst_n) (|rf_wr_gpr_we) |-> wb_commit);
  a_flush_kills :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_flush |=> !is_valid && !ex1_valid && !ex2_valid && !ex3_valid && !wb_valid);
  a_redirect_kills :
  assert property (@(posedge clk) disable iff (!rst_n)
    ex_redirect_valid && !wb_flush |=> !is_valid);
  a_redirect_no_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    ex_redirect_valid && !wb_hold && !lsu_stall_ex2 |=> !ex1_valid);

  // register-space access only with the store buffer drained
  a_mmio_order :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(lsu_wb_mmio_go) |-> lsu_sb_empty);

  // WB waits: BARRIER for the store buffer, WAIT for a request, an access
  // for its own completion
  a_barrier :
  assert property (@(posedge clk) disable iff (!rst_n) wb_commit && wb_barrier |-> lsu_sb_empty);
  a_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wb_commit && wb_wait |-> core_irq);
  a_mmio_done :
  assert property (@(posedge clk) disable iff (!rst_n) wb_commit && wb_has_mmio |-> lsu_wb_mmio_go);
  a_irq_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_exc && (wb_exc_cause == `RDN_CAUSE_IRQ) |-> status_ie && core_irq);

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  // a bundle leaves IS only with every source at its bypass point
  a_issue_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    is_valid && is_adv |-> ((is_src_en & ~rf_rd_gpr_ready) == 8'd0) &&
                           ((is_acc_rd_en & ~rf_rd_acc_ready) == 2'd0));
  a_interlock_holds :
  assert property (@(posedge clk) disable iff (!rst_n) interlock |-> !is_adv);
  a_div_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (div_pend_reg != 32'd0) |-> div_active_reg);
  a_div_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(div_pend_reg));
  // the divider is marked busy only by a divide that went on to EX1
  a_div_issued :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(div_active_reg) |-> ex1_valid);

  // decode and the LSU agree on address-register writes
  a_aux_match0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    ex1_valid && lsu_ex1_valid[0] |->
      (lsu_ex1_aux_we[0] == ex1_areg_we[0]) &&
      (!ex1_areg_we[0] || (lsu_ex1_aux_idx[4:0] == ex1_areg_idx[4:0])));
  a_aux_match1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    ex1_valid && lsu_ex1_valid[1] |->
      (lsu_ex1_aux_we[1] == ex1_areg_we[1]) &&
      (!ex1_areg_we[1] || (lsu_ex1_aux_idx[9:5] == ex1_areg_idx[9:5])));

  // a held EX2 holds IS
  a_stall_holds_is :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_stall_ex2 |-> !is_adv);

endmodule

bind rdn_issue rdn_core_sva u_core_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .fd_valid         (fd_valid),
    .fd_ready         (fd_ready),
    .fd_pc            (fd_pc),
    .is_valid         (is_valid),
    .is_adv           (is_adv),
    .is_src_en        (is_src_en),
    .rf_rd_gpr_ready  (rf_rd_gpr_ready),
    .is_acc_rd_en     (is_acc_rd_en),
    .rf_rd_acc_ready  (rf_rd_acc_ready),
    .interlock        (interlock),
    .ex1_valid        (ex1_valid),
    .ex2_valid        (u_stages.ex2_valid),
    .ex3_valid        (u_stages.ex3_valid),
    .wb_valid         (wb_valid),
    .wb_hold          (wb_hold),
    .wb_finish        (wb_finish),
    .wb_commit        (wb_commit),
    .wb_flush         (wb_flush),
    .wb_exc           (wb_exc),
    .ex_redirect_valid(ex_redirect_valid),
    .lsu_stall_ex2    (lsu_stall_ex2),
    .lsu_ex1_valid    (lsu_ex1_valid),
    .lsu_ex1_aux_we   (lsu_ex1_aux_we),
    .lsu_ex1_aux_idx  (lsu_ex1_aux_idx),
    .ex1_areg_we      (ex1_areg_we),
    .ex1_areg_idx     (ex1_areg_idx),
    .rf_wr_gpr_we     (rf_wr_gpr_we),
    .div_pend_reg     (u_lock.div_pend_reg),
    .div_active_reg   (u_lock.div_active_reg),
    .lsu_wb_mmio_go   (lsu_wb_mmio_go),
    .lsu_sb_empty     (lsu_sb_empty),
    .trace_valid      (trace_valid),
    .trace_exc        (trace_exc),
    .core_irq         (core_irq),
    .wb_barrier       (u_commit.is_barrier),
    .wb_wait          (u_commit.is_wait),
    .wb_has_mmio      (u_commit.has_mmio),
    .status_ie        (u_commit.ie_reg),
    .wb_exc_cause     (u_commit.wb_exc_cause)
);
