// =============================================================================
// rdn_secded7_enc.v : SECDED check bits for words up to 56 bits
// =============================================================================

module rdn_secded7_enc #(
    parameter DATA_W = 32
) (
    input  [DATA_W-1:0] data,
    output [       6:0] check
);

  localparam CHECK_W = 7;

  // ===========================================================================
  // Code matrix
  // ===========================================================================
  // Data bits take the 35 weight-3 columns of seven bits in ascending order,
  // then the 21 weight-5 columns, so DATA_W is at most 56.
  function [CHECK_W-1:0] hsiao_column;
    input integer index;
    integer value;
    integer found;
    integer weight;
    integer ones;
    integer bit_index;
    begin
      hsiao_column = {CHECK_W{1'b0}};
      found        = 0;
      for (weight = 3; weight <= 5; weight = weight + 2) begin
        for (value = 0; value < 128; value = value + 1) begin
          ones = 0;
          for (bit_index = 0; bit_index < CHECK_W; bit_index = bit_index + 1) begin
            ones = ones + ((value >> bit_index) & 1);
          end
          if (ones == weight) begin
            if (found == index) hsiao_column = value[CHECK_W-1:0];
            found = found + 1;
          end
        end
      end
    end
  endfunction

  function [CHECK_W*DATA_W-1:0] row_masks;
    input integer unused;
    integer row;
    integer column;
    reg [CHECK_W-1:0] bits;
    begin
      row_masks = {CHECK_W * DATA_W{1'b0}};
      for (column = 0; column < DATA_W; column = column + 1) begin
        bits = hsiao_column(column);
        for (row = 0; row < CHECK_W; row = row + 1) begin
          row_masks[row*DATA_W+column] = bits[row];
        end
      end
    end
  endfunction

  localparam [CHECK_W*DATA_W-1:0] ROW_MASKS = row_masks(0);

  genvar row;
  generate
    for (row = 0; row < CHECK_W; row = row + 1) begin : g_check
      assign check[row] = ^(data & ROW_MASKS[row*DATA_W+:DATA_W]);
    end
  endgenerate

endmodule
