// =============================================================================
// rdn_fetch_btb.v : 32-entry branch target buffer
// =============================================================================

module rdn_fetch_btb (
    input clk,
    input rst_n,

    // F1 lookup of one packet from a word offset on
    input  [26:0] lookup_packet,
    input  [ 2:0] lookup_offset,
    output        lookup_hit,
    output [ 2:0] lookup_bundle_offset,
    output [29:0] lookup_target,
    output [ 4:0] lookup_index,
    output        lookup_extra,

    // EX1 updates
    input        upd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // bundles are word aligned, so address bits 1:0 are not used
    input [31:0] upd_pc,
    input [31:0] upd_target,
    /* verilator lint_on UNUSEDSIGNAL */
    input        upd_taken,

    // entries found stale by the aligner
    input       drop_valid,
    input [4:0] drop_index,

    // predicted bundles that end inside their own packet
    input       trim_valid,
    input [4:0] trim_index
);

  localparam ENTRIES = 32;
  localparam INDEX_W = 5;
  localparam WORD_W = 30;
  localparam OFFSETS = 8;

  reg  [ENTRIES-1:0] valid_reg;
  reg  [ENTRIES-1:0] extra_reg;
  reg  [ WORD_W-1:0] pc_reg         [0:ENTRIES-1];
  reg  [ WORD_W-1:0] target_reg     [0:ENTRIES-1];
  reg  [INDEX_W-1:0] replace_reg;

  reg                upd_valid_reg;
  reg  [ WORD_W-1:0] upd_pc_reg;
  reg  [ WORD_W-1:0] upd_target_reg;
  reg                upd_taken_reg;

  // ===========================================================================
  // Lookup
  // ===========================================================================
  // The first predicted bundle at or after the entry offset wins.
  wire [ENTRIES-1:0] entry_hit;
  wire [OFFSETS-1:0] offset_hit;
  reg  [        2:0] first_offset;
  reg                any_hit;
  reg  [INDEX_W-1:0] hit_index;

  genvar entry;
  genvar offset;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      assign entry_hit[entry] = valid_reg[entry] && (pc_reg[entry][29:3] == lookup_packet) &&
          (pc_reg[entry][2:0] >= lookup_offset);
    end

    for (offset = 0; offset < OFFSETS; offset = offset + 1) begin : g_offset
      wire [ENTRIES-1:0] at_offset;
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_at
        assign at_offset[entry] = entry_hit[entry] && (pc_reg[entry][2:0] == offset);
      end
      assign offset_hit[offset] = at_offset != {ENTRIES{1'b0}};
    end
  endgenerate

  integer scan;

  always @(*) begin
    any_hit      = 1'b0;
    first_offset = 3'd0;
    for (scan = OFFSETS - 1; scan >= 0; scan = scan - 1) begin
      if (offset_hit[scan]) begin
        any_hit      = 1'b1;
        first_offset = scan[2:0];
      end
    end
    hit_index = {INDEX_W{1'b0}};
    for (scan = ENTRIES - 1; scan >= 0; scan = scan - 1) begin
      if (entry_hit[scan] && (pc_reg[scan][2:0] == first_offset)) hit_index = scan[INDEX_W-1:0];
    end
  end

  assign lookup_hit           = any_hit;
  assign lookup_bundle_offset = first_offset;
  assign lookup_target        = target_reg[hit_index];
  assign lookup_index         = hit_index;
  assign lookup_extra         = extra_reg[hit_index];

  // ===========================================================================
  // Update
  // ===========================================================================
  // Updates are registered first to keep the EX1 path short. A new entry
  // late in its packet assumes its bundle runs into the next packet until
  // the aligner has seen it end.
  reg               upd_match;
  reg [INDEX_W-1:0] upd_match_index;
  reg               free_found;
  reg [INDEX_W-1:0] free_index;

  always @(*) begin
    upd_match       = 1'b0;
    upd_match_index = {INDEX_W{1'b0}};
    free_found      = 1'b0;
    free_index      = {INDEX_W{1'b0}};
    for (scan = ENTRIES - 1; scan >= 0; scan = scan - 1) begin
      if (valid_reg[scan] && (pc_reg[scan] == upd_pc_reg)) begin
        upd_match       = 1'b1;
        upd_match_index = scan[INDEX_W-1:0];
      end
      if (!valid_reg[scan]) begin
        free_found = 1'b1;
        free_index = scan[INDEX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      upd_valid_reg <= 1'b0;
      valid_reg     <= {ENTRIES{1'b0}};
      extra_reg     <= {ENTRIES{1'b0}};
      replace_reg   <= {INDEX_W{1'b0}};
    end else begin
      upd_valid_reg <= upd_valid;
      if (drop_valid) valid_reg[drop_index] <= 1'b0;
      if (trim_valid) extra_reg[trim_index] <= 1'b0;
      if (upd_valid_reg) begin
        if (!upd_taken_reg) begin
          if (upd_match) valid_reg[upd_match_index] <= 1'b0;
        end else if (upd_match) begin
          target_reg[upd_match_index] <= upd_target_reg;
        end else if (free_found) begin
          valid_reg[free_index]  <= 1'b1;
          extra_reg[free_index]  <= upd_pc_reg[2:0] >= 3'd5;
          pc_reg[free_index]     <= upd_pc_reg;
          target_reg[free_index] <= upd_target_reg;
        end else begin
          valid_reg[replace_reg]  <= 1'b1;
          extra_reg[replace_reg]  <= upd_pc_reg[2:0] >= 3'd5;
          pc_reg[replace_reg]     <= upd_pc_reg;
          target_reg[replace_reg] <= upd_target_reg;
          replace_reg             <= replace_reg + 1'b1;
        end
      end
    end
    if (upd_valid) begin
      upd_pc_reg     <= upd_pc[31:2];
      upd_target_reg <= upd_target[31:2];
      upd_taken_reg  <= upd_taken;
    end
  end

endmodule
