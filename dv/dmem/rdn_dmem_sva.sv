// =============================================================================
// rdn_dmem_sva.sv : bound checker of the data memory
// =============================================================================

module rdn_dmem_sva #(
    parameter WORD_W = 15,
    parameter BANKS  = 8,
    parameter ROW_W  = 12
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         1:0] ld_req_valid,
    input logic [2*WORD_W-1:0] ld_req_addr,
    input logic [         1:0] ld_gnt,
    input logic [         1:0] ld_rsp_valid,
    input logic                sb_req_valid,
    input logic                sb_req_ready,
    input logic [  WORD_W-1:0] sb_req_addr,
    input logic [        63:0] sb_req_data,
    input logic [         7:0] sb_req_mask,
    input logic                dma_req_valid,
    input logic                dma_req_ready,
    input logic                dma_req_write,
    input logic [  WORD_W-1:0] dma_req_addr,
    input logic [        63:0] dma_req_wdata,
    input logic [         7:0] dma_req_mask,
    input logic                dma_rsp_valid,
    input logic                rb_req,
    input logic                rb_ack,
    input logic [        31:0] rb_rdata,
    input logic                port_valid,
    input logic                port_gnt,
    input logic                port_apb,
    input logic                port_lock_reg,
    input logic                port_apb_reg,
    input logic [   BANKS-1:0] held,
    input logic [   BANKS-1:0] gnt_load0,
    input logic [   BANKS-1:0] gnt_load1,
    input logic [   BANKS-1:0] gnt_sb,
    input logic [   BANKS-1:0] gnt_port,
    input logic [   BANKS-1:0] gnt_scrub,
    input logic [   BANKS-1:0] scrub_rcw,
    input logic [   BANKS-1:0] scrub_req,
    input logic [         2:0] err_valid,
    input logic [         2:0] err_uncorr,
    input logic [         1:0] ld_reached,
    input logic                sb_reached,
    input logic                init_busy,
    input logic [   ROW_W-1:0] init_row,
    input logic [   BANKS-1:0] gnt_init
);

  // store and scrub bounds under full pressure, from the raise rules
  localparam int SB_BOUND = 16;
  localparam int SCRUB_BOUND = 16;
  localparam int LOAD_BOUND = 16;
  // a row of the initialization walk is raised after seven cycles and then
  // waits at most for one hold and one raised two-cycle port access
  localparam int INIT_ROW_BOUND = 11;

  // ===========================================================================
  // Requester rules
  // ===========================================================================
  a_sb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_req_valid && !sb_req_ready |=> sb_req_valid && $stable(
      sb_req_addr
  ) && $stable(
      sb_req_data
  ) && $stable(
      sb_req_mask
  ));

  a_dma_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_req_valid && !dma_req_ready |=> dma_req_valid && $stable(
      dma_req_write
  ) && $stable(
      dma_req_addr
  ) && $stable(
      dma_req_wdata
  ) && $stable(
      dma_req_mask
  ));

  // ===========================================================================
  // Load port
  // ===========================================================================
  a_ld0_gnt_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ld_gnt[0] |-> ld_req_valid[0]);
  a_ld1_gnt_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ld_gnt[1] |-> ld_req_valid[1]);

  a_ld_one_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_gnt == 2'b11 |-> ld_req_addr[2:0] != ld_req_addr[WORD_W+:3]);

  // a load waits behind raised requests only, which each take two cycles
  a_ld0_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      not ((ld_req_valid[0] && ld_reached[0] && !ld_gnt[0]) [* LOAD_BOUND]));
  a_ld1_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      not ((ld_req_valid[1] && ld_reached[1] && !ld_gnt[1]) [* LOAD_BOUND]));

  a_ld0_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) ld_rsp_valid[0] == $past(ld_gnt[0]));
  a_ld1_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) ld_rsp_valid[1] == $past(ld_gnt[1]));

  // ===========================================================================
  // Banks
  // ===========================================================================
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      a_one_access :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {
            gnt_load0[bank],
            gnt_load1[bank],
            gnt_sb[bank],
            gnt_port[bank],
            gnt_scrub[bank],
            gnt_init[bank]
          }
      ));

      a_held_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          held[bank] |-> !(gnt_load0[bank] || gnt_load1[bank] || gnt_sb[bank] ||
          gnt_port[bank] || gnt_scrub[bank] || gnt_init[bank]));

      a_init_busy :
      assert property (@(posedge clk) disable iff (!rst_n) gnt_init[bank] |-> init_busy);

      a_held_once :
      assert property (@(posedge clk) disable iff (!rst_n) held[bank] |=> !held[bank]);

      a_scrub_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          not ((scrub_req[bank] && !gnt_scrub[bank]) [* SCRUB_BOUND]));

      c_rcw :
      cover property (@(posedge clk) disable iff (!rst_n) gnt_scrub[bank] && scrub_rcw[bank]);
    end
  endgenerate

  // ===========================================================================
  // DMA port
  // ===========================================================================
  // A waiting port request is served by its eighth cycle on every bank.
  a_port_bound :
  assert property (@(posedge clk) disable iff (!rst_n) not ((port_valid && !port_gnt) [* 8]));

  a_port_lock :
  assert property (@(posedge clk) disable iff (!rst_n) port_lock_reg |-> port_apb == port_apb_reg);

  a_sb_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      not ((sb_req_valid && sb_reached && !sb_req_ready) [* SB_BOUND]));

  a_dma_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) dma_rsp_valid == $past(
      dma_req_valid && dma_req_ready && !dma_req_write && !port_apb
  ));

  // ===========================================================================
  // Initialization walk
  // ===========================================================================
  // Nothing reaches a row before the walk has written it in every bank.
  a_init_ld0_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_busy && ld_gnt[0] |-> ld_req_addr[WORD_W-1:3] < init_row);
  a_init_ld1_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_busy && ld_gnt[1] |-> ld_req_addr[2*WORD_W-1:WORD_W+3] < init_row);
  a_init_sb_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_busy && sb_req_ready |-> sb_req_addr[WORD_W-1:3] < init_row);
  a_init_port_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_busy && port_gnt && !port_apb |-> dma_req_addr[WORD_W-1:3] < init_row);
  a_init_window_idle :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> !(port_gnt && port_apb));

  a_init_progress :
  assert property (@(posedge clk) disable iff (!rst_n) not ((init_busy && $stable(
      init_row
  )) [* INIT_ROW_BOUND + 1]));

  c_init_beside_load :
  cover property (@(posedge clk) disable iff (!rst_n) init_busy && (ld_req_valid != 2'b00) &&
      (gnt_init != '0) && (gnt_load0 == '0) && (gnt_load1 == '0));

  // ===========================================================================
  // Register bus and events
  // ===========================================================================
  a_rb_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack |=> !rb_ack);
  a_rb_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack |-> rb_req);
  a_rb_rdata_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !rb_ack |-> rb_rdata == 0);

  a_events_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({err_valid, err_uncorr}));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ld_gnt, ld_rsp_valid, sb_req_ready, dma_req_ready, dma_rsp_valid, rb_ack}
  ));

endmodule

bind rdn_dmem rdn_dmem_sva u_dmem_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .ld_req_valid (ld_req_valid),
    .ld_req_addr  (ld_req_addr),
    .ld_gnt       (ld_gnt),
    .ld_rsp_valid (ld_rsp_valid),
    .sb_req_valid (sb_req_valid),
    .sb_req_ready (sb_req_ready),
    .sb_req_addr  (sb_req_addr),
    .sb_req_data  (sb_req_data),
    .sb_req_mask  (sb_req_mask),
    .dma_req_valid(dma_req_valid),
    .dma_req_ready(dma_req_ready),
    .dma_req_write(dma_req_write),
    .dma_req_addr (dma_req_addr),
    .dma_req_wdata(dma_req_wdata),
    .dma_req_mask (dma_req_mask),
    .dma_rsp_valid(dma_rsp_valid),
    .rb_req       (rb_req),
    .rb_ack       (rb_ack),
    .rb_rdata     (rb_rdata),
    .port_valid   (port_valid),
    .port_gnt     (port_gnt),
    .port_apb     (port_apb),
    .port_lock_reg(port_lock_reg),
    .port_apb_reg (port_apb_reg),
    .held         (held),
    .gnt_load0    (gnt_load0),
    .gnt_load1    (gnt_load1),
    .gnt_sb       (gnt_sb),
    .gnt_port     (gnt_port),
    .gnt_scrub    (gnt_scrub),
    .scrub_rcw    (scrub_rcw),
    .scrub_req    (scrub_req),
    .err_valid    (err_valid),
    .err_uncorr   (err_uncorr),
    .ld_reached   (ld_reached),
    .sb_reached   (sb_reached),
    .init_busy    (init_busy),
    .init_row     (init_row),
    .gnt_init     (gnt_init)
);
