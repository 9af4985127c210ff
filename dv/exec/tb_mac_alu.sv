// =============================================================================
// tb_mac_alu.sv : MAC/ALU slot against an instruction-level model
// =============================================================================

`include "rdn_defs.vh"

module tb_mac_alu;

  localparam integer WORD_W = 32;
  localparam integer ACC_W = 72;
  localparam integer WIDE_W = 128;
  localparam integer ACC_N = 8;
  localparam integer RANDOM_OPS = 30000;
  localparam integer CHAIN_OPS = 400;
  localparam integer WATCHDOG_CYCLES = 400000;

  localparam [WORD_W-1:0] WORD_MIN = 32'h8000_0000;
  localparam [WORD_W-1:0] WORD_MAX = 32'h7FFF_FFFF;

  // op classes
  localparam integer CLASS_EX1 = 1;
  localparam integer CLASS_EX2 = 2;
  localparam integer CLASS_EX3 = 3;

  typedef struct {
    logic              valid;
    logic [WORD_W-1:0] syl;
    logic [WORD_W-1:0] a;
    logic [WORD_W-1:0] b;
    logic [ACC_W-1:0]  acc_in;
    integer            result_class;
    integer            acc_index;
    logic [WORD_W-1:0] expect_word;
  } op_t;

  reg                    clk = 1'b0;
  reg                    rst_n = 1'b0;
  reg                    ex1_en = 1'b0;
  reg                    ex2_en = 1'b0;
  reg     [  WORD_W-1:0] ex1_syl = '0;
  reg     [  WORD_W-1:0] ex1_a = '0;
  reg     [  WORD_W-1:0] ex1_b = '0;
  reg     [   ACC_W-1:0] ex1_acc = '0;
  reg     [4*WORD_W+7:0] ex1_mul_op = '0;
  reg     [   ACC_W-1:0] ex3_acc = '0;
  wire    [  WORD_W-1:0] ex1_result;
  wire    [  WORD_W-1:0] ex2_result;
  wire    [   ACC_W-1:0] ex3_acc_result;

  integer                seed = 1;
  integer                errors = 0;
  integer                cycles = 0;
  integer                checks_ex1 = 0;
  integer                checks_ex2 = 0;
  integer                checks_ex3 = 0;
  integer                sat_hits = 0;
  logic   [   ACC_W-1:0] acc_model       [ACC_N];
  op_t                   stage1;
  op_t                   stage2;
  op_t                   stage3;
  op_t                   queue           [    $];
  bit                    chain_mode = 0;

  // ===========================================================================
  // Multiplier operands as the issue stage forms them
  // ===========================================================================
  function automatic logic [4*WORD_W+7:0] mul_operands(
      input logic [WORD_W-1:0] syl, input logic [WORD_W-1:0] a, input logic [WORD_W-1:0] b);
    logic is_mul;
    logic is_mac;
    logic dual;
    logic uns;
    logic [16:0] a_lo;
    logic [16:0] a_hi;
    logic [16:0] b_lo;
    logic [16:0] b_hi;
    is_mul = (syl[`RDN_SYL_OP] == `RDN_OP_MUL);
    is_mac = (syl[`RDN_SYL_OP] == `RDN_OP_MAC);
    dual = is_mac && syl[`RDN_MAC_DUAL];
    uns = (is_mac && syl[`RDN_MAC_UNS]) || (is_mul && (syl[`RDN_SYL_FUNC] == `RDN_MUL_MULHU));
    if (!is_mul && !is_mac) return '0;
    a_lo = {dual && !uns && a[15], a[15:0]};
    a_hi = {!uns && a[31], a[31:16]};
    b_lo = {dual && !uns && b[15], b[15:0]};
    b_hi = {!uns && b[31], b[31:16]};
    if (dual) return {68'd0, b_hi, b_lo, a_hi, a_lo};
    return {b_lo, a_hi, b_hi, a_lo, b_hi, b_lo, a_hi, a_lo};
  endfunction

  // ===========================================================================
  // Design under test
  // ===========================================================================
  rdn_mac_alu dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ex1_en        (ex1_en),
      .ex2_en        (ex2_en),
      .ex1_syl       (ex1_syl),
      .ex1_a         (ex1_a),
      .ex1_b         (ex1_b),
      .ex1_mul_op    (ex1_mul_op),
      .ex1_acc       (ex1_acc),
      .ex3_acc       (ex3_acc),
      .ex1_result    (ex1_result),
      .ex2_result    (ex2_result),
      .ex3_acc_result(ex3_acc_result)
  );

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycles = cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      begin
        errors++;
        $error("watchdog expired after %0d cycles", cycles);
      end
      $finish;
    end
  end

  // ===========================================================================
  // Reference model, written from the instruction set
  // ===========================================================================
  function automatic logic signed [WIDE_W-1:0] sx32(input logic [WORD_W-1:0] value);
    return WIDE_W'(signed'(value));
  endfunction

  function automatic logic signed [WIDE_W-1:0] zx32(input logic [WORD_W-1:0] value);
    return WIDE_W'(value);
  endfunction

  function automatic logic signed [WIDE_W-1:0] sx72(input logic [ACC_W-1:0] value);
    return WIDE_W'(signed'(value));
  endfunction

  function automatic logic [WORD_W-1:0] sat32(input logic signed [WIDE_W-1:0] value);
    if (value > sx32(WORD_MAX)) return WORD_MAX;
    if (value < sx32(WORD_MIN)) return WORD_MIN;
    return value[WORD_W-1:0];
  endfunction

  function automatic logic [4:0] leading_signs(input logic [WORD_W-1:0] value);
    integer count;
    count = 0;
    for (int i = WORD_W - 2; i >= 0; i--) begin
      if (value[i] != value[WORD_W-1]) break;
      count++;
    end
    return 5'(count);
  endfunction

  function automatic logic [WORD_W-1:0] model_shift(input logic [5:0] func,
                                                    input logic [WORD_W-1:0] a, input integer sh);
    case (func)
      `RDN_ALU_SLL: return a << sh;
      `RDN_ALU_SRL: return a >> sh;
      `RDN_ALU_SRA: return WORD_W'(sx32(a) >>> sh);
      default: return sat32(sx32(a) * (WIDE_W'(1) << sh));
    endcase
  endfunction

  function automatic logic [WORD_W-1:0] model_alu(
      input logic [WORD_W-1:0] syl, input logic [WORD_W-1:0] a, input logic [WORD_W-1:0] b);
    logic [ 4:0] op;
    logic [ 5:0] func;
    logic [15:0] imm;
    logic signed [WIDE_W-1:0] sa, sb, si;
    op   = syl[30:26];
    func = syl[5:0];
    imm  = syl[15:0];
    sa   = sx32(a);
    sb   = sx32(b);
    si   = WIDE_W'(signed'(imm));
    case (op)
      `RDN_OP_ALU:
      case (func)
        `RDN_ALU_ADD: return a + b;
        `RDN_ALU_SUB: return a - b;
        `RDN_ALU_ADDS: return sat32(sa + sb);
        `RDN_ALU_SUBS: return sat32(sa - sb);
        `RDN_ALU_AND: return a & b;
        `RDN_ALU_OR: return a | b;
        `RDN_ALU_XOR: return a ^ b;
        `RDN_ALU_ANDN: return a & ~b;
        `RDN_ALU_SLL, `RDN_ALU_SRL, `RDN_ALU_SRA, `RDN_ALU_SLLS:
        return model_shift(func, a, int'(b[4:0]));
        `RDN_ALU_MIN: return (sa < sb) ? a : b;
        `RDN_ALU_MAX: return (sa > sb) ? a : b;
        `RDN_ALU_MINU: return (a < b) ? a : b;
        `RDN_ALU_MAXU: return (a > b) ? a : b;
        `RDN_ALU_ABS: return sat32((sa < 0) ? -sa : sa);
        `RDN_ALU_NEGS: return sat32(-sa);
        `RDN_ALU_CLS: return WORD_W'(leading_signs(a));
        `RDN_ALU_SLT: return WORD_W'(sa < sb);
        `RDN_ALU_SLTU: return WORD_W'(a < b);
        `RDN_ALU_SEQ: return WORD_W'(a == b);
        `RDN_ALU_SNE: return WORD_W'(a != b);
        default: return 'x;
      endcase
      `RDN_OP_ADDI: return WORD_W'(sa + si);
      `RDN_OP_ANDI: return a & WORD_W'(imm);
      `RDN_OP_ORI: return a | WORD_W'(imm);
      `RDN_OP_XORI: return a ^ WORD_W'(imm);
      `RDN_OP_LUI: return {imm, 16'h0000};
      `RDN_OP_SHIFTI: return model_shift(func, a, int'(syl[15:11]));
      `RDN_OP_SLTI: return WORD_W'(sa < si);
      `RDN_OP_SLTIU: return WORD_W'(a < WORD_W'(si));
      default: return 'x;
    endcase
  endfunction

  function automatic logic [WORD_W-1:0] model_mul(
      input logic [5:0] func, input logic [WORD_W-1:0] a, input logic [WORD_W-1:0] b);
    logic signed [WIDE_W-1:0] product;
    case (func)
      `RDN_MUL_MUL: begin
        product = sx32(a) * sx32(b);
        return product[31:0];
      end
      `RDN_MUL_MULH: begin
        product = sx32(a) * sx32(b);
        return product[63:32];
      end
      `RDN_MUL_MULHU: begin
        product = zx32(a) * zx32(b);
        return product[63:32];
      end
      default: begin
        product = sx32(a) * sx32(b) + (WIDE_W'(1) << 30);
        return sat32(product >>> 31);
      end
    endcase
  endfunction

  function automatic logic [ACC_W-1:0] model_mac(
      input logic [5:0] flags, input logic [ACC_W-1:0] acc, input logic [WORD_W-1:0] a,
      input logic [WORD_W-1:0] b);
    logic signed [WIDE_W-1:0] product, total;
    logic signed [WIDE_W-1:0] acc_max, acc_min;
    acc_max = (WIDE_W'(1) << 63) - 1;
    acc_min = -(WIDE_W'(1) << 63);
    if (flags[`RDN_MAC_DUAL]) begin
      if (flags[`RDN_MAC_UNS])
        product = WIDE_W'(a[15:0]) * WIDE_W'(b[15:0]) + WIDE_W'(a[31:16]) * WIDE_W'(b[31:16]);
      else
        product = WIDE_W'(signed'(a[15:0])) * WIDE_W'(signed'(b[15:0])) +
                  WIDE_W'(signed'(a[31:16])) * WIDE_W'(signed'(b[31:16]));
    end else begin
      if (flags[`RDN_MAC_UNS]) product = zx32(a) * zx32(b);
      else product = sx32(a) * sx32(b);
    end
    if (flags[`RDN_MAC_FRAC]) product = product * 2;
    if (flags[`RDN_MAC_SUB]) product = -product;
    total = flags[`RDN_MAC_SET] ? product : sx72(acc) + product;
    if (flags[`RDN_MAC_SAT]) begin
      if (total > acc_max) begin
        total = acc_max;
        sat_hits++;
      end
      if (total < acc_min) begin
        total = acc_min;
        sat_hits++;
      end
    end
    return total[ACC_W-1:0];
  endfunction

  function automatic logic [WORD_W-1:0] model_aext(input logic [ACC_W-1:0] acc, input integer sh,
                                                   input logic round, input logic saturate);
    logic [ACC_W-1:0] v;
    logic signed [WIDE_W-1:0] shifted;
    v = acc;
    if (round && sh > 0) v = v + (ACC_W'(1) << (sh - 1));
    shifted = sx72(v) >>> sh;
    return saturate ? sat32(shifted) : shifted[WORD_W-1:0];
  endfunction

  // ===========================================================================
  // Syllable encoders
  // ===========================================================================
  function automatic logic [WORD_W-1:0] enc_r(input logic [4:0] op, input logic [5:0] func);
    return {1'b1, op, 5'd3, 5'd4, 5'd5, 5'd0, func};
  endfunction

  function automatic logic [WORD_W-1:0] enc_i(input logic [4:0] op, input logic [15:0] imm);
    return {1'b1, op, 5'd3, 5'd4, imm};
  endfunction

  function automatic logic [WORD_W-1:0] enc_shifti(input logic [5:0] func, input logic [4:0] sh);
    return {1'b1, `RDN_OP_SHIFTI, 5'd3, 5'd4, sh, 5'd0, func};
  endfunction

  function automatic logic [WORD_W-1:0] enc_mac(input integer acc, input logic [5:0] flags);
    return {1'b1, `RDN_OP_MAC, 3'(acc), 2'b00, 5'd4, 5'd5, 5'd0, flags};
  endfunction

  function automatic logic [WORD_W-1:0] enc_accw(input integer acc, input logic [3:0] func);
    return {1'b1, `RDN_OP_ACC, 3'(acc), 2'b00, 5'd4, 12'd0, func};
  endfunction

  function automatic logic [WORD_W-1:0] enc_accr(input logic [3:0] func, input integer sh,
                                                 input logic round, input logic saturate);
    return {1'b1, `RDN_OP_ACC, 5'd3, 3'd1, 6'(sh), round, saturate, 6'd0, func};
  endfunction

  // ===========================================================================
  // Operand sources
  // ===========================================================================
  localparam integer CORNER_N = 12;
  logic [WORD_W-1:0] corner_word[CORNER_N] = '{
      32'h0000_0000,
      32'h0000_0001,
      32'hFFFF_FFFF,
      32'h8000_0000,
      32'h7FFF_FFFF,
      32'h0000_7FFF,
      32'h0000_8000,
      32'hFFFF_8000,
      32'h8000_7FFF,
      32'h7FFF_8000,
      32'h4000_0000,
      32'hC000_0001
  };

  function automatic logic [WORD_W-1:0] pick_word();
    if ($urandom_range(0, 2) == 0) return corner_word[$urandom_range(0, CORNER_N-1)];
    return $urandom;
  endfunction

  function automatic logic [ACC_W-1:0] pick_acc();
    logic [ACC_W-1:0] value;
    value = {$urandom, $urandom, $urandom};
    case ($urandom_range(
        0, 9
    ))
      0: return '0;
      1: return '1;
      2: return ACC_W'((WIDE_W'(1) << 63) - 1);
      3: return ACC_W'(-(WIDE_W'(1) << 63));
      4: return ACC_W'((WIDE_W'(1) << 63) - WIDE_W'($urandom_range(0, 3)));
      5: return ACC_W'(-(WIDE_W'(1) << 63) + WIDE_W'($urandom_range(0, 3)));
      6: return {1'b0, {(ACC_W - 1) {1'b1}}};
      7: return {1'b1, {(ACC_W - 1) {1'b0}}};
      8: return ACC_W'(sx32($urandom));
      default: return value;
    endcase
  endfunction

  // ===========================================================================
  // Op construction
  // ===========================================================================
  function automatic op_t make_op(input logic [WORD_W-1:0] syl, input logic [WORD_W-1:0] a,
                                  input logic [WORD_W-1:0] b, input logic [ACC_W-1:0] acc_in);
    op_t op;
    logic [4:0] opcode;
    logic [3:0] acc_func;
    op.valid = 1'b1;
    op.syl = syl;
    op.a = a;
    op.b = b;
    op.acc_in = acc_in;
    op.acc_index = int'(syl[25:23]);
    op.expect_word = '0;
    opcode = syl[30:26];
    acc_func = syl[3:0];
    if (opcode == `RDN_OP_MUL) begin
      op.result_class = CLASS_EX2;
      op.expect_word  = model_mul(syl[5:0], a, b);
    end else if (opcode == `RDN_OP_MAC) begin
      op.result_class = CLASS_EX3;
    end else if (opcode == `RDN_OP_ACC) begin
      case (acc_func)
        `RDN_ACC_EXT: begin
          op.result_class = CLASS_EX2;
          op.expect_word  = model_aext(acc_in, int'(syl[17:12]), syl[11], syl[10]);
        end
        `RDN_ACC_MOVLO: begin
          op.result_class = CLASS_EX1;
          op.expect_word  = acc_in[31:0];
        end
        `RDN_ACC_MOVHI: begin
          op.result_class = CLASS_EX1;
          op.expect_word  = acc_in[63:32];
        end
        `RDN_ACC_MOVG: begin
          op.result_class = CLASS_EX1;
          op.expect_word  = WORD_W'(signed'(acc_in[71:64]));
        end
        default: op.result_class = CLASS_EX3;
      endcase
    end else begin
      op.result_class = CLASS_EX1;
      op.expect_word  = model_alu(syl, a, b);
    end
    return op;
  endfunction

  function automatic logic [ACC_W-1:0] model_acc_write(input op_t op, input logic [ACC_W-1:0] acc);
    if (op.syl[30:26] == `RDN_OP_MAC) return model_mac(op.syl[5:0], acc, op.a, op.b);
    case (op.syl[3:0])
      `RDN_ACC_CLR: return '0;
      `RDN_ACC_SETLO: return {acc[71:32], op.a};
      `RDN_ACC_SETHI: return {acc[71:64], op.a, acc[31:0]};
      default: return {op.a[7:0], acc[63:0]};
    endcase
  endfunction

  task automatic push(input logic [WORD_W-1:0] syl, input logic [WORD_W-1:0] a,
                      input logic [WORD_W-1:0] b, input logic [ACC_W-1:0] acc_in);
    queue.push_back(make_op(syl, a, b, acc_in));
  endtask

  // load an accumulator through ASETLO, ASETHI and ASETG
  task automatic push_acc_load(input integer acc, input logic [ACC_W-1:0] value);
    push(enc_accw(acc, `RDN_ACC_SETLO), value[31:0], 32'h0, '0);
    push(enc_accw(acc, `RDN_ACC_SETHI), value[63:32], 32'h0, '0);
    push(enc_accw(acc, `RDN_ACC_SETG), {24'h0, value[71:64]}, 32'h0, '0);
  endtask

  task automatic push_random_op();
    logic [5:0] func;
    integer pick;
    pick = $urandom_range(0, 99);
    if (pick < 30) begin
      func = 6'($urandom_range(0, 22));
      push(enc_r(`RDN_OP_ALU, func), pick_word(), pick_word(), '0);
    end else if (pick < 42) begin
      push(enc_i(5'($urandom_range(1, 5)), 16'($urandom)), pick_word(), pick_word(), '0);
    end else if (pick < 47) begin
      push(enc_i(5'($urandom_range(7, 8)), 16'($urandom)), pick_word(), pick_word(), '0);
    end else if (pick < 52) begin
      push(enc_shifti(6'($urandom_range(8, 11)), 5'($urandom)), pick_word(), pick_word(), '0);
    end else if (pick < 65) begin
      push(enc_r(`RDN_OP_MUL, 6'($urandom_range(0, 3))), pick_word(), pick_word(), '0);
    end else if (pick < 85) begin
      push(enc_mac($urandom_range(0, ACC_N - 1), 6'($urandom)), pick_word(), pick_word(), '0);
    end else if (pick < 92) begin
      push(enc_accr(`RDN_ACC_EXT, $urandom_range(0, 63), 1'($urandom), 1'($urandom)), '0, '0,
           pick_acc());
    end else if (pick < 95) begin
      push(enc_accr(4'($urandom_range(2, 4)), 0, 1'b0, 1'b0), '0, '0, pick_acc());
    end else if (pick < 97) begin
      push_acc_load($urandom_range(0, ACC_N - 1), pick_acc());
    end else begin
      push(enc_accw($urandom_range(0, ACC_N - 1), 4'($urandom_range(0, 1) ? 5 : 0)), pick_word(),
           '0, '0);
    end
  endtask

  // ===========================================================================
  // Directed sequences
  // ===========================================================================
  task automatic push_directed();
    // every ALU function over corner pairs
    for (int func = 0; func <= 22; func++)
      for (int i = 0; i < CORNER_N; i++)
        for (int j = 0; j < CORNER_N; j++)
          push(enc_r(`RDN_OP_ALU, 6'(func)), corner_word[i], corner_word[j], '0);

    // every shift amount, register and immediate forms
    for (int func = 8; func <= 11; func++)
      for (int sh = 0; sh < 32; sh++)
        for (int i = 0; i < CORNER_N; i++) begin
          push(enc_r(`RDN_OP_ALU, 6'(func)), corner_word[i], 32'(sh) | 32'hFFFF_FFE0, '0);
          push(enc_shifti(6'(func), 5'(sh)), corner_word[i], 32'h0, '0);
        end

    // immediate forms at the sign boundary
    for (int op = 1; op <= 8; op++)
      for (int i = 0; i < CORNER_N; i++) begin
        if (op == 6) continue;
        push(enc_i(5'(op), 16'h8000), corner_word[i], '0, '0);
        push(enc_i(5'(op), 16'h7FFF), corner_word[i], '0, '0);
        push(enc_i(5'(op), 16'hFFFF), corner_word[i], '0, '0);
      end

    // every multiply over corner pairs
    for (int func = 0; func < 4; func++)
      for (int i = 0; i < CORNER_N; i++)
        for (int j = 0; j < CORNER_N; j++)
          push(enc_r(`RDN_OP_MUL, 6'(func)), corner_word[i], corner_word[j], '0);

    // every MAC flag combination from accumulators near the saturation bounds
    for (int flags = 0; flags < 64; flags++)
      for (int k = 0; k < 6; k++) begin
        push_acc_load(1, pick_acc());
        for (int i = 0; i < 4; i++)
        push(enc_mac(1, 6'(flags)), corner_word[$urandom_range(0, CORNER_N-1)],
             corner_word[$urandom_range(0, CORNER_N-1)], '0);
      end

    // AEXT at every shift, with rounding ties and saturation bounds
    for (int sh = 0; sh < 64; sh++)
      for (int mode = 0; mode < 4; mode++) begin
        logic [ACC_W-1:0] tie;
        tie = ACC_W'(WIDE_W'($urandom_range(0, 7)) << sh) +
            ((sh > 0) ? ACC_W'(WIDE_W'(1) << (sh - 1)) : '0);
        push(enc_accr(`RDN_ACC_EXT, sh, mode[0], mode[1]), '0, '0, tie);
        push(enc_accr(`RDN_ACC_EXT, sh, mode[0], mode[1]), '0, '0, -tie);
        push(enc_accr(`RDN_ACC_EXT, sh, mode[0], mode[1]), '0, '0, tie - 1);
        push(enc_accr(`RDN_ACC_EXT, sh, mode[0], mode[1]), '0, '0,
             ACC_W'(WIDE_W'(32'h7FFF_FFFF) << sh));
        push(enc_accr(`RDN_ACC_EXT, sh, mode[0], mode[1]), '0, '0,
             ACC_W'((WIDE_W'(32'h7FFF_FFFF) << sh) + (WIDE_W'(1) << sh) - 1));
        push(enc_accr(`RDN_ACC_EXT, sh, mode[0], mode[1]), '0, '0,
             ACC_W'(-(WIDE_W'(32'h8000_0000) << sh) - 1));
        push(enc_accr(`RDN_ACC_EXT, sh, mode[0], mode[1]), '0, '0, pick_acc());
      end

    // accumulator moves
    for (int i = 0; i < 40; i++)
      for (int func = 2; func <= 4; func++)
        push(enc_accr(4'(func), 0, 1'b0, 1'b0), '0, '0, pick_acc());
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================
  task automatic check_stages();
    logic [ACC_W-1:0] expect_acc;
    if (stage1.valid && stage1.result_class == CLASS_EX1) begin
      checks_ex1++;
      if (ex1_result !== stage1.expect_word) begin
        errors++;
        $error("EX1 syl %h a %h b %h: got %h, expected %h", stage1.syl, stage1.a, stage1.b,
               ex1_result, stage1.expect_word);
      end
    end
    if (stage2.valid && stage2.result_class == CLASS_EX2) begin
      checks_ex2++;
      if (ex2_result !== stage2.expect_word) begin
        errors++;
        $error("EX2 syl %h a %h b %h acc %h: got %h, expected %h", stage2.syl, stage2.a, stage2.b,
               stage2.acc_in, ex2_result, stage2.expect_word);
      end
    end
    if (stage3.valid && stage3.result_class == CLASS_EX3) begin
      checks_ex3++;
      expect_acc = model_acc_write(stage3, acc_model[stage3.acc_index]);
      if (ex3_acc_result !== expect_acc) begin
        errors++;
        $error("EX3 syl %h a %h b %h acc %h: got %h, expected %h", stage3.syl, stage3.a, stage3.b,
               acc_model[stage3.acc_index], ex3_acc_result, expect_acc);
      end
    end
  endtask

  // retire EX3 into the accumulator model
  task automatic retire_stage3();
    if (stage3.valid && stage3.result_class == CLASS_EX3)
      acc_model[stage3.acc_index] = model_acc_write(stage3, acc_model[stage3.acc_index]);
  endtask

  // ===========================================================================
  // Pipeline driver
  // ===========================================================================
  // Each cycle either advances every stage, stalls EX2 with a bubble into
  // EX3, or holds every stage.
  task automatic run_cycle(input bit allow_stall);
    integer action;
    op_t none;
    none.valid = 1'b0;
    none.result_class = 0;
    none.acc_index = 0;

    if (!stage1.valid && queue.size() > 0) stage1 = queue.pop_front();

    ex1_syl = stage1.valid ? stage1.syl : $urandom;
    ex1_a = stage1.a;
    ex1_b = stage1.b;
    ex1_acc = stage1.valid ? stage1.acc_in : {$urandom, $urandom, $urandom};
    ex1_mul_op = mul_operands(ex1_syl, ex1_a, ex1_b);
    ex3_acc = stage3.valid ? acc_model[stage3.acc_index] : {$urandom, $urandom, $urandom};

    action = allow_stall ? $urandom_range(0, 9) : 0;
    if (action < 7) begin
      ex1_en = 1'b1;
      ex2_en = 1'b1;
    end else if (action < 9) begin
      ex1_en = 1'b0;
      ex2_en = 1'($urandom);
    end else begin
      ex1_en = 1'b0;
      ex2_en = 1'b0;
    end

    #1;
    check_stages();

    @(posedge clk);
    if (action < 7) begin
      retire_stage3();
      stage3 = stage2;
      stage2 = stage1;
      stage1 = none;
    end else if (action < 9) begin
      retire_stage3();
      stage3 = none;
    end
    #1;
  endtask

  task automatic drain_pipeline();
    repeat (4) run_cycle(0);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < ACC_N; i++) acc_model[i] = '0;
    stage1.valid = 1'b0;
    stage2.valid = 1'b0;
    stage3.valid = 1'b0;

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    #1;

    // directed corners
    push_directed();
    while (queue.size() > 0) run_cycle(1);
    drain_pipeline();

    // back-to-back accumulation into one accumulator and into alternating ones
    push_acc_load(2, '0);
    push_acc_load(3, '0);
    for (int i = 0; i < CHAIN_OPS; i++) begin
      push(enc_mac(2, 6'($urandom) & 6'b111011), pick_word(), pick_word(), '0);
      push(enc_mac((i % 2) ? 3 : 2, 6'($urandom) & 6'b111011), pick_word(), pick_word(), '0);
    end
    while (queue.size() > 0) run_cycle(0);
    drain_pipeline();

    // random traffic, with a reset in the middle
    for (int i = 0; i < RANDOM_OPS; i++) begin
      push_random_op();
      while (queue.size() > 0) run_cycle(1);
      if (i == RANDOM_OPS / 2) begin
        @(negedge clk);
        rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #1;
        rst_n = 1'b1;
        stage1.valid = 1'b0;
        stage2.valid = 1'b0;
        stage3.valid = 1'b0;
      end
    end
    drain_pipeline();

    $display("checks: EX1 %0d, EX2 %0d, EX3 %0d, saturated MACs %0d", checks_ex1, checks_ex2,
             checks_ex3, sat_hits);
    if (sat_hits == 0) begin
      errors++;
      $error("no MAC reached saturation");
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
