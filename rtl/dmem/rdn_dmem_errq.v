// =============================================================================
// rdn_dmem_errq.v : error event queue, several events in, one out
// =============================================================================

module rdn_dmem_errq #(
    parameter INPUTS = 3,
    parameter DEPTH  = 4,
    parameter WIDTH  = 42
) (
    input                     clk,
    input                     rst_n,
    input  [      INPUTS-1:0] in_valid,
    input  [INPUTS*WIDTH-1:0] in_data,
    output                    out_valid,
    output [       WIDTH-1:0] out_data,
    output                    lost
);

  // DEPTH must be a power of two.
  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = $clog2(DEPTH + 1);

  reg     [ WIDTH-1:0] entry_reg   [ 0:DEPTH-1];
  reg     [ PTR_W-1:0] rd_ptr_reg;
  reg     [ PTR_W-1:0] wr_ptr_reg;
  reg     [ CNT_W-1:0] count_reg;

  // ===========================================================================
  // Slot of each incoming event
  // ===========================================================================
  reg     [ PTR_W-1:0] slot        [0:INPUTS-1];
  reg     [INPUTS-1:0] accept;
  reg     [ CNT_W-1:0] room;
  reg     [ CNT_W-1:0] pushes;
  reg                  dropped;
  wire                 pop;
  integer              input_index;

  assign pop = (count_reg != {CNT_W{1'b0}});

  always @(*) begin
    room    = DEPTH[CNT_W-1:0] - count_reg + {{(CNT_W - 1) {1'b0}}, pop};
    pushes  = {CNT_W{1'b0}};
    dropped = 1'b0;
    for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin
      slot[input_index]   = wr_ptr_reg + pushes[PTR_W-1:0];
      accept[input_index] = 1'b0;
      if (in_valid[input_index]) begin
        if (pushes < room) begin
          accept[input_index] = 1'b1;
          pushes              = pushes + 1'b1;
        end else begin
          dropped = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      if (pop) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      wr_ptr_reg <= wr_ptr_reg + pushes[PTR_W-1:0];
      count_reg  <= count_reg + pushes - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin
      if (accept[input_index]) entry_reg[slot[input_index]] <= in_data[input_index*WIDTH+:WIDTH];
    end
  end

  assign out_valid = pop;
  assign out_data  = entry_reg[rd_ptr_reg];
  assign lost      = dropped;

endmodule
