// =============================================================================
// slotmap_formal.sv : proof harness, slot map after frame resync
// =============================================================================

module slotmap_formal (
    input        sclk,
    input        srst_n,
    input        fsync_in,
    input        sdin,
    input        rx_full,
    input [32:0] tx_rd_data,
    input        tx_rd_err,
    input        tx_empty
);

  // ===========================================================================
  // Static configuration, any value
  // ===========================================================================
  // Registers without reset or initial value hold an arbitrary constant. The
  // reserved slot width 3 is included and counts as 32 bits on both sides.
  reg        cfg_master;
  reg        cfg_fs_delay;
  reg [ 3:0] cfg_slots;
  reg [ 1:0] cfg_slot_w;
  reg [15:0] cfg_rx_en;
  reg [63:0] cfg_rx_map;

  always @(posedge sclk) begin
    cfg_master   <= cfg_master;
    cfg_fs_delay <= cfg_fs_delay;
    cfg_slots    <= cfg_slots;
    cfg_slot_w   <= cfg_slot_w;
    cfg_rx_en    <= cfg_rx_en;
    cfg_rx_map   <= cfg_rx_map;
  end

  reg started = 1'b0;
  always @(posedge sclk) started <= 1'b1;

  always @(*) begin
    assume (srst_n == started);
  end

  // ===========================================================================
  // Reference position
  // ===========================================================================
  // A slave restarts at every FSYNC edge it receives, the sample that carries
  // the edge being the expected FSYNC bit. A master counts from slot 0, bit 0
  // after reset and ignores FSYNC_IN.
  wire [4:0] bit_last = (cfg_slot_w == 2'd0) ? 5'd15 : ((cfg_slot_w == 2'd1) ? 5'd23 : 5'd31);

  reg        fs_prev_reg;
  reg        ref_valid_reg;
  reg  [4:0] ref_bit_reg;
  reg  [3:0] ref_slot_reg;
  wire       fs_edge = !cfg_master && fsync_in && !fs_prev_reg;
  wire [4:0] cur_bit = fs_edge ? (cfg_fs_delay ? bit_last : 5'd0) : ref_bit_reg;
  wire [3:0] cur_slot = fs_edge ? (cfg_fs_delay ? cfg_slots : 4'd0) : ref_slot_reg;
  wire       cur_valid = fs_edge || ref_valid_reg;
  wire       cur_slot_end = (cur_bit == bit_last);

  reg        expect_write_reg;
  reg  [3:0] expect_pos_reg;

  always @(posedge sclk) begin
    if (!srst_n) begin
      fs_prev_reg      <= 1'b1;
      ref_valid_reg    <= cfg_master;
      ref_bit_reg      <= 5'd0;
      ref_slot_reg     <= 4'd0;
      expect_write_reg <= 1'b0;
      expect_pos_reg   <= 4'd0;
    end else begin
      fs_prev_reg      <= fsync_in;
      ref_valid_reg    <= cur_valid;
      expect_write_reg <= cur_valid && cur_slot_end && cfg_rx_en[cur_slot];
      expect_pos_reg   <= cfg_rx_map[cur_slot*4+:4];
      if (cur_slot_end) begin
        ref_bit_reg  <= 5'd0;
        ref_slot_reg <= (cur_slot == cfg_slots) ? 4'd0 : cur_slot + 4'd1;
      end else begin
        ref_bit_reg  <= cur_bit + 5'd1;
        ref_slot_reg <= cur_slot;
      end
    end
  end

  // ===========================================================================
  // Every sample write lands on the mapped position of its reference slot
  // ===========================================================================
  wire        rx_wr_en;
  wire [ 3:0] rx_wr_slot;

  always @(posedge sclk) begin
    if (srst_n && started) begin
      if (rx_wr_en) begin
        write_expected : assert (expect_write_reg);
        write_position : assert (rx_wr_slot == expect_pos_reg);
      end
    end
  end

  // ===========================================================================
  // Invariants for induction
  // ===========================================================================
  // While the port tracks, its position is the reference position, and a
  // frame is only live while the port tracks.
  wire tracking = u_serial.state_reg;

  always @(posedge sclk) begin
    if (srst_n && started) begin
      if (tracking) begin
        track_valid : assert (ref_valid_reg);
        track_bit : assert (u_serial.bit_reg == ref_bit_reg);
        track_slot : assert (u_serial.slot_reg == ref_slot_reg);
      end
      if (cfg_master) begin
        master_valid : assert (ref_valid_reg);
        master_bit : assert (u_serial.bit_reg == ref_bit_reg);
        master_slot : assert (u_serial.slot_reg == ref_slot_reg);
      end
      live_tracking : assert (!u_serial.rx_live_reg || tracking);
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // A frame taken after an early FSYNC or after a missed one is a resync.
  reg resynced_reg;

  always @(posedge sclk) begin
    if (!srst_n) resynced_reg <= 1'b0;
    else if (tracking && (u_serial.sync_early || u_serial.sync_miss)) resynced_reg <= 1'b1;
  end

  always @(*) begin
    if (srst_n && started) begin
      write_after_resync : cover (!cfg_master && resynced_reg && rx_wr_en && (rx_wr_slot != 4'd0));
      master_write : cover (cfg_master && rx_wr_en && (rx_wr_slot != 4'd0));
    end
  end

  rdn_tdm_serial u_serial (
      .sclk            (sclk),
      .srst_n          (srst_n),
      .cfg_master      (cfg_master),
      .cfg_fs_delay    (cfg_fs_delay),
      .cfg_fs_slot     (1'b0),
      .cfg_fs_low      (1'b0),
      .cfg_slots       (cfg_slots),
      .cfg_slot_w      (cfg_slot_w),
      .cfg_rx_en       (cfg_rx_en),
      .cfg_rx_map      (cfg_rx_map),
      .cfg_tx_en       (16'd0),
      .cfg_tx_map      (64'd0),
      .cfg_tx_valid_pos(16'd0),
      .fsync_in        (fsync_in),
      .sdin            (sdin),
      .fsync_out       (),
      .sdout           (),
      .sdout_oe        (),
      .rx_wr_en        (rx_wr_en),
      .rx_wr_slot      (rx_wr_slot),
      .rx_wr_data      (),
      .rx_commit       (),
      .rx_full         (rx_full),
      .tx_rd_slot      (),
      .tx_rd_data      (tx_rd_data),
      .tx_rd_check     (),
      .tx_rd_err       (tx_rd_err),
      .tx_empty        (tx_empty),
      .tx_release      (),
      .frame_pulse     (),
      .sync_err_pulse  (),
      .rx_ovf_pulse    (),
      .tx_unf_pulse    (),
      .tx_par_pulse    (),
      .locked          (),
      .alive_toggle    ()
  );

endmodule
