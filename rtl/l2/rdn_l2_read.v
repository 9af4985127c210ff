// =============================================================================
// rdn_l2_read.v : L2 stages D and E and data array writes
// =============================================================================

`include "rdn_defs.vh"

module rdn_l2_read #(
    parameter LINE_W = 26,
    parameter SET_W  = 9,
    parameter WAY_W  = 2,
    parameter BANKS  = 8
) (
    input clk,
    input rst_n,

    // C
    input              c_go,
    input              do_rsp,
    input              do_read,
    input              rsp_bus,
    input [LINE_W-1:0] rsp_line,
    input [ WAY_W-1:0] read_way,

    // fill beats
    input [    127:0] l2_r_data,
    input             r_accept,
    input [SET_W-1:0] r_set,
    input [WAY_W-1:0] r_way,
    input [      1:0] r_beat,

    // data array
    input                        e_write_back,
    output reg [      BANKS-1:0] data_wr_en,
    output reg [SET_W+WAY_W-1:0] data_wr_addr,
    output reg [   BANKS*64-1:0] data_wr_data,
    input      [   BANKS*64-1:0] data_read,
    input      [      BANKS-1:0] data_single,
    input      [      BANKS-1:0] data_double,
    input      [    BANKS*8-1:0] data_synd,

    // D and E
    output [ SET_W-1:0] d_set,
    output              d_valid,
    output              e_hold,
    output              e_first,
    output              e_read,
    output              e_single,
    output              e_double,
    output [       7:0] e_synd,
    output              e_wb_try,
    output [ SET_W-1:0] e_set,
    output [ WAY_W-1:0] e_way,
    output [LINE_W-1:0] e_line,

    // L1 response
    output         l1_rsp_valid,
    output         l1_rsp_beat,
    output [255:0] l1_rsp_data,
    output [  1:0] l1_rsp_status
);

  localparam LINE_BITS = BANKS * 64;

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================
  reg                 d_valid_reg;
  reg                 d_rsp_reg;
  reg                 d_read_reg;
  reg                 d_bus_reg;
  reg [   LINE_W-1:0] d_line_reg;
  reg [    WAY_W-1:0] d_way_reg;

  reg                 e_valid_reg;
  reg                 e_phase_reg;
  reg                 e_rsp_reg;
  reg                 e_read_reg;
  reg                 e_bus_reg;
  reg [   LINE_W-1:0] e_line_reg;
  reg [    WAY_W-1:0] e_way_reg;
  reg [LINE_BITS-1:0] e_data_reg;
  reg                 e_single_reg;
  reg                 e_double_reg;
  reg [          7:0] e_synd_reg;

  // E holds for the second beat of an L1 response.
  assign e_hold = e_valid_reg && e_rsp_reg && !e_phase_reg;
  assign e_wb_try = e_valid_reg && !e_phase_reg && e_read_reg && e_single_reg && !e_double_reg;
  assign e_first = e_valid_reg && !e_phase_reg;
  assign e_set = e_line_reg[SET_W-1:0];

  // ===========================================================================
  // Data array writes
  // ===========================================================================
  // An E write-back goes ahead of fill beats.
  integer bank;

  always @(*) begin
    data_wr_en   = {BANKS{1'b0}};
    data_wr_addr = {r_set, r_way};
    data_wr_data = {4{l2_r_data}};
    if (e_write_back) begin
      data_wr_en   = {BANKS{1'b1}};
      data_wr_addr = {e_set, e_way_reg};
      data_wr_data = e_data_reg;
    end else if (r_accept) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        data_wr_en[bank] = (bank[2:1] == r_beat);
      end
    end
  end

  // ===========================================================================
  // D and E
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= 1'b0;
    end else if (!e_hold) begin
      d_valid_reg <= c_go && (do_rsp || do_read);
    end
  end

  always @(posedge clk) begin
    if (!e_hold && c_go) begin
      d_rsp_reg  <= do_rsp;
      d_read_reg <= do_read;
      d_bus_reg  <= rsp_bus;
      d_line_reg <= rsp_line;
      d_way_reg  <= read_way;
    end
  end

  reg [7:0] first_synd;
  always @(*) begin
    first_synd = 8'd0;
    for (bank = BANKS - 1; bank >= 0; bank = bank - 1) begin
      if (data_single[bank] || data_double[bank]) first_synd = data_synd[bank*8+:8];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      e_valid_reg <= 1'b0;
      e_phase_reg <= 1'b0;
    end else if (e_hold) begin
      e_phase_reg <= 1'b1;
    end else begin
      e_valid_reg <= d_valid_reg;
      e_phase_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!e_hold && d_valid_reg) begin
      e_rsp_reg    <= d_rsp_reg;
      e_read_reg   <= d_read_reg;
      e_bus_reg    <= d_bus_reg;
      e_line_reg   <= d_line_reg;
      e_way_reg    <= d_way_reg;
      e_data_reg   <= data_read;
      e_single_reg <= d_read_reg && (data_single != {BANKS{1'b0}});
      e_double_reg <= d_read_reg && (data_double != {BANKS{1'b0}});
      e_synd_reg   <= first_synd;
    end
  end

  assign d_set = d_line_reg[SET_W-1:0];
  assign d_valid = d_valid_reg;
  assign e_read = e_read_reg;
  assign e_single = e_single_reg;
  assign e_double = e_double_reg;
  assign e_synd = e_synd_reg;
  assign e_way = e_way_reg;
  assign e_line = e_line_reg;

  // ===========================================================================
  // L1 response
  // ===========================================================================
  assign l1_rsp_valid = e_valid_reg && e_rsp_reg;
  assign l1_rsp_beat = e_phase_reg;
  assign l1_rsp_data   = e_phase_reg ? e_data_reg[LINE_BITS-1:LINE_BITS/2] :
                                       e_data_reg[LINE_BITS/2-1:0];
  assign l1_rsp_status = e_bus_reg    ? `RDN_FILL_BUS_ERROR :
                         e_double_reg ? `RDN_FILL_POISONED :
                         e_single_reg ? `RDN_FILL_CORRECTED : `RDN_FILL_GOOD;

endmodule
