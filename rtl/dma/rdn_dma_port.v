// =============================================================================
// rdn_dma_port.v : DMA port into DMEM, responses returned by tag
// =============================================================================

module rdn_dma_port (
    input wire clk,
    input wire rst_n,

    // descriptor engine, ahead of the mover
    input  wire        de_req_valid,
    output wire        de_req_ready,
    input  wire        de_req_write,
    input  wire [14:0] de_req_addr,
    input  wire [63:0] de_req_wdata,
    input  wire [ 7:0] de_req_mask,
    output wire        de_rsp_valid,

    // mover
    input  wire        mover_req_valid,
    output wire        mover_req_ready,
    input  wire        mover_req_write,
    input  wire [14:0] mover_req_addr,
    input  wire [63:0] mover_req_wdata,
    input  wire [ 7:0] mover_req_mask,
    output wire        mover_rsp_valid,

    // DMEM DMA port
    output wire        dma_req_valid,
    input  wire        dma_req_ready,
    output wire        dma_req_write,
    output wire [14:0] dma_req_addr,
    output wire [63:0] dma_req_wdata,
    output wire [ 7:0] dma_req_mask,
    input  wire        dma_rsp_valid
);

  // ===========================================================================
  // Read tags
  // ===========================================================================
  reg  [15:0] tag_reg;
  reg  [ 4:0] tag_wr_reg;
  reg  [ 4:0] tag_rd_reg;
  wire        tag_full = ((tag_wr_reg - tag_rd_reg) == 5'd16);
  wire        tag_head = tag_reg[tag_rd_reg[3:0]];

  // ===========================================================================
  // Output register
  // ===========================================================================
  // One output register holds each request until the port takes it.
  reg         out_valid_reg;
  reg         out_write_reg;
  reg  [14:0] out_addr_reg;
  reg  [63:0] out_wdata_reg;
  reg  [ 7:0] out_mask_reg;
  wire        out_load = !out_valid_reg || dma_req_ready;
  wire        take_de = out_load && de_req_valid && !tag_full;
  wire        take_mover = out_load && !de_req_valid && mover_req_valid && !tag_full;
  wire        take_read = (take_de && !de_req_write) || (take_mover && !mover_req_write);

  assign dma_req_valid   = out_valid_reg;
  assign dma_req_write   = out_write_reg;
  assign dma_req_addr    = out_addr_reg;
  assign dma_req_wdata   = out_wdata_reg;
  assign dma_req_mask    = out_mask_reg;
  assign mover_req_ready = take_mover;
  assign de_req_ready    = take_de;
  assign de_rsp_valid    = dma_rsp_valid && tag_head;
  assign mover_rsp_valid = dma_rsp_valid && !tag_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_write_reg <= 1'b0;
      out_addr_reg  <= 15'd0;
      out_wdata_reg <= 64'd0;
      out_mask_reg  <= 8'd0;
      tag_wr_reg    <= 5'd0;
      tag_rd_reg    <= 5'd0;
    end else begin
      if (out_load) begin
        out_valid_reg <= take_de || take_mover;
        out_write_reg <= take_de ? de_req_write : mover_req_write;
        out_addr_reg  <= take_de ? de_req_addr : mover_req_addr;
        out_wdata_reg <= take_de ? de_req_wdata : mover_req_wdata;
        out_mask_reg  <= take_de ? de_req_mask : mover_req_mask;
      end
      if (take_read) begin
        tag_reg[tag_wr_reg[3:0]] <= take_de;
        tag_wr_reg               <= tag_wr_reg + 5'd1;
      end
      if (dma_rsp_valid) begin
        tag_rd_reg <= tag_rd_reg + 5'd1;
      end
    end
  end

endmodule
