// =============================================================================
// rdn_dmem_bank.v : one DMEM bank with SECDED and atomic merge
// =============================================================================

`include "rdn_defs.vh"

module rdn_dmem_bank #(
    parameter ROWS      = `RDN_DMEM_BANK_ROWS,
    parameter ROW_W     = `RDN_DMEM_ROW_W,
    parameter FIX_DEPTH = 2
) (
    input              clk,
    input              rst_n,
    // access started this cycle, one of the four at most
    input              acc_read,
    input              acc_write,
    input              acc_rmw,
    input              acc_rcw,
    input  [ROW_W-1:0] acc_row,
    input  [     63:0] acc_wdata,
    input  [      7:0] acc_check,
    input  [      7:0] acc_mask,
    // second cycle of a read-modify-write or read-correct-write
    output             held,
    // word read in the previous cycle
    output [     63:0] rd_data,
    output [      7:0] rd_syndrome,
    output             rd_single,
    output             rd_double,
    output             rd_poison,
    // corrected write-back queue
    output             fix_valid,
    output [ROW_W-1:0] fix_row,
    output             fix_written,
    output             fix_dropped
);

  localparam DATA_W = 64;
  localparam CHECK_W = 8;
  localparam MASK_W = 8;
  localparam ENTRY_W = DATA_W + CHECK_W;
  localparam FIX_PTR_W = (FIX_DEPTH > 1) ? $clog2(FIX_DEPTH) : 1;

  // ===========================================================================
  // Stage B1 state
  // ===========================================================================
  reg              b1_read_reg;
  reg              b1_rmw_reg;
  reg              b1_rcw_reg;
  reg [ ROW_W-1:0] b1_row_reg;
  reg [DATA_W-1:0] b1_wdata_reg;
  reg [MASK_W-1:0] b1_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b1_read_reg <= 1'b0;
      b1_rmw_reg  <= 1'b0;
      b1_rcw_reg  <= 1'b0;
    end else begin
      b1_read_reg <= acc_read;
      b1_rmw_reg  <= acc_rmw;
      b1_rcw_reg  <= acc_rcw;
    end
  end

  always @(posedge clk) begin
    if (acc_read || acc_rmw || acc_rcw) b1_row_reg <= acc_row;
    if (acc_rmw) begin
      b1_wdata_reg <= acc_wdata;
      b1_mask_reg  <= acc_mask;
    end
  end

  assign held = b1_rmw_reg || b1_rcw_reg;

  // ===========================================================================
  // Decode
  // ===========================================================================
  wire [ENTRY_W-1:0] ram_rdata;
  wire [ DATA_W-1:0] corrected;
  wire [CHECK_W-1:0] syndrome;
  wire               err_single;
  wire               err_double;
  wire               err_poison;

  rdn_secded_dec u_dec (
      .data          (ram_rdata[DATA_W-1:0]),
      .check         (ram_rdata[ENTRY_W-1:DATA_W]),
      .data_corrected(corrected),
      .syndrome      (syndrome),
      .err_single    (err_single),
      .err_double    (err_double),
      .err_poison    (err_poison)
  );

  wire rd_valid;

  assign rd_valid    = b1_read_reg || b1_rmw_reg || b1_rcw_reg;
  assign rd_data     = err_double ? {DATA_W{1'b0}} : corrected;
  assign rd_syndrome = syndrome;
  assign rd_single   = rd_valid && err_single;
  assign rd_double   = rd_valid && err_double;
  assign rd_poison   = rd_valid && err_poison;

  // ===========================================================================
  // Merge and re-encode
  // ===========================================================================
  // A merge into an uncorrectable word is written with the check bits of the
  // merged data XOR the poison mask, so every later read decodes it as a
  // double-bit error with the poison syndrome.
  reg     [ DATA_W-1:0] merged;
  wire    [ DATA_W-1:0] fix_data;
  wire    [CHECK_W-1:0] fix_check;
  wire    [CHECK_W-1:0] b1_check;
  wire                  b1_write;
  integer               byte_index;

  always @(*) begin
    merged = corrected;
    for (byte_index = 0; byte_index < MASK_W; byte_index = byte_index + 1) begin
      if (b1_mask_reg[byte_index] && b1_rmw_reg)
        merged[byte_index*8+:8] = b1_wdata_reg[byte_index*8+:8];
    end
  end

  assign fix_data = merged;

  rdn_secded_enc u_enc (
      .data (fix_data),
      .check(fix_check)
  );

  assign b1_check = (b1_rmw_reg && err_double) ? (fix_check ^ `RDN_POISON_MASK) : fix_check;
  assign b1_write = b1_rmw_reg || (b1_rcw_reg && err_single);

  // ===========================================================================
  // Array
  // ===========================================================================
  wire               ram_en;
  wire               ram_we;
  wire [  ROW_W-1:0] ram_addr;
  wire [ENTRY_W-1:0] ram_wdata;

  assign ram_en    = b1_write || acc_read || acc_write || acc_rmw || acc_rcw;
  assign ram_we    = b1_write || acc_write;
  assign ram_addr  = b1_write ? b1_row_reg : acc_row;
  assign ram_wdata = b1_write ? {b1_check, fix_data} : {acc_check, acc_wdata};

  rdn_ram_sp #(
      .DEPTH (ROWS),
      .WIDTH (ENTRY_W),
      .ADDR_W(ROW_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign fix_written = b1_rcw_reg && err_single;

  // ===========================================================================
  // Corrected write-back queue
  // ===========================================================================
  // Every plain read with a single-bit error queues its row. The write-back is
  // a fresh read-correct-write, so a write that landed in between is kept.
  // FIX_DEPTH must be a power of two.
  reg     [    ROW_W-1:0] fix_row_reg    [0:FIX_DEPTH-1];
  reg     [FIX_DEPTH-1:0] fix_used_reg;
  reg     [FIX_PTR_W-1:0] fix_rd_ptr_reg;
  reg     [FIX_PTR_W-1:0] fix_wr_ptr_reg;
  reg                     fix_present;
  wire                    fix_found;
  wire                    fix_push;
  wire                    fix_pop;
  wire                    fix_full;
  integer                 entry;

  always @(*) begin
    fix_present = 1'b0;
    for (entry = 0; entry < FIX_DEPTH; entry = entry + 1) begin
      if (fix_used_reg[entry] && (fix_row_reg[entry] == b1_row_reg)) fix_present = 1'b1;
    end
  end

  assign fix_found   = b1_read_reg && err_single && !fix_present;
  assign fix_full    = &fix_used_reg;
  assign fix_pop     = acc_rcw;
  assign fix_push    = fix_found && (!fix_full || fix_pop);
  assign fix_dropped = fix_found && fix_full && !fix_pop;
  assign fix_valid   = |fix_used_reg;
  assign fix_row     = fix_row_reg[fix_rd_ptr_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      fix_used_reg   <= {FIX_DEPTH{1'b0}};
      fix_rd_ptr_reg <= {FIX_PTR_W{1'b0}};
      fix_wr_ptr_reg <= {FIX_PTR_W{1'b0}};
    end else begin
      if (fix_pop) begin
        fix_used_reg[fix_rd_ptr_reg] <= 1'b0;
        fix_rd_ptr_reg               <= fix_rd_ptr_reg + 1'b1;
      end
      if (fix_push) begin
        fix_used_reg[fix_wr_ptr_reg] <= 1'b1;
        fix_wr_ptr_reg               <= fix_wr_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fix_push) fix_row_reg[fix_wr_ptr_reg] <= b1_row_reg;
  end

endmodule
