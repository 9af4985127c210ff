// =============================================================================
// tb_audio_source.sv : codec driving a slave TDM port
// =============================================================================
`timescale 1ps / 1ps

module tb_audio_source #(
    parameter int unsigned SEED = 1
) (
    output logic bclk,
    output logic fsync,
    output logic sdin
);

  // ===========================================================================
  // Format
  // ===========================================================================
  // 16 slots of 32 bits, FSYNC a one-bit pulse on the last bit of the
  // previous frame, data and FSYNC launched on the falling edge
  localparam int SLOTS      = 16;
  localparam int SLOT_BITS  = 32;
  localparam int FRAME_BITS = SLOTS * SLOT_BITS;

  int unsigned half_period_ps = 20345;  // 24.576 MHz
  int unsigned jitter_ps      = 500;

  // ===========================================================================
  // Frame log, slot s of frame k in sent[k][32*s +: 32]
  // ===========================================================================
  bit [FRAME_BITS-1:0] sent[$];

  bit [31:0]           random_state;
  bit [FRAME_BITS-1:0] frame;
  int                  bit_index;

  function automatic bit [31:0] next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  // ===========================================================================
  // Bit clock and serial data
  // ===========================================================================
  initial begin
    random_state = 32'h9E37_79B9 ^ SEED;
    bit_index    = 0;
    bclk         = 1'b0;
    fsync        = 1'b0;
    sdin         = 1'b0;
    forever begin
      int delay;
      int slot;

      // next bit, launched on the falling edge
      if (bit_index == 0) begin
        for (int s = 0; s < SLOTS; s++) frame[SLOT_BITS*s+:SLOT_BITS] = next_random();
        sent.push_back(frame);
      end
      slot  = bit_index / SLOT_BITS;
      sdin  = frame[SLOT_BITS*slot+(SLOT_BITS-1-bit_index%SLOT_BITS)];
      fsync = bit_index == FRAME_BITS - 1;
      bit_index = (bit_index + 1) % FRAME_BITS;

      delay = int'(half_period_ps) + int'(next_random() % (2 * jitter_ps + 1)) - int'(jitter_ps);
      #(delay) bclk = 1'b1;
      delay = int'(half_period_ps) + int'(next_random() % (2 * jitter_ps + 1)) - int'(jitter_ps);
      #(delay) bclk = 1'b0;
    end
  end

endmodule
