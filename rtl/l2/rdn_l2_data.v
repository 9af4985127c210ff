// =============================================================================
// rdn_l2_data.v : L2 data banks with SECDED per word
// =============================================================================

module rdn_l2_data #(
    parameter BANKS  = 8,
    parameter DEPTH  = 2048,
    parameter ADDR_W = 11
) (
    input                 clk,
    input                 rd_en,
    input  [  ADDR_W-1:0] rd_addr,
    input  [   BANKS-1:0] wr_en,
    input  [  ADDR_W-1:0] wr_addr,
    input  [BANKS*64-1:0] wr_data,
    output [BANKS*64-1:0] rd_data,
    output [   BANKS-1:0] err_single,
    output [   BANKS-1:0] err_double,
    output [ BANKS*8-1:0] syndrome
);

  localparam WORD_W = 64;
  localparam CHECK_W = 8;
  localparam ENTRY_W = WORD_W + CHECK_W;

  // ===========================================================================
  // One bank per word of the line
  // ===========================================================================
  // Reads take all banks. A write to any bank blocks the read for that cycle,
  // which the caller arbitrates.
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [CHECK_W-1:0] check;
      wire [ENTRY_W-1:0] entry;

      rdn_secded_enc u_enc (
          .data (wr_data[bank*WORD_W+:WORD_W]),
          .check(check)
      );

      rdn_ram_sp #(
          .DEPTH (DEPTH),
          .WIDTH (ENTRY_W),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (rd_en || wr_en[bank]),
          .we   (wr_en[bank]),
          .addr (wr_en[bank] ? wr_addr : rd_addr),
          .wdata({check, wr_data[bank*WORD_W+:WORD_W]}),
          .rdata(entry)
      );

      // Poisoned words are never written here, so the mask match is unused.
      /* verilator lint_off UNUSEDSIGNAL */
      wire poison;
      /* verilator lint_on UNUSEDSIGNAL */

      rdn_secded_dec u_dec (
          .data          (entry[WORD_W-1:0]),
          .check         (entry[ENTRY_W-1:WORD_W]),
          .data_corrected(rd_data[bank*WORD_W+:WORD_W]),
          .syndrome      (syndrome[bank*CHECK_W+:CHECK_W]),
          .err_single    (err_single[bank]),
          .err_double    (err_double[bank]),
          .err_poison    (poison)
      );
    end
  endgenerate

endmodule
