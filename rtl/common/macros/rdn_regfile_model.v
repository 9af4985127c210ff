// =============================================================================
// rdn_regfile_model.v : behavioral 1R1W register-file macro array
// =============================================================================

module rdn_regfile_model #(
    parameter WORDS  = 64,
    parameter BITS   = 64,
    parameter ADDR_W = 6
) (
    input                   wclk,
    input                   wen_in,
    input      [ADDR_W-1:0] waddr_in,
    input      [  BITS-1:0] wdata_in,
    input      [  BITS-1:0] wmask_in,
    input                   rclk,
    input                   ren_in,
    input      [ADDR_W-1:0] raddr_in,
    output reg [  BITS-1:0] rdata_out
);

  reg [BITS-1:0] mem[0:WORDS-1];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  // A read of the word written at the same edge returns the old contents.
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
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
