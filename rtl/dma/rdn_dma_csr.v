// =============================================================================
// rdn_dma_csr.v : DMA channel register decode and read-back
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_dma_regs.vh"

module rdn_dma_csr #(
    parameter [3:0] WINDOW = 4'h8
) (
    input wire clk,
    input wire rst_n,

    // register bus
    input  wire        rb_req,
    input  wire        rb_write,
    /* verilator lint_off UNUSEDSIGNAL */
    // registers are word aligned
    input  wire [19:0] rb_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] rb_wdata,
    input  wire [ 3:0] rb_wstrb,
    output reg         rb_ack,
    output reg  [31:0] rb_rdata,
    output reg         rb_err,

    // every channel, for the endpoint check
    input wire [15:0] chan_enable,
    input wire [31:0] chan_kind,
    input wire [47:0] chan_ep,

    // the addressed channel
    output wire [                3:0] reg_chan,
    input  wire [`RDN_DMA_CTRL_W-1:0] reg_ctrl,
    input  wire [               17:4] reg_ring,
    input  wire [               17:4] reg_cur_addr,
    input  wire [                3:1] reg_sticky,
    input  wire                       reg_stopped,
    input  wire                       reg_resetting,
    input  wire                       reg_cur_valid,
    input  wire                       reg_busy,
    input  wire [               15:0] reg_subst_total,
    input  wire [               15:0] reg_frames,

    // writes
    output wire                       hit,
    output wire                       ctrl_refused,
    output wire                       ctrl_write,
    output wire [`RDN_DMA_CTRL_W-1:0] ctrl_value,
    output wire                       reset_request,
    output wire                       enable_rise,
    output wire                       ring_write,
    output wire [               17:4] ring_value,
    output wire                       status_write,
    output wire                       subst_write,
    output wire                       frames_write
);

  localparam CH = 16;

  // ===========================================================================
  // Decode
  // ===========================================================================
  wire [11:0] offset = {rb_addr[11:2], 2'b00};
  wire in_channels = (offset >= `RDN_DMA_CH_BASE) && (offset < 12'h300);
  /* verilator lint_off UNUSEDSIGNAL */
  // the channel offset is decoded only inside the channel range
  wire [11:0] ch_offset = offset - `RDN_DMA_CH_BASE;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] reg_field = ch_offset[4:0];
  wire [31:0] wmask = {{8{rb_wstrb[3]}}, {8{rb_wstrb[2]}}, {8{rb_wstrb[1]}}, {8{rb_wstrb[0]}}};

  assign hit      = rb_req && (rb_addr[19:16] == 4'h0) && (rb_addr[15:12] == WINDOW) && !rb_ack;
  assign reg_chan = ch_offset[8:5];

  wire           is_ctrl = in_channels && (reg_field == `RDN_DMA_CH_CTRL);
  wire           is_ring = in_channels && (reg_field == `RDN_DMA_CH_RING);
  wire           is_desc = in_channels && (reg_field == `RDN_DMA_CH_DESC);
  wire           is_status = in_channels && (reg_field == `RDN_DMA_CH_STATUS);
  wire           is_subst = in_channels && (reg_field == `RDN_DMA_CH_SUBST);
  wire           is_frames = in_channels && (reg_field == `RDN_DMA_CH_FRAMES);
  wire           is_datapath = is_desc || is_status || is_subst || is_frames;

  wire    [31:0] ctrl_old = {{(32 - `RDN_DMA_CTRL_W) {1'b0}}, reg_ctrl};
  /* verilator lint_off UNUSEDSIGNAL */
  // merged words are wider than the registers they update
  wire    [31:0] ctrl_new = (ctrl_old & ~wmask) | (rb_wdata & wmask);
  wire    [31:0] ring_new = ({14'd0, reg_ring, 4'd0} & ~wmask) | (rb_wdata & wmask);
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // One channel per endpoint and direction
  // ===========================================================================
  wire    [ 1:0] new_kind = ctrl_new[`RDN_DMA_CTRL_KIND];
  wire    [ 2:0] new_ep = ctrl_new[`RDN_DMA_CTRL_EP];
  reg            ep_served;
  integer        other;

  always @(*) begin
    ep_served = 1'b0;
    for (other = 0; other < CH; other = other + 1) begin
      if ((other[3:0] != reg_chan) && chan_enable[other] && (chan_kind[other*2+:2] == new_kind) &&
          (chan_ep[other*3+:3] == new_ep)) begin
        ep_served = 1'b1;
      end
    end
  end

  assign ctrl_refused = is_ctrl && rb_write && ctrl_new[`RDN_DMA_CTRL_ENABLE] &&
      !ctrl_new[`RDN_DMA_CTRL_RESET] && ep_served &&
      ((new_kind == `RDN_DMA_KIND_RX) || (new_kind == `RDN_DMA_KIND_TX));

  // ===========================================================================
  // Writes
  // ===========================================================================
  wire access_err = !(is_ctrl || is_ring || is_datapath) || (is_datapath && reg_resetting) ||
      (is_ring && rb_write && reg_ctrl[`RDN_DMA_CTRL_ENABLE]) || ctrl_refused;
  wire write_ok = hit && rb_write && !access_err;

  assign ctrl_write = write_ok && is_ctrl;
  assign ctrl_value = ctrl_new[`RDN_DMA_CTRL_W-1:0];
  assign reset_request = ctrl_write && ctrl_new[`RDN_DMA_CTRL_RESET];
  assign enable_rise   = ctrl_write && ctrl_new[`RDN_DMA_CTRL_ENABLE] &&
      !reg_ctrl[`RDN_DMA_CTRL_ENABLE];
  assign ring_write = write_ok && is_ring;
  assign ring_value = ring_new[17:4];
  assign status_write = write_ok && is_status;
  assign subst_write = write_ok && is_subst;
  assign frames_write = write_ok && is_frames;

  // ===========================================================================
  // Read and reply
  // ===========================================================================
  reg [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    if (is_ctrl)
      read_value = {{(32 - `RDN_DMA_CTRL_W) {1'b0}}, reg_ctrl} |
        ({31'd0, reg_resetting} << `RDN_DMA_CTRL_RESET);
    if (is_ring) read_value = {14'd0, reg_ring, 4'd0};
    if (is_desc) read_value = {14'd0, reg_cur_addr, 4'd0};
    if (is_status)
      read_value = {
        20'd0,
        reg_sticky[3],
        reg_sticky[2],
        reg_sticky[1],
        reg_stopped,
        4'd0,
        reg_busy,
        reg_resetting,
        !reg_cur_valid && reg_ctrl[`RDN_DMA_CTRL_ENABLE],
        reg_cur_valid
      };
    if (is_subst) read_value = {16'd0, reg_subst_total};
    if (is_frames) read_value = {16'd0, reg_frames};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_ack   <= 1'b0;
      rb_rdata <= 32'd0;
      rb_err   <= 1'b0;
    end else begin
      rb_ack   <= hit;
      rb_err   <= hit && access_err;
      rb_rdata <= (hit && !rb_write && !access_err) ? read_value : 32'd0;
    end
  end

endmodule
