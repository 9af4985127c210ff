// =============================================================================
// tb_system.sv : top-level audio tests, one chosen by plusarg
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"
`include "rdn_ctrl_regs.vh"
`include "rdn_tdm_regs.vh"
`include "rdn_dma_regs.vh"
`include "rdn_dmem_regs.vh"
`include "rdn_asrc_regs.vh"
`include "rdn_l2_regs.vh"

module tb_system;

  `include "tb_system_env.svh"

  // ===========================================================================
  // Test chosen at run time
  // ===========================================================================
  // Every test body is elaborated in its own scope, so that one build serves
  // them all. The body of a test that is not chosen never starts, and its
  // monitors stay idle.
  string test_name;

  function automatic bit test_is(input string name);
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    return test_name == name;
  endfunction

  if (1) begin : g_bclk
    bit on = test_is("tb_system_bclk");
    `include "tb_system_bclk.svh"
  end

  if (1) begin : g_cut
    bit on = test_is("tb_system_cut");
    `include "tb_system_cut.svh"
  end

  if (1) begin : g_enable
    bit on = test_is("tb_system_enable");
    `include "tb_system_enable.svh"
  end

  if (1) begin : g_errmeet
    bit on = test_is("tb_system_errmeet");
    `include "tb_system_errmeet.svh"
  end

  if (1) begin : g_faults
    bit on = test_is("tb_system_faults");
    `include "tb_system_faults.svh"
  end

  if (1) begin : g_group
    bit on = test_is("tb_system_group");
    `include "tb_system_group.svh"
  end

  if (1) begin : g_hang
    bit on = test_is("tb_system_hang");
    `include "tb_system_hang.svh"
  end

  if (1) begin : g_parity
    bit on = test_is("tb_system_parity");
    `include "tb_system_parity.svh"
  end

  if (1) begin : g_regs
    bit on = test_is("tb_system_regs");
    `include "tb_system_regs.svh"
  end

  if (1) begin : g_period
    bit on = test_is("tb_system_period");
    `include "tb_system_period.svh"
  end

  if (1) begin : g_ring
    bit on = test_is("tb_system_ring");
    `include "tb_system_ring.svh"
  end

  if (1) begin : g_reset
    bit on = test_is("tb_system_reset");
    `include "tb_system_reset.svh"
  end

  if (1) begin : g_rst
    bit on = test_is("tb_system_rst");
    `include "tb_system_rst.svh"
  end

  if (1) begin : g_rstalone
    bit on = test_is("tb_system_rstalone");
    `include "tb_system_rstalone.svh"
  end

  if (1) begin : g_secded
    bit on = test_is("tb_system_secded");
    `include "tb_system_secded.svh"
  end

  if (1) begin : g_soft
    bit on = test_is("tb_system_soft");
    `include "tb_system_soft.svh"
  end

  initial begin
    #1;
    if (!(g_bclk.on || g_cut.on || g_enable.on || g_errmeet.on || g_faults.on || g_group.on || g_hang.on || g_parity.on || g_period.on || g_regs.on || g_reset.on || g_ring.on || g_rst.on || g_rstalone.on || g_secded.on || g_soft.on)) begin
      fail($sformatf("no test named '%s', expected +test=tb_system_<name>", test_name));
      $finish;
    end
  end

endmodule
