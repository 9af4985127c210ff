// =============================================================================
// m35_miter.sv : converter MAC lane against its fault, from reset
// =============================================================================

module m35_miter (
    input wire        clk,
    input wire        rst_n,
    input wire        start,
    input wire [ 1:0] job_kind,
    input wire [ 3:0] job_channel,
    input wire [15:0] job_base,
    input wire [23:0] job_frac,
    input wire [23:0] job_sample,
    input wire [25:0] job_scale,
    input wire [15:0] job_gain,
    input wire [15:0] job_last_emit,
    input wire        rd_gnt,
    input wire [40:0] rd_data,
    input wire        wr_gnt,
    input wire        err_ready
);

  // control outputs, then the buses that count only while their strobe is high
  localparam integer CTRL_W = 8;
  localparam integer RD_REQ = 2;
  localparam integer WR_REQ = 3;
  localparam integer ERR_VALID = 4;
  localparam integer PUSH_VALID = 5;
  localparam integer DONE = 1;
  localparam integer MULT = 6;

  wire [CTRL_W-1:0] gold_ctrl;
  wire [CTRL_W-1:0] gate_ctrl;
  wire [       9:0] gold_rd_addr;
  wire [       9:0] gate_rd_addr;
  wire [       9:0] gold_wr_addr;
  wire [       9:0] gate_wr_addr;
  wire [      40:0] gold_wr_data;
  wire [      40:0] gate_wr_data;
  wire [      11:0] gold_err_addr;
  wire [      11:0] gate_err_addr;
  wire [       3:0] gold_push_channel;
  wire [       3:0] gate_push_channel;
  wire [      23:0] gold_push_data;
  wire [      23:0] gate_push_data;
  wire [       3:0] gold_done_channel;
  wire [       3:0] gate_done_channel;

  assign gold_ctrl[CTRL_W-1] = 1'b0;
  assign gate_ctrl[CTRL_W-1] = 1'b0;

  // the first cycle is a reset
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  always @* begin
    if (started) begin
      assert (gold_ctrl == gate_ctrl);
      assert (!gold_ctrl[RD_REQ] || (gold_rd_addr == gate_rd_addr));
      assert (!gold_ctrl[WR_REQ] || (gold_wr_addr == gate_wr_addr));
      assert (!gold_ctrl[WR_REQ] || (gold_wr_data == gate_wr_data));
      assert (!gold_ctrl[ERR_VALID] || (gold_err_addr == gate_err_addr));
      assert (!gold_ctrl[PUSH_VALID] || (gold_push_channel == gate_push_channel));
      assert (!gold_ctrl[PUSH_VALID] || (gold_push_data == gate_push_data));
      assert (!gold_ctrl[DONE] || (gold_done_channel == gate_done_channel));
    end
  end

  // ===========================================================================
  // Both versions
  // ===========================================================================
  rdn_asrc_lane_gold gold (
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
      .idle         (gold_ctrl[0]),
      .done         (gold_ctrl[DONE]),
      .done_channel (gold_done_channel),
      .rd_req       (gold_ctrl[RD_REQ]),
      .rd_addr      (gold_rd_addr),
      .rd_gnt       (rd_gnt),
      .rd_data      (rd_data),
      .wr_req       (gold_ctrl[WR_REQ]),
      .wr_addr      (gold_wr_addr),
      .wr_data      (gold_wr_data),
      .wr_gnt       (wr_gnt),
      .push_valid   (gold_ctrl[PUSH_VALID]),
      .push_channel (gold_push_channel),
      .push_data    (gold_push_data),
      .err_valid    (gold_ctrl[ERR_VALID]),
      .err_addr     (gold_err_addr),
      .err_ready    (err_ready),
      .mult         (gold_ctrl[MULT])
  );

  rdn_asrc_lane gate (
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
      .idle         (gate_ctrl[0]),
      .done         (gate_ctrl[DONE]),
      .done_channel (gate_done_channel),
      .rd_req       (gate_ctrl[RD_REQ]),
      .rd_addr      (gate_rd_addr),
      .rd_gnt       (rd_gnt),
      .rd_data      (rd_data),
      .wr_req       (gate_ctrl[WR_REQ]),
      .wr_addr      (gate_wr_addr),
      .wr_data      (gate_wr_data),
      .wr_gnt       (wr_gnt),
      .push_valid   (gate_ctrl[PUSH_VALID]),
      .push_channel (gate_push_channel),
      .push_data    (gate_push_data),
      .err_valid    (gate_ctrl[ERR_VALID]),
      .err_addr     (gate_err_addr),
      .err_ready    (err_ready),
      .mult         (gate_ctrl[MULT])
  );

endmodule
