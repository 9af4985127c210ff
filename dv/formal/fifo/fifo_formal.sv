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
  localparam DATA_W = 3;
  localparam WIDTH = DATA_W + 1;
  localparam WORD_W = DATA_W + 7;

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
  wire       rd_check_corr;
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
      read_in_order : assert (rd_data[2:0] == rd_expected);
      read_clean : assert (!rd_check_err && !rd_check_corr);
      read_parity : assert (^rd_data == 1'b0);
    end
  end

  // ===========================================================================
  // Occupancy never exceeds the storage
  // ===========================================================================
  wire both_running = wr_rst_n && rd_rst_n;
  wire [2:0] written = wr_seq_reg - rd_seq_reg;

  always @(*) begin
    if (both_running) occupancy : assert (written <= FRAMES);
  end

  // ===========================================================================
  // Invariants for induction
  // ===========================================================================
  function automatic [2:0] gray_to_bin(input [2:0] gray);
    gray_to_bin = {gray[2], gray[2] ^ gray[1], gray[2] ^ gray[1] ^ gray[0]};
  endfunction

  function automatic [2:0] bin_to_gray(input [2:0] bin);
    bin_to_gray = bin ^ (bin >> 1);
  endfunction

  // pointers seen across the crossing, oldest last
  wire [2:0] wr_bin = u_fifo.wr_bin_reg;
  wire [2:0] rd_bin = u_fifo.rd_bin_reg;
  wire [2:0] rd_seen0 = gray_to_bin(u_fifo.u_rd_sync.stage_reg[0]);
  wire [2:0] rd_seen1 = gray_to_bin(u_fifo.u_rd_sync.stage_reg[1]);
  wire [2:0] rd_before = gray_to_bin(u_fifo.u_rd_sync.d_before);
  wire [2:0] wr_seen0 = gray_to_bin(u_fifo.u_wr_sync.stage_reg[0]);
  wire [2:0] wr_seen1 = gray_to_bin(u_fifo.u_wr_sync.stage_reg[1]);
  wire [2:0] wr_before = gray_to_bin(u_fifo.u_wr_sync.d_before);

  // frame contents expected in storage entry {frame, slot}, with the check
  // bits of the encoder
  function automatic [DATA_W-1:0] value_of(input [2:0] seq, input slot);
    value_of = slot ? ~seq : seq;
  endfunction

  genvar frame;
  generate
    for (frame = 0; frame < FRAMES; frame = frame + 1) begin : g_frame
      // sequence number of the frame held in this entry
      localparam [1:0] ENTRY = frame;
      wire [1:0] ahead = ENTRY - rd_bin[1:0];
      wire [2:0] seq = rd_bin + {1'b0, ahead};
      wire       committed = (seq - rd_bin) < written;
      wire       open_slot0 = wr_busy_reg && wr_slot_reg && (seq == wr_bin);
      wire [6:0] check0;
      wire [6:0] check1;
      wire [WORD_W-1:0] word0 = {check0, value_of(seq, 1'b0)};
      wire [WORD_W-1:0] word1 = {check1, value_of(seq, 1'b1)};

      rdn_secded7_enc #(
          .DATA_W(DATA_W)
      ) u_expect0 (
          .data (value_of(seq, 1'b0)),
          .check(check0)
      );

      rdn_secded7_enc #(
          .DATA_W(DATA_W)
      ) u_expect1 (
          .data (value_of(seq, 1'b1)),
          .check(check1)
      );

      always @(*) begin
        if (both_running) begin
          if (committed) begin
            frame_slot0 : assert (u_fifo.store_reg[frame*2] == word0);
            frame_slot1 : assert (u_fifo.store_reg[frame*2+1] == word1);
          end
          if (open_slot0) open_slot0_kept : assert (u_fifo.store_reg[frame*2] == word0);
        end
      end
    end
  endgenerate

  // Each side is clocked in reset before the other leaves it, so both start
  // from their reset state with nothing in flight across the crossing.
  always @(*) begin
    if (!both_running) begin
      if (wr_phase_reg != 2'd0) begin
        wr_in_reset : assert ((wr_bin == 3'd0) && (u_fifo.wr_gray_reg == 3'd0) && (wr_seq_reg == 3'd0) &&
                              !wr_busy_reg && !wr_slot_reg);
        wr_sync_in_reset :
        assert ((u_fifo.u_rd_sync.stage_reg[0] == 3'd0) && (u_fifo.u_rd_sync.stage_reg[1] == 3'd0));
      end
      if (rd_phase_reg != 2'd0) begin
        rd_in_reset : assert ((rd_bin == 3'd0) && (u_fifo.rd_gray_reg == 3'd0) && (rd_seq_reg == 3'd0) &&
                              !rd_slot_reg);
        rd_sync_in_reset :
        assert ((u_fifo.u_wr_sync.stage_reg[0] == 3'd0) && (u_fifo.u_wr_sync.stage_reg[1] == 3'd0));
      end
      if (rd_phase_reg == 2'd2) rd_settled : assert (u_fifo.u_rd_sync.d_before == 3'd0);
      if (wr_phase_reg >= 2'd2) begin
        wr_settled : assert (u_fifo.u_wr_sync.d_before == 3'd0);
        rd_ready : assert (rd_phase_reg == 2'd2);
      end
      if (rd_phase_reg != 2'd0) wr_first : assert (wr_phase_reg != 2'd0);
    end
  end

  always @(*) begin
    if (both_running) begin
      // the harness counters are the FIFO counters
      wr_counter : assert (wr_bin == wr_seq_reg);
      rd_counter : assert (rd_bin == rd_seq_reg);
      wr_gray : assert (u_fifo.wr_gray_reg == bin_to_gray(wr_bin));
      rd_gray : assert (u_fifo.rd_gray_reg == bin_to_gray(rd_bin));

      // an idle writer starts its next frame at slot 0
      wr_idle_slot : assert (wr_busy_reg || !wr_slot_reg);

      // a frame is started only with room for it
      wr_room : assert (!wr_busy_reg || (written < FRAMES));
      wr_room_seen : assert (!wr_busy_reg || ((wr_bin - rd_seen1) < 3'd4));

      // each side sees an older pointer of the other, in order
      rd_before_order : assert ((rd_bin - rd_before) <= 3'd1);
      rd_seen0_before : assert ((rd_bin - rd_before) <= (rd_bin - rd_seen0));
      rd_seen0_order : assert ((rd_bin - rd_seen0) <= (rd_bin - rd_seen1));
      rd_seen1_order : assert ((rd_bin - rd_seen1) <= (wr_bin - rd_seen1));
      rd_seen1_room : assert ((wr_bin - rd_seen1) <= 3'd4);
      wr_before_order : assert ((wr_bin - wr_before) <= 3'd1);
      wr_seen0_before : assert ((wr_bin - wr_before) <= (wr_bin - wr_seen0));
      wr_seen0_order : assert ((wr_bin - wr_seen0) <= (wr_bin - wr_seen1));
      wr_seen1_order : assert ((wr_bin - wr_seen1) <= (wr_bin - rd_bin));
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // Either side may step several times between two edges of the other.
  reg [2:0] wr_at_rd_edge;
  reg [2:0] rd_at_wr_edge;

  always @(posedge rd_clk) wr_at_rd_edge <= wr_seq_reg;
  always @(posedge wr_clk) rd_at_wr_edge <= rd_seq_reg;

  always @(*) begin
    if (both_running) begin
      storage_full : cover (written == FRAMES);
      two_commits_between_reads : cover (rd_release && ((wr_seq_reg - wr_at_rd_edge) == 3'd2));
      two_releases_between_writes : cover (wr_commit && ((rd_seq_reg - rd_at_wr_edge) == 3'd2));
    end
  end

  rdn_frame_fifo #(
      .FRAMES (FRAMES),
      .FRAME_W(FRAME_W),
      .SLOTS  (2),
      .SLOT_W (1),
      .DATA_W (DATA_W)
  ) u_fifo (
      .wr_clk       (wr_clk),
      .wr_rst_n     (wr_rst_n),
      .wr_en        (wr_en),
      .wr_slot      (wr_slot_reg),
      .wr_data      ({^wr_value, wr_value}),
      .wr_commit    (wr_commit),
      .wr_full      (wr_full),
      .rd_clk       (rd_clk),
      .rd_rst_n     (rd_rst_n),
      .rd_slot      (rd_slot_reg),
      .rd_data      (rd_data),
      .rd_check     (2'b11),
      .rd_check_err (rd_check_err),
      .rd_check_corr(rd_check_corr),
      .rd_empty     (rd_empty),
      .rd_release   (rd_release)
  );

endmodule
