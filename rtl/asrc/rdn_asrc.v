// =============================================================================
// rdn_asrc.v : sample-rate converter top
// =============================================================================
`include "rdn_defs.vh"

module rdn_asrc #(
    parameter [3:0] WINDOW = 4'h9
) (
    input wire clk,
    input wire rst_n,

    // register bus
    input  wire        rb_req,
    input  wire        rb_write,
    input  wire [19:0] rb_addr,
    input  wire [31:0] rb_wdata,
    input  wire [ 3:0] rb_wstrb,
    output reg         rb_ack,
    output reg  [31:0] rb_rdata,
    output reg         rb_err,

    // port frame events
    input wire [  3:0] frame_event,
    input wire [127:0] frame_time,

    // group endpoints
    input  wire [  3:0] s_in_valid,
    output wire [  3:0] s_in_ready,
    input  wire [127:0] s_in_data,
    input  wire [  3:0] s_in_par,
    input  wire [  3:0] s_in_last,
    output wire [  3:0] m_out_valid,
    input  wire [  3:0] m_out_ready,
    output wire [127:0] m_out_data,
    output wire [  3:0] m_out_par,
    output wire [  3:0] m_out_last,

    // error event and interrupt
    output wire        err_valid,
    output wire        err_uncorr,
    output wire [ 7:0] err_synd,
    output wire [31:0] err_addr,
    output wire        irq
);

  wire hit = rb_req && !rb_ack && (rb_addr[19:16] == 4'd0) && (rb_addr[15:12] == WINDOW);

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_ack   <= 1'b0;
      rb_rdata <= 32'd0;
      rb_err   <= 1'b0;
    end else begin
      rb_ack   <= hit;
      rb_rdata <= 32'd0;
      rb_err   <= hit;
    end
  end

  assign s_in_ready  = 4'd0;
  assign m_out_valid = 4'd0;
  assign m_out_data  = 128'd0;
  assign m_out_par   = 4'd0;
  assign m_out_last  = 4'd0;
  assign err_valid   = 1'b0;
  assign err_uncorr  = 1'b0;
  assign err_synd    = 8'd0;
  assign err_addr    = 32'd0;
  assign irq         = 1'b0;

endmodule
