// =============================================================================
// rdn_ctrl_sva.sv : APB, MMIO and register-bus handshake checks
// =============================================================================

module rdn_ctrl_sva #(
    parameter [15:0] WIN_PRESENT = 16'h03FF
) (
    input         clk,
    input         rst_n,
    input [ 19:0] s_apb_paddr,
    input         s_apb_psel,
    input         s_apb_penable,
    input         s_apb_pwrite,
    input [ 31:0] s_apb_pwdata,
    input [  3:0] s_apb_pstrb,
    input [ 31:0] s_apb_prdata,
    input         s_apb_pready,
    input         s_apb_pslverr,
    input         mmio_req,
    input         mmio_write,
    input [ 19:0] mmio_addr,
    input [ 31:0] mmio_wdata,
    input [  3:0] mmio_wstrb,
    input         mmio_ack,
    input [ 31:0] mmio_rdata,
    input         mmio_err,
    input         rb_req,
    input         rb_write,
    input [ 19:0] rb_addr,
    input [ 31:0] rb_wdata,
    input [  3:0] rb_wstrb,
    input [ 15:0] rb_unit_ack,
    input [511:0] rb_unit_rdata,
    input         core_run,
    input         core_soft_reset
);

  `include "rdn_ctrl_regs.vh"

  localparam LOCAL_SLOTS = 16'h0003;
  localparam TIMEOUT_LAST = `RDN_RB_TIMEOUT_CYCLES - 1;

  wire [3:0] rb_window = (rb_addr[19:16] == 4'h0) ? rb_addr[15:12] : 4'h3;
  wire [15:0] acks = rb_unit_ack & ~LOCAL_SLOTS;
  wire rb_ack = rb_req && rb_unit_ack[rb_window];

  // ===========================================================================
  // APB
  // ===========================================================================
  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  a_apb_held_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && !s_apb_pready |=>
      s_apb_psel && s_apb_penable && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ));

  a_apb_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pready |-> s_apb_psel && s_apb_penable);

  a_apb_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready);

  a_apb_rdata_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !s_apb_pready |-> s_apb_prdata == 32'd0);

  // ===========================================================================
  // Core MMIO
  // ===========================================================================
  a_mmio_held :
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

  a_mmio_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) mmio_ack |-> mmio_req);

  a_mmio_error_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) mmio_err |-> mmio_ack);

  a_mmio_rdata_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !mmio_ack |-> mmio_rdata == 32'd0);

  a_one_reply :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_apb_pready && mmio_ack));

  // ===========================================================================
  // Register bus
  // ===========================================================================
  // cycles the current request has waited
  integer rb_wait;
  always @(posedge clk) begin
    if (!rst_n || !rb_req || rb_ack) rb_wait <= 0;
    else rb_wait <= rb_wait + 1;
  end

  a_rb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_req && !rb_ack && (rb_wait != TIMEOUT_LAST) |=> rb_req && $stable(
      rb_write
  ) && $stable(
      rb_addr
  ) && $stable(
      rb_wdata
  ) && $stable(
      rb_wstrb
  ));

  a_rb_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_req && !rb_ack && (rb_wait == TIMEOUT_LAST) |=> !rb_req);

  a_rb_drop_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack |=> !rb_req);

  a_rb_unit_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_req |-> WIN_PRESENT[rb_window] && !LOCAL_SLOTS[rb_window]);

  a_rb_ack_not_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rb_req) |-> acks == 16'd0);

  a_rb_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) acks != 16'd0 |-> rb_req);

  a_rb_one_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(acks));

  a_rb_ack_addressed :
  assert property (@(posedge clk) disable iff (!rst_n)
      acks != 16'd0 |-> acks == (16'd1 << rb_window));

  genvar slot;
  generate
    for (slot = 2; slot < 16; slot = slot + 1) begin : g_slot
      a_rb_rdata_quiet :
      assert property (@(posedge clk) disable iff (!rst_n)
          !rb_unit_ack[slot] |-> rb_unit_rdata[slot*32+:32] == 32'd0);
    end
  endgenerate

  // ===========================================================================
  // Reset and core control
  // ===========================================================================
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_apb_pready && !mmio_ack && !rb_req);

  a_stopped_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) core_soft_reset |-> !core_run);

endmodule

bind rdn_ctrl rdn_ctrl_sva #(
    .WIN_PRESENT(WIN_PRESENT)
) u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_apb_paddr    (s_apb_paddr),
    .s_apb_psel     (s_apb_psel),
    .s_apb_penable  (s_apb_penable),
    .s_apb_pwrite   (s_apb_pwrite),
    .s_apb_pwdata   (s_apb_pwdata),
    .s_apb_pstrb    (s_apb_pstrb),
    .s_apb_prdata   (s_apb_prdata),
    .s_apb_pready   (s_apb_pready),
    .s_apb_pslverr  (s_apb_pslverr),
    .mmio_req       (mmio_req),
    .mmio_write     (mmio_write),
    .mmio_addr      (mmio_addr),
    .mmio_wdata     (mmio_wdata),
    .mmio_wstrb     (mmio_wstrb),
    .mmio_ack       (mmio_ack),
    .mmio_rdata     (mmio_rdata),
    .mmio_err       (mmio_err),
    .rb_req         (rb_req),
    .rb_write       (rb_write),
    .rb_addr        (rb_addr),
    .rb_wdata       (rb_wdata),
    .rb_wstrb       (rb_wstrb),
    .rb_unit_ack    (rb_unit_ack),
    .rb_unit_rdata  (rb_unit_rdata),
    .core_run       (core_run),
    .core_soft_reset(core_soft_reset)
);
