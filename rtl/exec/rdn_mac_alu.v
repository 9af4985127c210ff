// =============================================================================
// rdn_mac_alu.v : MAC/ALU execution slot
// =============================================================================

`include "rdn_defs.vh"

module rdn_mac_alu #(
    parameter integer WORD_W = 32,
    parameter integer ACC_W  = 72
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                ex1_en,
    input  wire                ex2_en,
    input  wire [  WORD_W-1:0] ex1_syl,
    input  wire [  WORD_W-1:0] ex1_a,
    input  wire [  WORD_W-1:0] ex1_b,
    input  wire [4*WORD_W+7:0] ex1_mul_op,
    input  wire [   ACC_W-1:0] ex1_acc,
    input  wire [   ACC_W-1:0] ex3_acc,
    output reg  [  WORD_W-1:0] ex1_result,
    output reg  [  WORD_W-1:0] ex2_result,
    output reg  [   ACC_W-1:0] ex3_acc_result
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer HALF_W = WORD_W / 2;
  localparam integer PP_IN_W = HALF_W + 1;
  localparam integer PP_W = 2 * PP_IN_W;
  localparam integer PROD_W = 2 * WORD_W;
  localparam integer SHIFT_W = 6;
  localparam integer GUARD_W = ACC_W - PROD_W;
  localparam [WORD_W-1:0] WORD_MAX = {1'b0, {(WORD_W - 1) {1'b1}}};
  localparam [WORD_W-1:0] WORD_MIN = {1'b1, {(WORD_W - 1) {1'b0}}};
  localparam [ACC_W:0] ACC_SAT_MAX = {{(GUARD_W + 2) {1'b0}}, {(PROD_W - 1) {1'b1}}};
  localparam [ACC_W:0] ACC_SAT_MIN = {{(GUARD_W + 2) {1'b1}}, {(PROD_W - 1) {1'b0}}};
  localparam [ACC_W-1:0] MULQ_ROUND = {{(ACC_W - WORD_W + 1) {1'b0}}, 1'b1, {(WORD_W - 2) {1'b0}}};

  // EX3 operations
  localparam [2:0] EX3_NONE = 3'd0;
  localparam [2:0] EX3_MAC = 3'd1;
  localparam [2:0] EX3_CLR = 3'd2;
  localparam [2:0] EX3_SETLO = 3'd3;
  localparam [2:0] EX3_SETHI = 3'd4;
  localparam [2:0] EX3_SETG = 3'd5;

  // EX2 results
  localparam [2:0] EX2_NONE = 3'd0;
  localparam [2:0] EX2_MUL = 3'd1;
  localparam [2:0] EX2_MULH = 3'd2;
  localparam [2:0] EX2_MULQ = 3'd3;
  localparam [2:0] EX2_AEXT = 3'd4;

  // AEXT fields
  localparam integer AEXT_SHIFT_LO = 12;
  localparam integer AEXT_ROUND = 11;
  localparam integer AEXT_SAT = 10;

  // ===========================================================================
  // EX1 decode
  // ===========================================================================
  wire [4:0] opcode = ex1_syl[`RDN_SYL_OP];
  wire [5:0] func = ex1_syl[`RDN_SYL_FUNC];
  wire [3:0] acc_func = ex1_syl[3:0];

  wire is_mul = (opcode == `RDN_OP_MUL);
  wire is_mac = (opcode == `RDN_OP_MAC);
  wire is_acc = (opcode == `RDN_OP_ACC);
  wire mac_dual = is_mac && ex1_syl[`RDN_MAC_DUAL];

  reg [2:0] ex2_kind_d;
  always @* begin
    ex2_kind_d = EX2_NONE;
    if (is_mul) begin
      case (func)
        `RDN_MUL_MUL: ex2_kind_d = EX2_MUL;
        `RDN_MUL_MULH, `RDN_MUL_MULHU: ex2_kind_d = EX2_MULH;
        `RDN_MUL_MULQ: ex2_kind_d = EX2_MULQ;
        default: ex2_kind_d = EX2_NONE;
      endcase
    end else if (is_acc && (acc_func == `RDN_ACC_EXT)) begin
      ex2_kind_d = EX2_AEXT;
    end
  end

  reg [2:0] ex3_kind_d;
  always @* begin
    ex3_kind_d = EX3_NONE;
    if (is_mac) begin
      ex3_kind_d = EX3_MAC;
    end else if (is_acc) begin
      case (acc_func)
        `RDN_ACC_CLR: ex3_kind_d = EX3_CLR;
        `RDN_ACC_SETLO: ex3_kind_d = EX3_SETLO;
        `RDN_ACC_SETHI: ex3_kind_d = EX3_SETHI;
        `RDN_ACC_SETG: ex3_kind_d = EX3_SETG;
        default: ex3_kind_d = EX3_NONE;
      endcase
    end
  end

  // ===========================================================================
  // EX1 ALU and accumulator moves
  // ===========================================================================
  wire [WORD_W-1:0] alu_result;

  rdn_alu #(
      .WORD_W(WORD_W)
  ) u_alu (
      .opcode(opcode),
      .func  (func),
      .imm16 (ex1_syl[`RDN_SYL_IMM16]),
      .op_a  (ex1_a),
      .op_b  (ex1_b),
      .result(alu_result)
  );

  always @* begin
    ex1_result = alu_result;
    if (is_acc) begin
      case (acc_func)
        `RDN_ACC_MOVLO: ex1_result = ex1_acc[WORD_W-1:0];
        `RDN_ACC_MOVHI: ex1_result = ex1_acc[PROD_W-1:WORD_W];
        `RDN_ACC_MOVG:
        ex1_result = {{(WORD_W - GUARD_W) {ex1_acc[ACC_W-1]}}, ex1_acc[ACC_W-1:PROD_W]};
        default: ex1_result = {WORD_W{1'b0}};
      endcase
    end
  end

  // ===========================================================================
  // EX1 partial products
  // ===========================================================================
  // The issue stage forms the 17-bit operands at IS and keeps them in a
  // register of its own, one copy for each product, so that every operand
  // bit drives a single array. The copies are zero unless the syllable
  // multiplies, and those of the cross products are zero for a dual MAC. The
  // low halves are unsigned digits of a 32x32 product, but signed operands
  // in their own right for a signed dual MAC.
  wire signed [PP_IN_W-1:0] a_lo = ex1_mul_op[0*PP_IN_W+:PP_IN_W];
  wire signed [PP_IN_W-1:0] a_hi = ex1_mul_op[1*PP_IN_W+:PP_IN_W];
  wire signed [PP_IN_W-1:0] b_lo = ex1_mul_op[2*PP_IN_W+:PP_IN_W];
  wire signed [PP_IN_W-1:0] b_hi = ex1_mul_op[3*PP_IN_W+:PP_IN_W];
  wire signed [PP_IN_W-1:0] cross_a_lo = ex1_mul_op[4*PP_IN_W+:PP_IN_W];
  wire signed [PP_IN_W-1:0] cross_b_hi = ex1_mul_op[5*PP_IN_W+:PP_IN_W];
  wire signed [PP_IN_W-1:0] cross_a_hi = ex1_mul_op[6*PP_IN_W+:PP_IN_W];
  wire signed [PP_IN_W-1:0] cross_b_lo = ex1_mul_op[7*PP_IN_W+:PP_IN_W];

  wire signed [PP_W-1:0] pp_ll = a_lo * b_lo;
  wire signed [PP_W-1:0] pp_lh = cross_a_lo * cross_b_hi;
  wire signed [PP_W-1:0] pp_hl = cross_a_hi * cross_b_lo;
  wire signed [PP_W-1:0] pp_hh = a_hi * b_hi;

  // ===========================================================================
  // EX1 AEXT shift
  // ===========================================================================
  // The accumulator is shifted here and the rounding bit, the last bit shifted
  // out, is added in EX2, which keeps the carry chain out of EX1.
  wire [SHIFT_W-1:0] aext_shift = ex1_syl[AEXT_SHIFT_LO+SHIFT_W-1:AEXT_SHIFT_LO];
  wire aext_round = ex1_syl[AEXT_ROUND] && (aext_shift != {SHIFT_W{1'b0}});
  wire [ACC_W:0] aext_wide = $signed({ex1_acc, 1'b0}) >>> aext_shift;
  wire aext_carry = aext_round && aext_wide[0];

  // A positive accumulator whose bits from sh-1 up to 70 are all ones wraps
  // to negative when the rounding bit is added. The shifted value is then
  // 2^(71-sh) - 1 with a carry, and its complement without the carry gives
  // the wrapped result.
  reg [ACC_W-2:0] aext_ones;
  integer bit_index;
  always @* begin
    for (bit_index = 0; bit_index < ACC_W - 1; bit_index = bit_index + 1) begin
      aext_ones[bit_index] = ex1_acc[bit_index] || (bit_index + 1 < aext_shift);
    end
  end

  wire aext_wrap = aext_round && !ex1_acc[ACC_W-1] && (&aext_ones);

  // ===========================================================================
  // EX2 registers
  // ===========================================================================
  reg [2:0] ex2_kind_reg;
  reg [2:0] ex2_ex3_kind_reg;
  reg ex2_frac_reg;
  reg ex2_sub_reg;
  reg ex2_set_reg;
  reg ex2_sat_reg;
  reg [PP_W-1:0] ex2_pp_ll_reg;
  reg [PP_W-1:0] ex2_pp_lh_reg;
  reg [PP_W-1:0] ex2_pp_hl_reg;
  reg [PP_W-1:0] ex2_pp_hh_reg;
  reg [PP_W-1:0] ex2_pp_dual_reg;
  reg [ACC_W-1:0] ex2_aext_reg;
  reg ex2_aext_carry_reg;
  reg ex2_aext_sat_reg;
  reg [WORD_W-1:0] ex2_a_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ex2_kind_reg <= EX2_NONE;
      ex2_ex3_kind_reg <= EX3_NONE;
      ex2_frac_reg <= 1'b0;
      ex2_sub_reg <= 1'b0;
      ex2_set_reg <= 1'b0;
      ex2_sat_reg <= 1'b0;
      ex2_aext_carry_reg <= 1'b0;
      ex2_aext_sat_reg <= 1'b0;
    end else if (ex1_en) begin
      ex2_kind_reg <= ex2_kind_d;
      ex2_ex3_kind_reg <= ex3_kind_d;
      ex2_frac_reg <= is_mac && ex1_syl[`RDN_MAC_FRAC];
      ex2_sub_reg <= is_mac && ex1_syl[`RDN_MAC_SUB];
      ex2_set_reg <= is_mac && ex1_syl[`RDN_MAC_SET];
      ex2_sat_reg <= is_mac && ex1_syl[`RDN_MAC_SAT];
      ex2_aext_carry_reg <= aext_carry && !aext_wrap;
      ex2_aext_sat_reg <= ex1_syl[AEXT_SAT];
    end
  end

  always @(posedge clk) begin
    if (ex1_en) begin
      ex2_pp_ll_reg <= pp_ll;
      ex2_pp_lh_reg <= pp_lh;
      ex2_pp_hl_reg <= pp_hl;
      ex2_pp_hh_reg <= mac_dual ? {PP_W{1'b0}} : pp_hh;
      ex2_pp_dual_reg <= mac_dual ? pp_hh : {PP_W{1'b0}};
      ex2_aext_reg <= aext_wide[ACC_W:1] ^ {ACC_W{aext_wrap}};
      ex2_a_reg <= ex1_a;
    end
  end

  // ===========================================================================
  // EX2 product sum
  // ===========================================================================
  wire [ACC_W-1:0] term_ll = {{(ACC_W - PP_W) {ex2_pp_ll_reg[PP_W-1]}}, ex2_pp_ll_reg};
  wire [ACC_W-1:0] term_dual = {{(ACC_W - PP_W) {ex2_pp_dual_reg[PP_W-1]}}, ex2_pp_dual_reg};
  wire [ACC_W-1:0] term_hh_raw = {{(ACC_W - PP_W) {ex2_pp_hh_reg[PP_W-1]}}, ex2_pp_hh_reg};
  wire [ACC_W-1:0] term_lh_raw = {{(ACC_W - PP_W) {ex2_pp_lh_reg[PP_W-1]}}, ex2_pp_lh_reg};
  wire [ACC_W-1:0] term_hl_raw = {{(ACC_W - PP_W) {ex2_pp_hl_reg[PP_W-1]}}, ex2_pp_hl_reg};

  // The high product of a dual MAC is kept in a register of its own at the
  // low end, so no select on the dual flag sits ahead of the sum. The cross
  // products are zero for a dual MAC and need no select either.
  wire [ACC_W-1:0] term_hh = term_hh_raw << WORD_W;
  wire [ACC_W-1:0] term_lh = term_lh_raw << HALF_W;
  wire [ACC_W-1:0] term_hl = term_hl_raw << HALF_W;
  wire [ACC_W-1:0] term_round = (ex2_kind_reg == EX2_MULQ) ? MULQ_ROUND : {ACC_W{1'b0}};

  wire [ACC_W-1:0] product = term_ll + term_dual + term_hh + term_lh + term_hl + term_round;

  // ===========================================================================
  // EX2 multiply and extract results
  // ===========================================================================
  wire mulq_fits = (product[PROD_W-1] == product[PROD_W-2]);
  wire [WORD_W-1:0] mulq_value = mulq_fits ? product[PROD_W-2:WORD_W-1] :
                                 (product[PROD_W-1] ? WORD_MIN : WORD_MAX);

  // The fit test is made before the carry is added, so it does not wait for
  // the incrementer. The carry can only push 2^31 - 1 out of range. It also
  // brings -2^31 - 1 into range, but that value saturates to the same word.
  wire aext_high_zero = (ex2_aext_reg[ACC_W-1:WORD_W-1] == {(ACC_W - WORD_W + 1) {1'b0}});
  wire aext_high_ones = (ex2_aext_reg[ACC_W-1:WORD_W-1] == {(ACC_W - WORD_W + 1) {1'b1}});
  wire aext_at_max = aext_high_zero && (&ex2_aext_reg[WORD_W-2:0]);
  wire aext_fits = (aext_high_zero || aext_high_ones) && !(ex2_aext_carry_reg && aext_at_max);
  wire [WORD_W-1:0] aext_rounded = ex2_aext_reg[WORD_W-1:0] +
                                   {{(WORD_W - 1) {1'b0}}, ex2_aext_carry_reg};
  wire [WORD_W-1:0] aext_value = (!ex2_aext_sat_reg || aext_fits) ? aext_rounded :
                                 (ex2_aext_reg[ACC_W-1] ? WORD_MIN : WORD_MAX);

  always @* begin
    case (ex2_kind_reg)
      EX2_MUL:  ex2_result = product[WORD_W-1:0];
      EX2_MULH: ex2_result = product[PROD_W-1:WORD_W];
      EX2_MULQ: ex2_result = mulq_value;
      EX2_AEXT: ex2_result = aext_value;
      default:  ex2_result = {WORD_W{1'b0}};
    endcase
  end

  // ===========================================================================
  // EX2 accumulator operand
  // ===========================================================================
  // SUB is applied as the one's complement here and a carry into the EX3
  // adder. ACLR and ASET also go through the adder, as a mask on the old
  // value and an operand that fills the cleared field, so EX3 has no result
  // select.
  wire [ACC_W-1:0] product_scaled = ex2_frac_reg ? {product[ACC_W-2:0], 1'b0} : product;
  wire [ACC_W-1:0] mac_operand = ex2_sub_reg ? ~product_scaled : product_scaled;

  // kept fields {71:64, 63:32, 31:0}
  reg [2:0] ex3_keep_d;
  reg [ACC_W-1:0] aset_operand;
  always @* begin
    ex3_keep_d   = 3'b111;
    aset_operand = {ACC_W{1'b0}};
    case (ex2_ex3_kind_reg)
      EX3_MAC: ex3_keep_d = {3{!ex2_set_reg}};
      EX3_CLR: ex3_keep_d = 3'b000;
      EX3_SETLO: begin
        ex3_keep_d   = 3'b110;
        aset_operand = {{(ACC_W - WORD_W) {1'b0}}, ex2_a_reg};
      end
      EX3_SETHI: begin
        ex3_keep_d   = 3'b101;
        aset_operand = {{GUARD_W{1'b0}}, ex2_a_reg, {WORD_W{1'b0}}};
      end
      EX3_SETG: begin
        ex3_keep_d   = 3'b011;
        aset_operand = {ex2_a_reg[GUARD_W-1:0], {PROD_W{1'b0}}};
      end
      default: ;
    endcase
  end

  wire [ACC_W-1:0] ex3_operand_d = (ex2_ex3_kind_reg == EX3_MAC) ? mac_operand : aset_operand;

  // ===========================================================================
  // EX3 registers
  // ===========================================================================
  reg [2:0] ex3_keep_reg;
  reg ex3_sub_reg;
  reg ex3_sat_reg;
  reg [ACC_W-1:0] ex3_operand_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ex3_keep_reg <= 3'b111;
      ex3_sub_reg  <= 1'b0;
      ex3_sat_reg  <= 1'b0;
    end else if (ex2_en) begin
      ex3_keep_reg <= ex3_keep_d;
      ex3_sub_reg  <= ex2_sub_reg;
      ex3_sat_reg  <= ex2_sat_reg;
    end
  end

  always @(posedge clk) begin
    if (ex2_en) ex3_operand_reg <= ex3_operand_d;
  end

  // ===========================================================================
  // EX3 accumulate
  // ===========================================================================
  wire [ACC_W-1:0] keep_mask = {
    {GUARD_W{ex3_keep_reg[2]}}, {WORD_W{ex3_keep_reg[1]}}, {WORD_W{ex3_keep_reg[0]}}
  };
  wire [ACC_W-1:0] acc_base = ex3_acc & keep_mask;

  // Saturation clamps the exact sum, one bit wider than the accumulator.
  wire [ACC_W:0] acc_sum = {acc_base[ACC_W-1], acc_base} +
                           {ex3_operand_reg[ACC_W-1], ex3_operand_reg} +
                           {{ACC_W{1'b0}}, ex3_sub_reg};
  wire acc_over = ex3_sat_reg && ($signed(acc_sum) > $signed(ACC_SAT_MAX));
  wire acc_under = ex3_sat_reg && ($signed(acc_sum) < $signed(ACC_SAT_MIN));

  always @* begin
    ex3_acc_result = acc_sum[ACC_W-1:0];
    if (acc_over) ex3_acc_result = ACC_SAT_MAX[ACC_W-1:0];
    if (acc_under) ex3_acc_result = ACC_SAT_MIN[ACC_W-1:0];
  end

endmodule
