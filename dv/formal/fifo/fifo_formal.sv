// =============================================================================
// fifo_formal.sv : frame FIFO proof harness, no drop and no duplicate
// =============================================================================

module fifo_formal (
    input wr_clk,
    input rd_clk,
    input wr_rst_n,
    input rd_rst_n,
    input wr_go,
    input rd_go
);

  localparam FRAMES = 4;
  localparam FRAME_W = 2;
  localparam WIDTH = 4;

  // ===========================================================================
  // Resets
  // ===========================================================================
  // Both sides are held in reset, as the port reset handshake holds them,
  // until each has been clocked in reset after the other side has settled.
  reg [1:0] wr_phase_reg = 2'd0;
  reg [1:0] rd_phase_reg = 2'd0;

  always @(posedge wr_clk) begin
    if (wr_phase_reg == 2'd0 || (wr_phase_reg != 2'd3 && rd_phase_reg == 2'd2)) begin
      wr_phase_reg <= wr_phase_reg + 2'd1;
    end
  end

  always @(posedge rd_clk) begin
    if (wr_phase_reg != 2'd0 && rd_phase_reg != 2'd2) begin
      rd_phase_reg <= rd_phase_reg + 2'd1;
    end
  end

  always @(*) begin
    assume (wr_rst_n == (wr_phase_reg == 2'd3));
    assume (rd_rst_n == (wr_phase_reg == 2'd3));
  end

  // ===========================================================================
  // Writer: two-slot frames carrying a sequence number
  // ===========================================================================
  reg  [2:0] wr_seq_reg;
  reg        wr_slot_reg;
  reg        wr_busy_reg;
  wire       wr_full;
  wire [2:0] wr_value = wr_slot_reg ? ~wr_seq_reg : wr_seq_reg;
  wire       wr_en = wr_go && wr_busy_reg;
  wire       wr_commit = wr_go && wr_busy_reg && wr_slot_reg;

  always @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_seq_reg  <= 3'd0;
      wr_slot_reg <= 1'b0;
      wr_busy_reg <= 1'b0;
    end else if (!wr_busy_reg) begin
      wr_busy_reg <= wr_go && !wr_full;
    end else if (wr_go) begin
      wr_slot_reg <= !wr_slot_reg;
      if (wr_slot_reg) begin
        wr_busy_reg <= 1'b0;
        wr_seq_reg  <= wr_seq_reg + 3'd1;
      end
    end
  end

  // ===========================================================================
  // Reader: checks each frame in order, then releases it
  // ===========================================================================
  reg  [2:0] rd_seq_reg;
  reg        rd_slot_reg;
  wire       rd_empty;
  wire [WIDTH-1:0] rd_data;
  wire       rd_check_err;
  wire       rd_take = rd_go && !rd_empty;
  wire       rd_release = rd_take && rd_slot_reg;
  wire [2:0] rd_expected = rd_slot_reg ? ~rd_seq_reg : rd_seq_reg;

  always @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_seq_reg  <= 3'd0;
      rd_slot_reg <= 1'b0;
    end else if (rd_take) begin
      rd_slot_reg <= !rd_slot_reg;
      if (rd_slot_reg) rd_seq_reg <= rd_seq_reg + 3'd1;
    end
  end

  always @(posedge rd_clk) begin
    if (rd_rst_n && rd_take) begin
      assert (rd_data[2:0] == rd_expected);
      assert (!rd_check_err);
    end
  end

  // ===========================================================================
  // Each counter steps at most once between two edges of the other clock
  // ===========================================================================
  reg [2:0] rd_seen_commits;
  reg [2:0] wr_seen_releases;

  always @(posedge rd_clk) rd_seen_commits <= wr_seq_reg;
  always @(posedge wr_clk) wr_seen_releases <= rd_seq_reg;

  always @(*) begin
    if (wr_rst_n && wr_commit) assume (wr_seq_reg == rd_seen_commits);
    if (rd_rst_n && rd_release) assume (rd_seq_reg == wr_seen_releases);
  end

  // ===========================================================================
  // Occupancy never exceeds the storage
  // ===========================================================================
  wire [2:0] written = wr_seq_reg - rd_seq_reg;

  always @(posedge wr_clk) begin
    if (wr_rst_n && rd_rst_n) assert (written <= FRAMES);
  end

  rdn_frame_fifo #(
      .FRAMES (FRAMES),
      .FRAME_W(FRAME_W),
      .SLOTS  (2),
      .SLOT_W (1),
      .WIDTH  (WIDTH)
  ) u_fifo (
      .wr_clk      (wr_clk),
      .wr_rst_n    (wr_rst_n),
      .wr_en       (wr_en),
      .wr_slot     (wr_slot_reg),
      .wr_data     ({^wr_value, wr_value}),
      .wr_commit   (wr_commit),
      .wr_full     (wr_full),
      .rd_clk      (rd_clk),
      .rd_rst_n    (rd_rst_n),
      .rd_slot     (rd_slot_reg),
      .rd_data     (rd_data),
      .rd_check    (2'b11),
      .rd_check_err(rd_check_err),
      .rd_empty    (rd_empty),
      .rd_release  (rd_release)
  );

endmodule
