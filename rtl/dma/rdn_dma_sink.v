// =============================================================================
// rdn_dma_sink.v : DMA skid buffer onto the sink endpoints
// =============================================================================

module rdn_dma_sink (
    input wire clk,
    input wire rst_n,

    // samples {last, parity, data} from the drain
    input  wire        push,
    input  wire [33:0] push_sample,
    input  wire [ 2:0] drain_ep,
    input  wire        drain_kill,
    input  wire        drain_closed,
    output reg         ep_spare_valid_reg,
    output wire        ep_pop,
    output wire        ep_main_last,

    // sink endpoints
    output reg  [  7:0] m_ep_valid,
    input  wire [  7:0] m_ep_ready,
    output reg  [255:0] m_ep_data,
    output reg  [  7:0] m_ep_par,
    output reg  [  7:0] m_ep_last
);

  // The main stage of the sink skid buffer drives the endpoint pins, and the
  // spare stage takes the sample pushed in the cycle the sink stalls.
  reg [33:0] ep_spare_reg;
  reg [33:0] ep_main_reg;

  assign ep_pop       = |(m_ep_valid & m_ep_ready);
  assign ep_main_last = ep_main_reg[33];

  // A reset zeroes every sample that reaches the main stage after it, so a
  // sample already offered keeps its payload.
  wire [33:0] ep_next_sample = ep_spare_valid_reg ? ep_spare_reg : push_sample;
  wire        ep_main_load = !(|m_ep_valid) || ep_pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_ep_valid         <= 8'd0;
      ep_main_reg        <= 34'd0;
      ep_spare_valid_reg <= 1'b0;
      ep_spare_reg       <= 34'd0;
    end else if (drain_closed) begin
      m_ep_valid         <= 8'd0;
      ep_spare_valid_reg <= 1'b0;
    end else if (ep_main_load) begin
      m_ep_valid <= 8'd0;
      if (ep_spare_valid_reg || push) begin
        m_ep_valid[drain_ep] <= 1'b1;
        ep_main_reg          <= {ep_next_sample[33], drain_kill ? 33'd0 : ep_next_sample[32:0]};
      end
      ep_spare_valid_reg <= 1'b0;
    end else if (push) begin
      ep_spare_valid_reg <= 1'b1;
      ep_spare_reg       <= push_sample;
    end
  end

  // payload is shared by the sinks, and only the valid line selects one
  always @(*) begin
    m_ep_data = {8{ep_main_reg[31:0]}};
    m_ep_par  = {8{ep_main_reg[32]}};
    m_ep_last = {8{ep_main_reg[33]}};
  end

endmodule
