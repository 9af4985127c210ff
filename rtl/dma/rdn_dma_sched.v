// =============================================================================
// rdn_dma_sched.v : DMA channel scheduler, one job at a time
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_dma_regs.vh"

module rdn_dma_sched (
    input wire clk,
    input wire rst_n,

    // channel state
    input wire [15:0] chan_enable,
    input wire [31:0] chan_kind,
    input wire [47:0] chan_ep,
    input wire [15:0] chan_left,
    input wire [15:0] cur_valid,
    input wire [15:0] busy,
    input wire [15:0] resetting,
    input wire [15:0] stopped,
    input wire [15:0] need_wb,
    input wire [15:0] need_fetch,
    input wire        de_busy,
    input wire [ 3:0] de_chan,

    // endpoints
    input wire [7:0] s_ep_valid,
    input wire [7:0] s_ep_ready,
    input wire [7:0] src_pending,
    input wire [7:0] m_ep_ready,

    // job register
    input  wire       job_valid,
    input  wire       job_ready,
    input  wire [3:0] job_chan,
    input  wire [1:0] job_src,
    input  wire [2:0] job_ep,
    output reg  [3:0] sched_pick_reg,
    output wire       issue
);

  localparam CH = 16;

  // ===========================================================================
  // Endpoint offers
  // ===========================================================================
  // Endpoint offers and sink readiness are seen one cycle late, to keep the
  // endpoint pins off the scheduler path. A source holds valid until its
  // frame is taken or it is reset, so an offer register that is set means a
  // frame waits, and a job whose offer was withdrawn ends as a cut frame. A
  // TX job issued on a ready that has since dropped only waits in the mover
  // until the sink takes it. An offer is not counted while a job for that
  // source waits to fill, so a channel that takes over an endpoint never
  // issues a job for the frame that the old channel's job will take.
  reg  [7:0] ep_offer_reg;
  reg  [7:0] ep_space_reg;
  wire [7:0] job_pending = (job_valid && (job_src == `RDN_DMA_END_EP)) ? (8'd1 << job_ep) : 8'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ep_offer_reg <= 8'd0;
      ep_space_reg <= 8'd0;
    end else begin
      ep_offer_reg <= s_ep_valid & ~s_ep_ready & ~src_pending & ~job_pending;
      ep_space_reg <= m_ep_ready;
    end
  end

  // ===========================================================================
  // Channels that want a job
  // ===========================================================================
  reg     [CH-1:0] want_job;
  reg     [   1:0] kind;
  reg     [   2:0] ep;
  integer          chan;

  always @(*) begin
    for (chan = 0; chan < CH; chan = chan + 1) begin
      kind = chan_kind[chan*2+:2];
      ep   = chan_ep[chan*3+:3];
      case (kind)
        `RDN_DMA_KIND_RX: want_job[chan] = ep_offer_reg[ep] && !s_ep_ready[ep];
        `RDN_DMA_KIND_TX: want_job[chan] = ep_space_reg[ep];
        `RDN_DMA_KIND_M2M: want_job[chan] = cur_valid[chan];
        default: want_job[chan] = 1'b0;
      endcase
      want_job[chan] = want_job[chan] && chan_enable[chan] && !busy[chan] && !resetting[chan] &&
          !stopped[chan] && !need_wb[chan] && !(job_valid && job_chan == chan[3:0]) &&
          (cur_valid[chan] ? chan_left[chan] :
           ((kind != `RDN_DMA_KIND_M2M) && !need_fetch[chan] &&
            !(de_busy && de_chan == chan[3:0])));
    end
  end

  // ===========================================================================
  // Rotating pick
  // ===========================================================================
  // The channel is picked one cycle ahead and issued in the next cycle if it
  // still wants a job. The scan leaves out the channel picked for this
  // cycle, so a new channel can issue in every cycle.
  reg     [   3:0] sched_ptr_reg;
  reg              sched_valid_reg;
  reg     [CH-1:0] sched_want;
  reg     [   3:0] sched_from;
  reg     [   3:0] sched_scan;
  reg              sched_scan_valid;
  wire             sched_ok;
  integer          scan;

  always @(*) begin
    sched_want = want_job;
    sched_from = sched_ptr_reg;
    if (sched_valid_reg) begin
      sched_want[sched_pick_reg] = 1'b0;
      sched_from                 = sched_pick_reg;
    end
    sched_scan       = 4'd0;
    sched_scan_valid = 1'b0;
    for (scan = CH - 1; scan >= 0; scan = scan - 1) begin
      if (sched_want[(sched_from+scan[3:0]+4'd1)&4'hF]) begin
        sched_scan       = sched_from + scan[3:0] + 4'd1;
        sched_scan_valid = 1'b1;
      end
    end
  end

  assign sched_ok = sched_valid_reg && want_job[sched_pick_reg];
  assign issue    = sched_ok && (!job_valid || job_ready);

  // a pick that waits for the mover is kept
  always @(posedge clk) begin
    if (!rst_n) begin
      sched_pick_reg  <= 4'd0;
      sched_valid_reg <= 1'b0;
    end else if (!sched_ok || issue) begin
      sched_pick_reg  <= sched_scan;
      sched_valid_reg <= sched_scan_valid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_ptr_reg <= 4'd0;
    end else if (issue) begin
      sched_ptr_reg <= sched_pick_reg;
    end
  end

endmodule
