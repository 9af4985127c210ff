// =============================================================================
// rdn_dma_desc.v : DMA descriptor fetches and status write-backs
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_dma_regs.vh"

module rdn_dma_desc (
    input wire clk,
    input wire rst_n,

    // channels that want service
    input  wire [15:0] need_fetch,
    input  wire [15:0] need_wb,
    input  wire [15:0] resetting,
    output reg  [ 3:0] de_pick,
    output wire        de_start,
    output reg  [ 3:0] de_chan_reg,
    output wire        de_busy,

    // state of the picked channel and of the channel in service
    input wire [17:4] pick_fetch_addr,
    input wire [17:4] pick_wb_addr,
    input wire [31:0] pick_wb_status,
    input wire [17:4] chan_wb_addr,
    input wire [31:0] chan_wb_w1,
    input wire [17:4] chan_ring,

    // fetched descriptor
    output wire        de_fetch_done,
    output wire [17:4] de_fetch_addr,
    output wire [31:0] fetch_w0,
    output wire [31:0] fetch_w1,
    output wire [31:0] fetch_w2,
    output wire        fetch_own,
    output wire [17:4] fetch_after,
    output wire        de_kill,

    // DMEM requests through the DMA port
    output reg         de_req_valid,
    input  wire        de_req_ready,
    output reg         de_req_write,
    output reg  [14:0] de_req_addr,
    output reg  [63:0] de_req_wdata,
    output reg  [ 7:0] de_req_mask,
    input  wire        de_rsp_valid,
    input  wire [63:0] dma_rsp_data
);

  localparam CH = 16;

  localparam DE_IDLE = 3'd0;
  localparam DE_READ0 = 3'd1;
  localparam DE_READ1 = 3'd2;
  localparam DE_WAIT = 3'd3;
  localparam DE_WB_STATUS = 3'd4;
  localparam DE_WB_OWN = 3'd5;

  reg     [   2:0] de_state_reg;
  reg     [   3:0] de_ptr_reg;
  reg     [   1:0] de_rsp_count_reg;
  reg     [  63:0] de_word0_reg;
  reg              de_pick_valid;

  // ===========================================================================
  // Pick
  // ===========================================================================
  wire    [CH-1:0] de_want = (need_fetch | need_wb) & ~resetting;
  reg     [   3:0] de_scan;
  reg              de_scan_valid;
  integer          scan;

  // rotating priority from the channel after the last one served
  always @(*) begin
    de_scan       = 4'd0;
    de_scan_valid = 1'b0;
    for (scan = CH - 1; scan >= 0; scan = scan - 1) begin
      if (de_want[(de_ptr_reg+scan[3:0]+4'd1)&4'hF]) begin
        de_scan       = de_ptr_reg + scan[3:0] + 4'd1;
        de_scan_valid = 1'b1;
      end
    end
  end

  // The pick is registered and used in the next cycle if the channel still
  // wants service, which keeps the scan off the channel state updates.
  always @(posedge clk) begin
    if (!rst_n) begin
      de_pick       <= 4'd0;
      de_pick_valid <= 1'b0;
    end else begin
      de_pick       <= de_scan;
      de_pick_valid <= de_scan_valid && !de_start;
    end
  end

  assign de_start      = (de_state_reg == DE_IDLE) && de_pick_valid && de_want[de_pick];
  assign de_busy       = (de_state_reg != DE_IDLE);
  assign de_fetch_addr = de_req_addr[14:1];
  assign de_kill       = resetting[de_chan_reg];

  // ===========================================================================
  // Sequence
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      de_state_reg     <= DE_IDLE;
      de_chan_reg      <= 4'd0;
      de_ptr_reg       <= 4'd0;
      de_rsp_count_reg <= 2'd0;
      de_word0_reg     <= 64'd0;
      de_req_valid     <= 1'b0;
      de_req_write     <= 1'b0;
      de_req_addr      <= 15'd0;
      de_req_wdata     <= 64'd0;
      de_req_mask      <= 8'd0;
    end else begin
      case (de_state_reg)
        DE_IDLE: begin
          if (de_start) begin
            de_chan_reg <= de_pick;
            de_ptr_reg  <= de_pick;
            if (need_wb[de_pick]) begin
              de_state_reg <= DE_WB_STATUS;
              de_req_valid <= 1'b1;
              de_req_write <= 1'b1;
              de_req_addr  <= {pick_wb_addr, 1'b1};
              de_req_wdata <= {pick_wb_status, 32'd0};
              de_req_mask  <= 8'hF0;
            end else begin
              de_state_reg     <= DE_READ0;
              de_rsp_count_reg <= 2'd0;
              de_req_valid     <= 1'b1;
              de_req_write     <= 1'b0;
              de_req_addr      <= {pick_fetch_addr, 1'b0};
              de_req_mask      <= 8'hFF;
            end
          end
        end
        DE_READ0: begin
          if (de_req_ready) begin
            de_state_reg <= DE_READ1;
            de_req_addr  <= {de_req_addr[14:1], 1'b1};
          end
        end
        DE_READ1: begin
          if (de_req_ready) begin
            de_state_reg <= DE_WAIT;
            de_req_valid <= 1'b0;
          end
        end
        DE_WB_STATUS: begin
          if (de_req_ready) begin
            de_state_reg <= DE_WB_OWN;
            de_req_addr  <= {chan_wb_addr, 1'b0};
            de_req_wdata <= {chan_wb_w1 & ~(32'd1 << `RDN_DMA_DESC_OWN), 32'd0};
            de_req_mask  <= 8'hF0;
            if (de_kill) begin
              de_state_reg <= DE_IDLE;
              de_req_valid <= 1'b0;
            end
          end
        end
        DE_WB_OWN: begin
          if (de_req_ready) begin
            de_state_reg <= DE_IDLE;
            de_req_valid <= 1'b0;
          end
        end
        default: begin
          if (de_rsp_valid && (de_rsp_count_reg == 2'd1)) begin
            de_state_reg <= DE_IDLE;
          end
        end
      endcase

      if (de_rsp_valid) begin
        de_rsp_count_reg <= de_rsp_count_reg + 2'd1;
        if (de_rsp_count_reg == 2'd0) de_word0_reg <= dma_rsp_data;
      end
    end
  end

  // ===========================================================================
  // Fetched descriptor words
  // ===========================================================================
  assign de_fetch_done = (de_state_reg == DE_WAIT) && de_rsp_valid && (de_rsp_count_reg == 2'd1);
  assign fetch_w0      = de_word0_reg[31:0];
  assign fetch_w1      = de_word0_reg[63:32];
  assign fetch_w2      = dma_rsp_data[31:0];
  assign fetch_own     = fetch_w1[`RDN_DMA_DESC_OWN];
  assign fetch_after   = fetch_w1[`RDN_DMA_DESC_WRAP] ? chan_ring : de_fetch_addr + 14'd1;

endmodule
