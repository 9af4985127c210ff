// =============================================================================
// rdn_asrc_chan.v : converter channel state records
// =============================================================================
`include "rdn_asrc_regs.vh"

module rdn_asrc_chan #(
    parameter integer CHANNELS = 16,
    parameter integer RECORD_W = 323
) (
    input wire clk,
    input wire rst_n,

    // write-back of the event processor
    input wire                write,
    input wire [         3:0] write_channel,
    input wire [RECORD_W-1:0] write_record,

    // copy into the event processor
    input  wire [         3:0] read_channel,
    output wire [RECORD_W-1:0] read_record,

    // fields for the registers
    output wire [CHANNELS*3-1:0]  ch_state,
    output wire [  CHANNELS-1:0]  ch_form,
    output wire [CHANNELS*32-1:0] ch_ratio,
    output wire [CHANNELS*32-1:0] ch_phase,
    output wire [CHANNELS*16-1:0] ch_gain
);

  // a channel out of reset is in WAIT with every field zero
  reg [RECORD_W-1:0] record_q[0:CHANNELS-1];
  integer channel;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        record_q[channel] <= {RECORD_W{1'b0}};
      end
    end else if (write) begin
      record_q[write_channel] <= write_record;
    end
  end

  assign read_record = record_q[read_channel];

  /* verilator lint_off UNUSEDSIGNAL */
  // the registers read only some fields of a record
  genvar view;
  generate
    for (view = 0; view < CHANNELS; view = view + 1) begin : g_view
      assign ch_state[view*3+:3]   = record_q[view][322:320];
      assign ch_form[view]         = record_q[view][319];
      assign ch_ratio[view*32+:32] = record_q[view][110:79];
      assign ch_phase[view*32+:32] = record_q[view][76:45];
      assign ch_gain[view*16+:16]  = record_q[view][44:29];
    end
  endgenerate
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
