// =============================================================================
// rdn_axi_slice.v : two-entry register slice for one channel
// =============================================================================

module rdn_axi_slice #(
    parameter WIDTH = 32
) (
    input              clk,
    input              rst_n,
    input              s_valid,
    output             s_ready,
    input  [WIDTH-1:0] s_data,
    output             m_valid,
    input              m_ready,
    output [WIDTH-1:0] m_data
);

  reg              main_valid_reg;
  reg  [WIDTH-1:0] main_data_reg;
  reg              skid_valid_reg;
  reg  [WIDTH-1:0] skid_data_reg;
  reg              ready_reg;

  wire             take;
  wire             give;

  assign take = s_valid && ready_reg;
  assign give = main_valid_reg && m_ready;

  // ===========================================================================
  // Control
  // ===========================================================================
  // ready_reg resets low, so nothing is accepted while rst_n is asserted.
  always @(posedge clk) begin
    if (!rst_n) begin
      main_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      ready_reg      <= 1'b0;
    end else begin
      if (give || !main_valid_reg) begin
        main_valid_reg <= skid_valid_reg || take;
        skid_valid_reg <= 1'b0;
      end else if (take) begin
        skid_valid_reg <= 1'b1;
      end
      ready_reg <= !(main_valid_reg && !give && (skid_valid_reg || take));
    end
  end

  // ===========================================================================
  // Payload
  // ===========================================================================
  always @(posedge clk) begin
    if (give || !main_valid_reg) begin
      if (skid_valid_reg) main_data_reg <= skid_data_reg;
      else if (take) main_data_reg <= s_data;
    end
    if (take && main_valid_reg && !give) skid_data_reg <= s_data;
  end

  assign s_ready = ready_reg;
  assign m_valid = main_valid_reg;
  assign m_data  = main_data_reg;

endmodule
