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
  localparam integer A_LO_W = A_W / 2;
  localparam integer A_HI_W = A_W - A_LO_W;
  localparam integer B_LO_W = B_W / 2;
  localparam integer B_HI_W = B_W - B_LO_W;
  localparam integer LL_W = A_LO_W + B_LO_W + 2;
  localparam integer LH_W = A_LO_W + B_HI_W + 1;
  localparam integer HL_W = A_HI_W + B_LO_W + 1;
  localparam integer HH_W = A_HI_W + B_HI_W;
  localparam integer LOW_SUM_W = A_LO_W + B_W + 2;
  localparam integer HIGH_SUM_W = A_HI_W + B_W + 1;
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
  // Stage 2: partial products
  // ===========================================================================
  wire signed [A_LO_W:0] a_lo = {1'b0, s1_a_reg[A_LO_W-1:0]};
  wire signed [A_HI_W-1:0] a_hi = s1_a_reg[A_W-1:A_LO_W];
  wire signed [B_LO_W:0] b_lo = {1'b0, s1_b_reg[B_LO_W-1:0]};
  wire signed [B_HI_W-1:0] b_hi = s1_b_reg[B_W-1:B_LO_W];

  wire signed [LL_W-1:0] pp_ll = a_lo * b_lo;
  wire signed [LH_W-1:0] pp_lh = a_lo * b_hi;
  wire signed [HL_W-1:0] pp_hl = a_hi * b_lo;
  wire signed [HH_W-1:0] pp_hh = a_hi * b_hi;

  reg             s2_valid_reg;
  reg             s2_load_reg;
  reg [ LL_W-1:0] s2_ll_reg;
  reg [ LH_W-1:0] s2_lh_reg;
  reg [ HL_W-1:0] s2_hl_reg;
  reg [ HH_W-1:0] s2_hh_reg;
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
      s2_ll_reg      <= pp_ll;
      s2_lh_reg      <= pp_lh;
      s2_hl_reg      <= pp_hl;
      s2_hh_reg      <= pp_hh;
      s2_preload_reg <= s1_preload_reg;
      s2_tag_reg     <= s1_tag_reg;
    end
  end

  // ===========================================================================
  // Stage 3: low and high sums
  // ===========================================================================
  wire [LOW_SUM_W-1:0] ll_ext = {{(LOW_SUM_W - LL_W) {s2_ll_reg[LL_W-1]}}, s2_ll_reg};
  wire [LOW_SUM_W-1:0] lh_ext = {
    {(LOW_SUM_W - LH_W - B_LO_W) {s2_lh_reg[LH_W-1]}}, s2_lh_reg, {B_LO_W{1'b0}}
  };
  wire [HIGH_SUM_W-1:0] hl_ext = {{(HIGH_SUM_W - HL_W) {s2_hl_reg[HL_W-1]}}, s2_hl_reg};
  wire [HIGH_SUM_W-1:0] hh_ext = {
    {(HIGH_SUM_W - HH_W - B_LO_W) {s2_hh_reg[HH_W-1]}}, s2_hh_reg, {B_LO_W{1'b0}}
  };
  wire [LOW_SUM_W-1:0] low_sum = ll_ext + lh_ext;
  wire [HIGH_SUM_W-1:0] high_sum = hl_ext + hh_ext;

  reg                  s3_valid_reg;
  reg                  s3_load_reg;
  reg [ LOW_SUM_W-1:0] s3_low_reg;
  reg [HIGH_SUM_W-1:0] s3_high_reg;
  reg [       A_W-1:0] s3_preload_reg;
  reg [     TAG_W-1:0] s3_tag_reg;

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
      s3_low_reg     <= low_sum;
      s3_high_reg    <= high_sum;
      s3_preload_reg <= s2_preload_reg;
      s3_tag_reg     <= s2_tag_reg;
    end
  end

  // ===========================================================================
  // Stage 4: accumulate
  // ===========================================================================
  wire [ACC_W-1:0] low_ext = {{(ACC_W - LOW_SUM_W) {s3_low_reg[LOW_SUM_W-1]}}, s3_low_reg};
  wire [ACC_W-1:0] high_ext = {
    {(ACC_W - HIGH_SUM_W - A_LO_W) {s3_high_reg[HIGH_SUM_W-1]}}, s3_high_reg, {A_LO_W{1'b0}}
  };
  wire [ACC_W-1:0] preload_ext = {
    {(ACC_W - A_W - PRELOAD_SHIFT) {s3_preload_reg[A_W-1]}},
    s3_preload_reg,
    {PRELOAD_SHIFT{1'b0}}
  };
  wire [ACC_W-1:0] base = s3_load_reg ? preload_ext : acc;

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
      res_tag   <= {TAG_W{1'b0}};
      acc       <= {ACC_W{1'b0}};
    end else begin
      res_valid <= s3_valid_reg;
      if (s3_valid_reg) begin
        res_tag <= s3_tag_reg;
        acc     <= base + low_ext + high_ext;
      end
    end
  end

endmodule
