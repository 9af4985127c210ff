// =============================================================================
// fakeram7_2048x39.v : simulation model of the 2048x39 SRAM macro
// =============================================================================

module fakeram7_2048x39 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [10:0] addr_in,
    input  [38:0] wd_in,
    output [38:0] rd_out
);

  rdn_sram_model #(
      .WORDS (2048),
      .BITS  (39),
      .ADDR_W(11)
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
