// =============================================================================
// rdn_issue_bundle.v : IS and EX1 bundle registers
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_core_defs.vh"

module rdn_issue_bundle (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire                                         is_kill,
    input  wire                                         fd_ready,
    input  wire                                         fd_take,
    input  wire                                         adv_ex,
    input  wire                                         is_adv,
    input  wire                                         is_issue,
    input  wire                                         wb_flush,
    input  wire                                         ex_redirect_valid,
    input  wire                                         btb_upd_valid,
    input  wire                                         div_start,
    // fetch
    input  wire                                         fd_valid,
    input  wire [                                 31:0] fd_pc,
    input  wire [                                 31:0] fd_next_pc,
    input  wire                                         fd_pred_taken,
    input  wire [                   `RDN_LOOP_ST_W-1:0] fd_loop_state,
    // decode
    input  wire [                  `RDN_CORE_SLOTS-1:0] dec_slot_valid,
    input  wire [               `RDN_CORE_SLOTS*32-1:0] dec_slot_syl,
    input  wire [               `RDN_CORE_LS_SLOTS-1:0] dec_ls,
    input  wire                                         dec_ctrl,
    input  wire [                `RDN_CORE_GPR_SRC-1:0] dec_src_en,
    input  wire [ `RDN_CORE_GPR_SRC*`RDN_GPR_IDX_W-1:0] dec_src_idx,
    input  wire [                 `RDN_CORE_ACC_WP-1:0] dec_acc_rd_en,
    input  wire [  `RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] dec_acc_rd_idx,
    input  wire [                 `RDN_CORE_GPR_WP-1:0] dec_gpr_we,
    input  wire [  `RDN_CORE_GPR_WP*`RDN_GPR_IDX_W-1:0] dec_gpr_idx,
    input  wire [      `RDN_CORE_GPR_WP*`RDN_CLS_W-1:0] dec_gpr_cls,
    input  wire [                 `RDN_CORE_ACC_WP-1:0] dec_acc_we,
    input  wire [  `RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] dec_acc_idx,
    input  wire [                 `RDN_CORE_ACC_WP-1:0] dec_mac,
    input  wire [                `RDN_CORE_AREG_WP-1:0] dec_areg_we,
    input  wire [`RDN_CORE_AREG_WP*`RDN_AREG_IDX_W-1:0] dec_areg_idx,
    input  wire                                         dec_div,
    input  wire [                   `RDN_GPR_IDX_W-1:0] dec_div_idx,
    input  wire [                     `RDN_CAUSE_W-1:0] dec_cause,
    input  wire [                                 31:0] dec_seq_pc,
    // operands read at IS
    input  wire [     `RDN_CORE_GPR_SRC*`RDN_GPR_W-1:0] rf_rd_gpr_data,
    input  wire [     2*(8 * (`RDN_GPR_W / 2 + 1))-1:0] is_mul_op,
    input  wire [      `RDN_CORE_ACC_WP*`RDN_ACC_W-1:0] rf_rd_acc_data,
    input  wire [          `RDN_CORE_LS_SLOTS*4*32-1:0] rf_rd_areg_data,
    input  wire [            2*4*`RDN_CORE_AREG_WP-1:0] is_areg_fwd,
    // bundle at IS
    output reg                                          is_valid,
    output reg  [               `RDN_CORE_SLOTS*32-1:0] is_syl,
    output reg  [                  `RDN_CORE_SLOTS-1:0] is_slot_valid,
    output wire [                `RDN_CORE_GPR_SRC-1:0] is_src_en,
    output reg  [ `RDN_CORE_GPR_SRC*`RDN_GPR_IDX_W-1:0] is_src_idx,
    output wire [                 `RDN_CORE_ACC_WP-1:0] is_acc_rd_en,
    output reg  [  `RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] is_acc_rd_idx,
    output wire [                 `RDN_CORE_GPR_WP-1:0] is_gpr_we,
    output reg  [  `RDN_CORE_GPR_WP*`RDN_GPR_IDX_W-1:0] is_gpr_idx,
    output wire                                         is_div,
    output reg  [                   `RDN_GPR_IDX_W-1:0] is_div_idx,
    // bundle at EX1
    output reg                                          ex1_valid,
    output reg  [                                 31:0] ex1_pc,
    output reg  [                                 31:0] ex1_seq_pc,
    output reg  [               `RDN_CORE_SLOTS*32-1:0] ex1_syl,
    output reg  [                                  1:0] ex1_ls,
    output reg                                          ex1_ctrl,
    output reg  [     `RDN_CORE_GPR_SRC*`RDN_GPR_W-1:0] ex1_op,
    output reg  [     2*(8 * (`RDN_GPR_W / 2 + 1))-1:0] ex1_mul_op,
    output reg  [      `RDN_CORE_ACC_WP*`RDN_ACC_W-1:0] ex1_acc_op,
    output reg  [                            2*128-1:0] ex1_areg_op,
    output reg  [                 `RDN_CORE_GPR_WP-1:0] ex1_gpr_we,
    output reg  [  `RDN_CORE_GPR_WP*`RDN_GPR_IDX_W-1:0] ex1_gpr_idx,
    output reg  [      `RDN_CORE_GPR_WP*`RDN_CLS_W-1:0] ex1_gpr_cls,
    output reg  [                 `RDN_CORE_ACC_WP-1:0] ex1_acc_we,
    output reg  [  `RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] ex1_acc_idx,
    output reg  [                 `RDN_CORE_ACC_WP-1:0] ex1_mac,
    output reg  [                `RDN_CORE_AREG_WP-1:0] ex1_areg_we,
    output reg  [`RDN_CORE_AREG_WP*`RDN_AREG_IDX_W-1:0] ex1_areg_idx,
    output reg                                          ex1_div,
    output reg  [                     `RDN_CAUSE_W-1:0] ex1_cause,
    output reg  [                                 31:0] ex1_badaddr,
    output reg  [                                 31:0] ex1_next_pc,
    output reg                                          ex1_pred_taken,
    output reg  [                   `RDN_LOOP_ST_W-1:0] ex1_loop_state,
    output reg  [                                 31:0] ex1_br_target,
    output reg  [                                 31:0] ex1_loop_end,
    output reg                                          ex1_redir_done,
    output reg                                          ex1_div_started,
    output reg  [            2*4*`RDN_CORE_AREG_WP-1:0] ex1_areg_fwd
);

  localparam integer GSRC = `RDN_CORE_GPR_SRC;
  localparam integer GWP = `RDN_CORE_GPR_WP;
  localparam integer AWP = `RDN_CORE_ACC_WP;
  localparam integer RWP = `RDN_CORE_AREG_WP;
  localparam integer SLOT3 = 3;

  // ===========================================================================
  // IS stage
  // ===========================================================================
  reg  [                                 31:0] is_pc;
  reg  [                                 31:0] is_seq_pc;
  reg  [                                  1:0] is_ls;
  reg                                          is_ctrl;
  reg  [      `RDN_CORE_GPR_WP*`RDN_CLS_W-1:0] is_gpr_cls;
  wire [                 `RDN_CORE_ACC_WP-1:0] is_acc_we;
  reg  [  `RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] is_acc_idx;
  wire [                 `RDN_CORE_ACC_WP-1:0] is_mac;
  wire [                `RDN_CORE_AREG_WP-1:0] is_areg_we;
  reg  [`RDN_CORE_AREG_WP*`RDN_AREG_IDX_W-1:0] is_areg_idx;
  reg  [                     `RDN_CAUSE_W-1:0] is_cause;
  wire [                                 31:0] is_badaddr;
  reg  [                                 31:0] is_next_pc;
  reg                                          is_pred_taken;
  reg  [                   `RDN_LOOP_ST_W-1:0] is_loop_state;
  wire [                                 31:0] is_br_target;
  wire [                                 31:0] is_loop_end;

  reg  [                             GSRC-1:0] is_src_en_raw;
  reg  [                              AWP-1:0] is_acc_rd_en_raw;
  reg  [                              GWP-1:0] is_gpr_we_raw;
  reg  [                              AWP-1:0] is_acc_we_raw;
  reg  [                              AWP-1:0] is_mac_raw;
  reg  [                              RWP-1:0] is_areg_we_raw;
  reg                                          is_div_raw;

  always @(posedge clk) begin
    if (!rst_n) begin
      is_valid <= 1'b0;
    end else if (is_kill) begin
      is_valid <= 1'b0;
    end else if (fd_ready) begin
      is_valid <= fd_valid;
    end
  end

  always @(posedge clk) begin
    if (fd_take) begin
      is_pc            <= fd_pc;
      is_seq_pc        <= dec_seq_pc;
      is_syl           <= dec_slot_syl;
      is_slot_valid    <= dec_slot_valid;
      is_ls            <= dec_ls;
      is_ctrl          <= dec_ctrl;
      is_src_en_raw    <= dec_src_en;
      is_src_idx       <= dec_src_idx;
      is_acc_rd_en_raw <= dec_acc_rd_en;
      is_acc_rd_idx    <= dec_acc_rd_idx;
      is_gpr_we_raw    <= dec_gpr_we;
      is_gpr_idx       <= dec_gpr_idx;
      is_gpr_cls       <= dec_gpr_cls;
      is_acc_we_raw    <= dec_acc_we;
      is_acc_idx       <= dec_acc_idx;
      is_mac_raw       <= dec_mac;
      is_areg_we_raw   <= dec_areg_we;
      is_areg_idx      <= dec_areg_idx;
      is_div_raw       <= dec_div;
      is_div_idx       <= dec_div_idx;
      is_cause         <= dec_cause;
      is_next_pc       <= fd_next_pc;
      is_pred_taken    <= fd_pred_taken;
      is_loop_state    <= fd_loop_state;
    end
  end

  // a bundle with a cause reads and writes nothing, so it never interlocks
  wire is_clean = (is_cause == `RDN_CAUSE_NONE);

  assign is_src_en    = is_src_en_raw & {GSRC{is_clean}};
  assign is_acc_rd_en = is_acc_rd_en_raw & {AWP{is_clean}};
  assign is_gpr_we    = is_gpr_we_raw & {GWP{is_clean}};
  assign is_acc_we    = is_acc_we_raw & {AWP{is_clean}};
  assign is_mac       = is_mac_raw & {AWP{is_clean}};
  assign is_areg_we   = is_areg_we_raw & {RWP{is_clean}};
  assign is_div       = is_div_raw && is_clean;

  // the trap code stands in for the address of a TRAP
  assign is_badaddr   = (is_cause == `RDN_CAUSE_TRAP) ? {20'd0, is_syl[SLOT3*32+4+:12]} : is_pc;

  // ===========================================================================
  // Branch target
  // ===========================================================================
  // formed at IS to keep EX1 short
  wire [4:0] is_op3 = is_syl[SLOT3*32+26+:5];
  wire [25:0] is_imm26 = is_syl[SLOT3*32+:26];
  wire [31:0] is_br_off = (is_op3 == `RDN_OP_BR) ?
                          {{17{is_imm26[12]}}, is_imm26[12:0], 2'b00} :
                          {{4{is_imm26[25]}}, is_imm26, 2'b00};

  assign is_br_target = is_pc + is_br_off;
  assign is_loop_end  = is_pc + {18'd0, is_imm26[11:0], 2'b00};

  // ===========================================================================
  // EX1 stage
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      ex1_valid <= 1'b0;
    end else if (wb_flush) begin
      ex1_valid <= 1'b0;
    end else if (adv_ex) begin
      ex1_valid <= is_issue;
    end
  end

  always @(posedge clk) begin
    if (adv_ex && is_adv) begin
      ex1_pc          <= is_pc;
      ex1_seq_pc      <= is_seq_pc;
      ex1_syl[127:64] <= is_syl[127:64];
      ex1_syl[63:32]  <= is_slot_valid[1] ? is_syl[63:32] : 32'd0;
      ex1_syl[31:0]   <= is_slot_valid[0] ? is_syl[31:0] : 32'd0;
      ex1_ls          <= is_ls;
      ex1_ctrl        <= is_ctrl;
      ex1_op          <= rf_rd_gpr_data;
      ex1_mul_op      <= is_mul_op;
      ex1_acc_op      <= rf_rd_acc_data;
      ex1_areg_op     <= rf_rd_areg_data;
      ex1_areg_fwd    <= is_areg_fwd;
      ex1_gpr_we      <= is_gpr_we;
      ex1_gpr_idx     <= is_gpr_idx;
      ex1_gpr_cls     <= is_gpr_cls;
      ex1_acc_we      <= is_acc_we;
      ex1_acc_idx     <= is_acc_idx;
      ex1_mac         <= is_mac;
      ex1_areg_we     <= is_areg_we;
      ex1_areg_idx    <= is_areg_idx;
      ex1_div         <= is_div;
      ex1_cause       <= is_cause;
      ex1_badaddr     <= is_badaddr;
      ex1_next_pc     <= is_next_pc;
      ex1_pred_taken  <= is_pred_taken;
      ex1_loop_state  <= is_loop_state;
      ex1_br_target   <= is_br_target;
      ex1_loop_end    <= is_loop_end;
    end
  end

  // redirect and divide start are issued once per bundle, even when EX1 holds
  always @(posedge clk) begin
    if (!rst_n) begin
      ex1_redir_done  <= 1'b0;
      ex1_div_started <= 1'b0;
    end else if (adv_ex || wb_flush) begin
      ex1_redir_done  <= 1'b0;
      ex1_div_started <= 1'b0;
    end else begin
      if (ex_redirect_valid || btb_upd_valid) ex1_redir_done <= 1'b1;
      if (div_start) ex1_div_started <= 1'b1;
    end
  end

endmodule
