// =============================================================================
// rdn_clk_mux.v : glitch-free clock select with forced clk0 and clear
// =============================================================================

module rdn_clk_mux (
    input  clk0,
    input  clk1,
    input  rst0_n,
    input  rst1_n,
    input  sel,
    /* verilator lint_off SYNCASYNCNET */
    // asynchronous clear of both branches
    input  clear,
    // asynchronous clear of the clk1 branch, synchronous request of clk0
    input  force_clk0,
    /* verilator lint_on SYNCASYNCNET */
    output clk_out
);

  reg  enable0_meta_reg;
  reg  enable0_sync_reg;
  reg  enable0_reg;
  reg  enable1_seen_meta_reg;
  reg  enable1_seen_reg;
  reg  enable1_meta_reg;
  reg  enable1_sync_reg;
  reg  enable1_reg;
  reg  enable0_seen_meta_reg;
  reg  enable0_seen_reg;
  wire want0;
  wire want1;
  wire clear1;

  // ===========================================================================
  // clk0 branch
  // ===========================================================================
  // Each branch starts out assuming the other one is still enabled, so after
  // any reset or clear a branch opens only once the other is seen closed.
  // clear acts without a clock, because either clock may be stopped.

  assign want0 = force_clk0 || (!sel && !enable1_seen_reg);

  always @(posedge clk0 or posedge clear) begin
    if (clear) begin
      enable1_seen_meta_reg <= 1'b1;
      enable1_seen_reg      <= 1'b1;
      enable0_meta_reg      <= 1'b0;
      enable0_sync_reg      <= 1'b0;
    end else if (!rst0_n) begin
      enable1_seen_meta_reg <= 1'b1;
      enable1_seen_reg      <= 1'b1;
      enable0_meta_reg      <= 1'b0;
      enable0_sync_reg      <= 1'b0;
    end else begin
      enable1_seen_meta_reg <= enable1_reg;
      enable1_seen_reg      <= enable1_seen_meta_reg;
      enable0_meta_reg      <= want0;
      enable0_sync_reg      <= enable0_meta_reg;
    end
  end

  // The enable changes only while clk0 is low.
  always @(negedge clk0 or posedge clear) begin
    if (clear) enable0_reg <= 1'b0;
    else if (!rst0_n) enable0_reg <= 1'b0;
    else enable0_reg <= enable0_sync_reg;
  end

  // ===========================================================================
  // clk1 branch
  // ===========================================================================
  // force_clk0 clears this branch as well, so that clk0 can open at once
  // while clk1 is stopped. It also presets the copy of the clk0 enable, so
  // that clk1 restarts only after seeing clk0 released through the normal
  // handshake.

  assign want1  = sel && !enable0_seen_reg;
  assign clear1 = clear || force_clk0;

  always @(posedge clk1 or posedge clear1) begin
    if (clear1) begin
      enable0_seen_meta_reg <= 1'b1;
      enable0_seen_reg      <= 1'b1;
      enable1_meta_reg      <= 1'b0;
      enable1_sync_reg      <= 1'b0;
    end else if (!rst1_n) begin
      enable0_seen_meta_reg <= 1'b1;
      enable0_seen_reg      <= 1'b1;
      enable1_meta_reg      <= 1'b0;
      enable1_sync_reg      <= 1'b0;
    end else begin
      enable0_seen_meta_reg <= enable0_reg;
      enable0_seen_reg      <= enable0_seen_meta_reg;
      enable1_meta_reg      <= want1;
      enable1_sync_reg      <= enable1_meta_reg;
    end
  end

  always @(negedge clk1 or posedge clear1) begin
    if (clear1) enable1_reg <= 1'b0;
    else if (!rst1_n) enable1_reg <= 1'b0;
    else enable1_reg <= enable1_sync_reg;
  end

  // ===========================================================================
  // Output
  // ===========================================================================
  assign clk_out = (clk0 && enable0_reg) || (clk1 && enable1_reg);

endmodule
