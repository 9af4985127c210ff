// =============================================================================
// rdn_dma.v : audio DMA channels, descriptors and scheduling
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_dma_regs.vh"

module rdn_dma #(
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

    // stream endpoints: sources into the DMA, sinks out of it
    input  wire [  7:0] s_ep_valid,
    output wire [  7:0] s_ep_ready,
    input  wire [255:0] s_ep_data,
    input  wire [  7:0] s_ep_par,
    input  wire [  7:0] s_ep_last,
    output wire [  7:0] m_ep_valid,
    input  wire [  7:0] m_ep_ready,
    input  wire [  7:0] m_ep_closed,
    output wire [255:0] m_ep_data,
    output wire [  7:0] m_ep_par,
    output wire [  7:0] m_ep_last,

    // DMEM DMA port
    output wire        dma_req_valid,
    input  wire        dma_req_ready,
    output wire        dma_req_write,
    output wire [14:0] dma_req_addr,
    output wire [63:0] dma_req_wdata,
    output wire [ 7:0] dma_req_mask,
    input  wire        dma_rsp_valid,
    input  wire [63:0] dma_rsp_data,
    input  wire [ 1:0] dma_rsp_err,

    // AXI master port
    output wire         dma_ar_valid,
    input  wire         dma_ar_ready,
    output wire [  1:0] dma_ar_id,
    output wire [ 31:0] dma_ar_addr,
    output wire [  7:0] dma_ar_len,
    input  wire         dma_r_valid,
    output wire         dma_r_ready,
    input  wire [  1:0] dma_r_id,
    input  wire [127:0] dma_r_data,
    input  wire [  1:0] dma_r_resp,
    input  wire         dma_r_last,
    output wire         dma_aw_valid,
    input  wire         dma_aw_ready,
    output wire [  1:0] dma_aw_id,
    output wire [ 31:0] dma_aw_addr,
    output wire [  7:0] dma_aw_len,
    output wire         dma_w_valid,
    input  wire         dma_w_ready,
    output wire [127:0] dma_w_data,
    output wire [ 15:0] dma_w_strb,
    output wire         dma_w_last,
    input  wire         dma_b_valid,
    output wire         dma_b_ready,
    input  wire [  1:0] dma_b_id,
    input  wire [  1:0] dma_b_resp,

    // errors and interrupts, one line per channel
    output reg        err_valid,
    output reg        err_uncorr,
    output reg [ 7:0] err_synd,
    output reg [31:0] err_addr,
    output reg [15:0] irq
);

  localparam CH = 16;

  // ===========================================================================
  // Channel state
  // ===========================================================================
  reg [`RDN_DMA_CTRL_W-1:0] ctrl_reg[0:CH-1];
  reg [17:4] ring_reg[0:CH-1];
  reg [17:4] cur_addr_reg[0:CH-1];
  reg [17:4] fetch_addr_reg[0:CH-1];
  reg [31:0] cur_ptr_reg[0:CH-1];
  reg [31:0] cur_ptr2_reg[0:CH-1];
  reg [31:0] cur_w1_reg[0:CH-1];
  reg [15:0] cur_left_reg[0:CH-1];
  reg [31:0] next_w0_reg[0:CH-1];
  reg [31:0] next_w1_reg[0:CH-1];
  reg [31:0] next_w2_reg[0:CH-1];
  reg [15:0] subst_pend_reg[0:CH-1];
  reg [15:0] subst_total_reg[0:CH-1];
  reg [15:0] frames_reg[0:CH-1];
  reg [3:0] sticky_reg[0:CH-1];
  reg [31:0] wb_status_reg[0:CH-1];
  reg [17:4] wb_addr_reg[0:CH-1];
  reg [31:0] wb_w1_reg[0:CH-1];

  reg [CH-1:0] cur_valid_reg;
  reg [CH-1:0] next_valid_reg;
  reg [CH-1:0] busy_reg;
  reg [CH-1:0] subst_job_reg;
  reg [CH-1:0] need_fetch_reg;
  reg [CH-1:0] need_wb_reg;
  reg [CH-1:0] stopped_reg;
  reg [CH-1:0] resetting_reg;
  reg [CH-1:0] desc_err_reg;
  reg [CH-1:0] desc_axi_reg;
  reg [CH-1:0] desc_slip_reg;

  // ===========================================================================
  // Register bus decode
  // ===========================================================================
  wire hit = rb_req && (rb_addr[19:16] == 4'h0) && (rb_addr[15:12] == WINDOW) && !rb_ack;
  wire [11:0] offset = {rb_addr[11:2], 2'b00};
  wire in_channels = (offset >= `RDN_DMA_CH_BASE) && (offset < 12'h300);
  /* verilator lint_off UNUSEDSIGNAL */
  // the channel offset is decoded only inside the channel range
  wire [11:0] ch_offset = offset - `RDN_DMA_CH_BASE;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] reg_chan = ch_offset[8:5];
  wire [4:0] reg_field = ch_offset[4:0];
  wire [31:0] wmask = {{8{rb_wstrb[3]}}, {8{rb_wstrb[2]}}, {8{rb_wstrb[1]}}, {8{rb_wstrb[0]}}};

  wire is_ctrl = in_channels && (reg_field == `RDN_DMA_CH_CTRL);
  wire is_ring = in_channels && (reg_field == `RDN_DMA_CH_RING);
  wire is_desc = in_channels && (reg_field == `RDN_DMA_CH_DESC);
  wire is_status = in_channels && (reg_field == `RDN_DMA_CH_STATUS);
  wire is_subst = in_channels && (reg_field == `RDN_DMA_CH_SUBST);
  wire is_frames = in_channels && (reg_field == `RDN_DMA_CH_FRAMES);
  wire is_datapath = is_desc || is_status || is_subst || is_frames;

  wire [31:0] ctrl_old = {{(32 - `RDN_DMA_CTRL_W) {1'b0}}, ctrl_reg[reg_chan]};
  /* verilator lint_off UNUSEDSIGNAL */
  // merged words are wider than the registers they update
  wire [31:0] ctrl_new = (ctrl_old & ~wmask) | (rb_wdata & wmask);
  wire [31:0] ring_new = ({14'd0, ring_reg[reg_chan], 4'd0} & ~wmask) | (rb_wdata & wmask);
  /* verilator lint_on UNUSEDSIGNAL */

  // one channel per endpoint and direction
  wire [1:0] new_kind = ctrl_new[`RDN_DMA_CTRL_KIND];
  wire [2:0] new_ep = ctrl_new[`RDN_DMA_CTRL_EP];
  reg        ep_served;
  integer    other;

  always @(*) begin
    ep_served = 1'b0;
    for (other = 0; other < CH; other = other + 1) begin
      if ((other[3:0] != reg_chan) && ctrl_reg[other][`RDN_DMA_CTRL_ENABLE] &&
          (ctrl_reg[other][`RDN_DMA_CTRL_KIND] == new_kind) &&
          (ctrl_reg[other][`RDN_DMA_CTRL_EP] == new_ep)) begin
        ep_served = 1'b1;
      end
    end
  end

  wire ctrl_refused = is_ctrl && rb_write && ctrl_new[`RDN_DMA_CTRL_ENABLE] &&
      !ctrl_new[`RDN_DMA_CTRL_RESET] && ep_served &&
      ((new_kind == `RDN_DMA_KIND_RX) || (new_kind == `RDN_DMA_KIND_TX));

  wire access_err = !(is_ctrl || is_ring || is_datapath) ||
      (is_datapath && resetting_reg[reg_chan]) ||
      (is_ring && rb_write && ctrl_reg[reg_chan][`RDN_DMA_CTRL_ENABLE]) || ctrl_refused;
  wire write_ok = hit && rb_write && !access_err;
  wire ctrl_write = write_ok && is_ctrl;
  wire reset_request = ctrl_write && ctrl_new[`RDN_DMA_CTRL_RESET];
  wire        enable_rise = ctrl_write && ctrl_new[`RDN_DMA_CTRL_ENABLE] &&
      !ctrl_reg[reg_chan][`RDN_DMA_CTRL_ENABLE];

  // ===========================================================================
  // Mover
  // ===========================================================================
  reg job_valid_reg;
  wire job_ready;
  reg [3:0] job_chan_reg;
  reg [1:0] job_src_reg;
  reg [1:0] job_dst_reg;
  reg [2:0] job_ep_reg;
  reg [3:0] job_count_reg;
  reg [31:0] job_src_addr_reg;
  reg [31:0] job_dst_addr_reg;
  wire ret_valid;
  wire [3:0] ret_chan;
  wire ret_axi_err;
  wire ret_data_err;
  wire ret_cut;
  wire ret_lost;
  wire [7:0] src_pending;
  reg data_pend_reg;
  reg fix_pend_reg;
  wire mover_req_valid;
  wire mover_req_ready;
  wire mover_req_write;
  wire [14:0] mover_req_addr;
  wire [63:0] mover_req_wdata;
  wire [7:0] mover_req_mask;
  wire mover_rsp_valid;
  wire data_err_event;
  wire data_fix_event;
  wire [31:0] data_err_addr;

  rdn_dma_mover u_mover (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (job_valid_reg),
      .job_ready     (job_ready),
      .job_chan      (job_chan_reg),
      .job_src       (job_src_reg),
      .job_dst       (job_dst_reg),
      .job_ep        (job_ep_reg),
      .job_count     (job_count_reg),
      .job_src_addr  (job_src_addr_reg),
      .job_dst_addr  (job_dst_addr_reg),
      .ret_valid     (ret_valid),
      .ret_chan      (ret_chan),
      .ret_axi_err   (ret_axi_err),
      .ret_data_err  (ret_data_err),
      .ret_cut       (ret_cut),
      .ret_lost      (ret_lost),
      .chan_kill     (resetting_reg),
      .src_pending   (src_pending),
      .check_hold    (data_pend_reg || fix_pend_reg || data_err_event || data_fix_event),
      .s_ep_valid    (s_ep_valid),
      .s_ep_ready    (s_ep_ready),
      .s_ep_data     (s_ep_data),
      .s_ep_par      (s_ep_par),
      .s_ep_last     (s_ep_last),
      .m_ep_valid    (m_ep_valid),
      .m_ep_ready    (m_ep_ready),
      .m_ep_closed   (m_ep_closed),
      .m_ep_data     (m_ep_data),
      .m_ep_par      (m_ep_par),
      .m_ep_last     (m_ep_last),
      .mem_req_valid (mover_req_valid),
      .mem_req_ready (mover_req_ready),
      .mem_req_write (mover_req_write),
      .mem_req_addr  (mover_req_addr),
      .mem_req_wdata (mover_req_wdata),
      .mem_req_mask  (mover_req_mask),
      .mem_rsp_valid (mover_rsp_valid),
      .mem_rsp_data  (dma_rsp_data),
      .mem_rsp_err   (dma_rsp_err),
      .dma_ar_valid  (dma_ar_valid),
      .dma_ar_ready  (dma_ar_ready),
      .dma_ar_id     (dma_ar_id),
      .dma_ar_addr   (dma_ar_addr),
      .dma_ar_len    (dma_ar_len),
      .dma_r_valid   (dma_r_valid),
      .dma_r_ready   (dma_r_ready),
      .dma_r_id      (dma_r_id),
      .dma_r_data    (dma_r_data),
      .dma_r_resp    (dma_r_resp),
      .dma_r_last    (dma_r_last),
      .dma_aw_valid  (dma_aw_valid),
      .dma_aw_ready  (dma_aw_ready),
      .dma_aw_id     (dma_aw_id),
      .dma_aw_addr   (dma_aw_addr),
      .dma_aw_len    (dma_aw_len),
      .dma_w_valid   (dma_w_valid),
      .dma_w_ready   (dma_w_ready),
      .dma_w_data    (dma_w_data),
      .dma_w_strb    (dma_w_strb),
      .dma_w_last    (dma_w_last),
      .dma_b_valid   (dma_b_valid),
      .dma_b_ready   (dma_b_ready),
      .dma_b_id      (dma_b_id),
      .dma_b_resp    (dma_b_resp),
      .data_err_event(data_err_event),
      .data_fix_event(data_fix_event),
      .data_err_addr (data_err_addr)
  );

  // ===========================================================================
  // DMEM port: descriptor engine ahead of the mover, responses by tag
  // ===========================================================================
  reg         de_req_valid;
  reg         de_req_write;
  reg  [14:0] de_req_addr;
  reg  [63:0] de_req_wdata;
  reg  [ 7:0] de_req_mask;
  wire        de_req_ready;
  wire        de_rsp_valid;

  reg  [15:0] tag_reg;
  reg  [ 4:0] tag_wr_reg;
  reg  [ 4:0] tag_rd_reg;
  wire        tag_full = ((tag_wr_reg - tag_rd_reg) == 5'd16);
  wire        tag_head = tag_reg[tag_rd_reg[3:0]];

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

  // ===========================================================================
  // Descriptor engine: fetches and status write-backs, one at a time
  // ===========================================================================
  localparam DE_IDLE = 3'd0;
  localparam DE_READ0 = 3'd1;
  localparam DE_READ1 = 3'd2;
  localparam DE_WAIT = 3'd3;
  localparam DE_WB_STATUS = 3'd4;
  localparam DE_WB_OWN = 3'd5;

  reg     [   2:0] de_state_reg;
  reg     [   3:0] de_chan_reg;
  reg     [   3:0] de_ptr_reg;
  reg     [   1:0] de_rsp_count_reg;
  reg     [  63:0] de_word0_reg;
  reg              de_fetch_done;

  wire    [CH-1:0] de_want = (need_fetch_reg | need_wb_reg) & ~resetting_reg;
  reg     [   3:0] de_scan;
  reg              de_scan_valid;
  reg     [   3:0] de_pick;
  reg              de_pick_valid;
  wire             de_start;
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

  assign de_start = (de_state_reg == DE_IDLE) && de_pick_valid && de_want[de_pick];

  wire [17:4] de_fetch_addr = fetch_addr_reg[de_chan_reg];
  wire [17:4] de_wb_addr = wb_addr_reg[de_chan_reg];
  wire        de_kill = resetting_reg[de_chan_reg];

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
            if (need_wb_reg[de_pick]) begin
              de_state_reg <= DE_WB_STATUS;
              de_req_valid <= 1'b1;
              de_req_write <= 1'b1;
              de_req_addr  <= {wb_addr_reg[de_pick], 1'b1};
              de_req_wdata <= {wb_status_reg[de_pick], 32'd0};
              de_req_mask  <= 8'hF0;
            end else begin
              de_state_reg     <= DE_READ0;
              de_rsp_count_reg <= 2'd0;
              de_req_valid     <= 1'b1;
              de_req_write     <= 1'b0;
              de_req_addr      <= {fetch_addr_reg[de_pick], 1'b0};
              de_req_mask      <= 8'hFF;
            end
          end
        end
        DE_READ0: begin
          if (de_req_ready) begin
            de_state_reg <= DE_READ1;
            de_req_addr  <= {de_fetch_addr, 1'b1};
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
            de_req_addr  <= {de_wb_addr, 1'b0};
            de_req_wdata <= {wb_w1_reg[de_chan_reg] & ~(32'd1 << `RDN_DMA_DESC_OWN), 32'd0};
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

  always @(*) begin
    de_fetch_done = (de_state_reg == DE_WAIT) && de_rsp_valid && (de_rsp_count_reg == 2'd1);
  end

  // fetched descriptor words
  wire [31:0] fetch_w0 = de_word0_reg[31:0];
  wire [31:0] fetch_w1 = de_word0_reg[63:32];
  wire [31:0] fetch_w2 = dma_rsp_data[31:0];
  wire fetch_own = fetch_w1[`RDN_DMA_DESC_OWN];
  wire [17:4] fetch_after = fetch_w1[`RDN_DMA_DESC_WRAP] ? ring_reg[de_chan_reg] :
      de_fetch_addr + 14'd1;

  // ===========================================================================
  // Scheduler: one job in flight per channel, channels in rotation
  // ===========================================================================
  // Endpoint offers and sink readiness are seen one cycle late, to keep the
  // endpoint pins off the scheduler path. A source holds valid until its
  // frame is taken or it is reset, so an offer register that is set means a
  // frame waits, and a job whose offer was withdrawn ends as a cut frame. A
  // TX job issued on a ready that has since dropped only waits in the mover
  // until the sink takes it. An offer is not counted while a job for that
  // source waits to fill, so a channel that takes over an endpoint never
  // issues a job for the frame that the old channel's job will take.
  reg [7:0] ep_offer_reg;
  reg [7:0] ep_space_reg;
  wire [7:0] job_pending = (job_valid_reg && (job_src_reg == `RDN_DMA_END_EP)) ?
      (8'd1 << job_ep_reg) : 8'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ep_offer_reg <= 8'd0;
      ep_space_reg <= 8'd0;
    end else begin
      ep_offer_reg <= s_ep_valid & ~s_ep_ready & ~src_pending & ~job_pending;
      ep_space_reg <= m_ep_ready;
    end
  end

  reg [CH-1:0] want_job;
  integer chan;

  always @(*) begin
    for (chan = 0; chan < CH; chan = chan + 1) begin
      case (ctrl_reg[chan][`RDN_DMA_CTRL_KIND])
        `RDN_DMA_KIND_RX:
        want_job[chan] = ep_offer_reg[ctrl_reg[chan][`RDN_DMA_CTRL_EP]] &&
            !s_ep_ready[ctrl_reg[chan][`RDN_DMA_CTRL_EP]];
        `RDN_DMA_KIND_TX: want_job[chan] = ep_space_reg[ctrl_reg[chan][`RDN_DMA_CTRL_EP]];
        `RDN_DMA_KIND_M2M: want_job[chan] = cur_valid_reg[chan];
        default: want_job[chan] = 1'b0;
      endcase
      want_job[chan] = want_job[chan] && ctrl_reg[chan][`RDN_DMA_CTRL_ENABLE] && !busy_reg[chan] &&
          !resetting_reg[chan] && !stopped_reg[chan] && !need_wb_reg[chan] &&
          !(job_valid_reg && job_chan_reg == chan[3:0]) &&
          (cur_valid_reg[chan] ? (cur_left_reg[chan] != 16'd0) :
           ((ctrl_reg[chan][`RDN_DMA_CTRL_KIND] != `RDN_DMA_KIND_M2M) && !need_fetch_reg[chan] &&
            !(de_state_reg != DE_IDLE && de_chan_reg == chan[3:0])));
    end
  end

  // The channel is picked one cycle ahead and issued in the next cycle if it
  // still wants a job. The scan leaves out the channel picked for this
  // cycle, so a new channel can issue in every cycle.
  reg  [   3:0] sched_ptr_reg;
  reg  [   3:0] sched_pick_reg;
  reg           sched_valid_reg;
  reg  [CH-1:0] sched_want;
  reg  [   3:0] sched_from;
  reg  [   3:0] sched_scan;
  reg           sched_scan_valid;
  wire          sched_ok;
  wire          issue;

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
  assign issue    = sched_ok && (!job_valid_reg || job_ready);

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

  /* verilator lint_off UNUSEDSIGNAL */
  // enable and reset are already in want_job
  wire [`RDN_DMA_CTRL_W-1:0] pick_ctrl = ctrl_reg[sched_pick_reg];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] pick_kind = pick_ctrl[`RDN_DMA_CTRL_KIND];
  wire pick_subst = !cur_valid_reg[sched_pick_reg];
  wire [ 3:0] pick_width = pick_subst ? pick_ctrl[`RDN_DMA_CTRL_WIDTH] :
      cur_w1_reg[sched_pick_reg][`RDN_DMA_DESC_WIDTH];
  wire [31:0] pick_bytes = {26'd0, pick_width, 2'b00} + 32'd4;
  wire [1:0] pick_mem = pick_ctrl[`RDN_DMA_CTRL_BUF_AXI] ? `RDN_DMA_END_AXI : `RDN_DMA_END_DMEM;

  // ===========================================================================
  // Channel state updates
  // ===========================================================================
  integer c;
  reg refuse_pend_reg;
  reg [3:0] refuse_chan_reg;
  reg [31:0] pend_addr_reg;
  wire axi_err_logged = ret_valid && ret_axi_err && !resetting_reg[ret_chan];
  wire data_err_logged = !axi_err_logged && (data_pend_reg || data_err_event);
  wire data_fix_logged = !axi_err_logged && !data_err_logged && (fix_pend_reg || data_fix_event);
  reg [31:0] fix_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid_reg    <= 1'b0;
      job_chan_reg     <= 4'd0;
      job_src_reg      <= `RDN_DMA_END_NONE;
      job_dst_reg      <= `RDN_DMA_END_NONE;
      job_ep_reg       <= 3'd0;
      job_count_reg    <= 4'd0;
      job_src_addr_reg <= 32'd0;
      job_dst_addr_reg <= 32'd0;
      sched_ptr_reg    <= 4'd0;
      cur_valid_reg    <= {CH{1'b0}};
      next_valid_reg   <= {CH{1'b0}};
      busy_reg         <= {CH{1'b0}};
      subst_job_reg    <= {CH{1'b0}};
      need_fetch_reg   <= {CH{1'b0}};
      need_wb_reg      <= {CH{1'b0}};
      stopped_reg      <= {CH{1'b0}};
      resetting_reg    <= {CH{1'b0}};
      desc_err_reg     <= {CH{1'b0}};
      desc_axi_reg     <= {CH{1'b0}};
      desc_slip_reg    <= {CH{1'b0}};
      irq              <= {CH{1'b0}};
      err_valid        <= 1'b0;
      err_uncorr       <= 1'b0;
      err_synd         <= 8'd0;
      err_addr         <= 32'd0;
      refuse_pend_reg  <= 1'b0;
      refuse_chan_reg  <= 4'd0;
      data_pend_reg    <= 1'b0;
      fix_pend_reg     <= 1'b0;
      pend_addr_reg    <= 32'd0;
      fix_addr_reg     <= 32'd0;
      for (c = 0; c < CH; c = c + 1) begin
        ctrl_reg[c]        <= {`RDN_DMA_CTRL_W{1'b0}};
        ring_reg[c]        <= 14'd0;
        cur_addr_reg[c]    <= 14'd0;
        fetch_addr_reg[c]  <= 14'd0;
        cur_left_reg[c]    <= 16'd0;
        subst_pend_reg[c]  <= 16'd0;
        subst_total_reg[c] <= 16'd0;
        frames_reg[c]      <= 16'd0;
        sticky_reg[c]      <= 4'd0;
      end
    end else begin
      irq       <= {CH{1'b0}};
      err_valid <= 1'b0;

      // ----------------------------------------------------------------------
      // registers
      // ----------------------------------------------------------------------
      if (ctrl_write) begin
        ctrl_reg[reg_chan] <= ctrl_new[`RDN_DMA_CTRL_W-1:0] & ~(`RDN_DMA_CTRL_W'(1) << `RDN_DMA_CTRL_RESET);
        if (reset_request) begin
          resetting_reg[reg_chan] <= 1'b1;
          ctrl_reg[reg_chan]      <= {`RDN_DMA_CTRL_W{1'b0}};
        end else if (enable_rise) begin
          fetch_addr_reg[reg_chan] <= ring_reg[reg_chan];
          cur_addr_reg[reg_chan]   <= ring_reg[reg_chan];
          need_fetch_reg[reg_chan] <= 1'b1;
        end
      end
      if (write_ok && is_ring) ring_reg[reg_chan] <= ring_new[17:4];
      if (write_ok && is_status) sticky_reg[reg_chan] <= sticky_reg[reg_chan] & ~rb_wdata[11:8];
      if (write_ok && is_subst) subst_total_reg[reg_chan] <= 16'd0;
      if (write_ok && is_frames) frames_reg[reg_chan] <= 16'd0;

      // ----------------------------------------------------------------------
      // job issue
      // ----------------------------------------------------------------------
      if (job_valid_reg && job_ready) job_valid_reg <= 1'b0;
      if (issue) begin
        sched_ptr_reg             <= sched_pick_reg;
        job_valid_reg             <= 1'b1;
        job_chan_reg              <= sched_pick_reg;
        job_ep_reg                <= pick_ctrl[`RDN_DMA_CTRL_EP];
        job_count_reg             <= pick_width;
        job_src_addr_reg          <= cur_ptr_reg[sched_pick_reg];
        job_dst_addr_reg          <= cur_ptr_reg[sched_pick_reg];
        busy_reg[sched_pick_reg]      <= 1'b1;
        subst_job_reg[sched_pick_reg] <= pick_subst;
        case (pick_kind)
          `RDN_DMA_KIND_RX: begin
            job_src_reg <= `RDN_DMA_END_EP;
            job_dst_reg <= pick_subst ? `RDN_DMA_END_NONE : pick_mem;
          end
          `RDN_DMA_KIND_TX: begin
            job_src_reg <= pick_subst ? `RDN_DMA_END_NONE : pick_mem;
            job_dst_reg <= `RDN_DMA_END_EP;
          end
          default: begin
            job_src_reg <= pick_ctrl[`RDN_DMA_CTRL_SRC_AXI] ? `RDN_DMA_END_AXI : `RDN_DMA_END_DMEM;
            job_dst_reg <= pick_ctrl[`RDN_DMA_CTRL_SRC_AXI] ? `RDN_DMA_END_DMEM : `RDN_DMA_END_AXI;
            job_dst_addr_reg <= cur_ptr2_reg[sched_pick_reg];
          end
        endcase
        if (pick_subst) begin
          // the ring is polled once for every frame substituted or dropped
          subst_pend_reg[sched_pick_reg]  <= subst_pend_reg[sched_pick_reg] + 16'd1;
          subst_total_reg[sched_pick_reg] <= subst_total_reg[sched_pick_reg] + 16'd1;
          need_fetch_reg[sched_pick_reg]  <= 1'b1;
          desc_slip_reg[sched_pick_reg]   <= 1'b1;
          sticky_reg[sched_pick_reg][2]   <= 1'b1;
          irq[sched_pick_reg]             <= 1'b1;
        end else begin
          cur_left_reg[sched_pick_reg] <= cur_left_reg[sched_pick_reg] - 16'd1;
          cur_ptr_reg[sched_pick_reg]  <= cur_ptr_reg[sched_pick_reg] + pick_bytes;
          cur_ptr2_reg[sched_pick_reg] <= cur_ptr2_reg[sched_pick_reg] + pick_bytes;
        end
      end

      // ----------------------------------------------------------------------
      // retire
      // ----------------------------------------------------------------------
      if (ret_valid) begin
        busy_reg[ret_chan] <= 1'b0;
        if (!subst_job_reg[ret_chan] && !ret_cut)
          frames_reg[ret_chan] <= frames_reg[ret_chan] + 16'd1;
        if ((ret_cut && !subst_job_reg[ret_chan]) || ret_lost) begin
          subst_pend_reg[ret_chan]  <= subst_pend_reg[ret_chan] + 16'd1;
          subst_total_reg[ret_chan] <= subst_total_reg[ret_chan] + 16'd1;
          desc_slip_reg[ret_chan]   <= 1'b1;
          sticky_reg[ret_chan][2]   <= 1'b1;
          irq[ret_chan]             <= 1'b1;
        end
        if (ret_data_err) begin
          desc_err_reg[ret_chan]  <= 1'b1;
          sticky_reg[ret_chan][1] <= 1'b1;
          irq[ret_chan]           <= 1'b1;
        end
        if (ret_axi_err && !resetting_reg[ret_chan]) begin
          desc_axi_reg[ret_chan]  <= 1'b1;
          stopped_reg[ret_chan]   <= 1'b1;
          sticky_reg[ret_chan][0] <= 1'b1;
          irq[ret_chan]           <= 1'b1;
          err_valid               <= 1'b1;
          err_uncorr              <= 1'b1;
          err_synd                <= `RDN_DMA_SYND_AXI;
          err_addr                <= {28'd0, ret_chan};
        end
        // keep polling an unowned next descriptor once per frame
        if (cur_valid_reg[ret_chan] && !next_valid_reg[ret_chan]) need_fetch_reg[ret_chan] <= 1'b1;
      end

      // A data error that meets an AXI error waits one entry deep, and the
      // mover checks no further frame until it is logged.
      if (data_err_logged) begin
        err_valid  <= 1'b1;
        err_uncorr <= 1'b1;
        err_synd   <= `RDN_DMA_SYND_DATA;
        err_addr   <= data_pend_reg ? pend_addr_reg : data_err_addr;
      end
      if (data_err_event && (axi_err_logged || data_pend_reg)) begin
        data_pend_reg <= 1'b1;
        pend_addr_reg <= data_err_addr;
      end else if (data_err_logged) begin
        data_pend_reg <= 1'b0;
      end

      // A corrected frame waits one entry deep behind AXI and data errors,
      // and the mover checks no further frame until it is logged.
      if (data_fix_logged) begin
        err_valid  <= 1'b1;
        err_uncorr <= 1'b0;
        err_synd   <= `RDN_DMA_SYND_CORR;
        err_addr   <= fix_pend_reg ? fix_addr_reg : data_err_addr;
      end
      if (data_fix_event && (axi_err_logged || data_err_logged || fix_pend_reg)) begin
        fix_pend_reg <= 1'b1;
        fix_addr_reg <= data_err_addr;
      end else if (data_fix_logged) begin
        fix_pend_reg <= 1'b0;
      end

      // a refused CH_CTRL write waits for a cycle with no other event
      if (refuse_pend_reg && !axi_err_logged && !data_err_logged && !data_fix_logged) begin
        refuse_pend_reg <= 1'b0;
        err_valid       <= 1'b1;
        err_uncorr      <= 1'b0;
        err_synd        <= `RDN_DMA_SYND_EP;
        err_addr        <= {28'd0, refuse_chan_reg};
      end
      if (hit && ctrl_refused) begin
        refuse_pend_reg <= 1'b1;
        refuse_chan_reg <= reg_chan;
      end

      // ----------------------------------------------------------------------
      // descriptor completion, or a stop on an AXI error
      // ----------------------------------------------------------------------
      for (c = 0; c < CH; c = c + 1) begin
        if (cur_valid_reg[c] && !busy_reg[c] && !need_wb_reg[c] && !resetting_reg[c] &&
            ((cur_left_reg[c] == 16'd0) || stopped_reg[c]) &&
            !(issue && sched_pick_reg == c[3:0]) && !(ret_valid && ret_chan == c[3:0]) &&
            !(de_state_reg != DE_IDLE && de_chan_reg == c[3:0]) &&
            !(de_start && de_pick == c[3:0])) begin
          need_wb_reg[c] <= 1'b1;
          wb_addr_reg[c] <= cur_addr_reg[c];
          wb_w1_reg[c] <= cur_w1_reg[c];
          wb_status_reg[c] <= {
            !stopped_reg[c],
            desc_axi_reg[c],
            desc_err_reg[c],
            desc_slip_reg[c],
            12'd0,
            subst_pend_reg[c]
          };
          subst_pend_reg[c] <= 16'd0;
          desc_err_reg[c] <= 1'b0;
          desc_axi_reg[c] <= 1'b0;
          desc_slip_reg[c] <= 1'b0;
          sticky_reg[c][3] <= 1'b1;
          if (cur_w1_reg[c][`RDN_DMA_DESC_IRQ]) irq[c] <= 1'b1;
          if (next_valid_reg[c] && !stopped_reg[c]) begin
            cur_addr_reg[c] <= fetch_addr_reg[c];
            cur_ptr_reg[c] <= next_w0_reg[c];
            cur_ptr2_reg[c] <= next_w2_reg[c];
            cur_w1_reg[c] <= next_w1_reg[c];
            cur_left_reg[c] <= next_w1_reg[c][`RDN_DMA_DESC_LEN];
            next_valid_reg[c] <= 1'b0;
            fetch_addr_reg[c] <= next_w1_reg[c][`RDN_DMA_DESC_WRAP] ? ring_reg[c] : fetch_addr_reg[c] + 14'd1;
            need_fetch_reg[c] <= 1'b1;
          end else begin
            cur_valid_reg[c] <= 1'b0;
            if (!stopped_reg[c]) need_fetch_reg[c] <= 1'b1;
          end
        end
      end

      // ----------------------------------------------------------------------
      // descriptor engine results
      // ----------------------------------------------------------------------
      if (de_start) begin
        if (need_wb_reg[de_pick]) need_wb_reg[de_pick] <= 1'b0;
        else need_fetch_reg[de_pick] <= 1'b0;
      end
      if (de_fetch_done && !de_kill && fetch_own) begin
        if (!cur_valid_reg[de_chan_reg]) begin
          cur_valid_reg[de_chan_reg]  <= 1'b1;
          cur_addr_reg[de_chan_reg]   <= de_fetch_addr;
          cur_ptr_reg[de_chan_reg]    <= fetch_w0;
          cur_ptr2_reg[de_chan_reg]   <= fetch_w2;
          cur_w1_reg[de_chan_reg]     <= fetch_w1;
          cur_left_reg[de_chan_reg]   <= fetch_w1[`RDN_DMA_DESC_LEN];
          fetch_addr_reg[de_chan_reg] <= fetch_after;
          need_fetch_reg[de_chan_reg] <= 1'b1;
        end else if (!next_valid_reg[de_chan_reg]) begin
          next_valid_reg[de_chan_reg] <= 1'b1;
          next_w0_reg[de_chan_reg]    <= fetch_w0;
          next_w1_reg[de_chan_reg]    <= fetch_w1;
          next_w2_reg[de_chan_reg]    <= fetch_w2;
        end
      end

      // ----------------------------------------------------------------------
      // channel reset completes once nothing of the channel is in flight
      // ----------------------------------------------------------------------
      for (c = 0; c < CH; c = c + 1) begin
        if (resetting_reg[c] && !busy_reg[c] && !(job_valid_reg && job_chan_reg == c[3:0]) &&
            !(de_state_reg != DE_IDLE && de_chan_reg == c[3:0]) &&
            !(ret_valid && ret_chan == c[3:0]) && !(reset_request && reg_chan == c[3:0])) begin
          resetting_reg[c]   <= 1'b0;
          cur_valid_reg[c]   <= 1'b0;
          next_valid_reg[c]  <= 1'b0;
          need_fetch_reg[c]  <= 1'b0;
          need_wb_reg[c]     <= 1'b0;
          stopped_reg[c]     <= 1'b0;
          desc_err_reg[c]    <= 1'b0;
          desc_axi_reg[c]    <= 1'b0;
          desc_slip_reg[c]   <= 1'b0;
          subst_pend_reg[c]  <= 16'd0;
          subst_total_reg[c] <= 16'd0;
          frames_reg[c]      <= 16'd0;
          sticky_reg[c]      <= 4'd0;
          cur_left_reg[c]    <= 16'd0;
        end
      end
    end
  end

  // ===========================================================================
  // Register read and reply
  // ===========================================================================
  reg [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    if (is_ctrl)
      read_value = {{(32 - `RDN_DMA_CTRL_W) {1'b0}}, ctrl_reg[reg_chan]} |
        ({31'd0, resetting_reg[reg_chan]} << `RDN_DMA_CTRL_RESET);
    if (is_ring) read_value = {14'd0, ring_reg[reg_chan], 4'd0};
    if (is_desc) read_value = {14'd0, cur_addr_reg[reg_chan], 4'd0};
    if (is_status)
      read_value = {
        20'd0,
        sticky_reg[reg_chan][3],
        sticky_reg[reg_chan][2],
        sticky_reg[reg_chan][1],
        stopped_reg[reg_chan],
        5'd0,
        resetting_reg[reg_chan],
        !cur_valid_reg[reg_chan] && ctrl_reg[reg_chan][`RDN_DMA_CTRL_ENABLE],
        cur_valid_reg[reg_chan]
      };
    if (is_subst) read_value = {16'd0, subst_total_reg[reg_chan]};
    if (is_frames) read_value = {16'd0, frames_reg[reg_chan]};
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
