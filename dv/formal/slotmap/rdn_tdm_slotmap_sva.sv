// =============================================================================
// rdn_tdm_slotmap_sva.sv : slot map after resync, bound assertions
// =============================================================================

module rdn_tdm_slotmap_sva (
    input logic        sclk,
    input logic        srst_n,
    input logic        cfg_master,
    input logic        cfg_fs_delay,
    input logic [ 3:0] cfg_slots,
    input logic [ 1:0] cfg_slot_w,
    input logic [15:0] cfg_rx_en,
    input logic [63:0] cfg_rx_map,
    input logic        fsync_in,
    input logic        rx_wr_en,
    input logic [ 3:0] rx_wr_slot
);

  // ===========================================================================
  // Reference position
  // ===========================================================================
  // A slave restarts at every FSYNC edge it receives. A master counts from
  // slot 0, bit 0 after reset and ignores FSYNC_IN.
  wire [4:0] bit_last = (cfg_slot_w == 2'd0) ? 5'd15 : ((cfg_slot_w == 2'd1) ? 5'd23 : 5'd31);

  logic       fs_prev_reg;
  logic       ref_valid_reg;
  logic [4:0] ref_bit_reg;
  logic [3:0] ref_slot_reg;
  logic       expect_write_reg;
  logic [3:0] expect_pos_reg;
  logic       run_reg;

  wire        fs_edge = !cfg_master && fsync_in && !fs_prev_reg;
  wire  [4:0] cur_bit = fs_edge ? (cfg_fs_delay ? bit_last : 5'd0) : ref_bit_reg;
  wire  [3:0] cur_slot = fs_edge ? (cfg_fs_delay ? cfg_slots : 4'd0) : ref_slot_reg;
  wire        cur_valid = fs_edge || ref_valid_reg;
  wire        cur_slot_end = (cur_bit == bit_last);

  always @(posedge sclk) begin
    if (!srst_n) begin
      fs_prev_reg      <= 1'b1;
      ref_valid_reg    <= cfg_master;
      ref_bit_reg      <= 5'd0;
      ref_slot_reg     <= 4'd0;
      expect_write_reg <= 1'b0;
      expect_pos_reg   <= 4'd0;
      run_reg          <= 1'b0;
    end else begin
      fs_prev_reg      <= fsync_in;
      ref_valid_reg    <= cur_valid;
      expect_write_reg <= cur_valid && cur_slot_end && cfg_rx_en[cur_slot];
      expect_pos_reg   <= cfg_rx_map[cur_slot*4+:4];
      run_reg          <= 1'b1;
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
  // Properties
  // ===========================================================================
  a_slot_written :
  assert property (@(posedge sclk) disable iff (!srst_n || !run_reg)
      rx_wr_en |-> expect_write_reg);

  a_slot_position :
  assert property (@(posedge sclk) disable iff (!srst_n || !run_reg)
      rx_wr_en |-> rx_wr_slot == expect_pos_reg);

endmodule

bind rdn_tdm_serial rdn_tdm_slotmap_sva u_slotmap_sva (
    .sclk        (sclk),
    .srst_n      (srst_n),
    .cfg_master  (cfg_master),
    .cfg_fs_delay(cfg_fs_delay),
    .cfg_slots   (cfg_slots),
    .cfg_slot_w  (cfg_slot_w),
    .cfg_rx_en   (cfg_rx_en),
    .cfg_rx_map  (cfg_rx_map),
    .fsync_in    (fsync_in),
    .rx_wr_en    (rx_wr_en),
    .rx_wr_slot  (rx_wr_slot)
);
