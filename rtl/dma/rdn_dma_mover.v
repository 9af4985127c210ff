// =============================================================================
// rdn_dma_mover.v : DMA frame buffers, memory and endpoint movers
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_dma_regs.vh"

module rdn_dma_mover (
    input wire clk,
    input wire rst_n,

    // jobs from the channel scheduler
    input  wire        job_valid,
    output wire        job_ready,
    input  wire [ 3:0] job_chan,
    input  wire [ 1:0] job_src,
    input  wire [ 1:0] job_dst,
    input  wire [ 2:0] job_ep,
    input  wire [ 3:0] job_count,
    input  wire [31:0] job_src_addr,
    input  wire [31:0] job_dst_addr,

    // retired jobs
    output reg         ret_valid,
    output reg  [ 3:0] ret_chan,
    output reg         ret_axi_err,
    output reg         ret_data_err,
    output reg         ret_cut,
    output reg         ret_lost,
    input  wire [15:0] chan_kill,

    // sources with a frame still to fill, and a hold on frame checks
    output reg  [7:0] src_pending,
    input  wire       check_hold,

    // stream endpoints
    input  wire [  7:0] s_ep_valid,
    output reg  [  7:0] s_ep_ready,
    input  wire [255:0] s_ep_data,
    input  wire [  7:0] s_ep_par,
    input  wire [  7:0] s_ep_last,
    output wire [  7:0] m_ep_valid,
    input  wire [  7:0] m_ep_ready,
    input  wire [  7:0] m_ep_closed,
    output wire [255:0] m_ep_data,
    output wire [  7:0] m_ep_par,
    output wire [  7:0] m_ep_last,

    // DMEM data requests, through the DMA arbiter
    output reg         mem_req_valid,
    input  wire        mem_req_ready,
    output reg         mem_req_write,
    output reg  [14:0] mem_req_addr,
    output reg  [63:0] mem_req_wdata,
    output reg  [ 7:0] mem_req_mask,
    input  wire        mem_rsp_valid,
    input  wire [63:0] mem_rsp_data,
    input  wire [ 1:0] mem_rsp_err,

    // AXI
    output reg          dma_ar_valid,
    input  wire         dma_ar_ready,
    output reg  [  1:0] dma_ar_id,
    output reg  [ 31:0] dma_ar_addr,
    output reg  [  7:0] dma_ar_len,
    input  wire         dma_r_valid,
    output wire         dma_r_ready,
    input  wire [  1:0] dma_r_id,
    input  wire [127:0] dma_r_data,
    input  wire [  1:0] dma_r_resp,
    input  wire         dma_r_last,
    output reg          dma_aw_valid,
    input  wire         dma_aw_ready,
    output reg  [  1:0] dma_aw_id,
    output reg  [ 31:0] dma_aw_addr,
    output reg  [  7:0] dma_aw_len,
    output reg          dma_w_valid,
    input  wire         dma_w_ready,
    output wire [127:0] dma_w_data,
    output wire [ 15:0] dma_w_strb,
    output reg          dma_w_last,
    input  wire         dma_b_valid,
    output wire         dma_b_ready,
    input  wire [  1:0] dma_b_id,
    input  wire [  1:0] dma_b_resp,

    // data error and corrected frame events
    output reg        data_err_event,
    output reg        data_fix_event,
    output reg [31:0] data_err_addr
);

  localparam ENTRIES = 4;
  localparam SAMPLES = 16;
  localparam TAG_DEPTH = 8;

  // ===========================================================================
  // Entries
  // ===========================================================================
  reg  [        3:0] chan_reg                                        [        0:ENTRIES-1];
  reg  [        1:0] src_reg                                         [        0:ENTRIES-1];
  reg  [        1:0] dst_reg                                         [        0:ENTRIES-1];
  reg  [        2:0] ep_reg                                          [        0:ENTRIES-1];
  reg  [        3:0] count_reg                                       [        0:ENTRIES-1];
  reg  [       31:0] src_addr_reg                                    [        0:ENTRIES-1];
  reg  [       31:0] dst_addr_reg                                    [        0:ENTRIES-1];
  reg  [ENTRIES-1:0] silent_reg;
  reg  [ENTRIES-1:0] axi_err_reg;
  reg  [ENTRIES-1:0] data_err_reg;
  reg  [ENTRIES-1:0] filled_reg;
  reg  [ENTRIES-1:0] drained_reg;
  reg  [ENTRIES-1:0] cut_reg;
  reg  [ENTRIES-1:0] lost_reg;
  reg  [        1:0] b_open_reg                                      [        0:ENTRIES-1];
  reg  [ENTRIES-1:0] r_split_reg;

  reg  [        2:0] alloc_ptr_reg;
  reg  [        2:0] fill_ptr_reg;
  reg  [        2:0] drain_ptr_reg;
  reg  [        2:0] retire_ptr_reg;

  wire [        1:0] alloc_entry = alloc_ptr_reg[1:0];
  wire [        1:0] fill_entry = fill_ptr_reg[1:0];
  wire [        1:0] drain_entry = drain_ptr_reg[1:0];
  wire [        1:0] retire_entry = retire_ptr_reg[1:0];

  wire               job_take = job_valid && job_ready;
  wire               fill_busy = (fill_ptr_reg != alloc_ptr_reg);
  wire               drain_busy = (drain_ptr_reg != fill_ptr_reg);
  wire               retire_busy = (retire_ptr_reg != drain_ptr_reg);

  assign job_ready = ((alloc_ptr_reg - retire_ptr_reg) != 3'd4);

  // ===========================================================================
  // Split at 4 KiB
  // ===========================================================================
  // A frame that crosses a 4 KiB boundary goes out as two bursts with the
  // entry's ID, the first up to the boundary and the second from it. Once
  // the first burst is issued, the second is issued too, also for a killed
  // entry, so that the beats of the frame stay one sequence.
  function [8:0] page_end;
    input [7:0] beat;
    input [7:0] length;
    begin
      page_end = {1'b0, beat} + {1'b0, length};
    end
  endfunction

  // killed entries still finish every bus transfer they have started
  wire fill_kill = chan_kill[chan_reg[fill_entry]];
  wire drain_kill = chan_kill[chan_reg[drain_entry]];

  // A reset zeroes sink samples and write strobes from the next transfer on,
  // so a transfer already offered keeps its payload.
  reg  out_kill_reg;
  wire out_held;

  // ===========================================================================
  // AXI burst geometry: lanes of 32-bit samples in 128-bit beats
  // ===========================================================================
  function [7:0] burst_len;
    input [1:0] offset;
    input [3:0] count;
    begin
      burst_len = ((({6'd0, offset} + {4'd0, count} + 8'd4) >> 2) - 8'd1);
    end
  endfunction

  // ===========================================================================
  // Fill stage
  // ===========================================================================
  reg [3:0] fill_index_reg;
  reg fill_flush_reg;
  wire [1:0] fill_src = src_reg[fill_entry];
  wire [2:0] fill_ep = ep_reg[fill_entry];
  wire       fill_ep_take = fill_busy && (fill_src == `RDN_DMA_END_EP) && s_ep_valid[fill_ep] &&
      s_ep_ready[fill_ep];

  // A source drops valid under a fill only when it is reset, so the frame
  // ends there and its entry is written out as zeros.
  wire fill_ep_cut = fill_busy && (fill_src == `RDN_DMA_END_EP) && !s_ep_valid[fill_ep] &&
      s_ep_ready[fill_ep];
  wire fill_ep_last = s_ep_last[fill_ep];
  wire fill_dmem = fill_busy && (fill_src == `RDN_DMA_END_DMEM);
  wire fill_axi = fill_busy && (fill_src == `RDN_DMA_END_AXI) && !fill_kill;
  wire [7:0] fill_len = burst_len(src_addr_reg[fill_entry][3:2], count_reg[fill_entry]);
  wire [8:0] fill_end = page_end(src_addr_reg[fill_entry][11:4], fill_len);
  wire fill_split = fill_end[8];
  reg ar_rest_reg;

  // DMEM read tags in request order
  reg [5:0] tag_reg[0:TAG_DEPTH-1];
  reg [3:0] tag_wr_reg;
  reg [3:0] tag_rd_reg;
  wire tag_full = ((tag_wr_reg - tag_rd_reg) == TAG_DEPTH);
  wire read_issue = mem_req_valid && mem_req_ready && !mem_req_write;

  // ===========================================================================
  // Drain stage
  // ===========================================================================
  reg [3:0] drain_index_reg;
  reg drain_mute_reg;
  reg drain_go_reg;
  reg drain_skip_reg;
  reg drain_sent_reg;
  reg aw_done_reg;
  reg [3:0] w_beat_reg;
  wire [1:0] drain_dst = dst_reg[drain_entry];
  wire [2:0] drain_ep = ep_reg[drain_entry];
  wire drain_ready = drain_busy && filled_reg[drain_entry] && !check_hold;
  wire [7:0] drain_len = burst_len(dst_addr_reg[drain_entry][3:2], count_reg[drain_entry]);
  wire [8:0] drain_end = page_end(dst_addr_reg[drain_entry][11:4], drain_len);
  wire drain_split = drain_end[8];
  wire [7:0] drain_first_len = ~dst_addr_reg[drain_entry][11:4];
  reg aw_rest_reg;

  // beats of the second burst wait until its address is taken
  wire w_wait_rest = drain_split && (w_beat_reg > drain_first_len[3:0]) &&
      !(aw_rest_reg && !dma_aw_valid);

  // Every sample of the drain entry is decoded at once, so the whole frame is
  // judged before its first sample leaves, and a read only selects a sample.
  // A sample that has become uncorrectable since the judgement goes to a sink
  // with inverted parity, so that the sink's store marks it, and to memory as
  // zero, with a data error.
  wire [SAMPLES-1:0] drain_uncorr;
  wire [SAMPLES-1:0] drain_fixed;
  wire [SAMPLES*33-1:0] drain_words;
  reg [SAMPLES-1:0] drain_in_frame;
  integer frame_index;

  always @(*) begin
    for (frame_index = 0; frame_index < SAMPLES; frame_index = frame_index + 1) begin
      drain_in_frame[frame_index] = (frame_index <= count_reg[drain_entry]);
    end
  end

  wire drain_par_err = |drain_uncorr && !silent_reg[drain_entry];
  wire drain_corr = |drain_fixed && !silent_reg[drain_entry];
  wire [32:0] drain_sample = drain_words[drain_index_reg*33+:33];
  wire drain_zero = drain_mute_reg || silent_reg[drain_entry];
  wire drain_to_mem = (drain_dst == `RDN_DMA_END_DMEM) || (drain_dst == `RDN_DMA_END_AXI);
  wire drain_late_bad = drain_go_reg && !drain_zero && drain_to_mem && |drain_uncorr &&
      !data_err_reg[drain_entry] && !axi_err_reg[drain_entry];
  wire drain_mem_zero = drain_zero || (drain_to_mem && drain_uncorr[drain_index_reg]);

  // A single-bit error that arises after the judgement is corrected as it is
  // read, and the frame is logged as corrected once, at the end of its drain.
  reg  drain_corr_reg;
  reg  drain_late_reg;
  wire drain_late_fix = drain_go_reg && !drain_zero && !drain_corr_reg && |drain_fixed;
  wire [31:0] drain_value = drain_mem_zero ? 32'd0 : drain_sample[31:0];
  wire drain_par_bit = drain_zero ? 1'b0 : drain_sample[32];
  wire [17:2] drain_byte_addr = dst_addr_reg[drain_entry][17:2] + {12'd0, drain_index_reg};

  wire ep_spare_valid;
  wire ep_pop;
  wire ep_main_last;
  wire ep_push;
  wire [33:0] ep_push_sample;

  // A frame to a sink ends when the sink takes its last sample, so nothing of
  // the entry is left in the skid buffer once it retires.
  wire drain_ep_done = drain_go_reg && (drain_dst == `RDN_DMA_END_EP) && ep_pop && ep_main_last;
  wire        drain_dmem_step = drain_go_reg && (drain_dst == `RDN_DMA_END_DMEM) &&
      mem_req_valid && mem_req_write && mem_req_ready;
  wire        drain_dmem_done = drain_go_reg && (drain_dst == `RDN_DMA_END_DMEM) &&
      (drain_kill || (drain_dmem_step && (drain_index_reg == count_reg[drain_entry])));
  wire drain_w_step = dma_w_valid && dma_w_ready;
  wire        drain_axi_done = drain_go_reg && (drain_dst == `RDN_DMA_END_AXI) &&
      ((!aw_done_reg && !dma_aw_valid && drain_kill) ||
       (drain_w_step && (w_beat_reg == drain_len[3:0])));
  wire drain_none_done = drain_go_reg && (drain_dst == `RDN_DMA_END_NONE);
  wire drain_to_ep;
  wire drain_ep_skip = drain_go_reg && (drain_dst == `RDN_DMA_END_EP) && drain_skip_reg;

  // A reset that comes before the first sample of a frame is pushed drops
  // the frame, because only a frame already started on the sink is
  // completed with zeros.
  wire drain_ep_drop = drain_go_reg && (drain_dst == `RDN_DMA_END_EP) && !drain_skip_reg &&
      drain_kill && (drain_index_reg == 4'd0);

  // A sink that closes takes no more of its frame, so the offer is withdrawn
  // and the rest of the entry is dropped.
  wire drain_ep_closed = drain_go_reg && (drain_dst == `RDN_DMA_END_EP) && !drain_skip_reg &&
      m_ep_closed[drain_ep];
  wire        drain_done = drain_ep_done || drain_dmem_done || drain_axi_done || drain_none_done ||
      drain_ep_skip || drain_ep_drop || drain_ep_closed;

  // ===========================================================================
  // DMEM requests: drain writes ahead of fill reads
  // ===========================================================================
  // A reset withdraws the next DMEM write at once. The request handshake is
  // inside the DMA, and a write already in the port register still lands.
  wire want_write = drain_go_reg && (drain_dst == `RDN_DMA_END_DMEM) && !drain_kill;
  wire want_read = fill_dmem && !tag_full && (fill_index_reg <= count_reg[fill_entry]) &&
      !fill_flush_reg;
  wire [17:3] fill_byte_addr = src_addr_reg[fill_entry][17:3] + {12'd0, fill_index_reg[3:1]} +
      {14'd0, src_addr_reg[fill_entry][2] & fill_index_reg[0]};

  always @(*) begin
    mem_req_valid = want_write || want_read;
    mem_req_write = want_write;
    if (want_write) begin
      mem_req_addr  = drain_byte_addr[17:3];
      mem_req_wdata = {drain_value, drain_value};
      mem_req_mask  = drain_byte_addr[2] ? 8'hF0 : 8'h0F;
    end else begin
      mem_req_addr  = fill_byte_addr;
      mem_req_wdata = 64'd0;
      mem_req_mask  = 8'hFF;
    end
  end

  // ===========================================================================
  // AXI read responses and write responses
  // ===========================================================================
  assign dma_r_ready = 1'b1;
  assign dma_b_ready = 1'b1;

  reg [3:0] r_beat_reg[0:ENTRIES-1];

  // ===========================================================================
  // Sequential state
  // ===========================================================================
  wire [5:0] tag_head = tag_reg[tag_rd_reg[2:0]];
  wire [1:0] rsp_entry = tag_head[5:4];
  wire [3:0] rsp_index = tag_head[3:0];
  wire [31:0] rsp_word = src_addr_reg[rsp_entry][2] ^ rsp_index[0] ? mem_rsp_data[63:32] :
      mem_rsp_data[31:0];

  // A DMEM response is registered before its check bits are computed,
  // because the DMEM correction and the encoder do not fit in one cycle.
  reg        rsp_valid_reg;
  reg [ 1:0] rsp_entry_reg;
  reg [ 3:0] rsp_index_reg;
  reg [31:0] rsp_word_reg;
  reg        rsp_uncorr_reg;

  wire fill_ep_done = fill_ep_take && fill_ep_last;
  wire fill_dmem_done = fill_dmem && read_issue && (fill_index_reg == count_reg[fill_entry]);
  wire fill_axi_done = fill_busy && (fill_src == `RDN_DMA_END_AXI) && dma_ar_valid && dma_ar_ready &&
      (ar_rest_reg || !fill_split);
  wire       fill_skip = fill_busy && !ar_rest_reg && ((fill_src == `RDN_DMA_END_NONE) ||
      (fill_kill && (fill_src == `RDN_DMA_END_AXI) && !dma_ar_valid));
  wire fill_done = fill_ep_done || fill_ep_cut || fill_dmem_done || fill_axi_done || fill_skip;

  // A source that withdraws an offer while its job waits behind the fill of
  // another entry may offer its next frame before the job fills. The job then
  // takes a whole frame, so the withdrawn one is marked lost on the entry.
  reg  [7:0] offer_wait_reg;
  reg  [7:0] src_gone_reg;
  wire [7:0] src_withdrawn = offer_wait_reg & ~s_ep_valid & ~s_ep_ready & src_pending;
  wire [7:0] fill_ep_end = (fill_done && (fill_src == `RDN_DMA_END_EP)) ? (8'd1 << fill_ep) : 8'd0;

  integer entry_index;

  wire [31:0] ep_word = s_ep_data[fill_ep*32+:32];

  // ===========================================================================
  // Frame buffer
  // ===========================================================================
  rdn_dma_buf #(
      .ENTRIES(ENTRIES),
      .SAMPLES(SAMPLES)
  ) u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .ep_we         (fill_ep_take && !fill_flush_reg && (fill_index_reg <= count_reg[fill_entry])),
      .ep_index      ({fill_entry, fill_index_reg}),
      .ep_word       (ep_word),
      .ep_par        (s_ep_par[fill_ep]),
      .rsp_we        (rsp_valid_reg),
      .rsp_index     ({rsp_entry_reg, rsp_index_reg}),
      .rsp_word      (rsp_word_reg),
      .r_valid       (dma_r_valid),
      .r_id          (dma_r_id),
      .r_beat        (r_beat_reg[dma_r_id]),
      .r_offset      (src_addr_reg[dma_r_id][3:2]),
      .r_count       (count_reg[dma_r_id]),
      .r_data        (dma_r_data),
      .drain_entry   (drain_entry),
      .drain_in_frame(drain_in_frame),
      .drain_uncorr  (drain_uncorr),
      .drain_fixed   (drain_fixed),
      .drain_words   (drain_words),
      .w_beat        (w_beat_reg),
      .w_offset      (dst_addr_reg[drain_entry][3:2]),
      .w_count       (count_reg[drain_entry]),
      .w_zero        (drain_zero),
      .w_kill        (out_kill_reg),
      .w_data        (dma_w_data),
      .w_strb        (dma_w_strb)
  );


  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_reg   <= 3'd0;
      fill_ptr_reg    <= 3'd0;
      drain_ptr_reg   <= 3'd0;
      retire_ptr_reg  <= 3'd0;
      fill_index_reg  <= 4'd0;
      fill_flush_reg  <= 1'b0;
      drain_index_reg <= 4'd0;
      drain_mute_reg  <= 1'b0;
      drain_go_reg    <= 1'b0;
      drain_skip_reg  <= 1'b0;
      drain_sent_reg  <= 1'b0;
      drain_corr_reg  <= 1'b0;
      drain_late_reg  <= 1'b0;
      out_kill_reg    <= 1'b0;
      aw_done_reg     <= 1'b0;
      w_beat_reg      <= 4'd0;
      ar_rest_reg     <= 1'b0;
      aw_rest_reg     <= 1'b0;
      r_split_reg     <= {ENTRIES{1'b0}};
      tag_wr_reg      <= 4'd0;
      tag_rd_reg      <= 4'd0;
      rsp_valid_reg   <= 1'b0;
      rsp_entry_reg   <= 2'd0;
      rsp_index_reg   <= 4'd0;
      rsp_word_reg    <= 32'd0;
      rsp_uncorr_reg  <= 1'b0;
      silent_reg      <= {ENTRIES{1'b0}};
      axi_err_reg     <= {ENTRIES{1'b0}};
      data_err_reg    <= {ENTRIES{1'b0}};
      filled_reg      <= {ENTRIES{1'b0}};
      drained_reg     <= {ENTRIES{1'b0}};
      dma_ar_valid    <= 1'b0;
      dma_ar_id       <= 2'd0;
      dma_ar_addr     <= 32'd0;
      dma_ar_len      <= 8'd0;
      dma_aw_valid    <= 1'b0;
      dma_aw_id       <= 2'd0;
      dma_aw_addr     <= 32'd0;
      dma_aw_len      <= 8'd0;
      ret_valid       <= 1'b0;
      ret_chan        <= 4'd0;
      ret_axi_err     <= 1'b0;
      ret_data_err    <= 1'b0;
      ret_cut         <= 1'b0;
      ret_lost        <= 1'b0;
      cut_reg         <= {ENTRIES{1'b0}};
      lost_reg        <= {ENTRIES{1'b0}};
      offer_wait_reg  <= 8'd0;
      src_gone_reg    <= 8'd0;
      data_err_event  <= 1'b0;
      data_fix_event  <= 1'b0;
      data_err_addr   <= 32'd0;
      for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
        r_beat_reg[entry_index] <= 4'd0;
        b_open_reg[entry_index] <= 2'd0;
        chan_reg[entry_index]   <= 4'd0;
        src_reg[entry_index]    <= `RDN_DMA_END_NONE;
        dst_reg[entry_index]    <= `RDN_DMA_END_NONE;
        ep_reg[entry_index]     <= 3'd0;
        count_reg[entry_index]  <= 4'd0;
      end
    end else begin
      ret_valid      <= 1'b0;
      data_err_event <= 1'b0;
      data_fix_event <= 1'b0;

      // allocate
      if (job_take) begin
        alloc_ptr_reg             <= alloc_ptr_reg + 3'd1;
        chan_reg[alloc_entry]     <= job_chan;
        src_reg[alloc_entry]      <= job_src;
        dst_reg[alloc_entry]      <= job_dst;
        ep_reg[alloc_entry]       <= job_ep;
        count_reg[alloc_entry]    <= job_count;
        src_addr_reg[alloc_entry] <= job_src_addr;
        dst_addr_reg[alloc_entry] <= job_dst_addr;
        silent_reg[alloc_entry]   <= (job_src == `RDN_DMA_END_NONE);
        axi_err_reg[alloc_entry]  <= 1'b0;
        data_err_reg[alloc_entry] <= 1'b0;
        filled_reg[alloc_entry]   <= 1'b0;
        drained_reg[alloc_entry]  <= 1'b0;
        cut_reg[alloc_entry]      <= 1'b0;
        lost_reg[alloc_entry]     <= 1'b0;
        r_split_reg[alloc_entry]  <= 1'b0;
        r_beat_reg[alloc_entry]   <= 4'd0;
      end

      // offers withdrawn while a job waits behind another fill
      offer_wait_reg <= s_ep_valid & ~s_ep_ready;
      src_gone_reg   <= (src_gone_reg | src_withdrawn) & ~fill_ep_end;

      // fill from an endpoint, counting samples against the frame width
      if (fill_ep_take) begin
        if ((fill_ep_last && (fill_index_reg != count_reg[fill_entry])) ||
            (!fill_ep_last && (fill_index_reg == count_reg[fill_entry]))) begin
          data_err_reg[fill_entry] <= 1'b1;
        end
        fill_index_reg <= fill_index_reg + 4'd1;
        if (fill_index_reg == count_reg[fill_entry] && !fill_ep_last) begin
          fill_flush_reg <= 1'b1;
        end
      end

      // fill from DMEM, one sample a request
      if (fill_dmem && read_issue) begin
        tag_reg[tag_wr_reg[2:0]] <= {fill_entry, fill_index_reg};
        tag_wr_reg               <= tag_wr_reg + 4'd1;
        fill_index_reg           <= fill_index_reg + 4'd1;
      end

      // fill from AXI: one read burst, or two across 4 KiB; data returns by ID
      if (fill_axi && !dma_ar_valid && !ar_rest_reg) begin
        dma_ar_valid             <= 1'b1;
        dma_ar_id                <= fill_entry;
        dma_ar_addr              <= {src_addr_reg[fill_entry][31:4], 4'd0};
        dma_ar_len               <= fill_split ? ~src_addr_reg[fill_entry][11:4] : fill_len;
        r_split_reg[fill_entry]  <= fill_split;
      end
      if (fill_busy && (fill_src == `RDN_DMA_END_AXI) && ar_rest_reg && !dma_ar_valid) begin
        dma_ar_valid <= 1'b1;
        dma_ar_id    <= fill_entry;
        dma_ar_addr  <= {src_addr_reg[fill_entry][31:12] + 20'd1, 12'd0};
        dma_ar_len   <= fill_end[7:0];
      end
      if (dma_ar_valid && dma_ar_ready) begin
        dma_ar_valid <= 1'b0;
        ar_rest_reg  <= !ar_rest_reg && fill_split;
      end

      if (fill_done) begin
        fill_ptr_reg   <= fill_ptr_reg + 3'd1;
        fill_index_reg <= 4'd0;
        fill_flush_reg <= 1'b0;
        if (fill_src == `RDN_DMA_END_EP || fill_skip) begin
          filled_reg[fill_entry] <= 1'b1;
          if (fill_skip) silent_reg[fill_entry] <= 1'b1;
        end
        if (fill_ep_cut) begin
          cut_reg[fill_entry]      <= 1'b1;
          silent_reg[fill_entry]   <= 1'b1;
          data_err_reg[fill_entry] <= 1'b0;
        end
        if (fill_src == `RDN_DMA_END_EP && src_gone_reg[fill_ep] && !fill_ep_cut) begin
          lost_reg[fill_entry] <= 1'b1;
        end
      end

      // DMEM read responses, stored one cycle later
      rsp_valid_reg <= mem_rsp_valid;
      if (mem_rsp_valid) begin
        tag_rd_reg     <= tag_rd_reg + 4'd1;
        rsp_entry_reg  <= rsp_entry;
        rsp_index_reg  <= rsp_index;
        rsp_word_reg   <= rsp_word;
        rsp_uncorr_reg <= (mem_rsp_err == `RDN_DMEM_ERR_UNCORR);
      end
      if (rsp_valid_reg) begin
        if (rsp_uncorr_reg) data_err_reg[rsp_entry_reg] <= 1'b1;
        if (rsp_index_reg == count_reg[rsp_entry_reg]) filled_reg[rsp_entry_reg] <= 1'b1;
      end

      // AXI read data
      if (dma_r_valid) begin
        r_beat_reg[dma_r_id] <= r_beat_reg[dma_r_id] + 4'd1;
        if (dma_r_resp != `RDN_AXI_RESP_OKAY) axi_err_reg[dma_r_id] <= 1'b1;
        if (dma_r_last) r_split_reg[dma_r_id] <= 1'b0;
        if (dma_r_last && !r_split_reg[dma_r_id]) filled_reg[dma_r_id] <= 1'b1;
      end

      // drain start: the whole frame is checked first
      if (drain_ready && !drain_go_reg) begin
        drain_go_reg    <= 1'b1;
        drain_index_reg <= 4'd0;
        drain_mute_reg  <= drain_par_err || data_err_reg[drain_entry] || axi_err_reg[drain_entry];
        drain_skip_reg  <= drain_kill;
        drain_sent_reg  <= 1'b0;
        drain_corr_reg  <= drain_corr;
        drain_late_reg  <= 1'b0;
        aw_done_reg     <= 1'b0;
        aw_rest_reg     <= 1'b0;
        w_beat_reg      <= 4'd0;
        if ((drain_par_err || data_err_reg[drain_entry]) && !axi_err_reg[drain_entry]) begin
          data_err_reg[drain_entry] <= 1'b1;
          data_err_event            <= 1'b1;
          data_err_addr             <= dst_addr_reg[drain_entry];
        end else if (drain_corr && !axi_err_reg[drain_entry]) begin
          data_fix_event <= 1'b1;
          data_err_addr  <= dst_addr_reg[drain_entry];
        end
      end

      // an error that arises in a memory drain after the judgement
      if (drain_late_bad) begin
        data_err_reg[drain_entry] <= 1'b1;
        data_err_event            <= 1'b1;
        data_err_addr             <= dst_addr_reg[drain_entry];
      end

      if (drain_dmem_step) begin
        drain_index_reg <= drain_index_reg + 4'd1;
      end
      if (!out_held) begin
        out_kill_reg <= drain_kill;
      end
      if (ep_push) begin
        drain_index_reg <= drain_index_reg + 4'd1;
        if (ep_push_sample[33]) drain_sent_reg <= 1'b1;
      end

      // drain to AXI: address, then the beats; the second address of a split
      // frame follows the first, while the first burst's beats go out
      if (drain_go_reg && (drain_dst == `RDN_DMA_END_AXI) && !aw_done_reg && !dma_aw_valid &&
          !drain_kill) begin
        dma_aw_valid <= 1'b1;
        dma_aw_id    <= drain_entry;
        dma_aw_addr  <= {dst_addr_reg[drain_entry][31:4], 4'd0};
        dma_aw_len   <= drain_split ? drain_first_len : drain_len;
      end
      if (drain_go_reg && (drain_dst == `RDN_DMA_END_AXI) && aw_done_reg && drain_split &&
          !aw_rest_reg && !dma_aw_valid) begin
        dma_aw_valid <= 1'b1;
        dma_aw_id    <= drain_entry;
        dma_aw_addr  <= {dst_addr_reg[drain_entry][31:12] + 20'd1, 12'd0};
        dma_aw_len   <= drain_end[7:0];
        aw_rest_reg  <= 1'b1;
      end
      if (dma_aw_valid && dma_aw_ready) begin
        dma_aw_valid <= 1'b0;
        aw_done_reg <= 1'b1;
      end
      if (drain_w_step) begin
        w_beat_reg <= w_beat_reg + 4'd1;
      end

      if (drain_ep_closed) begin
        cut_reg[drain_entry] <= 1'b1;
      end
      if (drain_late_fix) begin
        drain_late_reg <= 1'b1;
      end
      if (drain_done) begin
        drain_go_reg             <= 1'b0;
        drain_ptr_reg            <= drain_ptr_reg + 3'd1;
        drained_reg[drain_entry] <= 1'b1;
        if ((drain_late_reg || drain_late_fix) && !drain_kill && !drain_ep_closed &&
            !drain_late_bad && !data_err_reg[drain_entry] && !axi_err_reg[drain_entry]) begin
          data_fix_event <= 1'b1;
          data_err_addr  <= dst_addr_reg[drain_entry];
        end
      end

      // write responses, counted against the addresses sent
      for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
        b_open_reg[entry_index] <= b_open_reg[entry_index] +
            {1'b0, dma_aw_valid && dma_aw_ready && (dma_aw_id == entry_index[1:0])} -
            {1'b0, dma_b_valid && (dma_b_id == entry_index[1:0])};
      end
      if (dma_b_valid) begin
        if (dma_b_resp != `RDN_AXI_RESP_OKAY) axi_err_reg[dma_b_id] <= 1'b1;
      end

      // retire in allocation order
      if (retire_busy && drained_reg[retire_entry] && (b_open_reg[retire_entry] == 2'd0) &&
          !(dma_b_valid && dma_b_id == retire_entry)) begin
        retire_ptr_reg <= retire_ptr_reg + 3'd1;
        ret_valid      <= 1'b1;
        ret_chan       <= chan_reg[retire_entry];
        ret_axi_err    <= axi_err_reg[retire_entry];
        ret_data_err   <= data_err_reg[retire_entry];
        ret_cut        <= cut_reg[retire_entry];
        ret_lost       <= lost_reg[retire_entry];
      end
    end
  end

  // ===========================================================================
  // Endpoint handshakes
  // ===========================================================================
  assign drain_to_ep = drain_go_reg && (drain_dst == `RDN_DMA_END_EP) && !drain_skip_reg &&
      !drain_ep_drop && !drain_ep_closed;
  assign out_held = dma_w_valid && !dma_w_ready;

  // source ready for the entry that fills in the next cycle
  wire [2:0] alloc_ptr_next = alloc_ptr_reg + {2'd0, job_take};
  wire [2:0] fill_ptr_next = fill_ptr_reg + {2'd0, fill_done};
  wire fill_next_new = job_take && (fill_ptr_next == alloc_ptr_reg);
  wire [1:0] fill_next_src = fill_next_new ? job_src : src_reg[fill_ptr_next[1:0]];
  wire [2:0] fill_next_ep = fill_next_new ? job_ep : ep_reg[fill_ptr_next[1:0]];
  wire fill_next_busy = (fill_ptr_next != alloc_ptr_next);

  always @(posedge clk) begin
    if (!rst_n) begin
      s_ep_ready <= 8'd0;
    end else begin
      s_ep_ready <= 8'd0;
      if (fill_next_busy && (fill_next_src == `RDN_DMA_END_EP)) s_ep_ready[fill_next_ep] <= 1'b1;
    end
  end

  // sources of the entries that have not finished their fill
  wire    [2:0] fill_queued = alloc_ptr_reg - fill_ptr_reg;
  reg     [1:0] pend_offset;
  integer       pend_index;

  always @(*) begin
    src_pending = 8'd0;
    for (pend_index = 0; pend_index < ENTRIES; pend_index = pend_index + 1) begin
      pend_offset = pend_index[1:0] - fill_entry;
      if (({1'b0, pend_offset} < fill_queued) && (src_reg[pend_index] == `RDN_DMA_END_EP)) begin
        src_pending[ep_reg[pend_index]] = 1'b1;
      end
    end
  end

  // sample {last, parity, data} from the drain entry
  assign ep_push = drain_to_ep && !drain_sent_reg && !ep_spare_valid;
  assign ep_push_sample = {(drain_index_reg == count_reg[drain_entry]), drain_par_bit, drain_value};

  rdn_dma_sink u_sink (
      .clk               (clk),
      .rst_n             (rst_n),
      .push              (ep_push),
      .push_sample       (ep_push_sample),
      .drain_ep          (drain_ep),
      .drain_kill        (drain_kill),
      .drain_closed      (drain_ep_closed),
      .ep_spare_valid_reg(ep_spare_valid),
      .ep_pop            (ep_pop),
      .ep_main_last      (ep_main_last),
      .m_ep_valid        (m_ep_valid),
      .m_ep_ready        (m_ep_ready),
      .m_ep_data         (m_ep_data),
      .m_ep_par          (m_ep_par),
      .m_ep_last         (m_ep_last)
  );

  // ===========================================================================
  // AXI write beats
  // ===========================================================================
  always @(*) begin
    dma_w_valid = drain_go_reg && (drain_dst == `RDN_DMA_END_AXI) && aw_done_reg && !w_wait_rest;
    dma_w_last  = (w_beat_reg == drain_len[3:0]) ||
        (drain_split && (w_beat_reg == drain_first_len[3:0]));
  end

endmodule
