// =============================================================================
// fakeram_256x64.v : simulation model of the 256x64 SRAM macro
// =============================================================================

module fakeram_256x64 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [63:0] wd_in,
    output [63:0] rd_out
);

  rdn_sram_model #(
      .WORDS (256),
      .BITS  (64),
      .ADDR_W(8)
  ) u_array (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

  task flip_bit;
    input integer word;
    input integer bit_index;
    begin
      u_array.flip_bit(word, bit_index);
    end
  endtask

endmodule
