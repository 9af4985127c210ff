// =============================================================================
// rdn_cover_dma.sv : cover points of the DMA recoveries and resets
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_dma_regs.vh"

module rdn_cover_dma (
    input logic       clk,
    input logic       rst_n,
    input logic       issue,
    input logic       pick_subst,
    input logic [1:0] pick_kind,
    input logic       pick_slip,
    input logic       axi_stop,
    input logic       reset_request,
    input logic [1:0] reset_kind,
    input logic       reset_busy
);

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // no owned descriptor: RX frame dropped, TX frame of zeros
  c_dma_rx_overrun : cover property (issue && pick_subst && pick_kind == `RDN_DMA_KIND_RX);
  c_dma_tx_underrun : cover property (issue && pick_subst && pick_kind == `RDN_DMA_KIND_TX);

  // first frame to an owned descriptor after a slip
  c_dma_slip_resume : cover property (issue && !pick_subst && pick_slip);

  c_dma_axi_stop : cover property (axi_stop);

  c_reset_dma_rx   : cover property (reset_request && reset_kind == `RDN_DMA_KIND_RX);
  c_reset_dma_tx   : cover property (reset_request && reset_kind == `RDN_DMA_KIND_TX);
  c_reset_dma_copy : cover property (reset_request && reset_kind == `RDN_DMA_KIND_M2M);
  c_reset_dma_busy : cover property (reset_request && reset_busy);

endmodule

bind rdn_dma rdn_cover_dma u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .issue        (issue),
    .pick_subst   (pick_subst),
    .pick_kind    (pick_kind),
    .pick_slip    (desc_slip_reg[sched_pick]),
    .axi_stop     (ret_valid && ret_axi_err && !resetting_reg[ret_chan]),
    .reset_request(reset_request),
    .reset_kind   (ctrl_reg[reg_chan][`RDN_DMA_CTRL_KIND]),
    .reset_busy   (busy_reg[reg_chan])
);

module rdn_cover_dma_mover (
    input logic clk,
    input logic rst_n,
    input logic drain_start,
    input logic drain_par_err,
    input logic dmem_uncorr,
    input logic last_wrong,
    input logic axi_read_err,
    input logic fill_cut,
    input logic sink_closed,
    input logic sink_started
);

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // each cause of a muted frame
  c_dma_mute_parity : cover property (drain_start && drain_par_err);
  c_dma_mute_dmem   : cover property (dmem_uncorr);
  c_dma_mute_last   : cover property (last_wrong);
  c_dma_mute_axi    : cover property (axi_read_err);

  // RX frame cut by its source, TX frame dropped at a closed sink, whole or
  // after its first sample went out
  c_dma_rx_cut             : cover property (fill_cut);
  c_dma_tx_closed_whole    : cover property (sink_closed && !sink_started);
  c_dma_tx_closed_in_frame : cover property (sink_closed && sink_started);

endmodule

bind rdn_dma_mover rdn_cover_dma_mover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .drain_start  (drain_ready && !drain_go_reg),
    .drain_par_err(drain_par_err),
    .dmem_uncorr  (mem_rsp_valid && mem_rsp_err == `RDN_DMEM_ERR_UNCORR),
    .last_wrong   (fill_ep_take && (fill_ep_last != (fill_index_reg == count_reg[fill_entry]))),
    .axi_read_err (dma_r_valid && dma_r_ready && dma_r_resp != `RDN_AXI_RESP_OKAY),
    .fill_cut     (fill_ep_cut),
    .sink_closed  (drain_ep_closed),
    .sink_started (drain_index_reg != 4'd0)
);
