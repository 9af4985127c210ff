// =============================================================================
// rdn_tdm_bclk_div.v : master bit clock divider on mclk
// =============================================================================

module rdn_tdm_bclk_div (
    input  wire       mclk,
    input  wire       mclk_rst_n,
    input  wire [7:0] div,
    input  wire       pin_invert,
    output wire       bclk,
    output wire       bclk_pin
);

  reg  [7:0] count_reg;
  reg        bclk_reg;
  reg        pin_reg;
  wire       toggle = (count_reg >= div);
  wire       bclk_next = toggle ? !bclk_reg : bclk_reg;

  // The divider runs on the falling edge of mclk, so every edge of the divided
  // clock falls half an mclk period away from the mclk registers that its
  // domain reads (the reset synchronizer). On the rising edge the two would
  // race in simulation and hold timing would hang on the clock tree.
  //
  // Compare with >= so that a divider changed in mid-count never stalls the
  // clock, because the port reset depends on this clock running. div and
  // pin_invert are static configuration, written only while the port is held
  // in reset.
  always @(negedge mclk) begin
    if (!mclk_rst_n) begin
      count_reg <= 8'd0;
      bclk_reg  <= 1'b0;
      pin_reg   <= 1'b0;
    end else begin
      count_reg <= toggle ? 8'd0 : count_reg + 8'd1;
      bclk_reg  <= bclk_next;
      pin_reg   <= bclk_next ^ pin_invert;
    end
  end

  // the pin copy is a register of its own, so no logic sits on the clock net
  assign bclk     = bclk_reg;
  assign bclk_pin = pin_reg;

endmodule
