// =============================================================================
// rdn_asrc_add.v : converter parallel-prefix adder
// =============================================================================

module rdn_asrc_add #(
    parameter integer WIDTH = 48
) (
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    input  wire             carry_in,
    output wire [WIDTH-1:0] sum
);

  // Kogge-Stone carries over WIDTH + 1 positions, the carry in taking the
  // lowest, because a ripple adder of this width does not fit one cycle
  localparam integer SPAN = WIDTH + 1;
  localparam integer LEVELS = $clog2(SPAN);

  wire [SPAN-1:0] generate_level[0:LEVELS];
  wire [SPAN-1:0] propagate_level[0:LEVELS];

  assign generate_level[0]  = {a & b, carry_in};
  assign propagate_level[0] = {a ^ b, 1'b0};

  genvar level;
  genvar position;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer DISTANCE = 1 << level;
      for (position = 0; position < SPAN; position = position + 1) begin : g_position
        if (position >= DISTANCE) begin : g_merge
          assign generate_level[level+1][position] = generate_level[level][position] |
              (propagate_level[level][position] & generate_level[level][position-DISTANCE]);
          assign propagate_level[level+1][position] = propagate_level[level][position] &
              propagate_level[level][position-DISTANCE];
        end else begin : g_pass
          assign generate_level[level+1][position]  = generate_level[level][position];
          assign propagate_level[level+1][position] = propagate_level[level][position];
        end
      end
    end
  endgenerate

  // carry into bit i is the group generate of positions 0 to i
  assign sum = propagate_level[0][SPAN-1:1] ^ generate_level[LEVELS][SPAN-2:0];

endmodule
