// =============================================================================
// rdn_divsqrt.v : radix-2 SRT divide and square-root unit
// =============================================================================

`include "rdn_defs.vh"

module rdn_divsqrt (
    input         clk,
    input         rst_n,
    input         start,
    input  [ 2:0] func,
    input  [ 4:0] dest,
    input  [31:0] a,
    input  [31:0] b,
    input         kill,
    output        busy,
    output        done,
    output [ 4:0] done_dest,
    output [31:0] result
);

  localparam DATA_W = 32;
  localparam RESIDUAL_W = 36;
  localparam QUOTIENT_W = 33;
  localparam SHIFT_W = 5;
  localparam COUNT_W = 4;
  localparam DEST_W = 5;

  localparam [COUNT_W-1:0] LAST_DOUBLE_STEP = 4'd15;

  // Quotient registers carry one integer bit above 32 fraction bits. A divide
  // reads only the fraction bits, so its decremented copy starts at zero
  // rather than at -1.
  localparam [QUOTIENT_W-1:0] ONE = 33'h1_0000_0000;
  localparam [DATA_W-1:0] ALL_ONES = 32'hFFFF_FFFF;
  localparam [DATA_W-1:0] FIRST_DIGIT_MASK = 32'h8000_0000;

  // ===========================================================================
  // States
  // ===========================================================================
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_NORM = 2'd1;
  localparam [STATE_W-1:0] STATE_STEP = 2'd2;
  localparam [STATE_W-1:0] STATE_FINISH = 2'd3;

  reg  [   STATE_W-1:0] state_reg;
  reg  [   STATE_W-1:0] state_next;
  reg  [   COUNT_W-1:0] count_reg;
  reg  [   COUNT_W-1:0] count_next;
  reg                   done_reg;
  reg  [    DEST_W-1:0] done_dest_reg;
  reg  [    DATA_W-1:0] result_reg;

  // operation
  reg                   sqrt_reg;
  reg                   remainder_reg;
  reg                   zero_reg;
  reg                   negate_reg;
  reg  [   SHIFT_W-1:0] shift_reg;
  reg  [   SHIFT_W-1:0] norm_shift_reg;
  reg  [   SHIFT_W-1:0] count_value_reg;
  reg  [    DEST_W-1:0] dest_reg;

  // recurrence
  reg  [RESIDUAL_W-1:0] sum_reg;
  reg  [RESIDUAL_W-1:0] carry_reg;
  reg  [QUOTIENT_W-1:0] quotient_reg;
  reg  [QUOTIENT_W-1:0] quotient_minus_reg;
  reg  [    DATA_W-1:0] dividend_low_reg;
  reg  [    DATA_W-1:0] divisor_reg;
  reg  [RESIDUAL_W-1:0] restore_reg;

  wire                  accept = start && !kill;

  // ===========================================================================
  // Leading-zero count
  // ===========================================================================
  // Halving search, so the depth is five multiplexer levels. The top bit of
  // the answer flags an all-zero value, for which the count reads 31.
  function [SHIFT_W:0] leading_zeros;
    input [DATA_W-1:0] value;
    reg [15:0] half;
    reg [ 7:0] quarter;
    reg [ 3:0] eighth;
    reg        zero_16;
    reg        zero_8;
    reg        zero_4;
    reg        zero_2;
    reg        top_bit;
    begin
      zero_16 = (value[31:16] == 16'd0);
      half = zero_16 ? value[15:0] : value[31:16];
      zero_8 = (half[15:8] == 8'd0);
      quarter = zero_8 ? half[7:0] : half[15:8];
      zero_4 = (quarter[7:4] == 4'd0);
      eighth = zero_4 ? quarter[3:0] : quarter[7:4];
      zero_2 = (eighth[3:2] == 2'd0);
      top_bit = zero_2 ? eighth[1] : eighth[3];
      leading_zeros = {
        zero_16 && zero_8 && zero_4 && zero_2 && !top_bit && !eighth[0],
        zero_16,
        zero_8,
        zero_4,
        zero_2,
        !top_bit
      };
    end
  endfunction

  // ===========================================================================
  // Sign removal and count (start cycle)
  // ===========================================================================
  // Codes 5 to 7 are never issued and run as SQRT.
  wire start_signed = (func == `RDN_DIV_DIV) || (func == `RDN_DIV_REM);
  wire start_remainder = (func == `RDN_DIV_REM) || (func == `RDN_DIV_REMU);
  wire start_sqrt = !start_signed && !start_remainder && (func != `RDN_DIV_DIVU);

  wire sign_a = start_signed && a[DATA_W-1];
  wire sign_b = start_signed && b[DATA_W-1];
  wire [DATA_W-1:0] abs_a = sign_a ? (~a + 1'b1) : a;
  wire [DATA_W-1:0] abs_b = sign_b ? (~b + 1'b1) : b;

  // The count is taken from the operand itself, beside the sign removal. A
  // negative operand is counted in its complement, which has the leading
  // zeros of its magnitude unless the magnitude is a power of two. Its
  // complement is then a run of low ones, and the magnitude has one leading
  // zero less.
  wire count_sign = start_sqrt ? sign_a : sign_b;
  wire [DATA_W-1:0] count_operand = start_sqrt ? a : b;
  wire [DATA_W-1:0] count_input = count_operand ^ {DATA_W{count_sign}};
  wire [SHIFT_W:0] count_result = leading_zeros(count_input);
  wire count_input_zero = count_result[SHIFT_W];
  wire count_low_ones = (count_input & (count_input >> 1)) == (count_input >> 1);
  wire count_power = count_sign && count_low_ones;

  wire count_zero = count_input_zero && !count_sign;
  wire [SHIFT_W-1:0] count_value = count_input_zero ? count_result[SHIFT_W-1:0] :
                                   count_result[SHIFT_W-1:0] - {{(SHIFT_W - 1) {1'b0}}, count_power};

  // The radicand moves by an even amount, so its root moves by half.
  wire [SHIFT_W-1:0] norm_shift = count_zero ? {SHIFT_W{1'b0}} :
                                  start_sqrt ? {count_value[SHIFT_W-1:1], 1'b0} : count_value;

  wire [SHIFT_W-1:0] start_final_shift = start_sqrt      ? {1'b0, count_value[SHIFT_W-1:1]} :
                                         start_remainder ? norm_shift : {SHIFT_W{1'b0}};

  // The ISA gives all ones for any quotient by zero, unsigned or not.
  wire start_negate = start_remainder ? sign_a : (!start_sqrt && !count_zero && (sign_a ^ sign_b));

  // ===========================================================================
  // Normalizing shift (second cycle)
  // ===========================================================================
  // The magnitudes wait in the dividend and divisor registers for one cycle,
  // because the negation, the count and the shift do not fit one cycle in
  // series. The upper dividend word is the magnitude shifted right by 32 - s,
  // taken as a shift of half the magnitude by the complement of s. The
  // divisor is shifted by the raw count, which differs from s only where the
  // divisor is zero or unused.
  wire [DATA_W-1:0] dividend_high = (dividend_low_reg >> 1) >> (~norm_shift_reg);
  wire [DATA_W-1:0] dividend_low = dividend_low_reg << norm_shift_reg;
  wire [DATA_W-1:0] divisor_norm = divisor_reg << count_value_reg;

  // A square root starts from S = 1 with residual x - 1.
  wire [RESIDUAL_W-1:0] norm_residual = sqrt_reg ? {4'hF, dividend_low} : {4'h0, dividend_high};

  // The divisor that restores a negative residual, less one for a negated
  // remainder, is summed during the steps, where the divisor stands still.
  wire [RESIDUAL_W-1:0] restore_next = {{(RESIDUAL_W - DATA_W) {1'b0}}, divisor_reg} +
                                       {RESIDUAL_W{negate_reg}};

  // ===========================================================================
  // Double step
  // ===========================================================================
  wire [DATA_W-1:0] first_mask = FIRST_DIGIT_MASK >> {count_reg, 1'b0};
  wire [DATA_W-1:0] second_mask = first_mask >> 1;

  wire [RESIDUAL_W-1:0] middle_sum;
  wire [RESIDUAL_W-1:0] middle_carry;
  wire [QUOTIENT_W-1:0] middle_quotient;
  wire [QUOTIENT_W-1:0] middle_quotient_minus;
  wire [RESIDUAL_W-1:0] step_sum;
  wire [RESIDUAL_W-1:0] step_carry;
  wire [QUOTIENT_W-1:0] step_quotient;
  wire [QUOTIENT_W-1:0] step_quotient_minus;

  rdn_divsqrt_step u_step_first (
      .sqrt_mode         (sqrt_reg),
      .sum_in            (sum_reg),
      .carry_in          (carry_reg),
      .dividend_bit      (dividend_low_reg[DATA_W-1]),
      .divisor           (divisor_reg),
      .digit_mask        (first_mask),
      .quotient_in       (quotient_reg),
      .quotient_minus_in (quotient_minus_reg),
      .sum_out           (middle_sum),
      .carry_out         (middle_carry),
      .quotient_out      (middle_quotient),
      .quotient_minus_out(middle_quotient_minus)
  );

  rdn_divsqrt_step u_step_second (
      .sqrt_mode         (sqrt_reg),
      .sum_in            (middle_sum),
      .carry_in          (middle_carry),
      .dividend_bit      (dividend_low_reg[DATA_W-2]),
      .divisor           (divisor_reg),
      .digit_mask        (second_mask),
      .quotient_in       (middle_quotient),
      .quotient_minus_in (middle_quotient_minus),
      .sum_out           (step_sum),
      .carry_out         (step_carry),
      .quotient_out      (step_quotient),
      .quotient_minus_out(step_quotient_minus)
  );

  // ===========================================================================
  // Correction, scaling and sign (last cycle)
  // ===========================================================================
  // Both corrections are carried to the end, scaled and signed, and the sign
  // of the residual picks one of them last, because its carry chain is the
  // longest input of this cycle.
  wire [RESIDUAL_W-1:0] residual = sum_reg + carry_reg;
  wire residual_negative = residual[RESIDUAL_W-1];

  // A negative remainder is taken as ~(r - 1), so the negation costs a
  // constant in the same sum instead of an incrementer after the shift. Its
  // low bits are zero, so an arithmetic shift scales it exactly.
  wire [RESIDUAL_W-1:0] borrow = {RESIDUAL_W{negate_reg}};
  wire [RESIDUAL_W-1:0] kept_sum = sum_reg + carry_reg + borrow;
  wire [RESIDUAL_W-1:0] restored_sum = sum_reg + carry_reg + restore_reg;
  wire signed [RESIDUAL_W-1:0] kept_signed = kept_sum ^ borrow;
  wire signed [RESIDUAL_W-1:0] restored_signed = restored_sum ^ borrow;
  /* verilator lint_off UNUSEDSIGNAL */
  // the remainder fits the low word once scaled
  wire [RESIDUAL_W-1:0] kept_remainder = kept_signed >>> shift_reg;
  wire [RESIDUAL_W-1:0] restored_remainder = restored_signed >>> shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // The decremented quotient is the quotient less one unit in the low word,
  // so the negated quotient is its complement.
  wire [DATA_W-1:0] quotient_low = quotient_reg[DATA_W-1:0];
  wire [DATA_W-1:0] quotient_minus_low = quotient_minus_reg[DATA_W-1:0];
  wire [DATA_W-1:0] kept_quotient = negate_reg ? ~quotient_minus_low : quotient_low;
  wire [DATA_W-1:0] restored_quotient = negate_reg ? (~quotient_minus_low + 1'b1) : quotient_minus_low;

  // A zero divisor leaves the residual a plain shift of the dividend, so the
  // remainder comes out as the dividend and only the quotient is forced.
  wire [DATA_W-1:0] forced = sqrt_reg ? {DATA_W{1'b0}} : ALL_ONES;
  wire [DATA_W-1:0] kept_result = remainder_reg ? kept_remainder[DATA_W-1:0] :
                                  zero_reg ? forced : (kept_quotient >> shift_reg);
  wire [DATA_W-1:0] restored_result = remainder_reg ? restored_remainder[DATA_W-1:0] :
                                      zero_reg ? forced : (restored_quotient >> shift_reg);
  wire [DATA_W-1:0] result_next = residual_negative ? restored_result : kept_result;

  // ===========================================================================
  // Control
  // ===========================================================================
  always @(*) begin
    state_next = state_reg;
    count_next = count_reg;
    case (state_reg)
      STATE_NORM: state_next = STATE_STEP;
      STATE_STEP: begin
        count_next = count_reg + 1'b1;
        if (count_reg == LAST_DOUBLE_STEP) state_next = STATE_FINISH;
      end
      default: state_next = STATE_IDLE;
    endcase
    if (accept) begin
      state_next = STATE_NORM;
      count_next = {COUNT_W{1'b0}};
    end else if (kill) begin
      state_next = STATE_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= STATE_IDLE;
      count_reg     <= {COUNT_W{1'b0}};
      done_reg      <= 1'b0;
      done_dest_reg <= {DEST_W{1'b0}};
      result_reg    <= {DATA_W{1'b0}};
    end else begin
      state_reg <= state_next;
      count_reg <= count_next;
      done_reg  <= (state_reg == STATE_FINISH) && !kill;
      if (state_reg == STATE_FINISH) begin
        done_dest_reg <= dest_reg;
        result_reg    <= result_next;
      end
    end
  end

  // ===========================================================================
  // Datapath registers
  // ===========================================================================
  always @(posedge clk) begin
    if (start) begin
      sqrt_reg         <= start_sqrt;
      remainder_reg    <= start_remainder;
      zero_reg         <= count_zero;
      negate_reg       <= start_negate;
      shift_reg        <= start_final_shift;
      norm_shift_reg   <= norm_shift;
      count_value_reg  <= count_value;
      dest_reg         <= dest;
      dividend_low_reg <= abs_a;
      divisor_reg      <= abs_b;
    end else if (state_reg == STATE_NORM) begin
      sum_reg            <= norm_residual;
      carry_reg          <= {RESIDUAL_W{1'b0}};
      quotient_reg       <= sqrt_reg ? ONE : {QUOTIENT_W{1'b0}};
      quotient_minus_reg <= {QUOTIENT_W{1'b0}};
      dividend_low_reg   <= sqrt_reg ? {DATA_W{1'b0}} : dividend_low;
      divisor_reg        <= divisor_norm;
    end else if (state_reg == STATE_STEP) begin
      restore_reg        <= restore_next;
      sum_reg            <= step_sum;
      carry_reg          <= step_carry;
      quotient_reg       <= step_quotient;
      quotient_minus_reg <= step_quotient_minus;
      dividend_low_reg   <= {dividend_low_reg[DATA_W-3:0], 2'b00};
    end
  end

  assign busy      = (state_reg != STATE_IDLE);
  assign done      = done_reg;
  assign done_dest = done_dest_reg;
  assign result    = result_reg;

endmodule
