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
    output wire        rb_ack,
    output wire [31:0] rb_rdata,
    output wire        rb_err,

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
    output wire        err_valid,
    output wire        err_uncorr,
    output wire [ 7:0] err_synd,
    output wire [31:0] err_addr,
    output reg  [15:0] irq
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
  reg          de_stale_reg;
  reg [CH-1:0] port_write_reg;
  reg [CH-1:0] status_busy_reg;

  // ===========================================================================
  // Channel fields for the scheduler and the register checks
  // ===========================================================================
  reg     [             CH-1:0] chan_enable;
  reg     [           2*CH-1:0] chan_kind;
  reg     [           3*CH-1:0] chan_ep;
  reg     [             CH-1:0] chan_left;
  integer                       field;

  always @(*) begin
    for (field = 0; field < CH; field = field + 1) begin
      chan_enable[field]    = ctrl_reg[field][`RDN_DMA_CTRL_ENABLE];
      chan_kind[field*2+:2] = ctrl_reg[field][`RDN_DMA_CTRL_KIND];
      chan_ep[field*3+:3]   = ctrl_reg[field][`RDN_DMA_CTRL_EP];
      chan_left[field]      = (cur_left_reg[field] != 16'd0);
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  wire                       hit;
  wire [                3:0] reg_chan;
  wire                       ctrl_refused;
  wire                       ctrl_write;
  wire [`RDN_DMA_CTRL_W-1:0] ctrl_value;
  wire                       reset_request;
  wire                       enable_rise;
  wire                       ring_write;
  wire [               17:4] ring_value;
  wire                       status_write;
  wire                       subst_write;
  wire                       frames_write;

  rdn_dma_csr #(
      .WINDOW(WINDOW)
  ) u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .rb_req         (rb_req),
      .rb_write       (rb_write),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_wstrb       (rb_wstrb),
      .rb_ack         (rb_ack),
      .rb_rdata       (rb_rdata),
      .rb_err         (rb_err),
      .chan_enable    (chan_enable),
      .chan_kind      (chan_kind),
      .chan_ep        (chan_ep),
      .reg_chan       (reg_chan),
      .reg_ctrl       (ctrl_reg[reg_chan]),
      .reg_ring       (ring_reg[reg_chan]),
      .reg_cur_addr   (cur_addr_reg[reg_chan]),
      .reg_sticky     (sticky_reg[reg_chan][3:1]),
      .reg_stopped    (stopped_reg[reg_chan]),
      .reg_resetting  (resetting_reg[reg_chan]),
      .reg_cur_valid  (cur_valid_reg[reg_chan]),
      .reg_busy       (status_busy_reg[reg_chan]),
      .reg_subst_total(subst_total_reg[reg_chan]),
      .reg_frames     (frames_reg[reg_chan]),
      .hit            (hit),
      .ctrl_refused   (ctrl_refused),
      .ctrl_write     (ctrl_write),
      .ctrl_value     (ctrl_value),
      .reset_request  (reset_request),
      .enable_rise    (enable_rise),
      .ring_write     (ring_write),
      .ring_value     (ring_value),
      .status_write   (status_write),
      .subst_write    (subst_write),
      .frames_write   (frames_write)
  );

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
  wire check_hold;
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
      .check_hold    (check_hold),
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
  // DMEM port and descriptor engine
  // ===========================================================================
  wire        de_req_valid;
  wire        de_req_ready;
  wire        de_req_write;
  wire [14:0] de_req_addr;
  wire [63:0] de_req_wdata;
  wire [ 7:0] de_req_mask;
  wire        de_rsp_valid;

  rdn_dma_port u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .de_req_valid   (de_req_valid),
      .de_req_ready   (de_req_ready),
      .de_req_write   (de_req_write),
      .de_req_addr    (de_req_addr),
      .de_req_wdata   (de_req_wdata),
      .de_req_mask    (de_req_mask),
      .de_rsp_valid   (de_rsp_valid),
      .mover_req_valid(mover_req_valid),
      .mover_req_ready(mover_req_ready),
      .mover_req_write(mover_req_write),
      .mover_req_addr (mover_req_addr),
      .mover_req_wdata(mover_req_wdata),
      .mover_req_mask (mover_req_mask),
      .mover_rsp_valid(mover_rsp_valid),
      .dma_req_valid  (dma_req_valid),
      .dma_req_ready  (dma_req_ready),
      .dma_req_write  (dma_req_write),
      .dma_req_addr   (dma_req_addr),
      .dma_req_wdata  (dma_req_wdata),
      .dma_req_mask   (dma_req_mask),
      .dma_rsp_valid  (dma_rsp_valid)
  );

  wire [ 3:0] de_pick;
  wire        de_start;
  wire [ 3:0] de_chan;
  wire        de_busy;
  wire        de_fetch_done;
  wire [17:4] de_fetch_addr;
  wire [31:0] fetch_w0;
  wire [31:0] fetch_w1;
  wire [31:0] fetch_w2;
  wire        fetch_own;
  wire [17:4] fetch_after;
  wire        de_kill;

  rdn_dma_desc u_desc (
      .clk            (clk),
      .rst_n          (rst_n),
      .need_fetch     (need_fetch_reg),
      .need_wb        (need_wb_reg),
      .resetting      (resetting_reg),
      .de_pick        (de_pick),
      .de_start       (de_start),
      .de_chan_reg    (de_chan),
      .de_busy        (de_busy),
      .pick_fetch_addr(fetch_addr_reg[de_pick]),
      .pick_wb_addr   (wb_addr_reg[de_pick]),
      .pick_wb_status (wb_status_reg[de_pick]),
      .chan_wb_addr   (wb_addr_reg[de_chan]),
      .chan_wb_w1     (wb_w1_reg[de_chan]),
      .chan_ring      (ring_reg[de_chan]),
      .de_fetch_done  (de_fetch_done),
      .de_fetch_addr  (de_fetch_addr),
      .fetch_w0       (fetch_w0),
      .fetch_w1       (fetch_w1),
      .fetch_w2       (fetch_w2),
      .fetch_own      (fetch_own),
      .fetch_after    (fetch_after),
      .de_kill        (de_kill),
      .de_req_valid   (de_req_valid),
      .de_req_ready   (de_req_ready),
      .de_req_write   (de_req_write),
      .de_req_addr    (de_req_addr),
      .de_req_wdata   (de_req_wdata),
      .de_req_mask    (de_req_mask),
      .de_rsp_valid   (de_rsp_valid),
      .dma_rsp_data   (dma_rsp_data)
  );

  // ===========================================================================
  // Scheduler
  // ===========================================================================
  wire [3:0] sched_pick;
  wire       issue;

  rdn_dma_sched u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .chan_enable   (chan_enable),
      .chan_kind     (chan_kind),
      .chan_ep       (chan_ep),
      .chan_left     (chan_left),
      .cur_valid     (cur_valid_reg),
      .busy          (busy_reg),
      .resetting     (resetting_reg),
      .stopped       (stopped_reg),
      .need_wb       (need_wb_reg),
      .need_fetch    (need_fetch_reg),
      .de_busy       (de_busy),
      .de_chan       (de_chan),
      .s_ep_valid    (s_ep_valid),
      .s_ep_ready    (s_ep_ready),
      .src_pending   (src_pending),
      .m_ep_ready    (m_ep_ready),
      .job_valid     (job_valid_reg),
      .job_ready     (job_ready),
      .job_chan      (job_chan_reg),
      .job_src       (job_src_reg),
      .job_ep        (job_ep_reg),
      .sched_pick_reg(sched_pick),
      .issue         (issue)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // enable and reset are already in want_job
  wire [`RDN_DMA_CTRL_W-1:0] pick_ctrl = ctrl_reg[sched_pick];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] pick_kind = pick_ctrl[`RDN_DMA_CTRL_KIND];
  wire pick_subst = !cur_valid_reg[sched_pick];
  wire [ 3:0] pick_width = pick_subst ? pick_ctrl[`RDN_DMA_CTRL_WIDTH] :
      cur_w1_reg[sched_pick][`RDN_DMA_DESC_WIDTH];
  wire [31:0] pick_bytes = {26'd0, pick_width, 2'b00} + 32'd4;
  wire [1:0] pick_mem = pick_ctrl[`RDN_DMA_CTRL_BUF_AXI] ? `RDN_DMA_END_AXI : `RDN_DMA_END_DMEM;

  // ===========================================================================
  // Error events
  // ===========================================================================
  rdn_dma_errq u_errq (
      .clk           (clk),
      .rst_n         (rst_n),
      .ret_valid     (ret_valid),
      .ret_chan      (ret_chan),
      .ret_axi_err   (ret_axi_err),
      .ret_kill      (resetting_reg[ret_chan]),
      .data_err_event(data_err_event),
      .data_fix_event(data_fix_event),
      .data_err_addr (data_err_addr),
      .refuse        (hit && ctrl_refused),
      .refuse_chan   (reg_chan),
      .check_hold    (check_hold),
      .err_valid     (err_valid),
      .err_uncorr    (err_uncorr),
      .err_synd      (err_synd),
      .err_addr      (err_addr)
  );

  // ===========================================================================
  // Channel state updates
  // ===========================================================================
  wire    restart = ctrl_write && enable_rise && !reset_request;
  integer c;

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
      de_stale_reg     <= 1'b0;
      irq              <= {CH{1'b0}};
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
      irq <= {CH{1'b0}};

      // ----------------------------------------------------------------------
      // registers
      // ----------------------------------------------------------------------
      if (ctrl_write) begin
        ctrl_reg[reg_chan] <= ctrl_value & ~(`RDN_DMA_CTRL_W'(1) << `RDN_DMA_CTRL_RESET);
        if (reset_request) begin
          resetting_reg[reg_chan] <= 1'b1;
          ctrl_reg[reg_chan]      <= {`RDN_DMA_CTRL_W{1'b0}};
        end
      end
      if (ring_write) ring_reg[reg_chan] <= ring_value;
      if (status_write) sticky_reg[reg_chan] <= sticky_reg[reg_chan] & ~rb_wdata[11:8];
      if (subst_write) subst_total_reg[reg_chan] <= 16'd0;
      if (frames_write) frames_reg[reg_chan] <= 16'd0;

      // ----------------------------------------------------------------------
      // job issue
      // ----------------------------------------------------------------------
      if (job_valid_reg && job_ready) job_valid_reg <= 1'b0;
      if (issue) begin
        job_valid_reg             <= 1'b1;
        job_chan_reg              <= sched_pick;
        job_ep_reg                <= pick_ctrl[`RDN_DMA_CTRL_EP];
        job_count_reg             <= pick_width;
        job_src_addr_reg          <= cur_ptr_reg[sched_pick];
        job_dst_addr_reg          <= cur_ptr_reg[sched_pick];
        busy_reg[sched_pick]      <= 1'b1;
        subst_job_reg[sched_pick] <= pick_subst;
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
            job_dst_addr_reg <= cur_ptr2_reg[sched_pick];
          end
        endcase
        if (pick_subst) begin
          // the ring is polled once for every frame substituted or dropped
          subst_pend_reg[sched_pick]  <= subst_pend_reg[sched_pick] + 16'd1;
          subst_total_reg[sched_pick] <= subst_total_reg[sched_pick] + 16'd1;
          need_fetch_reg[sched_pick]  <= 1'b1;
          desc_slip_reg[sched_pick]   <= 1'b1;
          sticky_reg[sched_pick][2]   <= 1'b1;
          irq[sched_pick]             <= 1'b1;
        end else begin
          cur_left_reg[sched_pick] <= cur_left_reg[sched_pick] - 16'd1;
          cur_ptr_reg[sched_pick]  <= cur_ptr_reg[sched_pick] + pick_bytes;
          cur_ptr2_reg[sched_pick] <= cur_ptr2_reg[sched_pick] + pick_bytes;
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
        end
        // keep polling an unowned next descriptor once per frame
        if (cur_valid_reg[ret_chan] && !next_valid_reg[ret_chan]) need_fetch_reg[ret_chan] <= 1'b1;
      end

      // ----------------------------------------------------------------------
      // descriptor completion, or a stop on an AXI error
      // ----------------------------------------------------------------------
      for (c = 0; c < CH; c = c + 1) begin
        if (cur_valid_reg[c] && !busy_reg[c] && !need_wb_reg[c] && !resetting_reg[c] &&
            ((cur_left_reg[c] == 16'd0) || stopped_reg[c]) &&
            !(issue && sched_pick == c[3:0]) && !(ret_valid && ret_chan == c[3:0]) &&
            !(de_busy && de_chan == c[3:0]) &&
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
          // Drop a prefetched copy of the completing descriptor itself (a
          // ring of one) and read the descriptor again after its write-back,
          // because the copy still shows OWN set.
          if (next_valid_reg[c] && !stopped_reg[c] && (fetch_addr_reg[c] != cur_addr_reg[c])) begin
            cur_addr_reg[c] <= fetch_addr_reg[c];
            cur_ptr_reg[c] <= next_w0_reg[c];
            cur_ptr2_reg[c] <= next_w2_reg[c];
            cur_w1_reg[c] <= next_w1_reg[c];
            cur_left_reg[c] <= next_w1_reg[c][`RDN_DMA_DESC_LEN];
            next_valid_reg[c] <= 1'b0;
            fetch_addr_reg[c] <= next_w1_reg[c][`RDN_DMA_DESC_WRAP] ? ring_reg[c] : fetch_addr_reg[c] + 14'd1;
            need_fetch_reg[c] <= 1'b1;
          end else begin
            cur_valid_reg[c]  <= 1'b0;
            next_valid_reg[c] <= 1'b0;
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
      if (de_fetch_done && !de_kill && !de_stale_reg && fetch_own) begin
        if (!cur_valid_reg[de_chan]) begin
          cur_valid_reg[de_chan]  <= 1'b1;
          cur_addr_reg[de_chan]   <= de_fetch_addr;
          cur_ptr_reg[de_chan]    <= fetch_w0;
          cur_ptr2_reg[de_chan]   <= fetch_w2;
          cur_w1_reg[de_chan]     <= fetch_w1;
          cur_left_reg[de_chan]   <= fetch_w1[`RDN_DMA_DESC_LEN];
          fetch_addr_reg[de_chan] <= fetch_after;
          need_fetch_reg[de_chan] <= 1'b1;
        end else if (!next_valid_reg[de_chan]) begin
          next_valid_reg[de_chan] <= 1'b1;
          next_w0_reg[de_chan]    <= fetch_w0;
          next_w1_reg[de_chan]    <= fetch_w1;
          next_w2_reg[de_chan]    <= fetch_w2;
        end
      end

      // ----------------------------------------------------------------------
      // channel reset completes once nothing of the channel is in flight
      // ----------------------------------------------------------------------
      for (c = 0; c < CH; c = c + 1) begin
        if (resetting_reg[c] && !busy_reg[c] && !(job_valid_reg && job_chan_reg == c[3:0]) &&
            !(de_busy && de_chan == c[3:0]) &&
            !(ret_valid && ret_chan == c[3:0]) && !(reset_request && reg_chan == c[3:0])) begin
          resetting_reg[c]   <= 1'b0;
          cur_valid_reg[c]   <= 1'b0;
          next_valid_reg[c]  <= 1'b0;
          need_fetch_reg[c]  <= ctrl_reg[c][`RDN_DMA_CTRL_ENABLE];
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

      // ----------------------------------------------------------------------
      // ENABLE rise: start again at CH_RING
      // ----------------------------------------------------------------------
      // The held and prefetched descriptors are given up without a
      // write-back, and a fetch of the channel already under way is marked
      // stale so that its words are dropped when they arrive. A write-back
      // that is pending or under way still goes to its own address, ahead
      // of the new fetch. These updates come last because they override
      // the completion and the fetch result of the same cycle.
      if (de_start) de_stale_reg <= 1'b0;
      if (restart) begin
        cur_valid_reg[reg_chan]  <= 1'b0;
        next_valid_reg[reg_chan] <= 1'b0;
        cur_addr_reg[reg_chan]   <= ring_reg[reg_chan];
        fetch_addr_reg[reg_chan] <= ring_reg[reg_chan];
        need_fetch_reg[reg_chan] <= !stopped_reg[reg_chan];
        if (de_busy ? (de_chan == reg_chan) : (de_start && de_pick == reg_chan))
          de_stale_reg <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Channel activity for CH_STATUS.BUSY
  // ===========================================================================
  // A DMEM write waits in the port register after the engine that issued it
  // has moved on. Each descriptor write and each job that retires while a
  // write waits there marks its channel until the port hands the write on.
  wire [CH-1:0] de_write_chan = (de_req_valid && de_req_ready && de_req_write) ?
      (16'd1 << de_chan) : 16'd0;
  wire [CH-1:0] ret_write_chan = (ret_valid && dma_req_valid && dma_req_write && !dma_req_ready) ?
      (16'd1 << ret_chan) : 16'd0;
  reg [CH-1:0] status_busy_next;
  integer busy_index;

  always @(*) begin
    for (busy_index = 0; busy_index < CH; busy_index = busy_index + 1) begin
      status_busy_next[busy_index] = busy_reg[busy_index] || need_fetch_reg[busy_index] ||
          need_wb_reg[busy_index] || resetting_reg[busy_index] ||
          port_write_reg[busy_index] ||
          (cur_valid_reg[busy_index] && (!chan_left[busy_index] || stopped_reg[busy_index])) ||
          (de_busy && de_chan == busy_index[3:0]) ||
          (issue && sched_pick == busy_index[3:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      port_write_reg  <= {CH{1'b0}};
      status_busy_reg <= {CH{1'b0}};
    end else begin
      port_write_reg  <= (dma_req_ready ? {CH{1'b0}} : port_write_reg) | de_write_chan | ret_write_chan;
      status_busy_reg <= status_busy_next;
    end
  end

endmodule
