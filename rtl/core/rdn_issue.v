// =============================================================================
// rdn_issue.v : issue, interlocks, execution stages and commit
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_core_defs.vh"

module rdn_issue (
    input  wire                                                              clk,
    input  wire                                                              rst_n,
    input  wire                                                              core_run,
    input  wire                                                              core_irq,
    input  wire [                                                       1:0] instance_id,
    // fetch
    input  wire                                                              fd_valid,
    output wire                                                              fd_ready,
    input  wire [                                                      31:0] fd_pc,
    input  wire [                                                      31:0] fd_next_pc,
    input  wire                                                              fd_pred_taken,
    input  wire [                                        `RDN_LOOP_ST_W-1:0] fd_loop_state,
    output wire                                                              ex_redirect_valid,
    output wire [                                                      31:0] ex_redirect_pc,
    output wire                                                              ex_redirect_seq,
    output wire [                                        `RDN_LOOP_ST_W-1:0] ex_redirect_loop,
    output wire                                                              wb_redirect_valid,
    output wire [                                                      31:0] wb_redirect_pc,
    output wire [                                        `RDN_LOOP_ST_W-1:0] arch_loop_state,
    output wire                                                              btb_upd_valid,
    output wire [                                                      31:0] btb_upd_pc,
    output wire [                                                      31:0] btb_upd_target,
    output wire                                                              btb_upd_taken,
    // decode
    input  wire [                                       `RDN_CORE_SLOTS-1:0] dec_slot_valid,
    input  wire [                                    `RDN_CORE_SLOTS*32-1:0] dec_slot_syl,
    input  wire [                                    `RDN_CORE_LS_SLOTS-1:0] dec_ls,
    input  wire                                                              dec_ctrl,
    input  wire [                                     `RDN_CORE_GPR_SRC-1:0] dec_src_en,
    input  wire [                      `RDN_CORE_GPR_SRC*`RDN_GPR_IDX_W-1:0] dec_src_idx,
    input  wire [                                      `RDN_CORE_ACC_WP-1:0] dec_acc_rd_en,
    input  wire [                       `RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] dec_acc_rd_idx,
    input  wire [                                      `RDN_CORE_GPR_WP-1:0] dec_gpr_we,
    input  wire [                       `RDN_CORE_GPR_WP*`RDN_GPR_IDX_W-1:0] dec_gpr_idx,
    input  wire [                           `RDN_CORE_GPR_WP*`RDN_CLS_W-1:0] dec_gpr_cls,
    input  wire [                                      `RDN_CORE_ACC_WP-1:0] dec_acc_we,
    input  wire [                       `RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] dec_acc_idx,
    input  wire [                                      `RDN_CORE_ACC_WP-1:0] dec_mac,
    input  wire [                                     `RDN_CORE_AREG_WP-1:0] dec_areg_we,
    input  wire [                     `RDN_CORE_AREG_WP*`RDN_AREG_IDX_W-1:0] dec_areg_idx,
    input  wire                                                              dec_div,
    input  wire [                                        `RDN_GPR_IDX_W-1:0] dec_div_idx,
    input  wire [                                          `RDN_CAUSE_W-1:0] dec_cause,
    input  wire [                                                      31:0] dec_seq_pc,
    // register file
    output wire [                      `RDN_CORE_GPR_SRC*`RDN_GPR_IDX_W-1:0] rf_rd_gpr_idx,
    input  wire [                          `RDN_CORE_GPR_SRC*`RDN_GPR_W-1:0] rf_rd_gpr_data,
    input  wire [                                     `RDN_CORE_GPR_SRC-1:0] rf_rd_gpr_ready,
    output wire [                 `RDN_CORE_BYP_STAGES*`RDN_CORE_GPR_WP-1:0] rf_byp_gpr_we,
    output wire [  `RDN_CORE_BYP_STAGES*`RDN_CORE_GPR_WP*`RDN_GPR_IDX_W-1:0] rf_byp_gpr_idx,
    output wire [      `RDN_CORE_BYP_STAGES*`RDN_CORE_GPR_WP*`RDN_CLS_W-1:0] rf_byp_gpr_cls,
    output wire [      `RDN_CORE_BYP_STAGES*`RDN_CORE_GPR_WP*`RDN_GPR_W-1:0] rf_byp_gpr_data,
    output wire [                                      `RDN_CORE_GPR_WP-1:0] rf_wr_gpr_we,
    output wire [                       `RDN_CORE_GPR_WP*`RDN_GPR_IDX_W-1:0] rf_wr_gpr_idx,
    output wire [                           `RDN_CORE_GPR_WP*`RDN_GPR_W-1:0] rf_wr_gpr_data,
    output wire                                                              rf_div_we,
    output wire [                                        `RDN_GPR_IDX_W-1:0] rf_div_idx,
    output wire [                                            `RDN_GPR_W-1:0] rf_div_data,
    output wire [                       `RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] rf_rd_acc_idx,
    input  wire [                           `RDN_CORE_ACC_WP*`RDN_ACC_W-1:0] rf_rd_acc_data,
    input  wire [                                      `RDN_CORE_ACC_WP-1:0] rf_rd_acc_ready,
    output wire [                                    3*`RDN_CORE_ACC_WP-1:0] rf_fly_acc_we,
    output wire [                     3*`RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] rf_fly_acc_idx,
    output wire [                       `RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] rf_ex2_acc_idx,
    output wire                                                              rf_ex3_acc_load,
    output wire [                                    2*`RDN_CORE_ACC_WP-1:0] rf_ex3_acc_fwd,
    output wire [                                      `RDN_CORE_ACC_WP-1:0] rf_wb_acc_we,
    output wire [                       `RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] rf_wb_acc_idx,
    output wire [                           `RDN_CORE_ACC_WP*`RDN_ACC_W-1:0] rf_wb_acc_data,
    output wire                                                              rf_wb_commit,
    output wire [                                  `RDN_CORE_LS_SLOTS*3-1:0] rf_rd_areg_n,
    input  wire [                               `RDN_CORE_LS_SLOTS*4*32-1:0] rf_rd_areg_data,
    output wire [                `RDN_CORE_BYP_STAGES*`RDN_CORE_AREG_WP-1:0] rf_byp_areg_we,
    output wire [`RDN_CORE_BYP_STAGES*`RDN_CORE_AREG_WP*`RDN_AREG_IDX_W-1:0] rf_byp_areg_idx,
    output wire [             `RDN_CORE_BYP_STAGES*`RDN_CORE_AREG_WP*32-1:0] rf_byp_areg_data,
    // MAC/ALU slots 0 and 1
    output wire                                                              mac_ex1_en,
    output wire                                                              mac_ex2_en,
    output wire [                                                      63:0] mac_ex1_syl,
    output wire [                                                      63:0] mac_ex1_a,
    output wire [                                                      63:0] mac_ex1_b,
    output wire [                                                     271:0] mac_ex1_mul_op,
    output wire [                                                     143:0] mac_ex1_acc,
    input  wire [                                                      63:0] mac_ex1_result,
    input  wire [                                                      63:0] mac_ex2_result,
    input  wire [                                                     143:0] mac_ex3_acc_result,
    // LSU
    output wire [                                                       1:0] lsu_ex1_valid,
    output wire [                                                      63:0] lsu_ex1_syl,
    output wire [                                                      63:0] lsu_ex1_p,
    output wire [                                                      63:0] lsu_ex1_m,
    output wire [                                                      63:0] lsu_ex1_b,
    output wire [                                                      63:0] lsu_ex1_l,
    output wire [                                                      63:0] lsu_ex1_gpr,
    output wire [                                                     127:0] lsu_ex1_sdata,
    output wire                                                              lsu_adv_ex2,
    output wire                                                              lsu_adv_ex3,
    output wire                                                              lsu_adv_wb,
    output wire                                                              lsu_flush_all,
    output wire                                                              lsu_wb_commit,
    /* verilator lint_off UNUSEDSIGNAL */
    // destinations come from decode; the bound assertions compare these
    input  wire [                                                       1:0] lsu_ex1_aux_we,
    input  wire [                                                       9:0] lsu_ex1_aux_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                                                      63:0] lsu_ex1_aux_data,
    input  wire [                                                      63:0] lsu_ex1_gpr_data,
    input  wire [                                                       9:0] lsu_ex1_exc,
    input  wire [                                                      63:0] lsu_ex1_badaddr,
    input  wire [                                                       1:0] lsu_ex1_mmio,
    input  wire                                                              lsu_stall_ex2,
    input  wire [                                                     127:0] lsu_ex3_ld_data,
    input  wire [                                                       1:0] lsu_ex3_mc,
    output wire                                                              lsu_wb_mmio_go,
    input  wire                                                              lsu_wb_stall,
    input  wire [                                                      31:0] lsu_wb_mmio_rdata,
    input  wire                                                              lsu_wb_mmio_err,
    input  wire                                                              lsu_sb_empty,
    // divider
    output wire                                                              div_start,
    output wire [                                                      31:0] div_syl,
    output wire [                                                      31:0] div_a,
    output wire [                                                      31:0] div_b,
    output wire                                                              div_kill,
    input  wire                                                              div_done,
    input  wire [                                                      31:0] div_result,
    // commit trace
    output wire                                                              trace_valid,
    output wire [                                                      31:0] trace_pc,
    output wire                                                              trace_exc,
    output wire [                                                       4:0] trace_cause,
    output wire [                                                       5:0] trace_gpr_we,
    output wire [                                                      29:0] trace_gpr_idx,
    output wire [                                                     191:0] trace_gpr_data,
    output wire [                                                       1:0] trace_acc_we,
    output wire [                                                       5:0] trace_acc_idx,
    output wire [                                                     143:0] trace_acc_data,
    output wire [                                                       1:0] trace_areg_we,
    output wire [                                                       9:0] trace_areg_idx,
    output wire [                                                      63:0] trace_areg_data,
    output wire [                                                       1:0] trace_st_we,
    output wire [                                                      63:0] trace_st_addr,
    output wire [                                                     127:0] trace_st_data,
    output wire [                                                       5:0] trace_st_size,
    output wire                                                              trace_sr_we,
    output wire [                                                       4:0] trace_sr_idx,
    output wire [                                                      31:0] trace_sr_data,
    output wire                                                              trace_div_we,
    output wire [                                                       4:0] trace_div_idx,
    output wire [                                                      31:0] trace_div_data
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer SLOTS = `RDN_CORE_SLOTS;
  localparam integer GSRC = `RDN_CORE_GPR_SRC;
  localparam integer GWP = `RDN_CORE_GPR_WP;
  localparam integer GI = `RDN_GPR_IDX_W;
  localparam integer GW = `RDN_GPR_W;
  localparam integer CW = `RDN_CLS_W;
  localparam integer AWP = `RDN_CORE_ACC_WP;
  localparam integer AI = `RDN_ACC_IDX_W;
  localparam integer AW = `RDN_ACC_W;
  localparam integer RWP = `RDN_CORE_AREG_WP;
  localparam integer RI = `RDN_AREG_IDX_W;
  localparam integer LW = `RDN_LOOP_ST_W;
  localparam integer XW = `RDN_CAUSE_W;
  localparam integer SLOT3 = 3;
  localparam integer MUL_HALF_W = GW / 2 + 1;
  localparam integer MUL_OP_W = 8 * MUL_HALF_W;
  localparam integer AREG_KINDS = 4;

  // ===========================================================================
  // Pipeline control
  // ===========================================================================
  wire wb_hold;
  wire wb_flush;
  wire wb_commit;
  wire wb_finish;
  wire interlock;

  // stall_ex2 arrives late from the DMEM grant and reaches only enables
  wire ex2_hold = wb_hold || lsu_stall_ex2;
  wire adv_wb = !wb_hold;
  wire adv_ex = !ex2_hold;
  wire is_adv = adv_ex && !interlock;

  wire is_valid;
  wire ex_kill_is = ex_redirect_valid || wb_flush;

  // A bundle killed by an EX1 redirect or a WB flush in the same cycle never
  // issues, so it leaves the divide scoreboard and the divider busy untouched.
  wire is_issue = is_valid && is_adv && !ex_kill_is;

  assign fd_ready = !is_valid || is_adv;
  wire                fd_take = fd_valid && fd_ready && !ex_kill_is;

  // ===========================================================================
  // IS stage
  // ===========================================================================
  wire [SLOTS*32-1:0] is_syl;
  /* verilator lint_off UNUSEDSIGNAL */
  // slots 2 and 3 are qualified by is_ls and is_ctrl instead
  wire [   SLOTS-1:0] is_slot_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    GSRC-1:0] is_src_en;
  wire [ GSRC*GI-1:0] is_src_idx;
  wire [     AWP-1:0] is_acc_rd_en;
  wire [  AWP*AI-1:0] is_acc_rd_idx;
  wire [     GWP-1:0] is_gpr_we;
  wire [  GWP*GI-1:0] is_gpr_idx;
  wire                is_div;
  wire [      GI-1:0] is_div_idx;

  assign rf_rd_gpr_idx = is_src_idx;
  assign rf_rd_acc_idx = is_acc_rd_idx;
  assign rf_rd_areg_n  = {is_syl[3*32+16+:3], is_syl[2*32+16+:3]};

  // operands formed at IS by the steering below
  wire [      2*MUL_OP_W-1:0] is_mul_op;
  wire [2*AREG_KINDS*RWP-1:0] is_areg_fwd;

  // ===========================================================================
  // IS and EX1 bundle registers
  // ===========================================================================
  wire                        ex1_valid;
  wire [                31:0] ex1_pc;
  wire [                31:0] ex1_seq_pc;
  wire [        SLOTS*32-1:0] ex1_syl;
  wire [                 1:0] ex1_ls;
  wire                        ex1_ctrl;
  wire [         GSRC*GW-1:0] ex1_op;
  wire [      2*MUL_OP_W-1:0] ex1_mul_op;
  wire [          AWP*AW-1:0] ex1_acc_op;
  wire [           2*128-1:0] ex1_areg_op;
  wire [             GWP-1:0] ex1_gpr_we;
  wire [          GWP*GI-1:0] ex1_gpr_idx;
  wire [          GWP*CW-1:0] ex1_gpr_cls;
  wire [             AWP-1:0] ex1_acc_we;
  wire [          AWP*AI-1:0] ex1_acc_idx;
  wire [             AWP-1:0] ex1_mac;
  wire [             RWP-1:0] ex1_areg_we;
  wire [          RWP*RI-1:0] ex1_areg_idx;
  wire                        ex1_div;
  wire [              XW-1:0] ex1_cause;
  wire [                31:0] ex1_badaddr;
  wire [                31:0] ex1_next_pc;
  wire                        ex1_pred_taken;
  wire [              LW-1:0] ex1_loop_state;
  wire [                31:0] ex1_br_target;
  wire [                31:0] ex1_loop_end;
  wire                        ex1_redir_done;
  wire                        ex1_div_started;
  wire [2*AREG_KINDS*RWP-1:0] ex1_areg_fwd;

  rdn_issue_bundle u_bundle (
      .clk              (clk),
      .rst_n            (rst_n),
      .is_kill          (ex_kill_is),
      .fd_ready         (fd_ready),
      .fd_take          (fd_take),
      .adv_ex           (adv_ex),
      .is_adv           (is_adv),
      .is_issue         (is_issue),
      .wb_flush         (wb_flush),
      .ex_redirect_valid(ex_redirect_valid),
      .btb_upd_valid    (btb_upd_valid),
      .div_start        (div_start),
      .fd_valid         (fd_valid),
      .fd_pc            (fd_pc),
      .fd_next_pc       (fd_next_pc),
      .fd_pred_taken    (fd_pred_taken),
      .fd_loop_state    (fd_loop_state),
      .dec_slot_valid   (dec_slot_valid),
      .dec_slot_syl     (dec_slot_syl),
      .dec_ls           (dec_ls),
      .dec_ctrl         (dec_ctrl),
      .dec_src_en       (dec_src_en),
      .dec_src_idx      (dec_src_idx),
      .dec_acc_rd_en    (dec_acc_rd_en),
      .dec_acc_rd_idx   (dec_acc_rd_idx),
      .dec_gpr_we       (dec_gpr_we),
      .dec_gpr_idx      (dec_gpr_idx),
      .dec_gpr_cls      (dec_gpr_cls),
      .dec_acc_we       (dec_acc_we),
      .dec_acc_idx      (dec_acc_idx),
      .dec_mac          (dec_mac),
      .dec_areg_we      (dec_areg_we),
      .dec_areg_idx     (dec_areg_idx),
      .dec_div          (dec_div),
      .dec_div_idx      (dec_div_idx),
      .dec_cause        (dec_cause),
      .dec_seq_pc       (dec_seq_pc),
      .rf_rd_gpr_data   (rf_rd_gpr_data),
      .is_mul_op        (is_mul_op),
      .rf_rd_acc_data   (rf_rd_acc_data),
      .rf_rd_areg_data  (rf_rd_areg_data),
      .is_areg_fwd      (is_areg_fwd),
      .is_valid         (is_valid),
      .is_syl           (is_syl),
      .is_slot_valid    (is_slot_valid),
      .is_src_en        (is_src_en),
      .is_src_idx       (is_src_idx),
      .is_acc_rd_en     (is_acc_rd_en),
      .is_acc_rd_idx    (is_acc_rd_idx),
      .is_gpr_we        (is_gpr_we),
      .is_gpr_idx       (is_gpr_idx),
      .is_div           (is_div),
      .is_div_idx       (is_div_idx),
      .ex1_valid        (ex1_valid),
      .ex1_pc           (ex1_pc),
      .ex1_seq_pc       (ex1_seq_pc),
      .ex1_syl          (ex1_syl),
      .ex1_ls           (ex1_ls),
      .ex1_ctrl         (ex1_ctrl),
      .ex1_op           (ex1_op),
      .ex1_mul_op       (ex1_mul_op),
      .ex1_acc_op       (ex1_acc_op),
      .ex1_areg_op      (ex1_areg_op),
      .ex1_gpr_we       (ex1_gpr_we),
      .ex1_gpr_idx      (ex1_gpr_idx),
      .ex1_gpr_cls      (ex1_gpr_cls),
      .ex1_acc_we       (ex1_acc_we),
      .ex1_acc_idx      (ex1_acc_idx),
      .ex1_mac          (ex1_mac),
      .ex1_areg_we      (ex1_areg_we),
      .ex1_areg_idx     (ex1_areg_idx),
      .ex1_div          (ex1_div),
      .ex1_cause        (ex1_cause),
      .ex1_badaddr      (ex1_badaddr),
      .ex1_next_pc      (ex1_next_pc),
      .ex1_pred_taken   (ex1_pred_taken),
      .ex1_loop_state   (ex1_loop_state),
      .ex1_br_target    (ex1_br_target),
      .ex1_loop_end     (ex1_loop_end),
      .ex1_redir_done   (ex1_redir_done),
      .ex1_div_started  (ex1_div_started),
      .ex1_areg_fwd     (ex1_areg_fwd)
  );

  // ===========================================================================
  // Operand steering
  // ===========================================================================
  wire ex1_clean = ex1_valid && (ex1_cause == `RDN_CAUSE_NONE);

  wire [    RWP*32-1:0] ex2_areg_data;
  wire [           1:0] ex1_st_we;
  wire [         127:0] ex1_st_data;
  wire [           5:0] ex1_st_size;

  rdn_issue_steer u_steer (
      .is_syl        (is_syl),
      .is_slot_valid (is_slot_valid[1:0]),
      .rf_rd_gpr_data(rf_rd_gpr_data[4*GW-1:0]),
      .is_mul_op     (is_mul_op),
      .is_areg_fwd   (is_areg_fwd),
      .ex1_valid     (ex1_valid),
      .ex1_clean     (ex1_clean),
      .ex1_ls        (ex1_ls),
      .ex1_syl       (ex1_syl),
      .ex1_op        (ex1_op),
      .ex1_mul_op    (ex1_mul_op),
      .ex1_acc_op    (ex1_acc_op),
      .ex1_areg_op   (ex1_areg_op),
      .ex1_areg_fwd  (ex1_areg_fwd),
      .ex1_areg_we   (ex1_areg_we),
      .ex1_areg_idx  (ex1_areg_idx),
      .ex2_areg_data (ex2_areg_data),
      .mac_ex1_syl   (mac_ex1_syl),
      .mac_ex1_a     (mac_ex1_a),
      .mac_ex1_b     (mac_ex1_b),
      .mac_ex1_mul_op(mac_ex1_mul_op),
      .mac_ex1_acc   (mac_ex1_acc),
      .lsu_ex1_valid (lsu_ex1_valid),
      .lsu_ex1_syl   (lsu_ex1_syl),
      .lsu_ex1_p     (lsu_ex1_p),
      .lsu_ex1_m     (lsu_ex1_m),
      .lsu_ex1_b     (lsu_ex1_b),
      .lsu_ex1_l     (lsu_ex1_l),
      .lsu_ex1_gpr   (lsu_ex1_gpr),
      .lsu_ex1_sdata (lsu_ex1_sdata),
      .ex1_st_we     (ex1_st_we),
      .ex1_st_data   (ex1_st_data),
      .ex1_st_size   (ex1_st_size)
  );

  assign mac_ex1_en  = adv_ex;
  assign mac_ex2_en  = adv_ex;
  assign lsu_adv_ex2 = adv_ex;
  assign lsu_adv_ex3 = adv_ex;
  assign lsu_adv_wb  = adv_wb;

  // ---------------------------------------------------------------------------
  // control transfer in slot 3
  // ---------------------------------------------------------------------------
  wire [31:0] ex1_syl3 = ex1_syl[SLOT3*32+:32];
  wire [31:0] ctl_a = ex1_op[6*GW+:GW];
  wire [31:0] ctl_b = ex1_op[7*GW+:GW];
  wire        ex1_taken;
  wire [31:0] ex1_target;

  rdn_branch u_branch (
      .ex1_valid        (ex1_valid),
      .ex1_clean        (ex1_clean),
      .ex1_ctrl         (ex1_ctrl),
      .ex1_redir_done   (ex1_redir_done),
      .ex1_syl3         (ex1_syl3),
      .ex1_pc           (ex1_pc),
      .ex1_seq_pc       (ex1_seq_pc),
      .ex1_next_pc      (ex1_next_pc),
      .ex1_pred_taken   (ex1_pred_taken),
      .ex1_loop_state   (ex1_loop_state),
      .ex1_br_target    (ex1_br_target),
      .ex1_loop_end     (ex1_loop_end),
      .ctl_a            (ctl_a),
      .ctl_b            (ctl_b),
      .ex1_taken        (ex1_taken),
      .ex1_target       (ex1_target),
      .ex_redirect_valid(ex_redirect_valid),
      .ex_redirect_pc   (ex_redirect_pc),
      .ex_redirect_seq  (ex_redirect_seq),
      .ex_redirect_loop (ex_redirect_loop),
      .btb_upd_valid    (btb_upd_valid),
      .btb_upd_pc       (btb_upd_pc),
      .btb_upd_target   (btb_upd_target),
      .btb_upd_taken    (btb_upd_taken)
  );

  // ---------------------------------------------------------------------------
  // EX1 results
  // ---------------------------------------------------------------------------
  wire [GWP*GW-1:0] ex1_gpr_data;
  wire [    XW-1:0] ex1_cause_out;
  wire [      31:0] ex1_badaddr_out;
  wire [GWP*CW-1:0] ex1_cls_out;

  rdn_issue_exc u_exc (
      .ex1_ls_slot1    (ex1_ls[1]),
      .ex1_seq_pc      (ex1_seq_pc),
      .ex1_cause       (ex1_cause),
      .ex1_badaddr     (ex1_badaddr),
      .ex1_gpr_cls     (ex1_gpr_cls),
      .mac_ex1_result  (mac_ex1_result),
      .lsu_ex1_valid   (lsu_ex1_valid),
      .lsu_ex1_gpr_data(lsu_ex1_gpr_data),
      .lsu_ex1_exc     (lsu_ex1_exc),
      .lsu_ex1_badaddr (lsu_ex1_badaddr),
      .lsu_ex1_mmio    (lsu_ex1_mmio),
      .ex1_gpr_data    (ex1_gpr_data),
      .ex1_cause_out   (ex1_cause_out),
      .ex1_badaddr_out (ex1_badaddr_out),
      .ex1_cls_out     (ex1_cls_out)
  );

  // ===========================================================================
  // Late stages
  // ===========================================================================
  wire           wb_valid;
  wire [   31:0] wb_pc;
  wire [   31:0] wb_seq_pc;
  wire [   31:0] wb_syl3;
  wire           wb_ctrl;
  wire [ XW-1:0] wb_cause;
  wire [   31:0] wb_badaddr;
  wire           wb_taken;
  wire [   31:0] wb_target;
  wire [   31:0] wb_ctrl_data;
  wire [    1:0] wb_mmio;
  wire [   63:0] wb_ea;
  wire [AWP-1:0] wb_mac;
  wire           wb_div;
  wire [   31:0] wb_late_data;

  rdn_issue_stages u_stages (
      .clk               (clk),
      .rst_n             (rst_n),
      .adv_ex            (adv_ex),
      .adv_wb            (adv_wb),
      .wb_flush          (wb_flush),
      .wb_commit         (wb_commit),
      .ex1_valid         (ex1_valid),
      .ex1_pc            (ex1_pc),
      .ex1_seq_pc        (ex1_seq_pc),
      .ex1_syl3          (ex1_syl3),
      .ex1_ctrl          (ex1_ctrl),
      .ex1_gpr_we        (ex1_gpr_we),
      .ex1_gpr_idx       (ex1_gpr_idx),
      .ex1_gpr_cls       (ex1_gpr_cls),
      .ex1_cls_out       (ex1_cls_out),
      .ex1_gpr_data      (ex1_gpr_data),
      .ex1_acc_we        (ex1_acc_we),
      .ex1_acc_idx       (ex1_acc_idx),
      .ex1_mac           (ex1_mac),
      .ex1_areg_we       (ex1_areg_we),
      .ex1_areg_idx      (ex1_areg_idx),
      .ex1_cause_out     (ex1_cause_out),
      .ex1_badaddr_out   (ex1_badaddr_out),
      .ex1_taken         (ex1_taken),
      .ex1_target        (ex1_target),
      .ctl_a             (ctl_a),
      .ex1_st_we         (ex1_st_we),
      .ex1_st_data       (ex1_st_data),
      .ex1_st_size       (ex1_st_size),
      .ex1_div           (ex1_div),
      .lsu_ex1_valid     (lsu_ex1_valid),
      .lsu_ex1_mmio      (lsu_ex1_mmio),
      .lsu_ex1_badaddr   (lsu_ex1_badaddr),
      .lsu_ex1_aux_data  (lsu_ex1_aux_data),
      .mac_ex2_result    (mac_ex2_result),
      .lsu_ex3_ld_data   (lsu_ex3_ld_data),
      .lsu_ex3_mc        (lsu_ex3_mc),
      .mac_ex3_acc_result(mac_ex3_acc_result),
      .lsu_wb_mmio_rdata (lsu_wb_mmio_rdata),
      .wb_late_data      (wb_late_data),
      .wb_valid          (wb_valid),
      .ex2_areg_data     (ex2_areg_data),
      .wb_pc             (wb_pc),
      .wb_seq_pc         (wb_seq_pc),
      .wb_syl3           (wb_syl3),
      .wb_ctrl           (wb_ctrl),
      .wb_cause          (wb_cause),
      .wb_badaddr        (wb_badaddr),
      .wb_taken          (wb_taken),
      .wb_target         (wb_target),
      .wb_ctrl_data      (wb_ctrl_data),
      .wb_mmio           (wb_mmio),
      .wb_ea             (wb_ea),
      .wb_mac            (wb_mac),
      .wb_div            (wb_div),
      .rf_byp_gpr_we     (rf_byp_gpr_we),
      .rf_byp_gpr_idx    (rf_byp_gpr_idx),
      .rf_byp_gpr_cls    (rf_byp_gpr_cls),
      .rf_byp_gpr_data   (rf_byp_gpr_data),
      .rf_wr_gpr_we      (rf_wr_gpr_we),
      .rf_wr_gpr_idx     (rf_wr_gpr_idx),
      .rf_wr_gpr_data    (rf_wr_gpr_data),
      .rf_fly_acc_we     (rf_fly_acc_we),
      .rf_fly_acc_idx    (rf_fly_acc_idx),
      .rf_ex2_acc_idx    (rf_ex2_acc_idx),
      .rf_ex3_acc_load   (rf_ex3_acc_load),
      .rf_ex3_acc_fwd    (rf_ex3_acc_fwd),
      .rf_wb_acc_we      (rf_wb_acc_we),
      .rf_wb_acc_idx     (rf_wb_acc_idx),
      .rf_wb_acc_data    (rf_wb_acc_data),
      .rf_wb_commit      (rf_wb_commit),
      .rf_byp_areg_we    (rf_byp_areg_we),
      .rf_byp_areg_idx   (rf_byp_areg_idx),
      .rf_byp_areg_data  (rf_byp_areg_data),
      .trace_gpr_we      (trace_gpr_we),
      .trace_gpr_idx     (trace_gpr_idx),
      .trace_gpr_data    (trace_gpr_data),
      .trace_acc_we      (trace_acc_we),
      .trace_acc_idx     (trace_acc_idx),
      .trace_acc_data    (trace_acc_data),
      .trace_areg_we     (trace_areg_we),
      .trace_areg_idx    (trace_areg_idx),
      .trace_areg_data   (trace_areg_data),
      .trace_st_we       (trace_st_we),
      .trace_st_addr     (trace_st_addr),
      .trace_st_data     (trace_st_data),
      .trace_st_size     (trace_st_size)
  );

  // ===========================================================================
  // Commit
  // ===========================================================================
  wire          wb_exc;
  wire [XW-1:0] wb_exc_cause;

  rdn_commit u_commit (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_run       (core_run),
      .core_irq       (core_irq),
      .instance_id    (instance_id),
      .sb_empty       (lsu_sb_empty),
      .lsu_wb_stall   (lsu_wb_stall),
      .lsu_mmio_rdata (lsu_wb_mmio_rdata),
      .lsu_mmio_err   (lsu_wb_mmio_err),
      .wb_mmio_go     (lsu_wb_mmio_go),
      .wb_valid       (wb_valid),
      .wb_pc          (wb_pc),
      .wb_seq_pc      (wb_seq_pc),
      .wb_syl3        (wb_syl3),
      .wb_ctrl        (wb_ctrl),
      .wb_cause       (wb_cause),
      .wb_badaddr     (wb_badaddr),
      .wb_taken       (wb_taken),
      .wb_target      (wb_target),
      .wb_ctrl_data   (wb_ctrl_data),
      .wb_mmio        (wb_mmio),
      .wb_ea          (wb_ea),
      .wb_mac         (wb_mac),
      .wb_hold        (wb_hold),
      .wb_finish      (wb_finish),
      .wb_commit      (wb_commit),
      .wb_flush       (wb_flush),
      .wb_redirect_pc (wb_redirect_pc),
      .wb_late_data   (wb_late_data),
      .arch_loop_state(arch_loop_state),
      .wb_exc         (wb_exc),
      .wb_exc_cause   (wb_exc_cause),
      .trace_sr_we    (trace_sr_we),
      .trace_sr_idx   (trace_sr_idx),
      .trace_sr_data  (trace_sr_data)
  );

  assign wb_redirect_valid = wb_flush;
  assign lsu_flush_all     = wb_flush;
  assign lsu_wb_commit     = wb_commit;

  // ===========================================================================
  // Divider
  // ===========================================================================
  assign div_syl = ex1_syl3;
  assign div_a = ctl_a;
  assign div_b = ctl_b;

  rdn_issue_lock u_lock (
      .clk            (clk),
      .rst_n          (rst_n),
      .is_valid       (is_valid),
      .is_issue       (is_issue),
      .is_src_en      (is_src_en),
      .is_src_idx     (is_src_idx),
      .is_acc_rd_en   (is_acc_rd_en),
      .is_gpr_we      (is_gpr_we),
      .is_gpr_idx     (is_gpr_idx),
      .is_div         (is_div),
      .is_div_idx     (is_div_idx),
      .rf_rd_gpr_ready(rf_rd_gpr_ready),
      .rf_rd_acc_ready(rf_rd_acc_ready),
      .interlock      (interlock),
      .ex1_valid      (ex1_valid),
      .ex1_div        (ex1_div),
      .ex1_div_started(ex1_div_started),
      .ex1_cause      (ex1_cause),
      .wb_valid       (wb_valid),
      .wb_div         (wb_div),
      .wb_commit      (wb_commit),
      .wb_flush       (wb_flush),
      .div_start      (div_start),
      .div_kill       (div_kill),
      .div_done       (div_done),
      .div_result     (div_result),
      .rf_div_we      (rf_div_we),
      .rf_div_idx     (rf_div_idx),
      .rf_div_data    (rf_div_data),
      .trace_div_we   (trace_div_we),
      .trace_div_idx  (trace_div_idx),
      .trace_div_data (trace_div_data)
  );

  // ===========================================================================
  // Trace
  // ===========================================================================
  assign trace_valid     = wb_finish;
  assign trace_pc        = wb_pc;
  assign trace_exc       = wb_exc;
  assign trace_cause     = wb_exc ? wb_exc_cause : `RDN_CAUSE_NONE;

endmodule
