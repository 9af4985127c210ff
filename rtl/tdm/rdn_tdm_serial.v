// =============================================================================
// rdn_tdm_serial.v : TDM port serial engine in the bit clock domain
// =============================================================================
`include "rdn_tdm_regs.vh"

module rdn_tdm_serial (
    input wire sclk,
    input wire srst_n,

    // static configuration, changed only while the port is in reset
    input wire        cfg_master,
    input wire        cfg_fs_delay,
    input wire        cfg_fs_slot,
    input wire        cfg_fs_low,
    input wire [ 3:0] cfg_slots,
    input wire [ 1:0] cfg_slot_w,
    input wire [15:0] cfg_rx_en,
    input wire [63:0] cfg_rx_map,
    input wire [15:0] cfg_tx_en,
    input wire [63:0] cfg_tx_map,
    input wire [15:0] cfg_tx_valid_pos,

    // pins, already in the sampling-edge polarity
    input  wire fsync_in,
    input  wire sdin,
    output wire fsync_out,
    output wire sdout,
    output wire sdout_oe,

    // RX FIFO write side
    output reg         rx_wr_en,
    output reg  [ 3:0] rx_wr_slot,
    output reg  [32:0] rx_wr_data,
    output reg         rx_commit,
    input  wire        rx_full,

    // TX FIFO read side
    output wire [ 3:0] tx_rd_slot,
    input  wire [32:0] tx_rd_data,
    output wire [15:0] tx_rd_check,
    input  wire        tx_rd_err,
    input  wire        tx_rd_corr,
    input  wire        tx_rd_fixed,
    input  wire        tx_empty,
    output reg         tx_release,

    // events and state toward the core side
    output reg  frame_pulse,
    output reg  sync_err_pulse,
    output reg  rx_ovf_pulse,
    output reg  tx_unf_pulse,
    output reg  tx_par_pulse,
    output reg  tx_corr_pulse,
    output reg  locked,
    output reg  alive_toggle
);

  localparam ST_HUNT = 1'b0;
  localparam ST_TRACK = 1'b1;
  localparam GOOD_PASS = 2'd2;

  // ===========================================================================
  // Frame geometry
  // ===========================================================================
  reg [4:0] bit_last;

  always @(*) begin
    case (cfg_slot_w)
      `RDN_TDM_SLOT_W16: bit_last = 5'd15;
      `RDN_TDM_SLOT_W24: bit_last = 5'd23;
      default:           bit_last = 5'd31;
    endcase
  end

  reg  [ 4:0] bit_reg;
  reg  [ 3:0] slot_reg;
  reg         state_reg;
  reg  [ 1:0] good_reg;
  reg         fs_prev_reg;
  reg         rx_live_reg;
  reg         tx_on_reg;
  reg         tx_live_reg;
  reg         tx_bad_reg;
  reg         tx_held_reg;
  reg         tx_judged_reg;
  reg         tx_fixed_reg;
  reg  [30:0] shift_reg;
  reg  [31:0] tx_word_reg;
  reg         tx_oe_reg;

  wire        slot_end = (bit_reg == bit_last);
  wire        frame_end = slot_end && (slot_reg == cfg_slots);
  wire        frame_first = (slot_reg == 4'd0) && (bit_reg == 5'd0);
  wire        at_expected = cfg_fs_delay ? frame_end : frame_first;

  // ===========================================================================
  // Frame sync
  // ===========================================================================
  wire        fs_edge = cfg_master ? at_expected : (fsync_in && !fs_prev_reg);
  wire        tracking = (state_reg == ST_TRACK);
  wire        boundary_ok = tracking && at_expected && fs_edge;
  wire        sync_miss = !cfg_master && tracking && at_expected && !fs_edge;
  wire        sync_early = !cfg_master && tracking && !at_expected && fs_edge;
  wire        acquire = !cfg_master && fs_edge && (!tracking || sync_early);
  wire        abort = sync_miss || acquire;
  wire        passing = tracking && (good_reg == GOOD_PASS);

  // position of the next sample
  reg  [ 4:0] bit_next;
  reg  [ 3:0] slot_next;

  always @(*) begin
    if (acquire) begin
      bit_next  = cfg_fs_delay ? 5'd0 : 5'd1;
      slot_next = 4'd0;
    end else if (frame_end) begin
      bit_next  = 5'd0;
      slot_next = 4'd0;
    end else if (slot_end) begin
      bit_next  = 5'd0;
      slot_next = slot_reg + 4'd1;
    end else begin
      bit_next  = bit_reg + 5'd1;
      slot_next = slot_reg;
    end
  end

  always @(posedge sclk) begin
    if (!srst_n) begin
      bit_reg     <= 5'd0;
      slot_reg    <= 4'd0;
      state_reg   <= ST_HUNT;
      good_reg    <= 2'd0;
      fs_prev_reg <= 1'b1;
    end else begin
      bit_reg     <= bit_next;
      slot_reg    <= slot_next;
      fs_prev_reg <= fsync_in;

      if (cfg_master) begin
        state_reg <= ST_TRACK;
      end else if (acquire) begin
        state_reg <= ST_TRACK;
      end else if (sync_miss) begin
        state_reg <= ST_HUNT;
      end

      if (acquire || sync_miss) begin
        good_reg <= 2'd0;
      end else if (boundary_ok && (good_reg != GOOD_PASS)) begin
        good_reg <= good_reg + 2'd1;
      end
    end
  end

  // The lock flag crosses to the core clock, so it leaves from a register.
  always @(posedge sclk) begin
    if (!srst_n) begin
      locked <= 1'b0;
    end else begin
      locked <= passing;
    end
  end

  // ===========================================================================
  // Directions
  // ===========================================================================
  // A direction runs only with an enabled slot inside the frame. Both enables
  // decode static configuration.
  reg     [15:0] frame_slots;
  integer        slot_index;

  always @(*) begin
    for (slot_index = 0; slot_index < 16; slot_index = slot_index + 1) begin
      frame_slots[slot_index] = (slot_index[3:0] <= cfg_slots);
    end
  end

  wire rx_enabled = |(cfg_rx_en & frame_slots);
  wire tx_enabled = |(cfg_tx_en & frame_slots);

  // ===========================================================================
  // Receive
  // ===========================================================================
  // The space check sits on bit 2 of slot 0. By then the registered commit of
  // the previous frame has reached the FIFO counter in either FSYNC delay, and
  // the first write of this frame is still to come.
  wire [31:0] shift_next = {shift_reg[30:0], sdin};
  wire        space_check = tracking && (slot_reg == 4'd0) && (bit_reg == 5'd2);
  wire [ 3:0] rx_pos = cfg_rx_map[slot_reg*4+:4];
  reg  [31:0] rx_sample;

  always @(*) begin
    case (cfg_slot_w)
      `RDN_TDM_SLOT_W16: rx_sample = {shift_next[15:0], 16'd0};
      `RDN_TDM_SLOT_W24: rx_sample = {shift_next[23:0], 8'd0};
      default:           rx_sample = shift_next;
    endcase
  end

  always @(posedge sclk) begin
    shift_reg <= shift_next[30:0];
  end

  always @(posedge sclk) begin
    if (!srst_n) begin
      rx_live_reg  <= 1'b0;
      rx_wr_en     <= 1'b0;
      rx_wr_slot   <= 4'd0;
      rx_wr_data   <= 33'd0;
      rx_commit    <= 1'b0;
      rx_ovf_pulse <= 1'b0;
    end else begin
      rx_wr_en     <= 1'b0;
      rx_commit    <= 1'b0;
      rx_ovf_pulse <= 1'b0;

      if (abort) begin
        rx_live_reg <= 1'b0;
      end else if (space_check) begin
        rx_live_reg  <= rx_enabled && !rx_full;
        rx_ovf_pulse <= rx_enabled && rx_full && passing;
      end

      if (!abort && rx_live_reg && slot_end && cfg_rx_en[slot_reg]) begin
        rx_wr_en   <= 1'b1;
        rx_wr_slot <= rx_pos;
        rx_wr_data <= {^rx_sample, rx_sample};
      end

      // publish the frame only once its closing FSYNC arrived on time
      if (boundary_ok && rx_live_reg && passing) begin
        rx_commit <= 1'b1;
      end
      if (boundary_ok) begin
        rx_live_reg <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Transmit
  // ===========================================================================
  wire tx_slot_start = (bit_next == 5'd0) && !abort;
  wire tx_frame_start = tx_slot_start && (slot_next == 4'd0);
  wire tx_frame_last = tx_slot_start && (slot_next == cfg_slots);

  // lock state after this edge, for a frame that starts on it
  wire passing_next = tracking && !abort &&
      ((good_reg == GOOD_PASS) || ((good_reg == 2'd1) && boundary_ok));

  wire tx_on_next = tx_frame_start ? passing_next : (tx_on_reg && !abort);
  wire tx_live_next = tx_frame_start ? (passing_next && !tx_empty) : (tx_live_reg && !abort);
  wire tx_bad_next = tx_frame_start ? (!tx_empty && tx_rd_err) : tx_bad_reg;

  assign tx_rd_slot  = cfg_tx_map[slot_next*4+:4];
  assign tx_rd_check = cfg_tx_valid_pos;

  wire tx_slot_used = cfg_tx_en[slot_next] && cfg_tx_valid_pos[tx_rd_slot];

  // A sample that has become uncorrectable since the frame was judged reads
  // with bad parity. It and the rest of the frame are sent as zeros.
  wire tx_late_bad = tx_slot_start && tx_live_next && !tx_bad_next && tx_slot_used && (^tx_rd_data);

  // A single-bit error that arises after the judgement is corrected as it is
  // read, and the frame is logged as corrected once, at its release.
  wire tx_judged_next = tx_frame_start ? (tx_rd_err || tx_rd_corr) : tx_judged_reg;
  wire tx_late_fix = tx_slot_start && tx_live_next && !tx_bad_next && tx_slot_used &&
      !tx_late_bad && tx_rd_fixed && !tx_judged_next;
  wire tx_fixed_next = (!tx_frame_start && tx_fixed_reg) || tx_late_fix;

  always @(posedge sclk) begin
    if (!srst_n) begin
      tx_on_reg    <= 1'b0;
      tx_live_reg  <= 1'b0;
      tx_bad_reg   <= 1'b0;
      tx_held_reg  <= 1'b0;
      tx_judged_reg <= 1'b0;
      tx_fixed_reg  <= 1'b0;
      tx_word_reg  <= 32'd0;
      tx_oe_reg    <= 1'b0;
      tx_release    <= 1'b0;
      tx_unf_pulse  <= 1'b0;
      tx_par_pulse  <= 1'b0;
      tx_corr_pulse <= 1'b0;
    end else begin
      tx_on_reg    <= tx_on_next;
      tx_live_reg  <= tx_live_next;
      tx_bad_reg   <= tx_bad_next || tx_late_bad;
      tx_judged_reg <= tx_judged_next;
      tx_fixed_reg  <= tx_fixed_next;
      tx_release    <= 1'b0;
      tx_unf_pulse  <= 1'b0;
      tx_par_pulse  <= 1'b0;
      tx_corr_pulse <= 1'b0;

      if (tx_frame_start) begin
        tx_unf_pulse  <= tx_enabled && passing_next && tx_empty;
        tx_par_pulse  <= passing_next && !tx_empty && tx_rd_err;
        tx_corr_pulse <= passing_next && !tx_empty && tx_rd_corr;
      end
      if (tx_late_bad) tx_par_pulse <= 1'b1;
      if (tx_frame_last && tx_live_next && tx_fixed_next && !tx_bad_next && !tx_late_bad) begin
        tx_corr_pulse <= 1'b1;
      end

      if (tx_slot_start) begin
        tx_oe_reg <= tx_on_next && cfg_tx_en[slot_next];
        if (tx_live_next && !tx_bad_next && tx_slot_used && !tx_late_bad) begin
          tx_word_reg <= tx_rd_data[31:0];
        end else begin
          tx_word_reg <= 32'd0;
        end
      end else if (abort) begin
        tx_oe_reg <= 1'b0;
      end

      // The frame leaves the FIFO once its last slot is loaded, or when sync
      // is lost while it is still held.
      if (tx_frame_start && tx_live_next) begin
        tx_held_reg <= 1'b1;
      end
      if ((tx_frame_last && tx_live_next) || (abort && tx_held_reg)) begin
        tx_release  <= 1'b1;
        tx_held_reg <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Launch on the opposite edge
  // ===========================================================================
  reg fs_active;

  always @(*) begin
    if (!cfg_fs_slot) begin
      fs_active = cfg_fs_delay ? ((slot_reg == cfg_slots) && (bit_reg == bit_last))
                               : ((slot_reg == 4'd0) && (bit_reg == 5'd0));
    end else if (cfg_fs_delay) begin
      fs_active = ((slot_reg == cfg_slots) && (bit_reg == bit_last)) ||
                  ((slot_reg == 4'd0) && (bit_reg != bit_last));
    end else begin
      fs_active = (slot_reg == 4'd0);
    end
  end

  reg sdout_neg_reg;
  reg sdout_oe_neg_reg;
  reg fsync_neg_reg;

  always @(negedge sclk) begin
    if (!srst_n) begin
      sdout_neg_reg    <= 1'b0;
      sdout_oe_neg_reg <= 1'b0;
      fsync_neg_reg    <= 1'b0;
    end else begin
      sdout_neg_reg    <= tx_word_reg[5'd31-bit_reg];
      sdout_oe_neg_reg <= tx_oe_reg;
      fsync_neg_reg    <= fs_active;
    end
  end

  assign sdout     = sdout_neg_reg;
  assign sdout_oe  = sdout_oe_neg_reg;
  assign fsync_out = fsync_neg_reg ^ cfg_fs_low;

  // ===========================================================================
  // Events
  // ===========================================================================
  always @(posedge sclk) begin
    if (!srst_n) begin
      frame_pulse    <= 1'b0;
      sync_err_pulse <= 1'b0;
      alive_toggle   <= 1'b0;
    end else begin
      frame_pulse    <= fs_edge;
      sync_err_pulse <= sync_miss || sync_early;
      alive_toggle   <= !alive_toggle;
    end
  end

endmodule
