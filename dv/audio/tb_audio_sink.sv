// =============================================================================
// tb_audio_sink.sv : codec capturing SDOUT of a master TDM port
// =============================================================================
`timescale 1ps / 1ps

module tb_audio_sink (
    input logic bclk,
    input logic fsync,
    input logic sdout,
    input logic sdout_oe
);

  // ===========================================================================
  // Format, set from the port's CFG before the port leaves reset
  // ===========================================================================
  bit configured;
  bit fs_delay;
  bit fs_low;
  bit bclk_fall;
  int slots;
  int slot_bits;

  // ===========================================================================
  // Captured frames: slot s in words[k][32*s +: 32], driven[k][s] set when
  // SDOUT was enabled for every bit of the slot
  // ===========================================================================
  bit [511:0] words[$];
  bit [15:0]  driven[$];
  int unsigned sync_errors;
  int unsigned bclk_edges;

  bit         fsync_seen;
  bit         start_next;
  int         bit_position;
  bit [511:0] frame_words;
  bit [15:0]  frame_driven;

  initial begin
    configured   = 0;
    fsync_seen   = 0;
    start_next   = 0;
    bit_position = -1;
    sync_errors  = 0;
    bclk_edges   = 0;
  end

  always @(posedge bclk) bclk_edges++;

  function automatic void close_frame();
    if (bit_position == slots * slot_bits) begin
      words.push_back(frame_words);
      driven.push_back(frame_driven);
    end else if (bit_position > 0) begin
      sync_errors++;
    end
    bit_position = 0;
    frame_words  = '0;
    frame_driven = '1;
  endfunction

  function automatic void sample();
    bit active;
    bit leading;
    int slot;
    if (!configured) return;
    active     = fs_low ? (fsync === 1'b0) : (fsync === 1'b1);
    leading    = active && !fsync_seen;
    fsync_seen = active;

    // FSYNC marks bit 0 of slot 0 now, or one bit later with a delay of one
    if (start_next || (leading && !fs_delay)) close_frame();
    start_next = leading && fs_delay;

    if (bit_position >= 0 && bit_position < slots * slot_bits) begin
      slot = bit_position / slot_bits;
      frame_words[32*slot+(31-bit_position%slot_bits)] = (sdout === 1'b1);
      if (sdout_oe !== 1'b1) frame_driven[slot] = 1'b0;
      bit_position++;
    end
  endfunction

  always @(posedge bclk) if (!bclk_fall) sample();
  always @(negedge bclk) if (bclk_fall) sample();

endmodule
