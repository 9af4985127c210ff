// =============================================================================
// rdn_asrc_store.v : converter channel state store and channel choice
// =============================================================================

module rdn_asrc_store #(
    parameter integer CHANNELS = 16,
    parameter integer WIDTH    = 323
) (
    input wire clk,
    input wire rst_n,

    // channel choice, round robin
    input  wire [CHANNELS-1:0] head_valid,
    input  wire [CHANNELS-1:0] ch_active,
    input  wire                take,
    output reg  [         3:0] pick,
    output reg                 pick_valid,

    // current channel of the processor
    input  wire [      3:0] channel,
    input  wire             wr_en,
    input  wire [WIDTH-1:0] wr_data,
    output wire [WIDTH-1:0] rd_data,
    output wire             clearing,
    output wire             restarting,
    output wire [CHANNELS-1:0] busy_all,

    // flag changes of the current channel
    input wire busy_set,
    input wire clear_set,
    input wire clear_done,

    // jobs finished by the lanes
    input wire       lane0_done,
    input wire [3:0] lane0_done_channel,
    input wire       lane1_done,
    input wire [3:0] lane1_done_channel,

    // register requests
    input  wire [CHANNELS-1:0] ch_clear_req,
    output wire [CHANNELS-1:0] ch_clearing,

    // register view
    output wire [CHANNELS*3-1:0]  ch_state,
    output wire [  CHANNELS-1:0]  ch_form,
    output wire [CHANNELS*32-1:0] ch_ratio,
    output wire [CHANNELS*32-1:0] ch_phase,
    output wire [CHANNELS*16-1:0] ch_gain
);

  // ===========================================================================
  // Records
  // ===========================================================================
  // fields from bit 0: state, form, four timestamps, two counts, position,
  // step, phase, gain, lock count, position valid, two seen counts, last
  // emission; every field resets to zero, which is state WAIT
  localparam integer FORM_AT = 3;
  localparam integer STEP_AT = 212;
  localparam integer PHASE_AT = 246;
  localparam integer GAIN_AT = 278;

  // One register per channel rather than an array, because synthesis takes
  // an array of this size for a memory and refuses it.
  wire [WIDTH-1:0] record_word[0:CHANNELS-1];

  genvar record;
  generate
    for (record = 0; record < CHANNELS; record = record + 1) begin : g_record
      localparam [3:0] INDEX = record;
      reg [WIDTH-1:0] record_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          record_reg <= {WIDTH{1'b0}};
        end else if (wr_en && (channel == INDEX)) begin
          record_reg <= wr_data;
        end
      end

      assign record_word[record] = record_reg;
    end
  endgenerate

  assign rd_data = record_word[channel];

  genvar view;
  generate
    for (view = 0; view < CHANNELS; view = view + 1) begin : g_view
      assign ch_state[view*3+:3]   = record_word[view][2:0];
      assign ch_form[view]         = record_word[view][FORM_AT];
      assign ch_ratio[view*32+:32] = record_word[view][STEP_AT+2+:32];
      assign ch_phase[view*32+:32] = record_word[view][PHASE_AT+:32];
      assign ch_gain[view*16+:16]  = record_word[view][GAIN_AT+:16];
    end
  endgenerate

  // ===========================================================================
  // Busy, clearing and restart flags
  // ===========================================================================
  reg [CHANNELS-1:0] busy_reg;
  reg [CHANNELS-1:0] clear_reg;
  reg [CHANNELS-1:0] restart_reg;

  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg    <= {CHANNELS{1'b0}};
      clear_reg   <= {CHANNELS{1'b0}};
      restart_reg <= {CHANNELS{1'b0}};
    end else begin
      if (lane0_done) begin
        busy_reg[lane0_done_channel] <= 1'b0;
      end
      if (lane1_done) begin
        busy_reg[lane1_done_channel] <= 1'b0;
      end
      if (busy_set) begin
        busy_reg[channel] <= 1'b1;
      end
      if (clear_done) begin
        clear_reg[channel]   <= 1'b0;
        restart_reg[channel] <= 1'b0;
      end
      if (clear_set) begin
        clear_reg[channel] <= 1'b1;
      end

      // register requests win over the processor
      for (index = 0; index < CHANNELS; index = index + 1) begin
        if (ch_clear_req[index]) begin
          clear_reg[index]   <= 1'b1;
          restart_reg[index] <= 1'b1;
        end
      end
    end
  end

  assign clearing    = clear_reg[channel];
  assign restarting  = restart_reg[channel];
  assign busy_all    = busy_reg;
  assign ch_clearing = restart_reg;

  // ===========================================================================
  // Channel choice
  // ===========================================================================
  wire [CHANNELS-1:0] eligible = ~busy_reg & (clear_reg | (head_valid & ch_active));
  reg  [         3:0] last_pick_reg;
  integer scan;

  always @* begin
    pick       = 4'd0;
    pick_valid = 1'b0;
    for (scan = CHANNELS - 1; scan >= 0; scan = scan - 1) begin
      if (eligible[scan]) begin
        pick       = scan[3:0];
        pick_valid = 1'b1;
      end
    end
    for (scan = CHANNELS - 1; scan >= 0; scan = scan - 1) begin
      if (eligible[scan] && (scan > last_pick_reg)) begin
        pick = scan[3:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_pick_reg <= 4'd0;
    end else if (take) begin
      last_pick_reg <= pick;
    end
  end

endmodule
