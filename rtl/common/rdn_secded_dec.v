// =============================================================================
// rdn_secded_dec.v : (72,64) Hsiao SECDED decoder and corrector
// =============================================================================

`include "rdn_defs.vh"

module rdn_secded_dec (
    input  [63:0] data,
    input  [ 7:0] check,
    output [63:0] data_corrected,
    output [ 7:0] syndrome,
    output        err_single,
    output        err_double,
    output        err_poison
);

  localparam DATA_W = 64;
  localparam CHECK_W = 8;

  // Same column order as rdn_secded_enc.
  function [CHECK_W-1:0] syndrome_column;
    input integer index;
    integer value;
    integer found;
    begin
      syndrome_column = {CHECK_W{1'b0}};
      found           = 0;
      if (index < 56) begin
        for (value = 0; value < 256; value = value + 1) begin
          if ((value[0] + value[1] + value[2] + value[3] +
               value[4] + value[5] + value[6] + value[7]) == 3) begin
            if (found == index) syndrome_column = value[CHECK_W-1:0];
            found = found + 1;
          end
        end
      end else begin
        syndrome_column = (8'h1F << (index - 56)) | (8'h1F >> (64 - index));
      end
    end
  endfunction

  wire [CHECK_W-1:0] check_expected;
  wire [ DATA_W-1:0] flip;
  wire               check_bit_error;

  // ===========================================================================
  // Syndrome
  // ===========================================================================
  rdn_secded_enc u_enc (
      .data (data),
      .check(check_expected)
  );

  assign syndrome = check_expected ^ check;

  // ===========================================================================
  // Correction
  // ===========================================================================
  genvar column;
  generate
    for (column = 0; column < DATA_W; column = column + 1) begin : g_flip
      localparam [CHECK_W-1:0] COLUMN_BITS = syndrome_column(column);
      assign flip[column] = (syndrome == COLUMN_BITS);
    end
  endgenerate

  assign check_bit_error = (syndrome != {CHECK_W{1'b0}}) &&
      ((syndrome & (syndrome - 1'b1)) == {CHECK_W{1'b0}});

  assign data_corrected = data ^ flip;
  assign err_single = (|flip) || check_bit_error;
  assign err_double = (syndrome != {CHECK_W{1'b0}}) && !err_single;
  assign err_poison = (syndrome == `RDN_POISON_MASK);

endmodule
