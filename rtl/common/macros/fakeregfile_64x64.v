// =============================================================================
// fakeregfile_64x64.v : simulation model of the 64x64 register-file macro
// =============================================================================

module fakeregfile_64x64 (
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out
);

  rdn_regfile_model #(
      .WORDS (64),
      .BITS  (64),
      .ADDR_W(6)
  ) u_array (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

  task flip_bit;
    input integer word;
    input integer bit_index;
    begin
      u_array.flip_bit(word, bit_index);
    end
  endtask

endmodule
