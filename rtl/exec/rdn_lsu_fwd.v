// =============================================================================
// rdn_lsu_fwd.v : load check against older buffered stores
// =============================================================================

module rdn_lsu_fwd #(
    parameter integer SRC_N       = 12,
    parameter integer WORD_ADDR_W = 15,
    parameter integer DATA_W      = 64
) (
    input  wire [      WORD_ADDR_W-1:0] word,
    input  wire [         DATA_W/8-1:0] mask,
    input  wire [            SRC_N-1:0] src_valid,
    input  wire [SRC_N*WORD_ADDR_W-1:0] src_word,
    input  wire [   SRC_N*DATA_W/8-1:0] src_mask,
    input  wire [     SRC_N*DATA_W-1:0] src_data,
    output reg                          hit,
    output reg                          hazard,
    output reg  [           DATA_W-1:0] fwd_data,
    output reg                          older_full
);

  localparam integer BYTES_W = DATA_W / 8;

  // ===========================================================================
  // Youngest overlapping source
  // ===========================================================================
  // Sources are ordered oldest first, so the last match wins.
  reg                   same_word;
  reg     [BYTES_W-1:0] entry_mask;
  reg                   overlap_any;
  reg                   youngest_covers;
  integer               src_index;

  always @* begin
    overlap_any = 1'b0;
    youngest_covers = 1'b0;
    older_full = 1'b0;
    fwd_data = {DATA_W{1'b0}};
    for (src_index = 0; src_index < SRC_N; src_index = src_index + 1) begin
      same_word  = src_valid[src_index] && (src_word[src_index*WORD_ADDR_W+:WORD_ADDR_W] == word);
      entry_mask = src_mask[src_index*BYTES_W+:BYTES_W];
      if (same_word && (entry_mask == {BYTES_W{1'b1}})) older_full = 1'b1;
      if (same_word && ((entry_mask & mask) != {BYTES_W{1'b0}})) begin
        overlap_any = 1'b1;
        youngest_covers = ((entry_mask & mask) == mask);
        fwd_data = src_data[src_index*DATA_W+:DATA_W];
      end
    end
    hit = overlap_any && youngest_covers;
    hazard = overlap_any && !youngest_covers;
  end

endmodule
