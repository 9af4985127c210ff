// =============================================================================
// rdn_lsu_slot.v : EX2 to WB pipeline of one load-store slot
// =============================================================================

`include "rdn_defs.vh"

module rdn_lsu_slot #(
    parameter integer WORD_W        = 32,
    parameter integer DATA_W        = 64,
    parameter integer WORD_ADDR_W   = 15,
    parameter integer SRC_N         = 12,
    parameter integer MMIO_OFFSET_W = 16,
    parameter integer BYTE_ADDR_W   = 18
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         adv_ex2,
    input  wire                         adv_ex3,
    input  wire                         adv_wb,
    input  wire                         flush_all,
    input  wire                         wb_commit,
    input  wire                         ex1_load,
    input  wire                         ex1_store,
    input  wire                         ex1_mmio,
    input  wire                         ex1_mmio_write,
    input  wire [                  2:0] ex1_size,
    input  wire [      BYTE_ADDR_W-1:0] ex1_ea,
    input  wire [         DATA_W/8-1:0] ex1_mask,
    input  wire [           DATA_W-1:0] ex1_data,
    input  wire [            SRC_N-1:0] src_valid,
    input  wire [SRC_N*WORD_ADDR_W-1:0] src_word,
    input  wire [   SRC_N*DATA_W/8-1:0] src_mask,
    input  wire [     SRC_N*DATA_W-1:0] src_data,
    output wire                         ld_req_valid,
    output wire [      WORD_ADDR_W-1:0] ld_req_addr,
    input  wire                         ld_gnt,
    input  wire                         ld_rsp_valid,
    input  wire [           DATA_W-1:0] ld_rsp_data,
    input  wire [                  1:0] ld_rsp_err,
    output wire                         ex2_pending,
    output wire                         ex3_store_valid,
    output wire [      WORD_ADDR_W-1:0] ex3_word,
    output wire [         DATA_W/8-1:0] ex3_mask,
    output wire [           DATA_W-1:0] ex3_data,
    output reg  [           DATA_W-1:0] ex3_ld_data,
    output wire                         ex3_mc,
    output wire                         wb_store_valid,
    output wire [      WORD_ADDR_W-1:0] wb_word,
    output wire [         DATA_W/8-1:0] wb_mask,
    output wire [           DATA_W-1:0] wb_data,
    output wire                         wb_mmio_valid,
    output wire                         wb_mmio_write,
    output wire [    MMIO_OFFSET_W-1:0] wb_mmio_offset,
    output wire [           WORD_W-1:0] wb_mmio_wdata
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer BYTES_W = DATA_W / 8;
  localparam integer OFFSET_W = 3;
  localparam [BYTES_W-1:0] FULL_MASK = {BYTES_W{1'b1}};

  // ===========================================================================
  // EX2 registers
  // ===========================================================================
  reg ex2_load_reg;
  reg ex2_store_reg;
  reg ex2_mmio_reg;
  reg ex2_mmio_write_reg;
  reg [2:0] ex2_size_reg;
  reg [BYTE_ADDR_W-1:0] ex2_ea_reg;
  reg [BYTES_W-1:0] ex2_mask_reg;
  reg [DATA_W-1:0] ex2_sdata_reg;

  // read progress: response due this cycle, data held, overlap seen
  reg ex2_wait_reg;
  reg ex2_have_reg;
  reg ex2_hazard_reg;
  reg ex2_fwd_reg;
  reg ex2_older_full_reg;
  reg ex2_err_reg;
  reg [DATA_W-1:0] ex2_rdata_reg;

  wire [WORD_ADDR_W-1:0] ex2_word = ex2_ea_reg[WORD_ADDR_W+OFFSET_W-1:OFFSET_W];
  wire ex2_partial = ex2_store_reg && (ex2_mask_reg != FULL_MASK);
  wire ex2_needs_read = ex2_load_reg || ex2_partial;

  // ===========================================================================
  // Older-store check
  // ===========================================================================
  wire fwd_hit;
  wire fwd_hazard;
  wire [DATA_W-1:0] fwd_data;
  wire fwd_older_full;

  rdn_lsu_fwd #(
      .SRC_N      (SRC_N),
      .WORD_ADDR_W(WORD_ADDR_W),
      .DATA_W     (DATA_W)
  ) u_fwd (
      .word      (ex2_word),
      .mask      (ex2_mask_reg),
      .src_valid (src_valid),
      .src_word  (src_word),
      .src_mask  (src_mask),
      .src_data  (src_data),
      .hit       (fwd_hit),
      .hazard    (fwd_hazard),
      .fwd_data  (fwd_data),
      .older_full(fwd_older_full)
  );

  // Only loads wait for a partial overlap to drain. A partial store reads
  // its word for the error check alone.
  wire load_hazard = ex2_load_reg && fwd_hazard;
  wire load_hit = ex2_load_reg && fwd_hit;

  // The check is taken in the cycle of the grant. Stores older than the load
  // can only leave that set later, and DMEM returns the word as of the grant,
  // so the decision never changes afterwards.
  wire grant_ok = ld_gnt && ld_req_valid && !load_hazard;
  wire rsp_uncorr = (ld_rsp_err == `RDN_DMEM_ERR_UNCORR);

  assign ld_req_valid = rst_n && ex2_needs_read && !ex2_wait_reg && !ex2_have_reg && !ex2_hazard_reg;
  assign ld_req_addr = ex2_word;
  assign ex2_pending = ex2_needs_read && !ex2_wait_reg && !ex2_have_reg && !grant_ok;

  // ===========================================================================
  // EX2 update
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n || flush_all) begin
      ex2_load_reg <= 1'b0;
      ex2_store_reg <= 1'b0;
      ex2_mmio_reg <= 1'b0;
      ex2_mmio_write_reg <= 1'b0;
      ex2_wait_reg <= 1'b0;
      ex2_have_reg <= 1'b0;
      ex2_hazard_reg <= 1'b0;
      ex2_fwd_reg <= 1'b0;
      ex2_older_full_reg <= 1'b0;
      ex2_err_reg <= 1'b0;
    end else if (adv_ex2) begin
      ex2_load_reg <= ex1_load;
      ex2_store_reg <= ex1_store;
      ex2_mmio_reg <= ex1_mmio;
      ex2_mmio_write_reg <= ex1_mmio_write;
      ex2_wait_reg <= 1'b0;
      ex2_have_reg <= 1'b0;
      ex2_hazard_reg <= 1'b0;
      ex2_fwd_reg <= 1'b0;
      ex2_older_full_reg <= 1'b0;
      ex2_err_reg <= 1'b0;
    end else if (adv_ex3) begin
      ex2_load_reg   <= 1'b0;
      ex2_store_reg  <= 1'b0;
      ex2_mmio_reg   <= 1'b0;
      ex2_wait_reg   <= 1'b0;
      ex2_have_reg   <= 1'b0;
      ex2_hazard_reg <= 1'b0;
    end else begin
      ex2_hazard_reg <= load_hazard && !ex2_wait_reg && !ex2_have_reg;
      if (grant_ok) begin
        ex2_wait_reg <= 1'b1;
        ex2_fwd_reg <= load_hit;
        ex2_older_full_reg <= fwd_older_full;
      end
      if (ex2_wait_reg && ld_rsp_valid) begin
        ex2_wait_reg <= 1'b0;
        ex2_have_reg <= 1'b1;
        ex2_err_reg  <= rsp_uncorr;
      end
    end
  end

  always @(posedge clk) begin
    if (adv_ex2) begin
      ex2_size_reg <= ex1_size;
      ex2_ea_reg <= ex1_ea;
      ex2_mask_reg <= ex1_mask;
      ex2_sdata_reg <= ex1_data;
    end else if (grant_ok && load_hit) begin
      ex2_rdata_reg <= fwd_data;
    end else if (ex2_wait_reg && ld_rsp_valid && !ex2_fwd_reg) begin
      ex2_rdata_reg <= ld_rsp_data;
    end
  end

  // ===========================================================================
  // EX3 registers
  // ===========================================================================
  reg ex3_load_reg;
  reg ex3_store_reg;
  reg ex3_mmio_reg;
  reg ex3_mmio_write_reg;
  reg ex3_read_reg;
  reg [2:0] ex3_size_reg;
  reg [BYTE_ADDR_W-1:0] ex3_ea_reg;
  reg [BYTES_W-1:0] ex3_mask_reg;
  reg [DATA_W-1:0] ex3_sdata_reg;
  reg ex3_live_reg;
  reg ex3_fwd_reg;
  reg ex3_older_full_reg;
  reg ex3_err_reg;
  reg [DATA_W-1:0] ex3_rdata_reg;

  wire ex3_rsp_now = ex3_live_reg && ld_rsp_valid;

  always @(posedge clk) begin
    if (!rst_n || flush_all) begin
      ex3_load_reg <= 1'b0;
      ex3_store_reg <= 1'b0;
      ex3_mmio_reg <= 1'b0;
      ex3_mmio_write_reg <= 1'b0;
      ex3_read_reg <= 1'b0;
      ex3_live_reg <= 1'b0;
      ex3_fwd_reg <= 1'b0;
      ex3_older_full_reg <= 1'b0;
      ex3_err_reg <= 1'b0;
    end else if (adv_ex3) begin
      ex3_load_reg <= ex2_load_reg;
      ex3_store_reg <= ex2_store_reg;
      ex3_mmio_reg <= ex2_mmio_reg;
      ex3_mmio_write_reg <= ex2_mmio_write_reg;
      ex3_read_reg <= ex2_needs_read;
      ex3_live_reg <= grant_ok;
      ex3_fwd_reg <= grant_ok ? load_hit : ex2_fwd_reg;
      ex3_older_full_reg <= grant_ok ? fwd_older_full : ex2_older_full_reg;
      ex3_err_reg <= (ex2_wait_reg && ld_rsp_valid) ? rsp_uncorr : ex2_err_reg;
    end else if (adv_wb) begin
      ex3_load_reg  <= 1'b0;
      ex3_store_reg <= 1'b0;
      ex3_mmio_reg  <= 1'b0;
      ex3_read_reg  <= 1'b0;
      ex3_live_reg  <= 1'b0;
    end else if (ex3_rsp_now) begin
      ex3_live_reg <= 1'b0;
      ex3_err_reg  <= rsp_uncorr;
    end
  end

  always @(posedge clk) begin
    if (adv_ex3) begin
      ex3_size_reg <= ex2_size_reg;
      ex3_ea_reg <= ex2_ea_reg;
      ex3_mask_reg <= ex2_mask_reg;
      ex3_sdata_reg <= ex2_sdata_reg;
      if (grant_ok) ex3_rdata_reg <= fwd_data;
      else if (ex2_wait_reg && ld_rsp_valid && !ex2_fwd_reg) ex3_rdata_reg <= ld_rsp_data;
      else ex3_rdata_reg <= ex2_rdata_reg;
    end else if (ex3_rsp_now && !ex3_fwd_reg) begin
      ex3_rdata_reg <= ld_rsp_data;
    end
  end

  // ===========================================================================
  // EX3 load alignment
  // ===========================================================================
  wire [DATA_W-1:0] ex3_word_data = (ex3_rsp_now && !ex3_fwd_reg) ? ld_rsp_data : ex3_rdata_reg;
  wire ex3_err = ex3_live_reg ? rsp_uncorr : ex3_err_reg;
  wire [OFFSET_W-1:0] ex3_offset = ex3_ea_reg[OFFSET_W-1:0];
  wire [DATA_W-1:0] ex3_shifted = ex3_word_data >> {ex3_offset, 3'b000};

  always @* begin
    case (ex3_size_reg)
      `RDN_LS_B: ex3_ld_data = {{(DATA_W - 8) {ex3_shifted[7]}}, ex3_shifted[7:0]};
      `RDN_LS_BU: ex3_ld_data = {{(DATA_W - 8) {1'b0}}, ex3_shifted[7:0]};
      `RDN_LS_H: ex3_ld_data = {{(DATA_W - 16) {ex3_shifted[15]}}, ex3_shifted[15:0]};
      `RDN_LS_HU: ex3_ld_data = {{(DATA_W - 16) {1'b0}}, ex3_shifted[15:0]};
      `RDN_LS_W: ex3_ld_data = {{(DATA_W - WORD_W) {1'b0}}, ex3_shifted[WORD_W-1:0]};
      default: ex3_ld_data = ex3_shifted;
    endcase
    if (!ex3_load_reg) ex3_ld_data = {DATA_W{1'b0}};
  end

  assign ex3_mc = ex3_read_reg && ex3_err && !ex3_older_full_reg;
  assign ex3_store_valid = ex3_store_reg;
  assign ex3_word = ex3_ea_reg[WORD_ADDR_W+OFFSET_W-1:OFFSET_W];
  assign ex3_mask = ex3_mask_reg;
  assign ex3_data = ex3_sdata_reg;

  // ===========================================================================
  // WB registers
  // ===========================================================================
  reg wb_store_reg;
  reg wb_mmio_reg;
  reg wb_mmio_write_reg;
  reg [BYTE_ADDR_W-1:0] wb_ea_reg;
  reg [BYTES_W-1:0] wb_mask_reg;
  reg [DATA_W-1:0] wb_sdata_reg;

  always @(posedge clk) begin
    if (!rst_n || flush_all) begin
      wb_store_reg <= 1'b0;
      wb_mmio_reg <= 1'b0;
      wb_mmio_write_reg <= 1'b0;
    end else if (adv_wb) begin
      wb_store_reg <= ex3_store_reg;
      wb_mmio_reg <= ex3_mmio_reg;
      wb_mmio_write_reg <= ex3_mmio_write_reg;
    end else if (wb_commit) begin
      wb_store_reg <= 1'b0;
      wb_mmio_reg <= 1'b0;
      wb_mmio_write_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (adv_wb) begin
      wb_ea_reg <= ex3_ea_reg;
      wb_mask_reg <= ex3_mask_reg;
      wb_sdata_reg <= ex3_sdata_reg;
    end
  end

  assign wb_store_valid = wb_store_reg;
  assign wb_word = wb_ea_reg[WORD_ADDR_W+OFFSET_W-1:OFFSET_W];
  assign wb_mask = wb_mask_reg;
  assign wb_data = wb_sdata_reg;
  assign wb_mmio_valid = wb_mmio_reg;
  assign wb_mmio_write = wb_mmio_write_reg;
  assign wb_mmio_offset = wb_ea_reg[MMIO_OFFSET_W-1:0];
  assign wb_mmio_wdata = wb_sdata_reg[WORD_W-1:0];

endmodule
