// =============================================================================
// rdn_common_bind.sv : clock-mux and pulse-synchronizer checks bound
// =============================================================================

bind rdn_clk_mux rdn_clk_mux_sva u_sva (
    .clk0       (clk0),
    .clk1       (clk1),
    .rst0_n     (rst0_n),
    .rst1_n     (rst1_n),
    .clear      (clear),
    .force_clk0 (force_clk0),
    .enable0_reg(enable0_reg),
    .enable1_reg(enable1_reg)
);

bind rdn_pulse_sync rdn_pulse_sync_sva u_sva (
    .dst_clk  (dst_clk),
    .dst_rst_n(dst_rst_n),
    .dst_pulse(dst_pulse)
);
