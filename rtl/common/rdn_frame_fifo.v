// =============================================================================
// rdn_frame_fifo.v : frame-atomic asynchronous FIFO
// =============================================================================

module rdn_frame_fifo #(
    parameter FRAMES  = 4,
    parameter FRAME_W = 2,
    parameter SLOTS   = 16,
    parameter SLOT_W  = 4,
    parameter DATA_W  = 32
) (
    // write side
    input  wire              wr_clk,
    input  wire              wr_rst_n,
    input  wire              wr_en,
    input  wire [SLOT_W-1:0] wr_slot,
    input  wire [  DATA_W:0] wr_data,
    input  wire              wr_commit,
    output wire              wr_full,

    // read side
    input  wire              rd_clk,
    input  wire              rd_rst_n,
    input  wire [SLOT_W-1:0] rd_slot,
    output wire [  DATA_W:0] rd_data,
    output wire              rd_fixed,
    input  wire [ SLOTS-1:0] rd_check,
    output wire              rd_check_err,
    output wire              rd_check_corr,
    output wire              rd_empty,
    input  wire              rd_release
);

  localparam PTR_W = FRAME_W + 1;
  localparam ENTRIES = FRAMES * SLOTS;
  localparam CHECK_W = 7;
  localparam WORD_W = DATA_W + CHECK_W;
  localparam SAMPLE_W = DATA_W + 1;

  // ===========================================================================
  // Storage
  // ===========================================================================
  reg  [        WORD_W-1:0] store_reg                                     [0:ENTRIES-1];

  reg  [         PTR_W-1:0] wr_bin_reg;
  reg  [         PTR_W-1:0] wr_gray_reg;
  reg  [         PTR_W-1:0] rd_bin_reg;
  reg  [         PTR_W-1:0] rd_gray_reg;
  wire [         PTR_W-1:0] rd_gray_wclk;
  wire [         PTR_W-1:0] wr_gray_rclk;

  wire [FRAME_W+SLOT_W-1:0] wr_index = {wr_bin_reg[FRAME_W-1:0], wr_slot};

  // check bits of the sample written
  wire [       CHECK_W-1:0] wr_check_calc;
  wire                      wr_par_bad = ^wr_data;

  rdn_secded7_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (wr_data[DATA_W-1:0]),
      .check(wr_check_calc)
  );

  // A sample that arrives with bad parity is stored with all seven check bits
  // inverted, so that it reads back as uncorrectable and its frame is muted.
  // The mask has odd weight like every column, so one more flip still leaves
  // a syndrome of even weight, which never reads as correctable.
  wire [CHECK_W-1:0] wr_check = wr_check_calc ^ {CHECK_W{wr_par_bad}};

  always @(posedge wr_clk) begin
    if (wr_en && !wr_full) begin
      store_reg[wr_index] <= {wr_check, wr_data[DATA_W-1:0]};
    end
  end

  // ===========================================================================
  // Write side frame counter
  // ===========================================================================
  wire [PTR_W-1:0] wr_bin_next = wr_bin_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};

  always @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_bin_reg  <= {PTR_W{1'b0}};
      wr_gray_reg <= {PTR_W{1'b0}};
    end else if (wr_commit && !wr_full) begin
      wr_bin_reg  <= wr_bin_next;
      wr_gray_reg <= wr_bin_next ^ (wr_bin_next >> 1);
    end
  end

  rdn_sync #(
      .WIDTH (PTR_W),
      .STAGES(2)
  ) u_rd_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray_reg),
      .q    (rd_gray_wclk)
  );

  assign wr_full = (wr_gray_reg == {~rd_gray_wclk[PTR_W-1:PTR_W-2], rd_gray_wclk[PTR_W-3:0]});

  // ===========================================================================
  // Read side frame counter
  // ===========================================================================
  wire [PTR_W-1:0] rd_bin_next = rd_bin_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};

  always @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_bin_reg  <= {PTR_W{1'b0}};
      rd_gray_reg <= {PTR_W{1'b0}};
    end else if (rd_release && !rd_empty) begin
      rd_bin_reg  <= rd_bin_next;
      rd_gray_reg <= rd_bin_next ^ (rd_bin_next >> 1);
    end
  end

  rdn_sync #(
      .WIDTH (PTR_W),
      .STAGES(2)
  ) u_wr_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray_reg),
      .q    (wr_gray_rclk)
  );

  assign rd_empty = (rd_gray_reg == wr_gray_rclk);

  // ===========================================================================
  // Head frame check and correction
  // ===========================================================================
  // Every slot of the head frame is decoded at once, so the whole frame is
  // judged before its first sample leaves, and a read only selects a slot.
  // A sample that has become uncorrectable since the judgement leaves with
  // inverted parity, so that the next store or the serial side mutes it.
  wire [         SLOTS-1:0] slot_err;
  wire [         SLOTS-1:0] slot_corr;
  wire [SLOTS*SAMPLE_W-1:0] head_samples;

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_check
      wire [FRAME_W+SLOT_W-1:0] check_index = {rd_bin_reg[FRAME_W-1:0], slot_index[SLOT_W-1:0]};
      wire [        WORD_W-1:0] check_word = store_reg[check_index];
      wire [        DATA_W-1:0] fixed_data;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [       CHECK_W-1:0] syndrome;
      /* verilator lint_on UNUSEDSIGNAL */
      wire                      err_single;
      wire                      err_double;

      rdn_secded7_dec #(
          .DATA_W(DATA_W)
      ) u_dec (
          .data          (check_word[DATA_W-1:0]),
          .check         (check_word[WORD_W-1:DATA_W]),
          .data_corrected(fixed_data),
          .syndrome      (syndrome),
          .err_single    (err_single),
          .err_double    (err_double)
      );

      assign head_samples[slot_index*SAMPLE_W+:SAMPLE_W] = {^fixed_data ^ err_double, fixed_data};
      assign slot_err[slot_index] = rd_check[slot_index] & err_double;
      assign slot_corr[slot_index] = rd_check[slot_index] & err_single;
    end
  endgenerate

  // rd_fixed flags a single-bit error in the slot read, also one that
  // arose after the judgement, which the reader logs itself.
  assign rd_data       = head_samples[rd_slot*SAMPLE_W+:SAMPLE_W];
  assign rd_fixed      = slot_corr[rd_slot];
  assign rd_check_err  = |slot_err;
  assign rd_check_corr = |slot_corr && !rd_check_err;

endmodule
