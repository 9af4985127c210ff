// =============================================================================
// tb_asrc_source.sv : codec playing tones into a slave TDM port
// =============================================================================
`timescale 1ps / 1ps

module tb_asrc_source (
    output logic bclk,
    output logic fsync,
    output logic sdin
);

  // ===========================================================================
  // Format
  // ===========================================================================
  // 16 slots of 32 bits, FSYNC a one-bit pulse on the last bit of the
  // previous frame, data and FSYNC launched on the falling edge
  localparam int  SLOTS      = 16;
  localparam int  SLOT_BITS  = 32;
  localparam int  FRAME_BITS = SLOTS * SLOT_BITS;
  localparam real PI         = 3.14159265358979;
  localparam real RATE_HZ    = 48000.0;

  int unsigned half_period_ps = 20345;  // 24.576 MHz
  int unsigned jitter_ps      = 500;

  // slot s: a tone of 700 + 1,300 s Hz at -2 dBFS, bits 7:0 hold the slot
  // number, which the converter must ignore
  real tone_hz[SLOTS];
  real tone_phase[SLOTS];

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

  function automatic bit [31:0] tone_word(input int slot, input int index);
    real value;
    int  level;
    value = 0.79 * $sin(2.0 * PI * tone_hz[slot] * real'(index) / RATE_HZ + tone_phase[slot]);
    level = $rtoi(value * 8388607.0);
    return {level[23:0], 8'(slot)};
  endfunction

  // ===========================================================================
  // Bit clock and serial data
  // ===========================================================================
  initial begin
    for (int s = 0; s < SLOTS; s++) begin
      tone_hz[s]    = 700.0 + 1300.0 * real'(s);
      tone_phase[s] = 0.9 * real'(s + 1);
    end
    random_state = 32'h2545_F491;
    bit_index    = 0;
    bclk         = 1'b0;
    fsync        = 1'b0;
    sdin         = 1'b0;
    forever begin
      int delay;
      int slot;

      // next bit, launched on the falling edge
      if (bit_index == 0) begin
        for (int s = 0; s < SLOTS; s++) frame[SLOT_BITS*s+:SLOT_BITS] = tone_word(s, sent.size());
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
