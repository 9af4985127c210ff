// =============================================================================
// rdn_alu.v : single-cycle integer ALU of a MAC/ALU slot
// =============================================================================

`include "rdn_defs.vh"

module rdn_alu #(
    parameter integer WORD_W = 32
) (
    input  wire [       4:0] opcode,
    input  wire [       5:0] func,
    input  wire [      15:0] imm16,
    input  wire [WORD_W-1:0] op_a,
    input  wire [WORD_W-1:0] op_b,
    output reg  [WORD_W-1:0] result
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer SHAMT_W = 5;
  localparam integer WIDE_W = 2 * WORD_W;
  localparam [WORD_W-1:0] WORD_MAX = {1'b0, {(WORD_W - 1) {1'b1}}};
  localparam [WORD_W-1:0] WORD_MIN = {1'b1, {(WORD_W - 1) {1'b0}}};

  // ===========================================================================
  // Decode
  // ===========================================================================
  wire [WORD_W-1:0] imm_sext = {{(WORD_W - 16) {imm16[15]}}, imm16};
  wire [WORD_W-1:0] imm_zext = {{(WORD_W - 16) {1'b0}}, imm16};

  wire is_shifti = (opcode == `RDN_OP_SHIFTI);
  wire [SHAMT_W-1:0] shamt = is_shifti ? imm16[15:11] : op_b[SHAMT_W-1:0];

  // ===========================================================================
  // Add, subtract and saturation
  // ===========================================================================
  wire [WORD_W:0] sum_ext = {op_a[WORD_W-1], op_a} + {op_b[WORD_W-1], op_b};
  wire [WORD_W:0] diff_ext = {op_a[WORD_W-1], op_a} - {op_b[WORD_W-1], op_b};
  wire sum_ovf = sum_ext[WORD_W] ^ sum_ext[WORD_W-1];
  wire diff_ovf = diff_ext[WORD_W] ^ diff_ext[WORD_W-1];
  wire [WORD_W-1:0] sum_sat = sum_ovf ? (sum_ext[WORD_W] ? WORD_MIN : WORD_MAX) : sum_ext[WORD_W-1:0];
  wire [WORD_W-1:0] diff_sat = diff_ovf ? (diff_ext[WORD_W] ? WORD_MIN : WORD_MAX) : diff_ext[WORD_W-1:0];

  wire a_is_min = (op_a == WORD_MIN);
  wire [WORD_W-1:0] neg_a = -op_a;
  wire [WORD_W-1:0] neg_sat = a_is_min ? WORD_MAX : neg_a;
  wire [WORD_W-1:0] abs_sat = op_a[WORD_W-1] ? neg_sat : op_a;

  // ===========================================================================
  // Shifts
  // ===========================================================================
  wire [WORD_W-1:0] sll_value = op_a << shamt;
  wire [WORD_W-1:0] srl_value = op_a >> shamt;
  wire [WORD_W-1:0] sra_value = $signed(op_a) >>> shamt;

  // The sign-extended operand is shifted in double width, so the overflow
  // check is one compare of the bits above the result against its sign.
  wire [WIDE_W-1:0] sll_wide = {{WORD_W{op_a[WORD_W-1]}}, op_a} << shamt;
  wire sll_fits = (sll_wide[WIDE_W-1:WORD_W-1] == {(WORD_W + 1) {1'b0}}) ||
                  (sll_wide[WIDE_W-1:WORD_W-1] == {(WORD_W + 1) {1'b1}});
  wire [WORD_W-1:0] slls_value = sll_fits ? sll_wide[WORD_W-1:0] :
                                 (op_a[WORD_W-1] ? WORD_MIN : WORD_MAX);

  // ===========================================================================
  // Compares and leading-sign count
  // ===========================================================================
  wire lt_signed = $signed(op_a) < $signed(op_b);
  wire lt_unsigned = op_a < op_b;
  wire lti_signed = $signed(op_a) < $signed(imm_sext);
  wire lti_unsigned = op_a < imm_sext;

  localparam [SHAMT_W-1:0] CLS_ALL = {SHAMT_W{1'b1}};
  localparam [SHAMT_W-1:0] CLS_TOP = {{(SHAMT_W - 1) {1'b1}}, 1'b0};

  reg [SHAMT_W-1:0] cls_count;
  integer bit_index;
  always @* begin
    cls_count = CLS_ALL;
    for (bit_index = 0; bit_index < WORD_W - 1; bit_index = bit_index + 1) begin
      if (op_a[bit_index] != op_a[WORD_W-1]) cls_count = CLS_TOP - bit_index[SHAMT_W-1:0];
    end
  end

  // ===========================================================================
  // Result select
  // ===========================================================================
  reg [WORD_W-1:0] shift_result;
  always @* begin
    case (func)
      `RDN_ALU_SLL: shift_result = sll_value;
      `RDN_ALU_SRL: shift_result = srl_value;
      `RDN_ALU_SRA: shift_result = sra_value;
      `RDN_ALU_SLLS: shift_result = slls_value;
      default: shift_result = {WORD_W{1'b0}};
    endcase
  end

  reg [WORD_W-1:0] reg_result;
  always @* begin
    case (func)
      `RDN_ALU_ADD: reg_result = sum_ext[WORD_W-1:0];
      `RDN_ALU_SUB: reg_result = diff_ext[WORD_W-1:0];
      `RDN_ALU_ADDS: reg_result = sum_sat;
      `RDN_ALU_SUBS: reg_result = diff_sat;
      `RDN_ALU_AND: reg_result = op_a & op_b;
      `RDN_ALU_OR: reg_result = op_a | op_b;
      `RDN_ALU_XOR: reg_result = op_a ^ op_b;
      `RDN_ALU_ANDN: reg_result = op_a & ~op_b;
      `RDN_ALU_SLL, `RDN_ALU_SRL, `RDN_ALU_SRA, `RDN_ALU_SLLS: reg_result = shift_result;
      `RDN_ALU_MIN: reg_result = lt_signed ? op_a : op_b;
      `RDN_ALU_MAX: reg_result = lt_signed ? op_b : op_a;
      `RDN_ALU_MINU: reg_result = lt_unsigned ? op_a : op_b;
      `RDN_ALU_MAXU: reg_result = lt_unsigned ? op_b : op_a;
      `RDN_ALU_ABS: reg_result = abs_sat;
      `RDN_ALU_NEGS: reg_result = neg_sat;
      `RDN_ALU_CLS: reg_result = {{(WORD_W - SHAMT_W) {1'b0}}, cls_count};
      `RDN_ALU_SLT: reg_result = {{(WORD_W - 1) {1'b0}}, lt_signed};
      `RDN_ALU_SLTU: reg_result = {{(WORD_W - 1) {1'b0}}, lt_unsigned};
      `RDN_ALU_SEQ: reg_result = {{(WORD_W - 1) {1'b0}}, (op_a == op_b)};
      `RDN_ALU_SNE: reg_result = {{(WORD_W - 1) {1'b0}}, (op_a != op_b)};
      default: reg_result = {WORD_W{1'b0}};
    endcase
  end

  always @* begin
    case (opcode)
      `RDN_OP_ALU: result = reg_result;
      `RDN_OP_ADDI: result = op_a + imm_sext;
      `RDN_OP_ANDI: result = op_a & imm_zext;
      `RDN_OP_ORI: result = op_a | imm_zext;
      `RDN_OP_XORI: result = op_a ^ imm_zext;
      `RDN_OP_LUI: result = {imm16, {(WORD_W - 16) {1'b0}}};
      `RDN_OP_SHIFTI: result = shift_result;
      `RDN_OP_SLTI: result = {{(WORD_W - 1) {1'b0}}, lti_signed};
      `RDN_OP_SLTIU: result = {{(WORD_W - 1) {1'b0}}, lti_unsigned};
      default: result = {WORD_W{1'b0}};
    endcase
  end

endmodule
