// =============================================================================
// rdn_dma_buf.v : DMA frame buffer with per-sample check bits
// =============================================================================

module rdn_dma_buf #(
    parameter ENTRIES = 4,
    parameter SAMPLES = 16
) (
    input wire clk,
    input wire rst_n,

    // endpoint samples
    input wire        ep_we,
    input wire [ 5:0] ep_index,
    input wire [31:0] ep_word,
    input wire        ep_par,

    // DMEM read responses
    input wire        rsp_we,
    input wire [ 5:0] rsp_index,
    input wire [31:0] rsp_word,

    // AXI read beats
    input wire         r_valid,
    input wire [  1:0] r_id,
    input wire [  3:0] r_beat,
    input wire [  1:0] r_offset,
    input wire [  3:0] r_count,
    input wire [127:0] r_data,

    // drain entry, every sample checked at once
    input  wire [           1:0] drain_entry,
    input  wire [          15:0] drain_in_frame,
    output wire [   SAMPLES-1:0] drain_uncorr,
    output wire [   SAMPLES-1:0] drain_fixed,
    output wire [SAMPLES*33-1:0] drain_words,

    // AXI write beat from the drain entry
    input  wire [  3:0] w_beat,
    input  wire [  1:0] w_offset,
    input  wire [  3:0] w_count,
    input  wire         w_zero,
    input  wire         w_kill,
    output reg  [127:0] w_data,
    output reg  [ 15:0] w_strb
);

  localparam CHECK_W = 7;
  localparam WORD_W = 32 + CHECK_W;

  reg  [   WORD_W-1:0] buf_reg                                          [0:ENTRIES*SAMPLES-1];

  // ===========================================================================
  // Check bits
  // ===========================================================================
  wire [  CHECK_W-1:0] ep_check_calc;
  wire [  CHECK_W-1:0] rsp_check;
  wire [4*CHECK_W-1:0] r_check;
  wire                 ep_par_bad = ep_par ^ (^ep_word);

  // An endpoint sample with bad parity is stored with all seven check bits
  // inverted, so that it reads back as uncorrectable and its frame is muted,
  // also after one more flip.
  wire [  CHECK_W-1:0] ep_check = ep_check_calc ^ {CHECK_W{ep_par_bad}};

  rdn_secded7_enc #(
      .DATA_W(32)
  ) u_ep_enc (
      .data (ep_word),
      .check(ep_check_calc)
  );

  rdn_secded7_enc #(
      .DATA_W(32)
  ) u_rsp_enc (
      .data (rsp_word),
      .check(rsp_check)
  );

  genvar r_index;
  generate
    for (r_index = 0; r_index < 4; r_index = r_index + 1) begin : g_r_enc
      rdn_secded7_enc #(
          .DATA_W(32)
      ) u_enc (
          .data (r_data[r_index*32+:32]),
          .check(r_check[r_index*CHECK_W+:CHECK_W])
      );
    end
  endgenerate

  // ===========================================================================
  // AXI lanes: 32-bit samples in 128-bit beats
  // ===========================================================================
  // sample carried by one lane of a beat, as {valid, index}
  function [4:0] lane_pick;
    input [3:0] beat;
    input [1:0] lane;
    input [1:0] offset;
    input [3:0] count;
    reg [5:0] position;
    begin
      position = {beat, lane} - {4'd0, offset};
      lane_pick = {
        ({beat, lane} >= {4'd0, offset}) && (position[5:4] == 2'd0) && (position[3:0] <= count),
        position[3:0]
      };
    end
  endfunction

  integer r_lane;
  reg [4:0] r_pick[0:3];

  always @(*) begin
    for (r_lane = 0; r_lane < 4; r_lane = r_lane + 1) begin
      r_pick[r_lane] = lane_pick(r_beat, r_lane[1:0], r_offset, r_count);
    end
  end

  // ===========================================================================
  // Writes, the AXI lanes last
  // ===========================================================================
  integer lane;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ep_we) begin
        buf_reg[ep_index] <= {ep_check, ep_word};
      end
      if (rsp_we) begin
        buf_reg[rsp_index] <= {rsp_check, rsp_word};
      end
      if (r_valid) begin
        for (lane = 0; lane < 4; lane = lane + 1) begin
          if (r_pick[lane][4]) begin
            buf_reg[{
              r_id, r_pick[lane][3:0]
            }] <= {
              r_check[lane*CHECK_W+:CHECK_W], r_data[lane*32+:32]
            };
          end
        end
      end
    end
  end

  // ===========================================================================
  // Drain check
  // ===========================================================================
  genvar sample_index;
  generate
    for (
        sample_index = 0; sample_index < SAMPLES; sample_index = sample_index + 1
    ) begin : g_drain_check
      wire [ WORD_W-1:0] stored = buf_reg[drain_entry*SAMPLES+sample_index];
      wire [       31:0] fixed_data;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CHECK_W-1:0] syndrome;
      /* verilator lint_on UNUSEDSIGNAL */
      wire               err_single;
      wire               err_double;

      rdn_secded7_dec #(
          .DATA_W(32)
      ) u_dec (
          .data          (stored[31:0]),
          .check         (stored[WORD_W-1:32]),
          .data_corrected(fixed_data),
          .syndrome      (syndrome),
          .err_single    (err_single),
          .err_double    (err_double)
      );

      assign drain_uncorr[sample_index] = drain_in_frame[sample_index] && err_double;
      assign drain_fixed[sample_index] = drain_in_frame[sample_index] && err_single;
      assign drain_words[sample_index*33+:33] = {^fixed_data ^ err_double, fixed_data};
    end
  endgenerate

  // ===========================================================================
  // AXI write beat
  // ===========================================================================
  integer w_lane;
  reg [4:0] w_pick;

  always @(*) begin
    w_data = 128'd0;
    w_strb = 16'd0;
    for (w_lane = 0; w_lane < 4; w_lane = w_lane + 1) begin
      w_pick = lane_pick(w_beat, w_lane[1:0], w_offset, w_count);
      if (w_pick[4]) begin
        w_data[w_lane*32+:32] = (w_zero || drain_uncorr[w_pick[3:0]]) ? 32'd0 :
            drain_words[w_pick[3:0]*33+:32];
        w_strb[w_lane*4+:4] = w_kill ? 4'h0 : 4'hF;
      end
    end
  end

endmodule
