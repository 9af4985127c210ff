// =============================================================================
// rdn_decode.v : bundle decode and slot steering
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_core_defs.vh"

module rdn_decode #(
    parameter DIV_EN = 0
) (
    input  wire [                                 31:0] fd_pc,
    input  wire [                                127:0] fd_syl,
    input  wire [                                  2:0] fd_count,
    input  wire                                         fd_nostop,
    input  wire [                                  1:0] fd_fault,
    output reg  [                  `RDN_CORE_SLOTS-1:0] dec_slot_valid,
    output reg  [               `RDN_CORE_SLOTS*32-1:0] dec_slot_syl,
    output reg  [               `RDN_CORE_LS_SLOTS-1:0] dec_ls,
    output reg                                          dec_ctrl,
    output reg  [                `RDN_CORE_GPR_SRC-1:0] dec_src_en,
    output reg  [ `RDN_CORE_GPR_SRC*`RDN_GPR_IDX_W-1:0] dec_src_idx,
    output reg  [                                  1:0] dec_acc_rd_en,
    output reg  [                 2*`RDN_ACC_IDX_W-1:0] dec_acc_rd_idx,
    output reg  [                 `RDN_CORE_GPR_WP-1:0] dec_gpr_we,
    output reg  [  `RDN_CORE_GPR_WP*`RDN_GPR_IDX_W-1:0] dec_gpr_idx,
    output reg  [      `RDN_CORE_GPR_WP*`RDN_CLS_W-1:0] dec_gpr_cls,
    output reg  [                 `RDN_CORE_ACC_WP-1:0] dec_acc_we,
    output reg  [  `RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] dec_acc_idx,
    output reg  [                 `RDN_CORE_ACC_WP-1:0] dec_mac,
    output reg  [                `RDN_CORE_AREG_WP-1:0] dec_areg_we,
    output reg  [`RDN_CORE_AREG_WP*`RDN_AREG_IDX_W-1:0] dec_areg_idx,
    output reg                                          dec_div,
    output reg  [                   `RDN_GPR_IDX_W-1:0] dec_div_idx,
    output reg  [                     `RDN_CAUSE_W-1:0] dec_cause,
    output wire [                                 31:0] dec_seq_pc
);

  // ===========================================================================
  // Field positions not in the shared header
  // ===========================================================================
  localparam integer SYL_W = 32;
  localparam integer ACC_SRC_LO = 18;
  localparam integer LOOP_REG_LO = 12;
  localparam integer MTSR_RA_LO = 11;
  localparam integer LINK_REG = 31;
  localparam [4:0] SR_LAST = `RDN_SR_ID;
  localparam [5:0] ALU_FUNC_LAST = `RDN_ALU_SNE;
  localparam [3:0] SYS_FUNC_LAST = `RDN_SYS_DI;

  // ===========================================================================
  // Syllable helpers
  // ===========================================================================
  function is_alu_class;
    input [4:0] op;
    begin
      is_alu_class = (op <= `RDN_OP_ACC);
    end
  endfunction

  function is_ls_class;
    input [4:0] op;
    begin
      is_ls_class = (op >= `RDN_OP_LD) && (op <= `RDN_OP_AGU);
    end
  endfunction

  function is_ctrl_class;
    input [4:0] op;
    begin
      is_ctrl_class = (op >= `RDN_OP_BR) && (op <= `RDN_OP_DIV);
    end
  endfunction

  // defined function, size and field codes of one syllable
  /* verilator lint_off UNUSEDSIGNAL */
  // each major opcode checks only its own fields of the syllable
  function syl_illegal;
    input [SYL_W-1:0] syl;
    input [2:0] count;
    reg [4:0] op;
    reg [2:0] size;
    begin
      op   = syl[`RDN_SYL_OP];
      size = syl[`RDN_SYL_LS_SIZE];
      case (op)
        `RDN_OP_ALU: syl_illegal = (syl[`RDN_SYL_FUNC] > ALU_FUNC_LAST);
        `RDN_OP_SHIFTI:
        syl_illegal = (syl[`RDN_SYL_FUNC] < `RDN_ALU_SLL) || (syl[`RDN_SYL_FUNC] > `RDN_ALU_SLLS);
        `RDN_OP_MUL: syl_illegal = (syl[`RDN_SYL_FUNC] > `RDN_MUL_MULQ);
        `RDN_OP_ACC: syl_illegal = (syl[3:0] > `RDN_ACC_SETG);
        `RDN_OP_LD: syl_illegal = (size[2:1] == 2'b11) || ((size == `RDN_LS_D) && syl[21]);
        `RDN_OP_ST:
        syl_illegal = (size[2:1] == 2'b11) || (size == `RDN_LS_BU) || (size == `RDN_LS_HU) ||
                      ((size == `RDN_LS_D) && syl[21]);
        `RDN_OP_AGU: syl_illegal = (syl[1:0] == 2'd3);
        `RDN_OP_BR: syl_illegal = (syl[15:13] > `RDN_BR_GEU);
        `RDN_OP_JR: syl_illegal = (syl[1:0] == 2'd3);
        `RDN_OP_LOOP: syl_illegal = (syl[11:0] <= {9'd0, count});
        `RDN_OP_SYS:
        syl_illegal = (syl[3:0] > SYS_FUNC_LAST) ||
                      (((syl[3:0] == `RDN_SYS_MFSR) || (syl[3:0] == `RDN_SYS_MTSR)) &&
                       (syl[20:16] > SR_LAST));
        `RDN_OP_DIV: syl_illegal = (DIV_EN == 0) || (syl[2:0] > `RDN_DIV_SQRT);
        default: syl_illegal = 1'b0;
      endcase
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Steering
  // ===========================================================================
  reg     [ 2:0] count;
  reg     [ 2:0] alu_n;
  reg     [ 2:0] ls_n;
  reg     [ 2:0] ctrl_n;
  reg            any_undef;
  reg            any_illegal;
  reg            over;
  reg     [31:0] syl;
  reg     [ 4:0] op;
  integer        i;

  assign dec_seq_pc = fd_pc + {27'd0, count, 2'b00};

  always @* begin
    count = fd_nostop ? 3'd4 : fd_count;
    alu_n = 3'd0;
    ls_n = 3'd0;
    ctrl_n = 3'd0;
    any_undef = 1'b0;
    any_illegal = 1'b0;
    dec_slot_valid = {`RDN_CORE_SLOTS{1'b0}};
    dec_slot_syl = {`RDN_CORE_SLOTS * 32{1'b0}};
    dec_ls = 2'b00;
    dec_ctrl = 1'b0;

    for (i = 0; i < `RDN_CORE_SLOTS; i = i + 1) begin
      syl = fd_syl[i*SYL_W+:SYL_W];
      op  = syl[`RDN_SYL_OP];
      if (i < count) begin
        if (is_alu_class(op)) begin
          if (alu_n < 3'd2) begin
            dec_slot_valid[{1'b0, alu_n[0]}] = 1'b1;
            dec_slot_syl[{1'b0, alu_n[0]}*SYL_W+:SYL_W] = syl;
            any_illegal = any_illegal | syl_illegal(syl, count);
          end
          alu_n = alu_n + 3'd1;
        end else if (is_ls_class(op)) begin
          if (ls_n < 3'd2) begin
            dec_slot_valid[2+ls_n[0]] = 1'b1;
            dec_slot_syl[(2+ls_n[0])*SYL_W+:SYL_W] = syl;
            dec_ls[ls_n[0]] = 1'b1;
            any_illegal = any_illegal | syl_illegal(syl, count);
          end
          ls_n = ls_n + 3'd1;
        end else if (is_ctrl_class(op)) begin
          if (ctrl_n == 3'd0) begin
            dec_ctrl = 1'b1;
            any_illegal = any_illegal | syl_illegal(syl, count);
          end
          ctrl_n = ctrl_n + 3'd1;
        end else begin
          any_undef = 1'b1;
        end
      end
    end

    over = (alu_n > 3'd2) || (ls_n > 3'd2) || (ctrl_n > 3'd1) || ((ls_n == 3'd2) && (ctrl_n != 3'd0));

    // control syllable takes slot 3 only when no second LS syllable holds it
    if (dec_ctrl && !over) begin
      for (i = 0; i < `RDN_CORE_SLOTS; i = i + 1) begin
        syl = fd_syl[i*SYL_W+:SYL_W];
        if ((i < count) && is_ctrl_class(syl[`RDN_SYL_OP])) begin
          dec_slot_valid[3] = 1'b1;
          dec_slot_syl[3*SYL_W+:SYL_W] = syl;
        end
      end
    end
  end

  // ===========================================================================
  // Read and write sets
  // ===========================================================================
  reg [SYL_W-1:0] s0;
  reg [SYL_W-1:0] s1;
  reg [SYL_W-1:0] s2;
  reg [SYL_W-1:0] s3;
  reg [4:0] op3;
  reg dup;
  reg [`RDN_CORE_GPR_SRC-1:0] src_en;
  reg [`RDN_CORE_GPR_SRC*`RDN_GPR_IDX_W-1:0] src_idx;
  reg [`RDN_CORE_GPR_WP-1:0] gpr_we;
  reg [`RDN_CORE_GPR_WP*`RDN_GPR_IDX_W-1:0] gpr_idx;
  reg [`RDN_CORE_GPR_WP*`RDN_CLS_W-1:0] gpr_cls;
  reg [1:0] acc_rd_en;
  reg [2*`RDN_ACC_IDX_W-1:0] acc_rd_idx;
  reg [`RDN_CORE_ACC_WP-1:0] acc_we;
  reg [`RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] acc_idx;
  reg [`RDN_CORE_ACC_WP-1:0] mac;
  reg [`RDN_CORE_AREG_WP-1:0] areg_we;
  reg [`RDN_CORE_AREG_WP*`RDN_AREG_IDX_W-1:0] areg_idx;
  reg div;
  reg [`RDN_GPR_IDX_W-1:0] div_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  // the stop bit and the MAC flags do not affect read and write sets
  reg [SYL_W-1:0] sa;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [4:0] opa;
  integer k;
  integer m;

  always @* begin
    s0 = dec_slot_syl[0*SYL_W+:SYL_W];
    s1 = dec_slot_syl[1*SYL_W+:SYL_W];
    s2 = dec_slot_syl[2*SYL_W+:SYL_W];
    s3 = dec_slot_syl[3*SYL_W+:SYL_W];
    src_en = {`RDN_CORE_GPR_SRC{1'b0}};
    src_idx = {`RDN_CORE_GPR_SRC * `RDN_GPR_IDX_W{1'b0}};
    gpr_we = {`RDN_CORE_GPR_WP{1'b0}};
    gpr_idx = {`RDN_CORE_GPR_WP * `RDN_GPR_IDX_W{1'b0}};
    gpr_cls = {`RDN_CORE_GPR_WP * `RDN_CLS_W{1'b0}};
    acc_rd_en = 2'b00;
    acc_rd_idx = {2 * `RDN_ACC_IDX_W{1'b0}};
    acc_we = 2'b00;
    acc_idx = {`RDN_CORE_ACC_WP * `RDN_ACC_IDX_W{1'b0}};
    mac = 2'b00;
    areg_we = 2'b00;
    areg_idx = {`RDN_CORE_AREG_WP * `RDN_AREG_IDX_W{1'b0}};
    div = 1'b0;
    div_idx = 5'd0;

    // ALU slots
    for (k = 0; k < 2; k = k + 1) begin
      sa  = (k == 0) ? s0 : s1;
      opa = sa[`RDN_SYL_OP];
      if (dec_slot_valid[k]) begin
        case (opa)
          `RDN_OP_ALU: begin
            gpr_we[k] = 1'b1;
            gpr_idx[k*5+:5] = sa[`RDN_SYL_RD];
            gpr_cls[k*2+:2] = `RDN_CLS_EX1;
            src_en[2*k] = 1'b1;
            src_idx[(2*k)*5+:5] = sa[`RDN_SYL_RA];
            src_en[2*k+1] = (sa[`RDN_SYL_FUNC] < `RDN_ALU_ABS) ||
                            (sa[`RDN_SYL_FUNC] > `RDN_ALU_CLS);
            src_idx[(2*k+1)*5+:5] = sa[`RDN_SYL_RB];
          end
          `RDN_OP_MUL: begin
            gpr_we[k] = 1'b1;
            gpr_idx[k*5+:5] = sa[`RDN_SYL_RD];
            gpr_cls[k*2+:2] = `RDN_CLS_EX2;
            src_en[2*k] = 1'b1;
            src_idx[(2*k)*5+:5] = sa[`RDN_SYL_RA];
            src_en[2*k+1] = 1'b1;
            src_idx[(2*k+1)*5+:5] = sa[`RDN_SYL_RB];
          end
          `RDN_OP_MAC: begin
            acc_we[k] = 1'b1;
            acc_idx[k*3+:3] = sa[`RDN_SYL_ACC];
            mac[k] = 1'b1;
            src_en[2*k] = 1'b1;
            src_idx[(2*k)*5+:5] = sa[`RDN_SYL_RA];
            src_en[2*k+1] = 1'b1;
            src_idx[(2*k+1)*5+:5] = sa[`RDN_SYL_RB];
          end
          `RDN_OP_ACC: begin
            case (sa[3:0])
              `RDN_ACC_CLR: begin
                acc_we[k] = 1'b1;
                acc_idx[k*3+:3] = sa[`RDN_SYL_ACC];
              end
              `RDN_ACC_EXT, `RDN_ACC_MOVLO, `RDN_ACC_MOVHI, `RDN_ACC_MOVG: begin
                gpr_we[k] = 1'b1;
                gpr_idx[k*5+:5] = sa[`RDN_SYL_RD];
                gpr_cls[k*2+:2] = (sa[3:0] == `RDN_ACC_EXT) ? `RDN_CLS_EX2 : `RDN_CLS_EX1;
                acc_rd_en[k] = 1'b1;
                acc_rd_idx[k*3+:3] = sa[ACC_SRC_LO+:3];
              end
              default: begin
                acc_we[k] = 1'b1;
                acc_idx[k*3+:3] = sa[`RDN_SYL_ACC];
                src_en[2*k] = 1'b1;
                src_idx[(2*k)*5+:5] = sa[`RDN_SYL_RA];
              end
            endcase
          end
          `RDN_OP_LUI: begin
            gpr_we[k] = 1'b1;
            gpr_idx[k*5+:5] = sa[`RDN_SYL_RD];
            gpr_cls[k*2+:2] = `RDN_CLS_EX1;
          end
          default: begin
            gpr_we[k] = 1'b1;
            gpr_idx[k*5+:5] = sa[`RDN_SYL_RD];
            gpr_cls[k*2+:2] = `RDN_CLS_EX1;
            src_en[2*k] = 1'b1;
            src_idx[(2*k)*5+:5] = sa[`RDN_SYL_RA];
          end
        endcase
      end
    end

    // LS slots
    for (k = 0; k < 2; k = k + 1) begin
      sa  = (k == 0) ? s2 : s3;
      opa = sa[`RDN_SYL_OP];
      if (dec_ls[k]) begin
        case (opa)
          `RDN_OP_LD: begin
            gpr_we[2+2*k] = 1'b1;
            gpr_idx[(2+2*k)*5+:5] = sa[`RDN_SYL_RD];
            gpr_cls[(2+2*k)*2+:2] = `RDN_CLS_EX3;
            gpr_we[3+2*k] = (sa[`RDN_SYL_LS_SIZE] == `RDN_LS_D);
            gpr_idx[(3+2*k)*5+:5] = sa[25:21] + 5'd1;
            gpr_cls[(3+2*k)*2+:2] = `RDN_CLS_EX3;
            areg_we[k] = (sa[`RDN_SYL_LS_MODE] != `RDN_AM_OFFSET);
            areg_idx[k*5+:5] = {`RDN_AREG_P, sa[`RDN_SYL_LS_AREG]};
          end
          `RDN_OP_ST: begin
            src_en[4+2*k] = 1'b1;
            src_idx[(4+2*k)*5+:5] = sa[`RDN_SYL_RD];
            src_en[5+2*k] = (sa[`RDN_SYL_LS_SIZE] == `RDN_LS_D);
            src_idx[(5+2*k)*5+:5] = sa[25:21] + 5'd1;
            areg_we[k] = (sa[`RDN_SYL_LS_MODE] != `RDN_AM_OFFSET);
            areg_idx[k*5+:5] = {`RDN_AREG_P, sa[`RDN_SYL_LS_AREG]};
          end
          default: begin
            if (sa[1:0] == `RDN_AGU_MOVRA) begin
              gpr_we[2+2*k] = 1'b1;
              gpr_idx[(2+2*k)*5+:5] = sa[`RDN_SYL_RD];
              gpr_cls[(2+2*k)*2+:2] = `RDN_CLS_EX1;
            end else begin
              areg_we[k] = 1'b1;
              areg_idx[k*5+:5] = sa[20:16];
              src_en[4+2*k] = (sa[1:0] == `RDN_AGU_MOVAR);
              src_idx[(4+2*k)*5+:5] = sa[`RDN_SYL_RD];
            end
          end
        endcase
      end
    end

    // control slot
    op3 = s3[`RDN_SYL_OP];
    if (dec_ctrl && dec_slot_valid[3]) begin
      case (op3)
        `RDN_OP_BR: begin
          src_en[6] = 1'b1;
          src_idx[6*5+:5] = s3[`RDN_SYL_RD];
          src_en[7] = 1'b1;
          src_idx[7*5+:5] = s3[`RDN_SYL_RA];
        end
        `RDN_OP_CALL: begin
          gpr_we[4] = 1'b1;
          gpr_idx[4*5+:5] = LINK_REG[4:0];
          gpr_cls[4*2+:2] = `RDN_CLS_EX1;
        end
        `RDN_OP_JR: begin
          src_en[6] = (s3[1:0] != `RDN_JR_RETI);
          src_idx[6*5+:5] = s3[`RDN_SYL_RA];
          gpr_we[4] = (s3[1:0] == `RDN_JR_CALLR);
          gpr_idx[4*5+:5] = LINK_REG[4:0];
          gpr_cls[4*2+:2] = `RDN_CLS_EX1;
        end
        `RDN_OP_LOOP: begin
          src_en[6] = !s3[24];
          src_idx[6*5+:5] = s3[LOOP_REG_LO+:5];
        end
        `RDN_OP_SYS: begin
          if (s3[3:0] == `RDN_SYS_MFSR) begin
            gpr_we[4] = 1'b1;
            gpr_idx[4*5+:5] = s3[`RDN_SYL_RD];
            gpr_cls[4*2+:2] = `RDN_CLS_LATE;
          end
          src_en[6] = (s3[3:0] == `RDN_SYS_MTSR);
          src_idx[6*5+:5] = s3[MTSR_RA_LO+:5];
        end
        `RDN_OP_DIV: begin
          div = 1'b1;
          div_idx = s3[`RDN_SYL_RD];
          src_en[6] = 1'b1;
          src_idx[6*5+:5] = s3[`RDN_SYL_RA];
          src_en[7] = (s3[2:0] != `RDN_DIV_SQRT);
          src_idx[7*5+:5] = s3[`RDN_SYL_RB];
        end
        default: ;
      endcase
    end

    // r0 is never a destination
    for (k = 0; k < `RDN_CORE_GPR_WP; k = k + 1) begin
      if (gpr_idx[k*5+:5] == 5'd0) gpr_we[k] = 1'b0;
    end

    // duplicate destinations
    dup = 1'b0;
    for (k = 0; k < `RDN_CORE_GPR_WP; k = k + 1) begin
      for (m = k + 1; m < `RDN_CORE_GPR_WP; m = m + 1) begin
        if (gpr_we[k] && gpr_we[m] && (gpr_idx[k*5+:5] == gpr_idx[m*5+:5])) dup = 1'b1;
      end
      if (div && (div_idx != 5'd0) && gpr_we[k] && (gpr_idx[k*5+:5] == div_idx)) dup = 1'b1;
    end
    if ((&acc_we) && (acc_idx[2:0] == acc_idx[5:3])) dup = 1'b1;
    if ((&areg_we) && (areg_idx[4:0] == areg_idx[9:5])) dup = 1'b1;
  end

  // ===========================================================================
  // Exception and outputs
  // ===========================================================================
  // The read and write sets leave unmasked. The issue stage clears them for
  // a bundle with a cause, from its registered cause, to keep the cause off
  // the path into the IS enables.
  always @* begin
    dec_cause = `RDN_CAUSE_NONE;
    if (fd_fault == `RDN_FILL_BUS_ERROR) dec_cause = `RDN_CAUSE_FETCH_BUS;
    else if (fd_fault == `RDN_FILL_POISONED) dec_cause = `RDN_CAUSE_FETCH_MC;
    else if (over || fd_nostop || dup) dec_cause = `RDN_CAUSE_BUNDLE;
    else if (any_undef || any_illegal) dec_cause = `RDN_CAUSE_ILLEGAL;
    else if (dec_ctrl && (op3 == `RDN_OP_SYS) && (s3[3:0] == `RDN_SYS_TRAP))
      dec_cause = `RDN_CAUSE_TRAP;

    dec_src_en     = src_en;
    dec_acc_rd_en  = acc_rd_en;
    dec_gpr_we     = gpr_we;
    dec_acc_we     = acc_we;
    dec_mac        = mac;
    dec_areg_we    = areg_we;
    dec_div        = div;
    dec_src_idx    = src_idx;
    dec_acc_rd_idx = acc_rd_idx;
    dec_gpr_idx    = gpr_idx;
    dec_gpr_cls    = gpr_cls;
    dec_acc_idx    = acc_idx;
    dec_areg_idx   = areg_idx;
    dec_div_idx    = div_idx;
  end

endmodule
