// =============================================================================
// rdn_pulse_sync.v : single-cycle pulse crossing by toggle
// =============================================================================

module rdn_pulse_sync (
    input  src_clk,
    input  src_rst_n,
    input  src_pulse,
    input  dst_clk,
    input  dst_rst_n,
    output dst_pulse
);

  reg  toggle_reg;
  reg  seen_reg;
  wire toggle_sync;

  // source toggle
  always @(posedge src_clk) begin
    if (!src_rst_n) toggle_reg <= 1'b0;
    else if (src_pulse) toggle_reg <= !toggle_reg;
  end

  rdn_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (toggle_reg),
      .q    (toggle_sync)
  );

  // destination edge
  always @(posedge dst_clk) begin
    if (!dst_rst_n) seen_reg <= 1'b0;
    else seen_reg <= toggle_sync;
  end

  assign dst_pulse = toggle_sync ^ seen_reg;

endmodule
