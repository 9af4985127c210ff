// =============================================================================
// fakeram7_64x256.v : simulation model of the 64x256 SRAM macro
// =============================================================================

module fakeram7_64x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  5:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);

  rdn_sram_model #(
      .WORDS (64),
      .BITS  (256),
      .ADDR_W(6)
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
