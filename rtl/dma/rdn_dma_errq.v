// =============================================================================
// rdn_dma_errq.v : DMA error events onto the error line
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_dma_regs.vh"

module rdn_dma_errq (
    input wire clk,
    input wire rst_n,

    // events
    input  wire        ret_valid,
    input  wire [ 3:0] ret_chan,
    input  wire        ret_axi_err,
    input  wire        ret_kill,
    input  wire        data_err_event,
    input  wire        data_fix_event,
    input  wire [31:0] data_err_addr,
    input  wire        refuse,
    input  wire [ 3:0] refuse_chan,
    output wire        check_hold,

    // error line
    output reg        err_valid,
    output reg        err_uncorr,
    output reg [ 7:0] err_synd,
    output reg [31:0] err_addr
);

  reg refuse_pend_reg;
  reg [3:0] refuse_chan_reg;
  reg data_pend_reg;
  reg [31:0] pend_addr_reg;
  reg fix_pend_reg;
  reg [31:0] fix_addr_reg;

  wire axi_err_logged = ret_valid && ret_axi_err && !ret_kill;
  wire data_err_logged = !axi_err_logged && (data_pend_reg || data_err_event);
  wire data_fix_logged = !axi_err_logged && !data_err_logged && (fix_pend_reg || data_fix_event);

  assign check_hold = data_pend_reg || fix_pend_reg || data_err_event || data_fix_event;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid       <= 1'b0;
      err_uncorr      <= 1'b0;
      err_synd        <= 8'd0;
      err_addr        <= 32'd0;
      refuse_pend_reg <= 1'b0;
      refuse_chan_reg <= 4'd0;
      data_pend_reg   <= 1'b0;
      fix_pend_reg    <= 1'b0;
      pend_addr_reg   <= 32'd0;
      fix_addr_reg    <= 32'd0;
    end else begin
      err_valid <= 1'b0;

      // AXI error of a retired job
      if (axi_err_logged) begin
        err_valid  <= 1'b1;
        err_uncorr <= 1'b1;
        err_synd   <= `RDN_DMA_SYND_AXI;
        err_addr   <= {28'd0, ret_chan};
      end

      // A data error that meets an AXI error waits one entry deep, and the
      // mover checks no further frame until it is logged.
      if (data_err_logged) begin
        err_valid  <= 1'b1;
        err_uncorr <= 1'b1;
        err_synd   <= `RDN_DMA_SYND_DATA;
        err_addr   <= data_pend_reg ? pend_addr_reg : data_err_addr;
      end
      if (data_err_event && (axi_err_logged || data_pend_reg)) begin
        data_pend_reg <= 1'b1;
        pend_addr_reg <= data_err_addr;
      end else if (data_err_logged) begin
        data_pend_reg <= 1'b0;
      end

      // A corrected frame waits one entry deep behind AXI and data errors,
      // and the mover checks no further frame until it is logged.
      if (data_fix_logged) begin
        err_valid  <= 1'b1;
        err_uncorr <= 1'b0;
        err_synd   <= `RDN_DMA_SYND_CORR;
        err_addr   <= fix_pend_reg ? fix_addr_reg : data_err_addr;
      end
      if (data_fix_event && (axi_err_logged || data_err_logged || fix_pend_reg)) begin
        fix_pend_reg <= 1'b1;
        fix_addr_reg <= data_err_addr;
      end else if (data_fix_logged) begin
        fix_pend_reg <= 1'b0;
      end

      // a refused CH_CTRL write waits for a cycle with no other event
      if (refuse_pend_reg && !axi_err_logged && !data_err_logged && !data_fix_logged) begin
        refuse_pend_reg <= 1'b0;
        err_valid       <= 1'b1;
        err_uncorr      <= 1'b0;
        err_synd        <= `RDN_DMA_SYND_EP;
        err_addr        <= {28'd0, refuse_chan_reg};
      end
      if (refuse) begin
        refuse_pend_reg <= 1'b1;
        refuse_chan_reg <= refuse_chan;
      end
    end
  end

endmodule
