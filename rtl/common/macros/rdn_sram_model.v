// =============================================================================
// rdn_sram_model.v : behavioral one-port SRAM macro array
// =============================================================================

module rdn_sram_model #(
    parameter WORDS  = 256,
    parameter BITS   = 32,
    parameter ADDR_W = 8
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input      [ADDR_W-1:0] addr_in,
    input      [  BITS-1:0] wd_in,
    output reg [  BITS-1:0] rd_out
);

  reg [BITS-1:0] mem[0:WORDS-1];

  // The macro drives unknown data after a write, so no user may rely on
  // rd_out except in the cycle after a read.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= {BITS{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

  // error injection
  /* verilator lint_off UNUSEDSIGNAL */
  // integer arguments index narrower arrays
  task flip_bit;
    input integer word;
    input integer bit_index;
    begin
      mem[word][bit_index] = ~mem[word][bit_index];
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
