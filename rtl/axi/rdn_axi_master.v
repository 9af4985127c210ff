// =============================================================================
// rdn_axi_master.v : AXI4 master shared by the L2 and DMA
// =============================================================================

`include "rdn_defs.vh"

module rdn_axi_master (
    input clk,
    input rst_n,

    // L2 line reads
    input          l2_ar_valid,
    output         l2_ar_ready,
    input  [  1:0] l2_ar_id,
    input  [ 31:0] l2_ar_addr,
    output         l2_r_valid,
    input          l2_r_ready,
    output [  1:0] l2_r_id,
    output [127:0] l2_r_data,
    output [  1:0] l2_r_resp,
    output         l2_r_last,

    // DMA reads and writes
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

    // AXI4 master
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

  // ===========================================================================
  // Fixed fields
  // ===========================================================================
  localparam ID_W = `RDN_AXI_ID_W;
  localparam DATA_W = `RDN_AXI_DATA_W;
  localparam STRB_W = `RDN_AXI_STRB_W;
  localparam LOCAL_ID_W = 2;
  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] MAX_OUTSTANDING = `RDN_AXI_MAX_OUTSTANDING;
  localparam [7:0] LINE_LEN = 8'd3;
  localparam [2:0] SIZE_16B = 3'd4;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [3:0] CACHE_NORMAL = 4'b0010;
  localparam [2:0] PROT_FETCH = 3'b110;
  localparam [2:0] PROT_DATA = 3'b010;

  // request payloads {prot, len, addr, id}
  localparam REQ_W = 3 + 8 + 32 + ID_W;
  localparam W_W = DATA_W + STRB_W + 1;
  localparam R_W = ID_W + DATA_W + 2 + 1;
  localparam B_W = ID_W + 2;

  // ===========================================================================
  // Outstanding count
  // ===========================================================================
  // Reads and writes share one budget of eight, counted from the request
  // entering its slice to its last R beat or its B leaving the master.
  reg  [COUNT_W-1:0] outstanding_reg;
  wire               ar_take;
  wire               aw_take;
  wire               r_done;
  wire               b_done;
  wire               ar_room;
  wire               aw_room;

  assign ar_room = outstanding_reg < MAX_OUTSTANDING;
  assign aw_room = (outstanding_reg + {{(COUNT_W - 1) {1'b0}}, ar_take}) < MAX_OUTSTANDING;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {COUNT_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg
                       + {{(COUNT_W - 1) {1'b0}}, ar_take}
                       + {{(COUNT_W - 1) {1'b0}}, aw_take}
                       - {{(COUNT_W - 1) {1'b0}}, r_done}
                       - {{(COUNT_W - 1) {1'b0}}, b_done};
    end
  end

  // ===========================================================================
  // Read address, round robin between L2 and DMA
  // ===========================================================================
  reg              dma_last_reg;
  wire             ar_slice_ready;
  wire             ar_pick_dma;
  wire             ar_req;
  wire [REQ_W-1:0] ar_payload;
  wire [REQ_W-1:0] ar_out;

  assign ar_pick_dma = dma_ar_valid && (!l2_ar_valid || !dma_last_reg);
  assign ar_req = l2_ar_valid || dma_ar_valid;
  assign ar_take = ar_req && ar_room && ar_slice_ready;
  assign ar_payload  = ar_pick_dma ?
      {PROT_DATA, dma_ar_len, dma_ar_addr, 1'b0, 1'b1, dma_ar_id} :
      {PROT_FETCH, LINE_LEN, l2_ar_addr, 1'b0, 1'b0, l2_ar_id};

  assign l2_ar_ready = ar_take && !ar_pick_dma;
  assign dma_ar_ready = ar_take && ar_pick_dma;

  always @(posedge clk) begin
    if (!rst_n) dma_last_reg <= 1'b0;
    else if (ar_take) dma_last_reg <= ar_pick_dma;
  end

  rdn_axi_slice #(
      .WIDTH(REQ_W)
  ) u_ar_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ar_req && ar_room),
      .s_ready(ar_slice_ready),
      .s_data (ar_payload),
      .m_valid(m_axi_arvalid),
      .m_ready(m_axi_arready),
      .m_data (ar_out)
  );

  assign m_axi_arid    = ar_out[ID_W-1:0];
  assign m_axi_araddr  = ar_out[ID_W+:32];
  assign m_axi_arlen   = ar_out[ID_W+32+:8];
  assign m_axi_arprot  = ar_out[ID_W+40+:3];
  assign m_axi_arsize  = SIZE_16B;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = CACHE_NORMAL;

  // ===========================================================================
  // Write address and data (DMA only)
  // ===========================================================================
  wire             aw_slice_ready;
  wire [REQ_W-1:0] aw_out;
  wire [  W_W-1:0] w_out;

  assign aw_take      = dma_aw_valid && aw_room && aw_slice_ready;
  assign dma_aw_ready = aw_take;

  rdn_axi_slice #(
      .WIDTH(REQ_W)
  ) u_aw_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(dma_aw_valid && aw_room),
      .s_ready(aw_slice_ready),
      .s_data ({PROT_DATA, dma_aw_len, dma_aw_addr, 1'b0, 1'b1, dma_aw_id}),
      .m_valid(m_axi_awvalid),
      .m_ready(m_axi_awready),
      .m_data (aw_out)
  );

  assign m_axi_awid    = aw_out[ID_W-1:0];
  assign m_axi_awaddr  = aw_out[ID_W+:32];
  assign m_axi_awlen   = aw_out[ID_W+32+:8];
  assign m_axi_awprot  = aw_out[ID_W+40+:3];
  assign m_axi_awsize  = SIZE_16B;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = CACHE_NORMAL;

  rdn_axi_slice #(
      .WIDTH(W_W)
  ) u_w_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(dma_w_valid),
      .s_ready(dma_w_ready),
      .s_data ({dma_w_last, dma_w_strb, dma_w_data}),
      .m_valid(m_axi_wvalid),
      .m_ready(m_axi_wready),
      .m_data (w_out)
  );

  assign m_axi_wdata = w_out[DATA_W-1:0];
  assign m_axi_wstrb = w_out[DATA_W+:STRB_W];
  assign m_axi_wlast = w_out[DATA_W+STRB_W];

  // ===========================================================================
  // Read data, routed by ID bit 2
  // ===========================================================================
  wire            r_valid;
  wire            r_ready;
  wire [ R_W-1:0] r_out;
  wire [ID_W-1:0] r_id;
  wire            r_to_dma;

  rdn_axi_slice #(
      .WIDTH(R_W)
  ) u_r_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(m_axi_rvalid),
      .s_ready(m_axi_rready),
      .s_data ({m_axi_rlast, m_axi_rresp, m_axi_rdata, m_axi_rid}),
      .m_valid(r_valid),
      .m_ready(r_ready),
      .m_data (r_out)
  );

  assign r_id        = r_out[ID_W-1:0];
  assign r_to_dma    = r_id[LOCAL_ID_W];
  assign r_ready     = r_to_dma ? dma_r_ready : l2_r_ready;
  assign r_done      = r_valid && r_ready && r_out[R_W-1];

  assign l2_r_valid  = r_valid && !r_to_dma;
  assign l2_r_id     = r_id[LOCAL_ID_W-1:0];
  assign l2_r_data   = r_out[ID_W+:DATA_W];
  assign l2_r_resp   = r_out[ID_W+DATA_W+:2];
  assign l2_r_last   = r_out[R_W-1];

  assign dma_r_valid = r_valid && r_to_dma;
  assign dma_r_id    = r_id[LOCAL_ID_W-1:0];
  assign dma_r_data  = r_out[ID_W+:DATA_W];
  assign dma_r_resp  = r_out[ID_W+DATA_W+:2];
  assign dma_r_last  = r_out[R_W-1];

  // ===========================================================================
  // Write response (DMA only)
  // ===========================================================================
  // Every write belongs to the DMA, so the upper ID bits carry nothing here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [B_W-1:0] b_out;
  /* verilator lint_on UNUSEDSIGNAL */

  rdn_axi_slice #(
      .WIDTH(B_W)
  ) u_b_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(m_axi_bvalid),
      .s_ready(m_axi_bready),
      .s_data ({m_axi_bresp, m_axi_bid}),
      .m_valid(dma_b_valid),
      .m_ready(dma_b_ready),
      .m_data (b_out)
  );

  assign dma_b_id   = b_out[LOCAL_ID_W-1:0];
  assign dma_b_resp = b_out[ID_W+:2];
  assign b_done     = dma_b_valid && dma_b_ready;

endmodule
