// =============================================================================
// rdn_secded_enc.v : (72,64) Hsiao SECDED check-bit encoder
// =============================================================================

module rdn_secded_enc (
    input  [63:0] data,
    output [ 7:0] check
);

  localparam DATA_W = 64;
  localparam CHECK_W = 8;

  // ===========================================================================
  // Code matrix
  // ===========================================================================
  // Data bits 0 to 55 take every weight-3 column in ascending order, and bits
  // 56 to 63 the eight rotations of 8'h1F, so each check bit covers 26 data
  // bits.
  function [CHECK_W-1:0] hsiao_column;
    input integer index;
    integer value;
    integer found;
    begin
      hsiao_column = {CHECK_W{1'b0}};
      found        = 0;
      if (index < 56) begin
        for (value = 0; value < 256; value = value + 1) begin
          if ((value[0] + value[1] + value[2] + value[3] +
               value[4] + value[5] + value[6] + value[7]) == 3) begin
            if (found == index) hsiao_column = value[CHECK_W-1:0];
            found = found + 1;
          end
        end
      end else begin
        hsiao_column = (8'h1F << (index - 56)) | (8'h1F >> (64 - index));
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
