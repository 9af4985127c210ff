// =============================================================================
// rdn_asrc_hbuf.v : converter half-band buffer in four banks
// =============================================================================

module rdn_asrc_hbuf #(
    parameter integer ENTRY_W = 47,
    parameter integer ADDR_W  = 12
) (
    input wire clk,
    input wire rst_n,

    // event processor writes: history and clearing, never refused
    input wire               proc_wr_en,
    input wire               proc_wr_all,
    input wire [ ADDR_W-1:0] proc_wr_addr,
    input wire [ENTRY_W-1:0] proc_wr_data,

    // lane 0
    input  wire               lane0_rd_req,
    input  wire [ ADDR_W-1:0] lane0_rd_addr,
    output wire               lane0_rd_gnt,
    input  wire               lane0_wr_req,
    input  wire [ ADDR_W-1:0] lane0_wr_addr,
    input  wire [ENTRY_W-1:0] lane0_wr_data,
    output wire               lane0_wr_gnt,

    // lane 1
    input  wire               lane1_rd_req,
    input  wire [ ADDR_W-1:0] lane1_rd_addr,
    output wire               lane1_rd_gnt,
    input  wire               lane1_wr_req,
    input  wire [ ADDR_W-1:0] lane1_wr_addr,
    input  wire [ENTRY_W-1:0] lane1_wr_data,
    output wire               lane1_wr_gnt,

    // read data, the cycle after a grant
    output wire [ENTRY_W-1:0] rd_data
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer BANKS = 4;
  localparam integer BANK_W = ADDR_W - 2;

  // address {channel, bank, entry}: the bank is entry bits 7:6
  /* verilator lint_off UNUSEDSIGNAL */
  function [BANK_W-1:0] bank_addr;
    input [ADDR_W-1:0] addr;
    begin
      bank_addr = {addr[ADDR_W-1:8], addr[5:0]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Read port: the lanes take turns when both read
  // ===========================================================================
  // Both lanes can stream 80 reads at once, so a fixed priority would hold
  // one lane's job for the whole burst of the other.
  reg        prefer_reg;
  reg  [1:0] rd_bank_reg;

  wire       lane1_first = prefer_reg && lane1_rd_req;

  assign lane0_rd_gnt = lane0_rd_req && !lane1_first;
  assign lane1_rd_gnt = lane1_rd_req && (lane1_first || !lane0_rd_req);

  wire              rd_en = lane0_rd_req || lane1_rd_req;
  wire [ADDR_W-1:0] rd_addr = lane1_rd_gnt ? lane1_rd_addr : lane0_rd_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_reg  <= 1'b0;
      rd_bank_reg <= 2'd0;
    end else begin
      if (lane0_rd_req && lane1_rd_req) begin
        prefer_reg <= !prefer_reg;
      end
      if (rd_en) begin
        rd_bank_reg <= rd_addr[7:6];
      end
    end
  end

  // ===========================================================================
  // Write port: processor, then lane 0, then lane 1
  // ===========================================================================
  assign lane0_wr_gnt = lane0_wr_req && !proc_wr_en;
  assign lane1_wr_gnt = lane1_wr_req && !proc_wr_en && !lane0_wr_req;

  wire wr_en = proc_wr_en || lane0_wr_req || lane1_wr_req;
  wire [ADDR_W-1:0] wr_addr = proc_wr_en ? proc_wr_addr :
      lane0_wr_req ? lane0_wr_addr : lane1_wr_addr;
  wire [ENTRY_W-1:0] wr_data = proc_wr_en ? proc_wr_data :
      lane0_wr_req ? lane0_wr_data : lane1_wr_data;

  // ===========================================================================
  // Banks
  // ===========================================================================
  wire [BANKS*ENTRY_W-1:0] bank_rd_data;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire bank_rd_en = rd_en && (rd_addr[7:6] == bank);
      wire bank_wr_en = wr_en && ((proc_wr_en && proc_wr_all) || (wr_addr[7:6] == bank));

      rdn_ram_1r1w #(
          .DEPTH (1 << BANK_W),
          .WIDTH (ENTRY_W),
          .ADDR_W(BANK_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (bank_rd_en),
          .rd_addr(bank_addr(rd_addr)),
          .rd_data(bank_rd_data[bank*ENTRY_W+:ENTRY_W]),
          .wr_en  (bank_wr_en),
          .wr_addr(bank_addr(wr_addr)),
          .wr_data(wr_data)
      );
    end
  endgenerate

  assign rd_data = bank_rd_data[rd_bank_reg*ENTRY_W+:ENTRY_W];

`ifndef SYNTHESIS
  // injection into a word {channel, entry}, simulation only
  task flip_bit;
    input integer word;
    input integer bit_index;
    begin
      case ((word >> 6) & 3)
        0: g_bank[0].u_ram.flip_bit(((word >> 8) << 6) | (word & 63), bit_index);
        1: g_bank[1].u_ram.flip_bit(((word >> 8) << 6) | (word & 63), bit_index);
        2: g_bank[2].u_ram.flip_bit(((word >> 8) << 6) | (word & 63), bit_index);
        default: g_bank[3].u_ram.flip_bit(((word >> 8) << 6) | (word & 63), bit_index);
      endcase
    end
  endtask
`endif

endmodule
