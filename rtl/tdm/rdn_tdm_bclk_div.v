// =============================================================================
// rdn_tdm_bclk_div.v : master bit clock divider on mclk
// =============================================================================

module rdn_tdm_bclk_div (
    input  wire       mclk,
    input  wire       mclk_rst_n,
    input  wire [7:0] div,
    output wire       bclk
);

  reg [7:0] count_reg;
  reg       bclk_reg;

  // Compare with >= so that a divider changed in mid-count never stalls the
  // clock, because the port reset depends on this clock running.
  always @(posedge mclk) begin
    if (!mclk_rst_n) begin
      count_reg <= 8'd0;
      bclk_reg  <= 1'b0;
    end else if (count_reg >= div) begin
      count_reg <= 8'd0;
      bclk_reg  <= !bclk_reg;
    end else begin
      count_reg <= count_reg + 8'd1;
    end
  end

  assign bclk = bclk_reg;

endmodule
