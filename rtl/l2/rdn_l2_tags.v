// =============================================================================
// rdn_l2_tags.v : L2 tag arrays with SECDED
// =============================================================================

module rdn_l2_tags #(
    parameter WAYS  = 4,
    parameter SETS  = 512,
    parameter SET_W = 9,
    parameter TAG_W = 17
) (
    input                   clk,
    input                   rd_en,
    input  [     SET_W-1:0] rd_set,
    input  [      WAYS-1:0] wr_en,
    input  [     SET_W-1:0] wr_set,
    input  [WAYS*TAG_W-1:0] wr_tag,
    output [WAYS*TAG_W-1:0] tag,
    output [      WAYS-1:0] err_single,
    output [      WAYS-1:0] err_double,
    output [    WAYS*8-1:0] syndrome
);

  localparam CHECK_W = 8;
  localparam ENTRY_W = TAG_W + CHECK_W;
  localparam PAD_W = 64 - TAG_W;

  // ===========================================================================
  // One array per way
  // ===========================================================================
  // A write takes the port, so the caller never reads in the same cycle.
  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire [ENTRY_W-1:0] entry;
      wire [       63:0] fixed;
      wire [CHECK_W-1:0] wr_check;

      rdn_secded_enc u_enc (
          .data ({{PAD_W{1'b0}}, wr_tag[way*TAG_W+:TAG_W]}),
          .check(wr_check)
      );

      rdn_ram_sp #(
          .DEPTH (SETS),
          .WIDTH (ENTRY_W),
          .ADDR_W(SET_W)
      ) u_ram (
          .clk  (clk),
          .en   (rd_en || wr_en[way]),
          .we   (wr_en[way]),
          .addr (wr_en[way] ? wr_set : rd_set),
          .wdata({wr_check, wr_tag[way*TAG_W+:TAG_W]}),
          .rdata(entry)
      );

      // The padding bits decode as zero, so only a tag bit can be flipped.
      /* verilator lint_off UNUSEDSIGNAL */
      wire poison;
      /* verilator lint_on UNUSEDSIGNAL */

      rdn_secded_dec u_dec (
          .data          ({{PAD_W{1'b0}}, entry[TAG_W-1:0]}),
          .check         (entry[ENTRY_W-1:TAG_W]),
          .data_corrected(fixed),
          .syndrome      (syndrome[way*CHECK_W+:CHECK_W]),
          .err_single    (err_single[way]),
          .err_double    (err_double[way]),
          .err_poison    (poison)
      );

      assign tag[way*TAG_W+:TAG_W] = fixed[TAG_W-1:0];

      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] fixed_pad = fixed[63:TAG_W];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
