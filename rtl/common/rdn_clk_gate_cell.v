// =============================================================================
// rdn_clk_gate_cell.v : latch-based clock gate cell
// =============================================================================

// Synthesis keeps this module as a black box and maps it to the kit's
// integrated clock-gating cell.
module rdn_clk_gate_cell (
    input  clk,
    input  en,
    input  test_en,
    output gclk
);

  reg enable_latch;

  /* verilator lint_off LATCH */
  // transparent while clk is low
  always @(*) begin
    if (!clk) enable_latch = en || test_en;
  end
  /* verilator lint_on LATCH */

  assign gclk = clk && enable_latch;

endmodule
