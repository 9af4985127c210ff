// =============================================================================
// rdn_lsu_sb.v : in-order coalescing store buffer
// =============================================================================

module rdn_lsu_sb #(
    parameter integer DEPTH       = 8,
    parameter integer COUNT_W     = 4,
    parameter integer INDEX_W     = 3,
    parameter integer WORD_ADDR_W = 15,
    parameter integer DATA_W      = 64
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [                  1:0] wr_valid,
    input  wire [    2*WORD_ADDR_W-1:0] wr_word,
    input  wire [       2*DATA_W/8-1:0] wr_mask,
    input  wire [         2*DATA_W-1:0] wr_data,
    output wire [          COUNT_W-1:0] count,
    output wire [            DEPTH-1:0] entry_valid,
    output wire [DEPTH*WORD_ADDR_W-1:0] entry_word,
    output wire [   DEPTH*DATA_W/8-1:0] entry_mask,
    output wire [     DEPTH*DATA_W-1:0] entry_data,
    output wire                         req_valid,
    input  wire                         req_ready,
    output wire [      WORD_ADDR_W-1:0] req_addr,
    output wire [           DATA_W-1:0] req_data,
    output wire [         DATA_W/8-1:0] req_mask
);

  localparam integer BYTES_W = DATA_W / 8;
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

  // ===========================================================================
  // Entries
  // ===========================================================================
  // Entry 0 is the oldest and sits on the drain port. Entries shift down by
  // one when it is accepted.
  reg [WORD_ADDR_W-1:0] word_reg[0:DEPTH-1];
  reg [BYTES_W-1:0] mask_reg[0:DEPTH-1];
  reg [DATA_W-1:0] data_reg[0:DEPTH-1];
  reg [COUNT_W-1:0] count_reg;

  reg [WORD_ADDR_W-1:0] word_fill[0:DEPTH-1];
  reg [BYTES_W-1:0] mask_fill[0:DEPTH-1];
  reg [DATA_W-1:0] data_fill[0:DEPTH-1];
  reg [COUNT_W-1:0] count_fill;
  reg [COUNT_W-1:0] youngest;
  reg [INDEX_W-1:0] youngest_index;
  reg [INDEX_W-1:0] append_index;
  reg [WORD_ADDR_W-1:0] store_word;
  reg [BYTES_W-1:0] store_mask;
  reg [DATA_W-1:0] store_data;
  reg coalesce;
  integer entry_index;
  integer slot_index;
  integer byte_index;

  wire drain_fire = req_valid && req_ready;

  // ===========================================================================
  // Commit writes
  // ===========================================================================
  // A store coalesces only into the youngest entry, and never into the entry
  // on the drain port, whose payload must hold until it is accepted.
  always @* begin
    for (entry_index = 0; entry_index < DEPTH; entry_index = entry_index + 1) begin
      word_fill[entry_index] = word_reg[entry_index];
      mask_fill[entry_index] = mask_reg[entry_index];
      data_fill[entry_index] = data_reg[entry_index];
    end
    count_fill = count_reg;

    for (slot_index = 0; slot_index < 2; slot_index = slot_index + 1) begin
      store_word = wr_word[slot_index*WORD_ADDR_W+:WORD_ADDR_W];
      store_mask = wr_mask[slot_index*BYTES_W+:BYTES_W];
      store_data = wr_data[slot_index*DATA_W+:DATA_W];
      youngest = count_fill - COUNT_ONE;
      youngest_index = youngest[INDEX_W-1:0];
      append_index = count_fill[INDEX_W-1:0];
      coalesce = (count_fill != {COUNT_W{1'b0}}) &&
                 !((youngest == {COUNT_W{1'b0}}) && (count_reg != {COUNT_W{1'b0}})) &&
                 (word_fill[youngest_index] == store_word);
      if (wr_valid[slot_index]) begin
        if (coalesce) begin
          for (byte_index = 0; byte_index < BYTES_W; byte_index = byte_index + 1) begin
            if (store_mask[byte_index])
              data_fill[youngest_index][byte_index*8+:8] = store_data[byte_index*8+:8];
          end
          mask_fill[youngest_index] = mask_fill[youngest_index] | store_mask;
        end else begin
          word_fill[append_index] = store_word;
          mask_fill[append_index] = store_mask;
          data_fill[append_index] = store_data;
          count_fill = count_fill + COUNT_ONE;
        end
      end
    end
  end

  // ===========================================================================
  // Drain shift
  // ===========================================================================
  always @(posedge clk) begin
    for (entry_index = 0; entry_index < DEPTH; entry_index = entry_index + 1) begin
      if (drain_fire && (entry_index < DEPTH - 1)) begin
        word_reg[entry_index] <= word_fill[entry_index+1];
        mask_reg[entry_index] <= mask_fill[entry_index+1];
        data_reg[entry_index] <= data_fill[entry_index+1];
      end else if (!drain_fire) begin
        word_reg[entry_index] <= word_fill[entry_index];
        mask_reg[entry_index] <= mask_fill[entry_index];
        data_reg[entry_index] <= data_fill[entry_index];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) count_reg <= {COUNT_W{1'b0}};
    else count_reg <= drain_fire ? (count_fill - COUNT_ONE) : count_fill;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign count = count_reg;
  assign req_valid = rst_n && (count_reg != {COUNT_W{1'b0}});
  assign req_addr = word_reg[0];
  assign req_data = data_reg[0];
  assign req_mask = mask_reg[0];

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      assign entry_valid[entry] = (count_reg > entry);
      assign entry_word[entry*WORD_ADDR_W+:WORD_ADDR_W] = word_reg[entry];
      assign entry_mask[entry*BYTES_W+:BYTES_W] = mask_reg[entry];
      assign entry_data[entry*DATA_W+:DATA_W] = data_reg[entry];
    end
  endgenerate

endmodule
