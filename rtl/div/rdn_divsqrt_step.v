// =============================================================================
// rdn_divsqrt_step.v : one radix-2 divide or square-root step
// =============================================================================

module rdn_divsqrt_step (
    input             sqrt_mode,
    /* verilator lint_off UNUSEDSIGNAL */
    // the top residual bit leaves with the shift
    input      [35:0] sum_in,
    input      [35:0] carry_in,
    /* verilator lint_on UNUSEDSIGNAL */
    input             dividend_bit,
    input      [31:0] divisor,
    input      [31:0] digit_mask,
    input      [32:0] quotient_in,
    input      [32:0] quotient_minus_in,
    output     [35:0] sum_out,
    output     [35:0] carry_out,
    output reg [32:0] quotient_out,
    output reg [32:0] quotient_minus_out
);

  localparam RESIDUAL_W = 36;
  localparam ESTIMATE_W = 7;
  localparam ESTIMATE_LSB = RESIDUAL_W - ESTIMATE_W;

  // Thresholds of the division selection function in "ARCHITECT: Arbitrary-
  // precision Hardware with Digit Elision for Efficient Iterative Compute",
  // section II-B, part 3, in eighths. A digit is +1 from 1/4 up and -1 below
  // -1/4.
  localparam signed [ESTIMATE_W-1:0] PLUS_FROM = 7'sd2;
  localparam signed [ESTIMATE_W-1:0] MINUS_TO = -7'sd3;

  // ===========================================================================
  // Shifted residual
  // ===========================================================================
  // Dividend bits below the divisor enter at the free low bit of the sum
  // word, one per step.
  wire [RESIDUAL_W-1:0] twice_sum = {sum_in[RESIDUAL_W-2:0], dividend_bit};
  wire [RESIDUAL_W-1:0] twice_carry = {carry_in[RESIDUAL_W-2:0], 1'b0};

  // ===========================================================================
  // Digit selection
  // ===========================================================================
  wire signed [ESTIMATE_W-1:0] estimate = twice_sum[RESIDUAL_W-1:ESTIMATE_LSB] +
                                         twice_carry[RESIDUAL_W-1:ESTIMATE_LSB];

  wire digit_plus = (estimate >= PLUS_FROM);
  wire digit_minus = (estimate <= MINUS_TO);

  // ===========================================================================
  // Subtrahend
  // ===========================================================================
  // The root terms are 2S + 2^-j for +1 and 2S - 2^-j for -1, written as
  // bit patterns appended below the root and its decrement.
  wire [RESIDUAL_W-1:0] divisor_term = {4'd0, divisor};
  wire [RESIDUAL_W-1:0] root_plus_term = {2'd0, quotient_in, 1'b0} | {4'd0, digit_mask};
  wire [RESIDUAL_W-1:0] root_minus_term = {2'd0, quotient_minus_in, 1'b0} |
                                          {3'd0, digit_mask, 1'b0} | {4'd0, digit_mask};

  wire [RESIDUAL_W-1:0] plus_term = sqrt_mode ? root_plus_term : divisor_term;
  wire [RESIDUAL_W-1:0] minus_term = sqrt_mode ? root_minus_term : divisor_term;

  reg [RESIDUAL_W-1:0] addend;

  always @(*) begin
    if (digit_plus) addend = ~plus_term;
    else if (digit_minus) addend = minus_term;
    else addend = {RESIDUAL_W{1'b0}};
  end

  // ===========================================================================
  // Carry-save residual update
  // ===========================================================================
  // The +1 that completes the two's complement of a +1 digit goes into the
  // free low bit of the new carry word.
  wire [RESIDUAL_W-2:0] majority = (twice_sum[RESIDUAL_W-2:0] & twice_carry[RESIDUAL_W-2:0]) |
                                   (twice_sum[RESIDUAL_W-2:0] & addend[RESIDUAL_W-2:0]) |
                                   (twice_carry[RESIDUAL_W-2:0] & addend[RESIDUAL_W-2:0]);

  assign sum_out   = twice_sum ^ twice_carry ^ addend;
  assign carry_out = {majority, digit_plus};

  // ===========================================================================
  // On-the-fly conversion
  // ===========================================================================
  wire [32:0] mask_wide = {1'b0, digit_mask};

  always @(*) begin
    if (digit_plus) begin
      quotient_out       = quotient_in | mask_wide;
      quotient_minus_out = quotient_in;
    end else if (digit_minus) begin
      quotient_out       = quotient_minus_in | mask_wide;
      quotient_minus_out = quotient_minus_in;
    end else begin
      quotient_out       = quotient_in;
      quotient_minus_out = quotient_minus_in | mask_wide;
    end
  end

endmodule
