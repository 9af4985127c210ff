// =============================================================================
// rdn_dma_sva.sv : bound checkers of the audio DMA handshakes
// =============================================================================
`include "rdn_dma_regs.vh"

module rdn_dma_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         rb_req,
    input logic         rb_ack,
    input logic [ 31:0] rb_rdata,
    input logic         rb_err,
    input logic [  7:0] m_ep_valid,
    input logic [  7:0] m_ep_ready,
    input logic [  7:0] m_ep_closed,
    input logic [255:0] m_ep_data,
    input logic [  7:0] m_ep_last,
    input logic         dma_req_valid,
    input logic         dma_req_ready,
    input logic         dma_req_write,
    input logic [ 14:0] dma_req_addr,
    input logic [ 63:0] dma_req_wdata,
    input logic [  7:0] dma_req_mask,
    input logic         dma_ar_valid,
    input logic         dma_ar_ready,
    input logic [  1:0] dma_ar_id,
    input logic [ 31:0] dma_ar_addr,
    input logic [  7:0] dma_ar_len,
    input logic         dma_aw_valid,
    input logic         dma_aw_ready,
    input logic [  1:0] dma_aw_id,
    input logic [ 31:0] dma_aw_addr,
    input logic [  7:0] dma_aw_len,
    input logic         dma_w_valid,
    input logic         dma_w_ready,
    input logic [127:0] dma_w_data,
    input logic [ 15:0] dma_w_strb,
    input logic         dma_w_last,
    input logic         job_valid_reg,
    input logic         job_ready,
    input logic [ 15:0] busy_reg,
    input logic [ 15:0] resetting_reg,
    input logic [ 15:0] chan_enable,
    input logic [ 15:0] status_busy_reg,
    input logic [ 15:0] cur_valid_reg,
    input logic [ 15:0] next_valid_reg,
    input logic [ 17:4] cur_addr_reg  [16],
    input logic [ 15:0] need_wb_reg,
    input logic [ 17:4] wb_addr_reg   [16],
    input logic [  2:0] de_state,
    input logic         de_req_valid,
    input logic         de_req_ready,
    input logic [ 14:0] de_req_addr,
    input logic         data_err_event,
    input logic         data_pend_reg,
    input logic         data_fix_event,
    input logic         fix_pend_reg,
    input logic         axi_err_logged,
    input logic         err_valid,
    input logic [  7:0] err_synd
);

  default clocking @(posedge clk); endclocking
  default disable iff (rst_n !== 1'b1);

  // register bus
  a_rb_one_cycle : assert property (rb_ack |=> !rb_ack);
  a_rb_not_combinational : assert property (rb_ack |-> $past(rb_req));
  a_rb_quiet : assert property (!rb_ack |-> (rb_rdata == 32'd0) && !rb_err);

  // stream sinks: valid held and payload stable unless the sink closes, and
  // an offer to a closed sink withdrawn in the next cycle
  genvar ep;
  generate
    for (ep = 0; ep < 8; ep = ep + 1) begin : g_ep
      a_ep_hold : assert property (m_ep_valid[ep] && !m_ep_ready[ep] && !m_ep_closed[ep] |=>
          m_ep_valid[ep] && $stable(m_ep_data[ep*32+:32]) && $stable(m_ep_last[ep]));
      a_ep_withdrawn : assert property (m_ep_valid[ep] && m_ep_closed[ep] |=> !m_ep_valid[ep]);
    end
  endgenerate

  // DMEM port
  a_dmem_hold : assert property (dma_req_valid && !dma_req_ready |=> dma_req_valid &&
      $stable({dma_req_write, dma_req_addr, dma_req_wdata, dma_req_mask}));

  // AXI address and write channels
  a_ar_hold : assert property (dma_ar_valid && !dma_ar_ready |=> dma_ar_valid &&
      $stable({dma_ar_id, dma_ar_addr, dma_ar_len}));
  a_aw_hold : assert property (dma_aw_valid && !dma_aw_ready |=> dma_aw_valid &&
      $stable({dma_aw_id, dma_aw_addr, dma_aw_len}));
  a_w_hold : assert property (dma_w_valid && !dma_w_ready |=> dma_w_valid &&
      $stable({dma_w_data, dma_w_strb, dma_w_last}));
  a_ar_aligned : assert property (dma_ar_valid |-> dma_ar_addr[3:0] == 4'd0);
  a_aw_aligned : assert property (dma_aw_valid |-> dma_aw_addr[3:0] == 4'd0);
  a_ar_4k : assert property (dma_ar_valid |-> dma_ar_addr[11:4] + dma_ar_len[7:0] <= 9'd255);
  a_aw_4k : assert property (dma_aw_valid |-> dma_aw_addr[11:4] + dma_aw_len[7:0] <= 9'd255);

  // scheduler
  a_job_hold : assert property (job_valid_reg && !job_ready |=> job_valid_reg);
  a_reset_quiet : assert property ($fell(resetting_reg[0]) |-> !busy_reg[0] && !cur_valid_reg[0]);

  // a prefetched descriptor takes over only from another descriptor
  logic [15:0][17:4] cur_addr;

  always_comb for (int i = 0; i < 16; i++) cur_addr[i] = cur_addr_reg[i];

  genvar ch;
  generate
    for (ch = 0; ch < 16; ch = ch + 1) begin : g_ch
      a_takeover_not_self : assert property ($fell(next_valid_reg[ch]) && $past(cur_valid_reg[ch]) &&
          cur_valid_reg[ch] |-> cur_addr[ch] != $past(cur_addr[ch]));
    end
  endgenerate

  // the two reads of a fetch address one descriptor
  localparam logic [2:0] DE_READ0 = 3'd1;
  localparam logic [2:0] DE_READ1 = 3'd2;
  logic [17:4] read_addr;

  always_ff @(posedge clk)
    if (de_state == DE_READ0 && de_req_valid && de_req_ready) read_addr <= de_req_addr[14:1];

  a_fetch_one_desc : assert property (de_state == DE_READ1 && de_req_valid && de_req_ready |->
      de_req_addr == {read_addr, 1'b1});

  // Every write-back goes to the address that its descriptor was fetched
  // from. The address of each held descriptor is followed from the fetches
  // that land and from the takeovers, one cycle behind the channel state.
  logic [15:0][17:4] cur_from;
  logic [15:0][17:4] next_from;
  logic [17:4] landed_addr;
  logic [15:0] cur_valid_q;
  logic [15:0] next_valid_q;
  logic [15:0] need_wb_q;
  logic [15:0][17:4] wb_addr;

  always_comb for (int i = 0; i < 16; i++) wb_addr[i] = wb_addr_reg[i];

  always_ff @(posedge clk) begin
    landed_addr  <= read_addr;
    cur_valid_q  <= cur_valid_reg;
    next_valid_q <= next_valid_reg;
    need_wb_q    <= need_wb_reg;
    for (int i = 0; i < 16; i++) begin
      if (cur_valid_reg[i] && !cur_valid_q[i]) cur_from[i] <= landed_addr;
      else if (cur_valid_reg[i] && next_valid_q[i] && !next_valid_reg[i] && need_wb_reg[i] &&
               !need_wb_q[i])
        cur_from[i] <= next_from[i];
      if (next_valid_reg[i] && !next_valid_q[i]) next_from[i] <= landed_addr;
    end
    if (!rst_n) begin
      cur_valid_q  <= '0;
      next_valid_q <= '0;
      need_wb_q    <= '0;
    end
  end

  generate
    for (ch = 0; ch < 16; ch = ch + 1) begin : g_wb
      a_wb_own_addr : assert property ($rose(need_wb_reg[ch]) |-> wb_addr[ch] == cur_from[ch]);
    end
  endgenerate

  // BUSY, once clear on a disabled channel, stays clear until ENABLE is set
  // or the channel is reset
  generate
    for (ch = 0; ch < 16; ch = ch + 1) begin : g_quiet
      a_busy_stays_clear : assert property (!chan_enable[ch] && !resetting_reg[ch] &&
          !status_busy_reg[ch] |=> chan_enable[ch] || resetting_reg[ch] || !status_busy_reg[ch]);
    end
  endgenerate

  // error events: neither queue is ever found full, and every event is
  // logged in its own cycle or waits for the next free one
  a_data_queue_free : assert property (!(data_err_event && data_pend_reg));
  a_fix_queue_free : assert property (!(data_fix_event && fix_pend_reg));
  a_axi_logged : assert property (axi_err_logged |=> err_valid && (err_synd == `RDN_DMA_SYND_AXI));
  a_data_logged : assert property ((data_err_event || data_pend_reg) && !axi_err_logged |=>
      err_valid && (err_synd == `RDN_DMA_SYND_DATA));

endmodule

bind rdn_dma rdn_dma_sva u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .rb_req         (rb_req),
    .rb_ack         (rb_ack),
    .rb_rdata       (rb_rdata),
    .rb_err         (rb_err),
    .m_ep_valid     (m_ep_valid),
    .m_ep_ready     (m_ep_ready),
    .m_ep_closed    (m_ep_closed),
    .m_ep_data      (m_ep_data),
    .m_ep_last      (m_ep_last),
    .dma_req_valid  (dma_req_valid),
    .dma_req_ready  (dma_req_ready),
    .dma_req_write  (dma_req_write),
    .dma_req_addr   (dma_req_addr),
    .dma_req_wdata  (dma_req_wdata),
    .dma_req_mask   (dma_req_mask),
    .dma_ar_valid   (dma_ar_valid),
    .dma_ar_ready   (dma_ar_ready),
    .dma_ar_id      (dma_ar_id),
    .dma_ar_addr    (dma_ar_addr),
    .dma_ar_len     (dma_ar_len),
    .dma_aw_valid   (dma_aw_valid),
    .dma_aw_ready   (dma_aw_ready),
    .dma_aw_id      (dma_aw_id),
    .dma_aw_addr    (dma_aw_addr),
    .dma_aw_len     (dma_aw_len),
    .dma_w_valid    (dma_w_valid),
    .dma_w_ready    (dma_w_ready),
    .dma_w_data     (dma_w_data),
    .dma_w_strb     (dma_w_strb),
    .dma_w_last     (dma_w_last),
    .job_valid_reg  (job_valid_reg),
    .job_ready      (job_ready),
    .busy_reg       (busy_reg),
    .resetting_reg  (resetting_reg),
    .chan_enable    (chan_enable),
    .status_busy_reg(status_busy_reg),
    .cur_valid_reg  (cur_valid_reg),
    .next_valid_reg (next_valid_reg),
    .cur_addr_reg   (cur_addr_reg),
    .need_wb_reg    (need_wb_reg),
    .wb_addr_reg    (wb_addr_reg),
    .de_state       (u_desc.de_state_reg),
    .de_req_valid   (de_req_valid),
    .de_req_ready   (de_req_ready),
    .de_req_addr    (de_req_addr),
    .data_err_event (data_err_event),
    .data_pend_reg  (u_errq.data_pend_reg),
    .data_fix_event (data_fix_event),
    .fix_pend_reg   (u_errq.fix_pend_reg),
    .axi_err_logged (u_errq.axi_err_logged),
    .err_valid      (err_valid),
    .err_synd       (err_synd)
);

// =============================================================================
// Mover endpoint stages
// =============================================================================
module rdn_dma_mover_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] s_ep_ready,
    input logic [7:0] m_ep_valid,
    input logic [7:0] m_ep_ready,
    input logic [7:0] m_ep_last,
    input logic       fill_busy,
    input logic [1:0] fill_src,
    input logic [2:0] fill_ep,
    input logic       drain_go_reg,
    input logic       ep_spare_valid_reg
);

  default clocking @(posedge clk); endclocking
  default disable iff (rst_n !== 1'b1);

  // registered source ready matches the entry being filled
  a_source_ready : assert property (s_ep_ready ==
      ((fill_busy && (fill_src == `RDN_DMA_END_EP)) ? (8'd1 << fill_ep) : 8'd0));

  // one sink at a time, spare behind main, frame ends the drain
  a_sink_single : assert property ($onehot0(m_ep_valid));
  a_spare_behind_main : assert property (ep_spare_valid_reg |-> |m_ep_valid);
  a_frame_ends_drain : assert property (|(m_ep_valid & m_ep_ready & m_ep_last) |=> !drain_go_reg);

endmodule

bind rdn_dma_mover rdn_dma_mover_sva u_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_ep_ready        (s_ep_ready),
    .m_ep_valid        (m_ep_valid),
    .m_ep_ready        (m_ep_ready),
    .m_ep_last         (m_ep_last),
    .fill_busy         (fill_busy),
    .fill_src          (fill_src),
    .fill_ep           (fill_ep),
    .drain_go_reg      (drain_go_reg),
    .ep_spare_valid_reg(u_sink.ep_spare_valid_reg)
);
