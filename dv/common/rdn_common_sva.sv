// =============================================================================
// rdn_common_sva.sv : clock-mux and pulse-synchronizer checks
// =============================================================================

module rdn_clk_mux_sva (
    input clk0,
    input clk1,
    input rst0_n,
    input rst1_n,
    input clear,
    input force_clk0,
    input enable0_reg,
    input enable1_reg
);

  // Both branches are checked from the first rising edge of the clear, which
  // gives them a defined state whatever they powered up as. Before it, and in
  // a mux whose clear stays low, they are checked while both synchronized
  // resets are known high, because those are unknown for their first two
  // cycles. A clear that powered up high has not yet reached the branches in
  // simulation, so nothing is checked until its first rising edge.
  logic cleared = 1'b0;

  always @(posedge clear) cleared <= 1'b1;

  wire both_out_of_reset = (rst0_n === 1'b1) && (rst1_n === 1'b1);
  wire checked = cleared || ((clear !== 1'b1) && both_out_of_reset);

  // the two branches are never open together
  a_one_branch_clk0 :
  assert property (@(posedge clk0) disable iff (!checked) !(enable0_reg && enable1_reg));

  a_one_branch_clk1 :
  assert property (@(posedge clk1) disable iff (!checked) !(enable0_reg && enable1_reg));

  // the forced select closes the clk1 branch at once
  a_force_closes_clk1 :
  assert property (@(posedge clk0) force_clk0 |-> !enable1_reg);

  // the clear closes both branches at once
  a_clear_closes_clk0 :
  assert property (@(posedge clk0) disable iff (!cleared) clear |-> !enable0_reg && !enable1_reg);

  a_clear_closes_clk1 :
  assert property (@(posedge clk1) disable iff (!cleared) clear |-> !enable0_reg && !enable1_reg);

endmodule

module rdn_pulse_sync_sva (
    input dst_clk,
    input dst_rst_n,
    input dst_pulse
);

  a_single_cycle_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_pulse |=> !dst_pulse);

endmodule
