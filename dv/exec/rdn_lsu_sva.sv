// =============================================================================
// rdn_lsu_sva.sv : store-buffer, DMEM and MMIO handshake checkers
// =============================================================================

module rdn_lsu_sva #(
    parameter integer SB_DEPTH = 8,
    parameter integer COUNT_W  = 4
) (
    input wire               clk,
    input wire               rst_n,
    input wire               soft_reset,
    input wire               adv_ex2,
    input wire               adv_ex3,
    input wire               flush_all,
    input wire               wb_commit,
    input wire               wb_stall,
    input wire               stall_ex2,
    input wire               sb_empty,
    input wire [COUNT_W-1:0] sb_count,
    input wire               sb_req_valid,
    input wire               sb_req_ready,
    input wire [       14:0] sb_req_addr,
    input wire [       63:0] sb_req_data,
    input wire [        7:0] sb_req_mask,
    input wire               sb_req_urgent,
    input wire [        1:0] ld_req_valid,
    input wire [        1:0] ld_gnt,
    input wire [        1:0] ld_rsp_valid,
    input wire               mmio_req,
    input wire               mmio_write,
    input wire [       19:0] mmio_addr,
    input wire [       31:0] mmio_wdata,
    input wire [        3:0] mmio_wstrb,
    input wire               mmio_ack
);

  // ===========================================================================
  // Store buffer
  // ===========================================================================
  a_sb_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) sb_count <= SB_DEPTH);

  a_sb_empty_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sb_empty |-> !sb_req_valid);

  a_sb_urgent_full :
  assert property (@(posedge clk) disable iff (!rst_n) (sb_count == SB_DEPTH) |-> sb_req_urgent);

  a_sb_commit_room :
  assert property (@(posedge clk) disable iff (!rst_n) wb_commit |-> !wb_stall);

  a_soft_reset_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n) soft_reset |-> !wb_commit);

  a_drain_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_req_valid && !sb_req_ready |=> sb_req_valid && $stable(
      sb_req_addr
  ) && $stable(
      sb_req_data
  ) && $stable(
      sb_req_mask
  ));

  // ===========================================================================
  // DMEM load ports
  // ===========================================================================
  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_port
      a_gnt_has_req :
      assert property (@(posedge clk) disable iff (!rst_n) ld_gnt[slot] |-> ld_req_valid[slot]);

      a_rsp_after_gnt :
      assert property (@(posedge clk) disable iff (!rst_n) ld_gnt[slot] |=> ld_rsp_valid[slot]);

      a_rsp_only_after_gnt :
      assert property (@(posedge clk) disable iff (!rst_n) ld_rsp_valid[slot] |-> $past(
          ld_gnt[slot]
      ));
    end
  endgenerate

  a_stall_holds_ex2 :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
      stall_ex2 && !flush_all |-> !adv_ex2 && !adv_ex3);

  // ===========================================================================
  // Register space
  // ===========================================================================
  a_mmio_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mmio_req && !mmio_ack |=> mmio_req && $stable(
      mmio_write
  ) && $stable(
      mmio_addr
  ) && $stable(
      mmio_wdata
  ) && $stable(
      mmio_wstrb
  ));

  a_mmio_ack_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) mmio_ack |-> mmio_req);

  a_mmio_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(mmio_req) |-> $past(sb_empty));

endmodule

// =============================================================================
// Slot checker
// =============================================================================
module rdn_lsu_slot_sva (
    input wire clk,
    input wire rst_n,
    input wire adv_ex2,
    input wire adv_ex3,
    input wire flush_all,
    input wire load_hazard,
    input wire ld_req_valid,
    input wire ld_rsp_valid,
    input wire ex2_wait_reg,
    input wire ex2_have_reg,
    input wire ex3_live_reg
);

  a_no_request_while_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_req_valid |-> !ex2_wait_reg && !ex2_have_reg);

  // a load that found a partial overlap waits for the drain without
  // taking the bank from it
  a_hazard_backs_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_hazard && !ex2_wait_reg && !ex2_have_reg && !adv_ex2 && !adv_ex3 && !flush_all
      |=> !ld_req_valid);

  a_ex2_response_due :
  assert property (@(posedge clk) disable iff (!rst_n || flush_all) ex2_wait_reg |-> ld_rsp_valid);

  a_ex3_response_due :
  assert property (@(posedge clk) disable iff (!rst_n || flush_all) ex3_live_reg |-> ld_rsp_valid);

endmodule

bind rdn_lsu rdn_lsu_sva #(
    .SB_DEPTH(SB_DEPTH),
    .COUNT_W (COUNT_W)
) u_lsu_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .soft_reset   (soft_reset),
    .adv_ex2      (adv_ex2),
    .adv_ex3      (adv_ex3),
    .flush_all    (flush_all),
    .wb_commit    (wb_commit),
    .wb_stall     (wb_stall),
    .stall_ex2    (stall_ex2),
    .sb_empty     (sb_empty),
    .sb_count     (sb_count),
    .sb_req_valid (sb_req_valid),
    .sb_req_ready (sb_req_ready),
    .sb_req_addr  (sb_req_addr),
    .sb_req_data  (sb_req_data),
    .sb_req_mask  (sb_req_mask),
    .sb_req_urgent(sb_req_urgent),
    .ld_req_valid (ld_req_valid),
    .ld_gnt       (ld_gnt),
    .ld_rsp_valid (ld_rsp_valid),
    .mmio_req     (mmio_req),
    .mmio_write   (mmio_write),
    .mmio_addr    (mmio_addr),
    .mmio_wdata   (mmio_wdata),
    .mmio_wstrb   (mmio_wstrb),
    .mmio_ack     (mmio_ack)
);

bind rdn_lsu_slot rdn_lsu_slot_sva u_slot_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .adv_ex2     (adv_ex2),
    .adv_ex3     (adv_ex3),
    .flush_all   (flush_all),
    .load_hazard (load_hazard),
    .ld_req_valid(ld_req_valid),
    .ld_rsp_valid(ld_rsp_valid),
    .ex2_wait_reg(ex2_wait_reg),
    .ex2_have_reg(ex2_have_reg),
    .ex3_live_reg(ex3_live_reg)
);
