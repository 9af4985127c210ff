// =============================================================================
// fakeram7_128x64.v : simulation model of the 128x64 SRAM macro
// =============================================================================

module fakeram7_128x64 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 6:0] addr_in,
    input  [63:0] wd_in,
    output [63:0] rd_out
);

  rdn_sram_model #(
      .WORDS (128),
      .BITS  (64),
      .ADDR_W(7)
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
