// =============================================================================
// rdn_clk_gate.v : clock gate wrapper
// =============================================================================

module rdn_clk_gate (
    input  clk,
    input  en,
    input  test_en,
    output gclk
);

  rdn_clk_gate_cell u_cell (
      .clk    (clk),
      .en     (en),
      .test_en(test_en),
      .gclk   (gclk)
  );

endmodule
