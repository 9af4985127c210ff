// =============================================================================
// rdn_branch.v : EX1 branch, jump and LOOP resolution
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_core_defs.vh"

module rdn_branch (
    input  wire                      ex1_valid,
    input  wire                      ex1_clean,
    input  wire                      ex1_ctrl,
    input  wire                      ex1_redir_done,
    input  wire [              31:0] ex1_syl3,
    input  wire [              31:0] ex1_pc,
    input  wire [              31:0] ex1_seq_pc,
    input  wire [              31:0] ex1_next_pc,
    input  wire                      ex1_pred_taken,
    input  wire [`RDN_LOOP_ST_W-1:0] ex1_loop_state,
    input  wire [              31:0] ex1_br_target,
    input  wire [              31:0] ex1_loop_end,
    input  wire [              31:0] ctl_a,
    input  wire [              31:0] ctl_b,
    output wire                      ex1_taken,
    output wire [              31:0] ex1_target,
    output wire                      ex_redirect_valid,
    output wire [              31:0] ex_redirect_pc,
    output wire                      ex_redirect_seq,
    output wire [`RDN_LOOP_ST_W-1:0] ex_redirect_loop,
    output wire                      btb_upd_valid,
    output wire [              31:0] btb_upd_pc,
    output wire [              31:0] btb_upd_target,
    output wire                      btb_upd_taken
);

  localparam integer LOOP_N_BIT = 25;
  localparam integer LOOP_IMM_BIT = 24;

  // ===========================================================================
  // Condition and kind
  // ===========================================================================
  wire [4:0] op3 = ex1_syl3[`RDN_SYL_OP];
  wire has_ctrl = ex1_clean && ex1_ctrl;

  reg br_cond;
  always @* begin
    case (ex1_syl3[15:13])
      `RDN_BR_EQ:  br_cond = (ctl_a == ctl_b);
      `RDN_BR_NE:  br_cond = (ctl_a != ctl_b);
      `RDN_BR_LT:  br_cond = ($signed(ctl_a) < $signed(ctl_b));
      `RDN_BR_GE:  br_cond = ($signed(ctl_a) >= $signed(ctl_b));
      `RDN_BR_LTU: br_cond = (ctl_a < ctl_b);
      default:     br_cond = (ctl_a >= ctl_b);
    endcase
  end

  wire is_br = has_ctrl && (op3 == `RDN_OP_BR);
  wire is_j = has_ctrl && ((op3 == `RDN_OP_J) || (op3 == `RDN_OP_CALL));
  wire is_jr = has_ctrl && (op3 == `RDN_OP_JR) && (ex1_syl3[1:0] != `RDN_JR_RETI);
  wire is_reti = has_ctrl && (op3 == `RDN_OP_JR) && (ex1_syl3[1:0] == `RDN_JR_RETI);
  wire is_loop = has_ctrl && (op3 == `RDN_OP_LOOP);

  // ===========================================================================
  // Target
  // ===========================================================================
  wire [31:0] jr_target = {ctl_a[31:2], 2'b00};
  wire [31:0] loop_count = ex1_syl3[LOOP_IMM_BIT] ? {20'd0, ex1_syl3[23:12]} : ctl_a;
  wire [31:0] loop_target = (loop_count != 32'd0) ? ex1_seq_pc : ex1_loop_end;

  wire cti = is_br || is_j || is_jr;
  wire cti_taken = (is_br && br_cond) || is_j || is_jr;

  assign ex1_taken  = cti_taken || is_loop;
  assign ex1_target = is_loop ? loop_target : (is_jr ? jr_target : ex1_br_target);

  reg [`RDN_LOOP_ST_W-1:0] loop_new;
  always @* begin
    loop_new = ex1_loop_state;
    if (ex1_syl3[LOOP_N_BIT]) begin
      loop_new[`RDN_LOOP_LS1] = ex1_seq_pc;
      loop_new[`RDN_LOOP_LE1] = ex1_loop_end;
      loop_new[`RDN_LOOP_LC1] = loop_count;
    end else begin
      loop_new[`RDN_LOOP_LS0] = ex1_seq_pc;
      loop_new[`RDN_LOOP_LE0] = ex1_loop_end;
      loop_new[`RDN_LOOP_LC0] = loop_count;
    end
  end

  // ===========================================================================
  // Redirect and BTB update
  // ===========================================================================
  // RETI turns at WB, and a bundle with a fault reaches WB without redirecting.
  // A taken transfer that fetch did not predict also redirects when the
  // addresses agree, because fetch then applied the loop end rule to the
  // bundle and younger bundles carry a decremented count.
  wire redir_taken = cti_taken && ((ex1_target != ex1_next_pc) || !ex1_pred_taken);
  wire redir_seq = ex1_clean && !ex1_taken && !is_reti && ex1_pred_taken;

  assign ex_redirect_valid = ex1_valid && !ex1_redir_done && (redir_taken || redir_seq || is_loop);
  assign ex_redirect_pc = redir_seq ? ex1_seq_pc : ex1_target;
  assign ex_redirect_seq = redir_seq;
  assign ex_redirect_loop = is_loop ? loop_new : ex1_loop_state;

  assign btb_upd_valid = ex1_valid && !ex1_redir_done && (cti || redir_seq);
  assign btb_upd_pc = ex1_pc;
  assign btb_upd_target = ex1_target;
  assign btb_upd_taken = cti_taken;

endmodule
