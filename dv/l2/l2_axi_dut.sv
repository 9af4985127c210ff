// =============================================================================
// l2_axi_dut.sv : L2 and AXI master as one unit under test
// =============================================================================

module l2_axi_dut (
    input          clk,
    input          rst_n,
    input          l1_req_valid,
    output         l1_req_ready,
    input  [ 25:0] l1_req_addr,
    input  [  1:0] l1_req_kind,
    output         l1_rsp_valid,
    output         l1_rsp_beat,
    output [255:0] l1_rsp_data,
    output [  1:0] l1_rsp_status,
    output         l1_cmd_valid,
    input          l1_cmd_ready,
    output [  2:0] l1_cmd_op,
    output         l1_cmd_force,
    output [ 25:0] l1_cmd_addr,
    input          l1_cmd_done,
    input          rb_req,
    input          rb_write,
    input  [ 19:0] rb_addr,
    input  [ 31:0] rb_wdata,
    input  [  3:0] rb_wstrb,
    output         rb_ack,
    output [ 31:0] rb_rdata,
    output         rb_err,
    output         err_data_valid,
    output         err_data_uncorr,
    output [  7:0] err_data_synd,
    output [ 31:0] err_data_addr,
    output         err_tag_valid,
    output         err_tag_uncorr,
    output [  7:0] err_tag_synd,
    output [ 31:0] err_tag_addr,
    output         err_bus_valid,
    output         err_bus_uncorr,
    output [  7:0] err_bus_synd,
    output [ 31:0] err_bus_addr,
    output         err_lock_valid,
    output         err_lock_uncorr,
    output [  7:0] err_lock_synd,
    output [ 31:0] err_lock_addr,
    input          dma_ar_valid,
    output         dma_ar_ready,
    input  [  1:0] dma_ar_id,
    input  [ 31:0] dma_ar_addr,
    input  [  7:0] dma_ar_len,
    output         dma_r_valid,
    input          dma_r_ready,
    output [  1:0] dma_r_id,
    output [127:0] dma_r_data,
    output [  1:0] dma_r_resp,
    output         dma_r_last,
    input          dma_aw_valid,
    output         dma_aw_ready,
    input  [  1:0] dma_aw_id,
    input  [ 31:0] dma_aw_addr,
    input  [  7:0] dma_aw_len,
    input          dma_w_valid,
    output         dma_w_ready,
    input  [127:0] dma_w_data,
    input  [ 15:0] dma_w_strb,
    input          dma_w_last,
    output         dma_b_valid,
    input          dma_b_ready,
    output [  1:0] dma_b_id,
    output [  1:0] dma_b_resp,
    output [  3:0] m_axi_awid,
    output [ 31:0] m_axi_awaddr,
    output [  7:0] m_axi_awlen,
    output [  2:0] m_axi_awsize,
    output [  1:0] m_axi_awburst,
    output         m_axi_awlock,
    output [  3:0] m_axi_awcache,
    output [  2:0] m_axi_awprot,
    output         m_axi_awvalid,
    input          m_axi_awready,
    output [127:0] m_axi_wdata,
    output [ 15:0] m_axi_wstrb,
    output         m_axi_wlast,
    output         m_axi_wvalid,
    input          m_axi_wready,
    input  [  3:0] m_axi_bid,
    input  [  1:0] m_axi_bresp,
    input          m_axi_bvalid,
    output         m_axi_bready,
    output [  3:0] m_axi_arid,
    output [ 31:0] m_axi_araddr,
    output [  7:0] m_axi_arlen,
    output [  2:0] m_axi_arsize,
    output [  1:0] m_axi_arburst,
    output         m_axi_arlock,
    output [  3:0] m_axi_arcache,
    output [  2:0] m_axi_arprot,
    output         m_axi_arvalid,
    input          m_axi_arready,
    input  [  3:0] m_axi_rid,
    input  [127:0] m_axi_rdata,
    input  [  1:0] m_axi_rresp,
    input          m_axi_rlast,
    input          m_axi_rvalid,
    output         m_axi_rready
);

  wire         l2_ar_valid;
  wire         l2_ar_ready;
  wire [  1:0] l2_ar_id;
  wire [ 31:0] l2_ar_addr;
  wire         l2_r_valid;
  wire         l2_r_ready;
  wire [  1:0] l2_r_id;
  wire [127:0] l2_r_data;
  wire [  1:0] l2_r_resp;
  wire         l2_r_last;

  rdn_l2 u_l2 (.*);

  rdn_axi_master u_axi (.*);

endmodule
