// =============================================================================
// rdn_asrc_mac.v : converter lane multiplier-accumulator pipeline
// =============================================================================

module rdn_asrc_mac #(
    parameter integer A_W   = 40,
    parameter integer B_W   = 28,
    parameter integer ACC_W = 72,
    parameter integer TAG_W = 6
) (
    input wire clk,
    input wire rst_n,

    // issue
    input wire                    op_valid,
    input wire                    op_load,
    input wire signed [  A_W-1:0] op_a,
    input wire signed [  B_W-1:0] op_b,
    input wire signed [  A_W-1:0] op_preload,
    input wire        [TAG_W-1:0] op_tag,

    // result of every operation, a cycle after its accumulation
    output reg              res_valid,
    output reg  [TAG_W-1:0] res_tag,
    output reg  [ACC_W-1:0] acc
);

  // ===========================================================================
  // Operand split
  // ===========================================================================
  // A is cut into three digits of 14 bits and B into four of 7, so every
  // partial product is at most 15 by 8 bits and its carry chain stays
  // short; the sums run through carry-save levels and prefix adders.
  localparam integer A_DIGIT_W = 14;
  localparam integer B_DIGIT_W = 7;
  localparam integer A_DIGITS = 3;
  localparam integer B_DIGITS = 4;
  localparam integer A_TOP_W = A_W - (A_DIGITS - 1) * A_DIGIT_W + 1;
  localparam integer PP_W = A_DIGIT_W + B_DIGIT_W + 2;
  localparam integer ROW_W = PP_W + (B_DIGITS - 1) * B_DIGIT_W;
  localparam integer PRELOAD_SHIFT = 24;

  // ===========================================================================
  // Stage 1: operands
  // ===========================================================================
  reg             s1_valid_reg;
  reg             s1_load_reg;
  reg [  A_W-1:0] s1_a_reg;
  reg [  B_W-1:0] s1_b_reg;
  reg [  A_W-1:0] s1_preload_reg;
  reg [TAG_W-1:0] s1_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= op_valid;
    end
  end

  always @(posedge clk) begin
    if (op_valid) begin
      s1_load_reg    <= op_load;
      s1_a_reg       <= op_a;
      s1_b_reg       <= op_b;
      s1_preload_reg <= op_preload;
      s1_tag_reg     <= op_tag;
    end
  end

  // ===========================================================================
  // Stage 2: twelve partial products
  // ===========================================================================
  wire signed [A_DIGIT_W:0] a_digit[0:A_DIGITS-1];
  wire signed [B_DIGIT_W:0] b_digit[0:B_DIGITS-1];

  assign a_digit[0] = {1'b0, s1_a_reg[A_DIGIT_W-1:0]};
  assign a_digit[1] = {1'b0, s1_a_reg[2*A_DIGIT_W-1:A_DIGIT_W]};
  assign a_digit[2] = {{(A_DIGIT_W + 1 - A_TOP_W) {s1_a_reg[A_W-1]}}, s1_a_reg[A_W-1],
                       s1_a_reg[A_W-1:2*A_DIGIT_W]};
  assign b_digit[0] = {1'b0, s1_b_reg[B_DIGIT_W-1:0]};
  assign b_digit[1] = {1'b0, s1_b_reg[2*B_DIGIT_W-1:B_DIGIT_W]};
  assign b_digit[2] = {1'b0, s1_b_reg[3*B_DIGIT_W-1:2*B_DIGIT_W]};
  assign b_digit[3] = {s1_b_reg[B_W-1], s1_b_reg[B_W-1:3*B_DIGIT_W]};

  reg             s2_valid_reg;
  reg             s2_load_reg;
  reg [ PP_W-1:0] s2_pp_reg     [0:A_DIGITS*B_DIGITS-1];
  reg [  A_W-1:0] s2_preload_reg;
  reg [TAG_W-1:0] s2_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  genvar digit;
  genvar part;
  generate
    for (digit = 0; digit < A_DIGITS; digit = digit + 1) begin : g_a
      for (part = 0; part < B_DIGITS; part = part + 1) begin : g_b
        wire signed [PP_W-1:0] pp = a_digit[digit] * b_digit[part];

        always @(posedge clk) begin
          if (s1_valid_reg) begin
            s2_pp_reg[digit*B_DIGITS+part] <= pp;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_load_reg    <= s1_load_reg;
      s2_preload_reg <= s1_preload_reg;
      s2_tag_reg     <= s1_tag_reg;
    end
  end

  // ===========================================================================
  // Stage 3: one row per digit of A, four products through two carry-save
  // levels
  // ===========================================================================
  wire [ROW_W-1:0] row[0:A_DIGITS-1];

  generate
    for (digit = 0; digit < A_DIGITS; digit = digit + 1) begin : g_row
      wire [ROW_W-1:0] term[0:B_DIGITS-1];

      for (part = 0; part < B_DIGITS; part = part + 1) begin : g_term
        wire [PP_W-1:0] pp = s2_pp_reg[digit*B_DIGITS+part];
        if (part == 0) begin : g_low
          assign term[part] = {{(ROW_W - PP_W) {pp[PP_W-1]}}, pp};
        end else if (part == B_DIGITS - 1) begin : g_high
          assign term[part] = {pp, {(part * B_DIGIT_W) {1'b0}}};
        end else begin : g_mid
          assign term[part] = {
            {(ROW_W - PP_W - part * B_DIGIT_W) {pp[PP_W-1]}}, pp, {(part * B_DIGIT_W) {1'b0}}
          };
        end
      end

      wire [ROW_W-1:0] first_sum = term[0] ^ term[1] ^ term[2];
      wire [ROW_W-1:0] first_carry = {
        (term[0][ROW_W-2:0] & term[1][ROW_W-2:0]) | (term[0][ROW_W-2:0] & term[2][ROW_W-2:0]) |
            (term[1][ROW_W-2:0] & term[2][ROW_W-2:0]),
        1'b0
      };
      wire [ROW_W-1:0] second_sum = first_sum ^ first_carry ^ term[3];
      wire [ROW_W-1:0] second_carry = {
        (first_sum[ROW_W-2:0] & first_carry[ROW_W-2:0]) |
            (first_sum[ROW_W-2:0] & term[3][ROW_W-2:0]) |
            (first_carry[ROW_W-2:0] & term[3][ROW_W-2:0]),
        1'b0
      };

      rdn_asrc_add #(
          .WIDTH(ROW_W)
      ) u_add (
          .a       (second_sum),
          .b       (second_carry),
          .carry_in(1'b0),
          .sum     (row[digit])
      );
    end
  endgenerate

  reg             s3_valid_reg;
  reg             s3_load_reg;
  reg [ROW_W-1:0] s3_row_reg    [0:2];
  reg [  A_W-1:0] s3_preload_reg;
  reg [TAG_W-1:0] s3_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_load_reg    <= s2_load_reg;
      s3_row_reg[0]  <= row[0];
      s3_row_reg[1]  <= row[1];
      s3_row_reg[2]  <= row[2];
      s3_preload_reg <= s2_preload_reg;
      s3_tag_reg     <= s2_tag_reg;
    end
  end

  // ===========================================================================
  // Stage 4: product, three rows through a carry-save level
  // ===========================================================================
  wire [ACC_W-1:0] row0_ext = {{(ACC_W - ROW_W) {s3_row_reg[0][ROW_W-1]}}, s3_row_reg[0]};
  wire [ACC_W-1:0] row1_ext = {
    {(ACC_W - ROW_W - A_DIGIT_W) {s3_row_reg[1][ROW_W-1]}}, s3_row_reg[1], {A_DIGIT_W{1'b0}}
  };
  wire [ACC_W-1:0] row2_ext = {
    {(ACC_W - ROW_W - 2 * A_DIGIT_W) {s3_row_reg[2][ROW_W-1]}},
    s3_row_reg[2],
    {(2 * A_DIGIT_W) {1'b0}}
  };
  wire [ACC_W-1:0] save_sum = row0_ext ^ row1_ext ^ row2_ext;
  wire [ACC_W-1:0] save_carry = {
    (row0_ext[ACC_W-2:0] & row1_ext[ACC_W-2:0]) |
        (row0_ext[ACC_W-2:0] & row2_ext[ACC_W-2:0]) |
        (row1_ext[ACC_W-2:0] & row2_ext[ACC_W-2:0]),
    1'b0
  };
  wire [ACC_W-1:0] product;

  rdn_asrc_add #(
      .WIDTH(ACC_W)
  ) u_product (
      .a       (save_sum),
      .b       (save_carry),
      .carry_in(1'b0),
      .sum     (product)
  );

  reg             s4_valid_reg;
  reg             s4_load_reg;
  reg [ACC_W-1:0] s4_product_reg;
  reg [  A_W-1:0] s4_preload_reg;
  reg [TAG_W-1:0] s4_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      s4_load_reg    <= s3_load_reg;
      s4_product_reg <= product;
      s4_preload_reg <= s3_preload_reg;
      s4_tag_reg     <= s3_tag_reg;
    end
  end

  // ===========================================================================
  // Stage 5: accumulate
  // ===========================================================================
  wire [ACC_W-1:0] preload_ext = {
    {(ACC_W - A_W - PRELOAD_SHIFT) {s4_preload_reg[A_W-1]}},
    s4_preload_reg,
    {PRELOAD_SHIFT{1'b0}}
  };
  wire [ACC_W-1:0] base = s4_load_reg ? preload_ext : acc;
  wire [ACC_W-1:0] acc_next;

  rdn_asrc_add #(
      .WIDTH(ACC_W)
  ) u_accumulate (
      .a       (base),
      .b       (s4_product_reg),
      .carry_in(1'b0),
      .sum     (acc_next)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
      res_tag   <= {TAG_W{1'b0}};
      acc       <= {ACC_W{1'b0}};
    end else begin
      res_valid <= s4_valid_reg;
      if (s4_valid_reg) begin
        res_tag <= s4_tag_reg;
        acc     <= acc_next;
      end
    end
  end

endmodule
