// =============================================================================
// rdn_secded7_dec.v : SECDED check and correction, words up to 56 bits
// =============================================================================

module rdn_secded7_dec #(
    parameter DATA_W = 32
) (
    input  [DATA_W-1:0] data,
    input  [       6:0] check,
    output [DATA_W-1:0] data_corrected,
    output [       6:0] syndrome,
    output              err_single,
    output              err_double
);

  localparam CHECK_W = 7;

  // same column order as the encoder
  function [CHECK_W-1:0] code_column;
    input integer index;
    integer value;
    integer found;
    integer weight;
    integer ones;
    integer bit_index;
    begin
      code_column = {CHECK_W{1'b0}};
      found        = 0;
      for (weight = 3; weight <= 5; weight = weight + 2) begin
        for (value = 0; value < 128; value = value + 1) begin
          ones = 0;
          for (bit_index = 0; bit_index < CHECK_W; bit_index = bit_index + 1) begin
            ones = ones + ((value >> bit_index) & 1);
          end
          if (ones == weight) begin
            if (found == index) code_column = value[CHECK_W-1:0];
            found = found + 1;
          end
        end
      end
    end
  endfunction

  // Syndrome
  wire [CHECK_W-1:0] check_calc;

  rdn_secded7_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (data),
      .check(check_calc)
  );

  assign syndrome = check_calc ^ check;

  // Data bit flips
  wire [DATA_W-1:0] flip;

  genvar column;
  generate
    for (column = 0; column < DATA_W; column = column + 1) begin : g_flip
      localparam [CHECK_W-1:0] COLUMN = code_column(column);
      assign flip[column] = (syndrome == COLUMN);
    end
  endgenerate

  // A check-bit flip gives a weight-1 syndrome, and leaves the data as read.
  wire check_flip = (syndrome != {CHECK_W{1'b0}}) && ((syndrome & (syndrome - 1'b1)) == {CHECK_W{1'b0}});

  assign err_single     = check_flip || (|flip);
  assign err_double     = (syndrome != {CHECK_W{1'b0}}) && !err_single;
  assign data_corrected = data ^ flip;

endmodule
