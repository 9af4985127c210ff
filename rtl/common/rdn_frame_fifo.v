// =============================================================================
// rdn_frame_fifo.v : frame-atomic asynchronous FIFO
// =============================================================================

module rdn_frame_fifo #(
    parameter FRAMES  = 4,
    parameter FRAME_W = 2,
    parameter SLOTS   = 16,
    parameter SLOT_W  = 4,
    parameter WIDTH   = 33
) (
    // write side
    input  wire              wr_clk,
    input  wire              wr_rst_n,
    input  wire              wr_en,
    input  wire [SLOT_W-1:0] wr_slot,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              wr_commit,
    output wire              wr_full,

    // read side
    input  wire              rd_clk,
    input  wire              rd_rst_n,
    input  wire [SLOT_W-1:0] rd_slot,
    output wire [ WIDTH-1:0] rd_data,
    input  wire [ SLOTS-1:0] rd_check,
    output wire              rd_check_err,
    output wire              rd_empty,
    input  wire              rd_release
);

  localparam PTR_W = FRAME_W + 1;
  localparam ENTRIES = FRAMES * SLOTS;

  // ===========================================================================
  // Storage
  // ===========================================================================
  reg  [         WIDTH-1:0] store_reg                                     [0:ENTRIES-1];

  reg  [         PTR_W-1:0] wr_bin_reg;
  reg  [         PTR_W-1:0] wr_gray_reg;
  reg  [         PTR_W-1:0] rd_bin_reg;
  reg  [         PTR_W-1:0] rd_gray_reg;
  wire [         PTR_W-1:0] rd_gray_wclk;
  wire [         PTR_W-1:0] wr_gray_rclk;

  wire [FRAME_W+SLOT_W-1:0] wr_index = {wr_bin_reg[FRAME_W-1:0], wr_slot};
  wire [FRAME_W+SLOT_W-1:0] rd_index = {rd_bin_reg[FRAME_W-1:0], rd_slot};

  always @(posedge wr_clk) begin
    if (wr_en && !wr_full) begin
      store_reg[wr_index] <= wr_data;
    end
  end

  assign rd_data = store_reg[rd_index];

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
  // Head frame parity
  // ===========================================================================
  wire [SLOTS-1:0] slot_err;

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_check
      wire [FRAME_W+SLOT_W-1:0] check_index = {rd_bin_reg[FRAME_W-1:0], slot_index[SLOT_W-1:0]};
      wire                      check_parity;

      rdn_parity #(
          .WIDTH(WIDTH)
      ) u_parity (
          .data  (store_reg[check_index]),
          .parity(check_parity)
      );

      assign slot_err[slot_index] = rd_check[slot_index] & check_parity;
    end
  endgenerate

  assign rd_check_err = |slot_err;

endmodule
