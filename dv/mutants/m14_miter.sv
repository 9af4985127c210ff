// =============================================================================
// m14_miter.sv : DMA mover against its fault m14, from reset
// =============================================================================

// The proof script exposes every register of both movers but aw_done_reg,
// cuts each mover from its frame buffer and joins the two versions in
// m14_equiv, whose trigger is set when any output, buffer input or exposed
// register differs. One frame buffer, written by the unchanged mover, serves
// both. This is exact while the buffer inputs of the two match, which the
// trigger checks. aw_done_reg must match whenever drain_go_reg is set, the
// only time the mover reads it. A drain start loads it in both versions, so
// these assertions are inductive.

module m14_miter (
    input wire clk,
    input wire rst_n,

    // scheduler and retirement
    input wire        job_valid,
    input wire [ 3:0] job_chan,
    input wire [ 1:0] job_src,
    input wire [ 1:0] job_dst,
    input wire [ 2:0] job_ep,
    input wire [ 3:0] job_count,
    input wire [31:0] job_src_addr,
    input wire [31:0] job_dst_addr,
    input wire [15:0] chan_kill,
    input wire        check_hold,

    // stream endpoints
    input wire [  7:0] s_ep_valid,
    input wire [255:0] s_ep_data,
    input wire [  7:0] s_ep_par,
    input wire [  7:0] s_ep_last,
    input wire [  7:0] m_ep_ready,
    input wire [  7:0] m_ep_closed,

    // DMEM
    input wire        mem_req_ready,
    input wire        mem_rsp_valid,
    input wire [63:0] mem_rsp_data,
    input wire [ 1:0] mem_rsp_err,

    // AXI
    input wire         dma_ar_ready,
    input wire         dma_r_valid,
    input wire [  1:0] dma_r_id,
    input wire [127:0] dma_r_data,
    input wire [  1:0] dma_r_resp,
    input wire         dma_r_last,
    input wire         dma_aw_ready,
    input wire         dma_w_ready,
    input wire         dma_b_valid,
    input wire [  1:0] dma_b_id,
    input wire [  1:0] dma_b_resp
);

  localparam integer SAMPLES = 16;

  wire differ;
  wire drain_go;
  wire aw_done_gold;
  wire aw_done_gate;

  // frame buffer connections
  wire                  ep_we;
  wire [           5:0] ep_index;
  wire [          31:0] ep_word;
  wire                  ep_par;
  wire                  rsp_we;
  wire [           5:0] rsp_index;
  wire [          31:0] rsp_word;
  wire                  r_valid;
  wire [           1:0] r_id;
  wire [           3:0] r_beat;
  wire [           1:0] r_offset;
  wire [           3:0] r_count;
  wire [         127:0] r_data;
  wire [           1:0] drain_entry;
  wire [          15:0] drain_in_frame;
  wire [   SAMPLES-1:0] drain_uncorr;
  wire [   SAMPLES-1:0] drain_fixed;
  wire [SAMPLES*33-1:0] drain_words;
  wire [           3:0] w_beat;
  wire [           1:0] w_offset;
  wire [           3:0] w_count;
  wire                  w_zero;
  wire                  w_kill;
  wire [         127:0] w_data;
  wire [          15:0] w_strb;

  // ===========================================================================
  // Both versions
  // ===========================================================================
  m14_equiv equiv (
      .in_clk                     (clk),
      .in_rst_n                   (rst_n),
      .in_job_valid               (job_valid),
      .in_job_chan                (job_chan),
      .in_job_src                 (job_src),
      .in_job_dst                 (job_dst),
      .in_job_ep                  (job_ep),
      .in_job_count               (job_count),
      .in_job_src_addr            (job_src_addr),
      .in_job_dst_addr            (job_dst_addr),
      .in_chan_kill               (chan_kill),
      .in_check_hold              (check_hold),
      .in_s_ep_valid              (s_ep_valid),
      .in_s_ep_data               (s_ep_data),
      .in_s_ep_par                (s_ep_par),
      .in_s_ep_last               (s_ep_last),
      .in_m_ep_ready              (m_ep_ready),
      .in_m_ep_closed             (m_ep_closed),
      .in_mem_req_ready           (mem_req_ready),
      .in_mem_rsp_valid           (mem_rsp_valid),
      .in_mem_rsp_data            (mem_rsp_data),
      .in_mem_rsp_err             (mem_rsp_err),
      .in_dma_ar_ready            (dma_ar_ready),
      .in_dma_r_valid             (dma_r_valid),
      .in_dma_r_id                (dma_r_id),
      .in_dma_r_data              (dma_r_data),
      .in_dma_r_resp              (dma_r_resp),
      .in_dma_r_last              (dma_r_last),
      .in_dma_aw_ready            (dma_aw_ready),
      .in_dma_w_ready             (dma_w_ready),
      .in_dma_b_valid             (dma_b_valid),
      .in_dma_b_id                (dma_b_id),
      .in_dma_b_resp              (dma_b_resp),
      .\in_u_buf.drain_uncorr     (drain_uncorr),
      .\in_u_buf.drain_fixed      (drain_fixed),
      .\in_u_buf.drain_words      (drain_words),
      .\in_u_buf.w_data           (w_data),
      .\in_u_buf.w_strb           (w_strb),
      .\gold_u_buf.ep_we          (ep_we),
      .\gold_u_buf.ep_index       (ep_index),
      .\gold_u_buf.ep_word        (ep_word),
      .\gold_u_buf.ep_par         (ep_par),
      .\gold_u_buf.rsp_we         (rsp_we),
      .\gold_u_buf.rsp_index      (rsp_index),
      .\gold_u_buf.rsp_word       (rsp_word),
      .\gold_u_buf.r_valid        (r_valid),
      .\gold_u_buf.r_id           (r_id),
      .\gold_u_buf.r_beat         (r_beat),
      .\gold_u_buf.r_offset       (r_offset),
      .\gold_u_buf.r_count        (r_count),
      .\gold_u_buf.r_data         (r_data),
      .\gold_u_buf.drain_entry    (drain_entry),
      .\gold_u_buf.drain_in_frame (drain_in_frame),
      .\gold_u_buf.w_beat         (w_beat),
      .\gold_u_buf.w_offset       (w_offset),
      .\gold_u_buf.w_count        (w_count),
      .\gold_u_buf.w_zero         (w_zero),
      .\gold_u_buf.w_kill         (w_kill),
      .trigger                    (differ),
      .\gold.drain_go_reg         (drain_go),
      .\gold.aw_done_reg          (aw_done_gold),
      .\gate.aw_done_reg          (aw_done_gate)
  );

  rdn_dma_buf #(
      .ENTRIES(4),
      .SAMPLES(SAMPLES)
  ) u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .ep_we         (ep_we),
      .ep_index      (ep_index),
      .ep_word       (ep_word),
      .ep_par        (ep_par),
      .rsp_we        (rsp_we),
      .rsp_index     (rsp_index),
      .rsp_word      (rsp_word),
      .r_valid       (r_valid),
      .r_id          (r_id),
      .r_beat        (r_beat),
      .r_offset      (r_offset),
      .r_count       (r_count),
      .r_data        (r_data),
      .drain_entry   (drain_entry),
      .drain_in_frame(drain_in_frame),
      .drain_uncorr  (drain_uncorr),
      .drain_fixed   (drain_fixed),
      .drain_words   (drain_words),
      .w_beat        (w_beat),
      .w_offset      (w_offset),
      .w_count       (w_count),
      .w_zero        (w_zero),
      .w_kill        (w_kill),
      .w_data        (w_data),
      .w_strb        (w_strb)
  );

  // ===========================================================================
  // Equivalence
  // ===========================================================================
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // The job addresses and read tags have no reset, so both versions start
  // with the same contents in every register but aw_done_reg, as one chip
  // would. The shared frame buffer starts with free contents.
  always @* begin
    if (!started) begin
      assume (!rst_n);
      assume (!differ);
    end
  end

  always @* begin
    if (started) begin
      assert (!differ);
      assert (!drain_go || (aw_done_gold == aw_done_gate));
    end
  end

endmodule
