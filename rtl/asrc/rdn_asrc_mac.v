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
  // A is cut into three digits and B into two, so every partial product is
  // at most 15 by 15 bits; the sums run through prefix adders.
  localparam integer DIGIT_W = 14;
  localparam integer A_TOP_W = A_W - 2 * DIGIT_W + 1;
  localparam integer B_TOP_W = B_W - DIGIT_W;
  localparam integer PP_W = 2 * DIGIT_W + 2;
  localparam integer ROW_W = PP_W + DIGIT_W;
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
  // Stage 2: six partial products
  // ===========================================================================
  wire signed [DIGIT_W:0] a0 = {1'b0, s1_a_reg[DIGIT_W-1:0]};
  wire signed [DIGIT_W:0] a1 = {1'b0, s1_a_reg[2*DIGIT_W-1:DIGIT_W]};
  wire signed [A_TOP_W-1:0] a2 = {s1_a_reg[A_W-1], s1_a_reg[A_W-1:2*DIGIT_W]};
  wire signed [DIGIT_W:0] b0 = {1'b0, s1_b_reg[DIGIT_W-1:0]};
  wire signed [B_TOP_W-1:0] b1 = s1_b_reg[B_W-1:DIGIT_W];

  wire signed [PP_W-1:0] pp00 = a0 * b0;
  wire signed [PP_W-1:0] pp01 = a0 * b1;
  wire signed [PP_W-1:0] pp10 = a1 * b0;
  wire signed [PP_W-1:0] pp11 = a1 * b1;
  wire signed [PP_W-1:0] pp20 = a2 * b0;
  wire signed [PP_W-1:0] pp21 = a2 * b1;

  reg             s2_valid_reg;
  reg             s2_load_reg;
  reg [ PP_W-1:0] s2_pp_reg     [0:5];
  reg [  A_W-1:0] s2_preload_reg;
  reg [TAG_W-1:0] s2_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_load_reg    <= s1_load_reg;
      s2_pp_reg[0]   <= pp00;
      s2_pp_reg[1]   <= pp01;
      s2_pp_reg[2]   <= pp10;
      s2_pp_reg[3]   <= pp11;
      s2_pp_reg[4]   <= pp20;
      s2_pp_reg[5]   <= pp21;
      s2_preload_reg <= s1_preload_reg;
      s2_tag_reg     <= s1_tag_reg;
    end
  end

  // ===========================================================================
  // Stage 3: one row per digit of A
  // ===========================================================================
  wire [ROW_W-1:0] row[0:2];

  genvar digit;
  generate
    for (digit = 0; digit < 3; digit = digit + 1) begin : g_row
      wire [ROW_W-1:0] low_part = {
        {DIGIT_W{s2_pp_reg[2*digit][PP_W-1]}}, s2_pp_reg[2*digit]
      };
      wire [ROW_W-1:0] high_part = {s2_pp_reg[2*digit+1], {DIGIT_W{1'b0}}};

      rdn_asrc_add #(
          .WIDTH(ROW_W)
      ) u_add (
          .a       (low_part),
          .b       (high_part),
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
    {(ACC_W - ROW_W - DIGIT_W) {s3_row_reg[1][ROW_W-1]}}, s3_row_reg[1], {DIGIT_W{1'b0}}
  };
  wire [ACC_W-1:0] row2_ext = {
    {(ACC_W - ROW_W - 2 * DIGIT_W) {s3_row_reg[2][ROW_W-1]}},
    s3_row_reg[2],
    {(2 * DIGIT_W) {1'b0}}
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
