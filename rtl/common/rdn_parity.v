// =============================================================================
// rdn_parity.v : even parity over a word
// =============================================================================

module rdn_parity #(
    parameter WIDTH = 32
) (
    input  [WIDTH-1:0] data,
    output             parity
);

  assign parity = ^data;

endmodule
