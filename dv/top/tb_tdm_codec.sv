// =============================================================================
// tb_tdm_codec.sv : TDM codec model for one serial port
// =============================================================================
`timescale 1ps / 1ps

module tb_tdm_codec #(
    parameter int PORT      = 0,
    parameter int SLOTS     = 16,
    parameter int SLOT_BITS = 32
) (
    input  logic enable,
    input  logic bclk_o,
    input  logic bclk_oe,
    input  logic fsync_o,
    input  logic fsync_oe,
    output logic bclk_i,
    output logic fsync_i,
    output logic sdin,
    input  logic sdout,
    input  logic sdout_oe
);

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int FRAME_BITS = SLOTS * SLOT_BITS;

  int unsigned half_period_ps = 20345;  // 24.576 MHz
  int unsigned jitter_ps      = 500;

  // fault requests, each taken once at the next frame start
  bit drop_fsync;
  bit late_fsync;
  bit early_fsync;
  bit stop_bclk;

  // frame of the last FSYNC fault taken, for the frame-level model
  int unsigned fault_frame;
  int unsigned faults_taken;

  // statistics
  int unsigned frames;
  int unsigned sdout_words;
  bit [31:0]   last_sdout[SLOTS];

  // ===========================================================================
  // Bit clock
  // ===========================================================================
  logic clock_out;

  initial begin
    clock_out = 1'b0;
    forever begin
      int delay;
      delay = int'(half_period_ps) + $signed($urandom_range(2 * jitter_ps)) - int'(jitter_ps);
      #(delay);
      if (enable && !stop_bclk) clock_out = ~clock_out;
    end
  end

  assign bclk_i = clock_out;

  // the port drives its own clocks in master mode; follow them there
  wire serial_clock = bclk_oe ? bclk_o : clock_out;

  // ===========================================================================
  // Frame generator and capture
  // ===========================================================================
  int          bit_count;
  int          frame_bits_now;
  bit [31:0]   shift_in;
  bit [31:0]   shift_out;
  bit          fsync_now;

  initial begin
    bit_count      = 0;
    frame_bits_now = FRAME_BITS;
    fsync_now      = 1'b0;
    sdin           = 1'b0;
  end

  assign fsync_i = fsync_now;

  // data launched on the falling edge, FSYNC one bit ahead of slot 0 (TDM, delay 1)
  always @(negedge serial_clock) begin
    int slot;
    int position;
    if (bit_count == frame_bits_now - 1) begin
      fsync_now <= !drop_fsync;
      drop_fsync = 0;
    end else begin
      fsync_now <= 1'b0;
    end

    slot     = bit_count / SLOT_BITS;
    position = SLOT_BITS - 1 - (bit_count % SLOT_BITS);
    if (slot < SLOTS) begin
      bit [31:0] word;
      word = {8'(PORT), 8'(frames), 8'(slot), 8'hA5};
      sdin <= word[position];
    end

    bit_count++;
    if (bit_count >= frame_bits_now) begin
      bit_count = 0;
      frames++;
      frame_bits_now = FRAME_BITS;
      if (late_fsync) begin
        frame_bits_now = FRAME_BITS + SLOT_BITS;
        late_fsync     = 0;
        fault_frame    = frames;
        faults_taken++;
      end else if (early_fsync) begin
        frame_bits_now = FRAME_BITS - SLOT_BITS;
        early_fsync    = 0;
        fault_frame    = frames;
        faults_taken++;
      end
    end
  end

  // A codec that runs on while its bit clock is held off the port: the
  // frame position moves on by the given number of bits.
  task automatic skip_bits(input int count);
    for (int i = 0; i < count; i++) begin
      bit_count++;
      if (bit_count >= frame_bits_now) begin
        bit_count      = 0;
        frames++;
        frame_bits_now = FRAME_BITS;
      end
    end
  endtask

  always @(posedge serial_clock) begin
    int slot;
    if (sdout_oe) begin
      shift_out = {shift_out[30:0], sdout};
      if (bit_count % SLOT_BITS == 0) begin
        slot = (bit_count / SLOT_BITS + SLOTS - 1) % SLOTS;
        last_sdout[slot] = shift_out;
        sdout_words++;
      end
    end
  end

endmodule
