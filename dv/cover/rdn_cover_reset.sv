// =============================================================================
// rdn_cover_reset.sv : cover points of the resets and machine checks
// =============================================================================
`include "rdn_defs.vh"

// A reset counts only after the logic has run out of its first reset.
module rdn_cover_top_reset (
    input logic clk,
    input logic mclk,
    input logic core_rst_n,
    input logic mclk_rst_n
);

  logic core_ran;
  logic mclk_ran;

  always @(posedge clk) if (core_rst_n === 1'b1) core_ran <= 1'b1;
  always @(posedge mclk) if (mclk_rst_n === 1'b1) mclk_ran <= 1'b1;

  c_reset_rst_n      : cover property (@(posedge clk) core_ran === 1'b1 && core_rst_n === 1'b0);
  c_reset_mclk_rst_n : cover property (@(posedge mclk) mclk_ran === 1'b1 && mclk_rst_n === 1'b0);

endmodule

bind rdn_dsp_top rdn_cover_top_reset u_cover_reset (
    .clk       (clk),
    .mclk      (mclk),
    .core_rst_n(core_rst_n),
    .mclk_rst_n(mclk_sync_rst_n)
);

module rdn_cover_core_reset (
    input logic clk,
    input logic rst_n,
    input logic soft_reset,
    input logic wdt_second_expire
);

  c_reset_core_soft : cover property (@(posedge clk) disable iff (!rst_n) $rose(soft_reset));
  c_reset_watchdog  : cover property (@(posedge clk) disable iff (!rst_n) wdt_second_expire);

endmodule

bind rdn_ctrl_core rdn_cover_core_reset u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .soft_reset       (soft_reset_reg),
    .wdt_second_expire(wdt_second_expire)
);

module rdn_cover_machine_check (
    input logic       clk,
    input logic       rst_n,
    input logic       trace_valid,
    input logic       trace_exc,
    input logic [4:0] trace_cause
);

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  c_mc_fetch_bus : cover property (trace_valid && trace_exc && trace_cause == `RDN_CAUSE_FETCH_BUS);
  c_mc_fetch     : cover property (trace_valid && trace_exc && trace_cause == `RDN_CAUSE_FETCH_MC);
  c_mc_data      : cover property (trace_valid && trace_exc && trace_cause == `RDN_CAUSE_DATA_MC);

endmodule

bind rdn_core rdn_cover_machine_check u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .trace_valid(trace_valid),
    .trace_exc  (trace_exc),
    .trace_cause(trace_cause)
);
