// =============================================================================
// m35_wrap.v : converter MAC lanes with gated buses for fault m35
// =============================================================================
// Each wrapper gates the write data of both buffers with their requests and
// the error class, buffer, syndrome and address with err_valid, and gives
// the lane's tap flags only outside L_IDLE (code zero), where the lane reads
// them.

module m35_gold_wrap (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [ 1:0] job_kind,
    input  wire [ 3:0] job_channel,
    input  wire [15:0] job_base,
    input  wire [23:0] job_frac,
    input  wire [23:0] job_sample,
    input  wire [25:0] job_scale,
    input  wire [15:0] job_gain,
    input  wire [15:0] job_last_emit,
    output wire        idle,
    output wire        done,
    output wire [ 3:0] done_channel,
    output wire        rd_req,
    output wire [ 9:0] rd_addr,
    input  wire        rd_gnt,
    input  wire [46:0] rd_data,
    output wire        wr_req,
    output wire [ 9:0] wr_addr,
    output wire [46:0] wr_data_gated,
    input  wire        wr_gnt,
    output wire        hrd_req,
    output wire [11:0] hrd_addr,
    input  wire        hrd_gnt,
    input  wire [46:0] hrd_data,
    output wire        hwr_req,
    output wire [11:0] hwr_addr,
    output wire [46:0] hwr_data_gated,
    input  wire        hwr_gnt,
    output wire        push_valid,
    output wire [ 3:0] push_channel,
    output wire [23:0] push_data,
    output wire        err_valid,
    output wire        err_corr_gated,
    output wire        err_half_gated,
    output wire [ 6:0] err_synd_gated,
    output wire [11:0] err_addr_gated,
    input  wire        err_ready,
    output wire        mult,
    output wire [11:0] bad_view
);

  wire [46:0] raw_wr_data;
  wire [46:0] raw_hwr_data;
  wire        raw_err_corr;
  wire        raw_err_half;
  wire [ 6:0] raw_err_synd;
  wire [11:0] raw_err_addr;
  wire [ 4:0] raw_state;
  wire [11:0] raw_bad;

  assign wr_data_gated  = wr_req ? raw_wr_data : 47'd0;
  assign hwr_data_gated = hwr_req ? raw_hwr_data : 47'd0;
  assign err_corr_gated = err_valid && raw_err_corr;
  assign err_half_gated = err_valid && raw_err_half;
  assign err_synd_gated = err_valid ? raw_err_synd : 7'd0;
  assign err_addr_gated = err_valid ? raw_err_addr : 12'd0;
  assign bad_view       = (raw_state == 5'd0) ? 12'd0 : raw_bad;

  rdn_asrc_lane_gold lane (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .job_kind     (job_kind),
      .job_channel  (job_channel),
      .job_base     (job_base),
      .job_frac     (job_frac),
      .job_sample   (job_sample),
      .job_scale    (job_scale),
      .job_gain     (job_gain),
      .job_last_emit(job_last_emit),
      .idle         (idle),
      .done         (done),
      .done_channel (done_channel),
      .rd_req       (rd_req),
      .rd_addr      (rd_addr),
      .rd_gnt       (rd_gnt),
      .rd_data      (rd_data),
      .wr_req       (wr_req),
      .wr_addr      (wr_addr),
      .wr_data      (raw_wr_data),
      .wr_gnt       (wr_gnt),
      .hrd_req      (hrd_req),
      .hrd_addr     (hrd_addr),
      .hrd_gnt      (hrd_gnt),
      .hrd_data     (hrd_data),
      .hwr_req      (hwr_req),
      .hwr_addr     (hwr_addr),
      .hwr_data     (raw_hwr_data),
      .hwr_gnt      (hwr_gnt),
      .push_valid   (push_valid),
      .push_channel (push_channel),
      .push_data    (push_data),
      .err_valid    (err_valid),
      .err_corr     (raw_err_corr),
      .err_half     (raw_err_half),
      .err_synd     (raw_err_synd),
      .err_addr     (raw_err_addr),
      .err_ready    (err_ready),
      .mult         (mult),
      .state_reg    (raw_state),
      .bad_reg      (raw_bad)
  );

endmodule

module m35_gate_wrap (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [ 1:0] job_kind,
    input  wire [ 3:0] job_channel,
    input  wire [15:0] job_base,
    input  wire [23:0] job_frac,
    input  wire [23:0] job_sample,
    input  wire [25:0] job_scale,
    input  wire [15:0] job_gain,
    input  wire [15:0] job_last_emit,
    output wire        idle,
    output wire        done,
    output wire [ 3:0] done_channel,
    output wire        rd_req,
    output wire [ 9:0] rd_addr,
    input  wire        rd_gnt,
    input  wire [46:0] rd_data,
    output wire        wr_req,
    output wire [ 9:0] wr_addr,
    output wire [46:0] wr_data_gated,
    input  wire        wr_gnt,
    output wire        hrd_req,
    output wire [11:0] hrd_addr,
    input  wire        hrd_gnt,
    input  wire [46:0] hrd_data,
    output wire        hwr_req,
    output wire [11:0] hwr_addr,
    output wire [46:0] hwr_data_gated,
    input  wire        hwr_gnt,
    output wire        push_valid,
    output wire [ 3:0] push_channel,
    output wire [23:0] push_data,
    output wire        err_valid,
    output wire        err_corr_gated,
    output wire        err_half_gated,
    output wire [ 6:0] err_synd_gated,
    output wire [11:0] err_addr_gated,
    input  wire        err_ready,
    output wire        mult,
    output wire [11:0] bad_view
);

  wire [46:0] raw_wr_data;
  wire [46:0] raw_hwr_data;
  wire        raw_err_corr;
  wire        raw_err_half;
  wire [ 6:0] raw_err_synd;
  wire [11:0] raw_err_addr;
  wire [ 4:0] raw_state;
  wire [11:0] raw_bad;

  assign wr_data_gated  = wr_req ? raw_wr_data : 47'd0;
  assign hwr_data_gated = hwr_req ? raw_hwr_data : 47'd0;
  assign err_corr_gated = err_valid && raw_err_corr;
  assign err_half_gated = err_valid && raw_err_half;
  assign err_synd_gated = err_valid ? raw_err_synd : 7'd0;
  assign err_addr_gated = err_valid ? raw_err_addr : 12'd0;
  assign bad_view       = (raw_state == 5'd0) ? 12'd0 : raw_bad;

  rdn_asrc_lane lane (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .job_kind     (job_kind),
      .job_channel  (job_channel),
      .job_base     (job_base),
      .job_frac     (job_frac),
      .job_sample   (job_sample),
      .job_scale    (job_scale),
      .job_gain     (job_gain),
      .job_last_emit(job_last_emit),
      .idle         (idle),
      .done         (done),
      .done_channel (done_channel),
      .rd_req       (rd_req),
      .rd_addr      (rd_addr),
      .rd_gnt       (rd_gnt),
      .rd_data      (rd_data),
      .wr_req       (wr_req),
      .wr_addr      (wr_addr),
      .wr_data      (raw_wr_data),
      .wr_gnt       (wr_gnt),
      .hrd_req      (hrd_req),
      .hrd_addr     (hrd_addr),
      .hrd_gnt      (hrd_gnt),
      .hrd_data     (hrd_data),
      .hwr_req      (hwr_req),
      .hwr_addr     (hwr_addr),
      .hwr_data     (raw_hwr_data),
      .hwr_gnt      (hwr_gnt),
      .push_valid   (push_valid),
      .push_channel (push_channel),
      .push_data    (push_data),
      .err_valid    (err_valid),
      .err_corr     (raw_err_corr),
      .err_half     (raw_err_half),
      .err_synd     (raw_err_synd),
      .err_addr     (raw_err_addr),
      .err_ready    (err_ready),
      .mult         (mult),
      .state_reg    (raw_state),
      .bad_reg      (raw_bad)
  );

endmodule
