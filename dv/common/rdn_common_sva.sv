// =============================================================================
// rdn_common_sva.sv : clock-mux and pulse-synchronizer checks
// =============================================================================

module rdn_clk_mux_sva (
    input clk0,
    input clk1,
    input rst0_n,
    input rst1_n,
    input force_clk0,
    input enable0_reg,
    input enable1_reg
);

  // Checks wait until both resets are known high, because the synchronized
  // resets are unknown for their first two cycles.
  wire both_out_of_reset = (rst0_n === 1'b1) && (rst1_n === 1'b1);

  // the two branches are never open together
  a_one_branch_clk0 :
  assert property (@(posedge clk0) disable iff (!both_out_of_reset) !(enable0_reg && enable1_reg));

  a_one_branch_clk1 :
  assert property (@(posedge clk1) disable iff (!both_out_of_reset) !(enable0_reg && enable1_reg));

  // the forced select closes the clk1 branch at once
  a_force_closes_clk1 :
  assert property (@(posedge clk0) force_clk0 |-> !enable1_reg);

endmodule

module rdn_pulse_sync_sva (
    input dst_clk,
    input dst_rst_n,
    input dst_pulse
);

  a_single_cycle_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_pulse |=> !dst_pulse);

endmodule
