// =============================================================================
// rdn_lsu.v : load-store unit for slots 2 and 3
// =============================================================================

`include "rdn_defs.vh"

module rdn_lsu #(
    parameter integer WORD_W      = 32,
    parameter integer DATA_W      = 64,
    parameter integer WORD_ADDR_W = `RDN_DMEM_WORD_ADDR_W,
    parameter integer RB_ADDR_W   = `RDN_RB_ADDR_W,
    parameter integer SB_DEPTH    = 8
) (
    input wire clk,
    input wire rst_n,
    input wire soft_reset,

    // EX1
    input  wire [         1:0] ex1_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // stop bits are consumed by decode
    input  wire [2*WORD_W-1:0] ex1_syl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [2*WORD_W-1:0] ex1_p,
    input  wire [2*WORD_W-1:0] ex1_m,
    input  wire [2*WORD_W-1:0] ex1_b,
    input  wire [2*WORD_W-1:0] ex1_l,
    input  wire [2*WORD_W-1:0] ex1_gpr,
    input  wire [2*DATA_W-1:0] ex1_sdata,
    output wire [         1:0] ex1_aux_we,
    output wire [         9:0] ex1_aux_idx,
    output wire [2*WORD_W-1:0] ex1_aux_data,
    output wire [2*WORD_W-1:0] ex1_gpr_data,
    output wire [         9:0] ex1_exc,
    output wire [2*WORD_W-1:0] ex1_badaddr,
    output wire [         1:0] ex1_mmio,

    // pipeline control
    input  wire adv_ex2,
    input  wire adv_ex3,
    input  wire adv_wb,
    input  wire flush_all,
    input  wire wb_commit,
    output wire stall_ex2,

    // EX3 and WB
    output wire [2*DATA_W-1:0] ex3_ld_data,
    output wire [         1:0] ex3_mc,
    input  wire                wb_mmio_go,
    output wire                wb_stall,
    output wire [  WORD_W-1:0] wb_mmio_rdata,
    output wire                wb_mmio_err,
    output wire                sb_empty,

    // DMEM load ports
    output wire [              1:0] ld_req_valid,
    output wire [2*WORD_ADDR_W-1:0] ld_req_addr,
    input  wire [              1:0] ld_gnt,
    input  wire [              1:0] ld_rsp_valid,
    input  wire [     2*DATA_W-1:0] ld_rsp_data,
    input  wire [              3:0] ld_rsp_err,

    // store-buffer drain
    output wire                   sb_req_valid,
    input  wire                   sb_req_ready,
    output wire [WORD_ADDR_W-1:0] sb_req_addr,
    output wire [     DATA_W-1:0] sb_req_data,
    output wire [   DATA_W/8-1:0] sb_req_mask,
    output wire                   sb_req_urgent,

    // register space
    output wire                 mmio_req,
    output reg                  mmio_write,
    output reg  [RB_ADDR_W-1:0] mmio_addr,
    output reg  [   WORD_W-1:0] mmio_wdata,
    output reg  [          3:0] mmio_wstrb,
    input  wire                 mmio_ack,
    input  wire [   WORD_W-1:0] mmio_rdata,
    input  wire                 mmio_err
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer BYTES_W = DATA_W / 8;
  localparam integer COUNT_W = 4;
  localparam integer INDEX_W = 3;
  localparam integer SRC_N = SB_DEPTH + 4;
  localparam integer MMIO_OFFSET_W = 16;
  localparam integer BYTE_ADDR_W = WORD_ADDR_W + 3;
  localparam [COUNT_W-1:0] SB_FULL = SB_DEPTH[COUNT_W-1:0];

  // ===========================================================================
  // Soft reset
  // ===========================================================================
  // The soft reset clears the slot pipelines only. Committed stores keep
  // draining and a raised register-space request is held until its
  // acknowledge, so both are left to the full reset.
  wire pipe_rst_n = rst_n && !soft_reset;
  wire pipe_flush = flush_all || soft_reset;

  // ===========================================================================
  // EX1 address generation
  // ===========================================================================
  wire [WORD_W-1:0] agu_ea[0:1];
  wire [1:0] agu_load;
  wire [1:0] agu_store;
  wire [2:0] agu_size[0:1];
  wire [1:0] agu_mmio_space;
  wire [4:0] agu_exc[0:1];
  wire [BYTES_W-1:0] agu_mask[0:1];
  wire [DATA_W-1:0] agu_data[0:1];

  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_agu
      rdn_agu #(
          .WORD_W(WORD_W),
          .DATA_W(DATA_W)
      ) u_agu (
          .valid     (ex1_valid[slot]),
          .syl       (ex1_syl[slot*WORD_W+:WORD_W-1]),
          .areg_p    (ex1_p[slot*WORD_W+:WORD_W]),
          .areg_m    (ex1_m[slot*WORD_W+:WORD_W]),
          .areg_b    (ex1_b[slot*WORD_W+:WORD_W]),
          .areg_l    (ex1_l[slot*WORD_W+:WORD_W]),
          .gpr       (ex1_gpr[slot*WORD_W+:WORD_W]),
          .sdata     (ex1_sdata[slot*DATA_W+:DATA_W]),
          .ea        (agu_ea[slot]),
          .is_load   (agu_load[slot]),
          .is_store  (agu_store[slot]),
          .size      (agu_size[slot]),
          .mmio_space(agu_mmio_space[slot]),
          .exc       (agu_exc[slot]),
          .aux_we    (ex1_aux_we[slot]),
          .aux_idx   (ex1_aux_idx[slot*5+:5]),
          .aux_data  (ex1_aux_data[slot*WORD_W+:WORD_W]),
          .gpr_data  (ex1_gpr_data[slot*WORD_W+:WORD_W]),
          .byte_mask (agu_mask[slot]),
          .store_data(agu_data[slot])
      );
    end
  endgenerate

  // ===========================================================================
  // EX1 exceptions and register-space accesses
  // ===========================================================================
  // A second register-space access in one bundle takes the access fault in
  // slot 3 unless that slot is already misaligned.
  wire second_mmio = agu_mmio_space[0] && agu_mmio_space[1];
  wire [4:0] exc_slot0 = agu_exc[0];
  wire [4:0] exc_slot1 = ((agu_exc[1] == `RDN_CAUSE_NONE) && second_mmio) ? `RDN_CAUSE_ACCESS :
                         agu_exc[1];
  wire [1:0] access_ok = {(exc_slot1 == `RDN_CAUSE_NONE), (exc_slot0 == `RDN_CAUSE_NONE)};

  assign ex1_exc = {exc_slot1, exc_slot0};
  assign ex1_badaddr = {agu_ea[1], agu_ea[0]};
  assign ex1_mmio = agu_mmio_space & access_ok;

  wire [1:0] ex1_dmem_load = agu_load & access_ok & ~agu_mmio_space;
  wire [1:0] ex1_dmem_store = agu_store & access_ok & ~agu_mmio_space;

  // ===========================================================================
  // Store buffer
  // ===========================================================================
  wire [COUNT_W-1:0] sb_count;
  wire [SB_DEPTH-1:0] sb_entry_valid;
  wire [SB_DEPTH*WORD_ADDR_W-1:0] sb_entry_word;
  wire [SB_DEPTH*BYTES_W-1:0] sb_entry_mask;
  wire [SB_DEPTH*DATA_W-1:0] sb_entry_data;

  wire [1:0] wb_store_valid;
  wire [2*WORD_ADDR_W-1:0] wb_store_word;
  wire [2*BYTES_W-1:0] wb_store_mask;
  wire [2*DATA_W-1:0] wb_store_data;

  rdn_lsu_sb #(
      .DEPTH      (SB_DEPTH),
      .COUNT_W    (COUNT_W),
      .INDEX_W    (INDEX_W),
      .WORD_ADDR_W(WORD_ADDR_W),
      .DATA_W     (DATA_W)
  ) u_sb (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (wb_store_valid & {2{wb_commit && pipe_rst_n}}),
      .wr_word    (wb_store_word),
      .wr_mask    (wb_store_mask),
      .wr_data    (wb_store_data),
      .count      (sb_count),
      .entry_valid(sb_entry_valid),
      .entry_word (sb_entry_word),
      .entry_mask (sb_entry_mask),
      .entry_data (sb_entry_data),
      .req_valid  (sb_req_valid),
      .req_ready  (sb_req_ready),
      .req_addr   (sb_req_addr),
      .req_data   (sb_req_data),
      .req_mask   (sb_req_mask)
  );

  // Every store of the WB bundle is counted as a new entry, and a drain in the
  // same cycle is not, which keeps the stall off the DMEM ready path.
  wire [COUNT_W-1:0] sb_free = SB_FULL - sb_count;
  wire [COUNT_W-1:0] wb_store_count = {{(COUNT_W - 1) {1'b0}}, wb_store_valid[0]} +
                                      {{(COUNT_W - 1) {1'b0}}, wb_store_valid[1]};
  wire sb_space_stall = (wb_store_count > sb_free);

  assign sb_empty = (sb_count == {COUNT_W{1'b0}});


  // ===========================================================================
  // Slot pipelines
  // ===========================================================================
  wire [1:0] ex3_store_valid;
  wire [2*WORD_ADDR_W-1:0] ex3_store_word;
  wire [2*BYTES_W-1:0] ex3_store_mask;
  wire [2*DATA_W-1:0] ex3_store_data;
  wire [1:0] ex2_pending;
  wire [1:0] wb_mmio_valid;
  wire [1:0] wb_mmio_write;
  wire [2*MMIO_OFFSET_W-1:0] wb_mmio_offset;
  wire [2*WORD_W-1:0] wb_mmio_wdata;

  // older stores, oldest first: buffer, WB bundle, EX3 bundle
  wire [SRC_N-1:0] src_valid = {ex3_store_valid, wb_store_valid, sb_entry_valid};
  wire [SRC_N*WORD_ADDR_W-1:0] src_word = {ex3_store_word, wb_store_word, sb_entry_word};
  wire [SRC_N*BYTES_W-1:0] src_mask = {ex3_store_mask, wb_store_mask, sb_entry_mask};
  wire [SRC_N*DATA_W-1:0] src_data = {ex3_store_data, wb_store_data, sb_entry_data};

  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      rdn_lsu_slot #(
          .WORD_W       (WORD_W),
          .DATA_W       (DATA_W),
          .WORD_ADDR_W  (WORD_ADDR_W),
          .SRC_N        (SRC_N),
          .MMIO_OFFSET_W(MMIO_OFFSET_W),
          .BYTE_ADDR_W  (BYTE_ADDR_W)
      ) u_slot (
          .clk            (clk),
          .rst_n          (pipe_rst_n),
          .adv_ex2        (adv_ex2),
          .adv_ex3        (adv_ex3),
          .adv_wb         (adv_wb),
          .flush_all      (flush_all),
          .wb_commit      (wb_commit),
          .ex1_load       (ex1_dmem_load[slot]),
          .ex1_store      (ex1_dmem_store[slot]),
          .ex1_mmio       (ex1_mmio[slot]),
          .ex1_mmio_write (ex1_mmio[slot] && agu_store[slot]),
          .ex1_size       (agu_size[slot]),
          .ex1_ea         (agu_ea[slot][BYTE_ADDR_W-1:0]),
          .ex1_mask       (agu_mask[slot]),
          .ex1_data       (agu_data[slot]),
          .src_valid      (src_valid),
          .src_word       (src_word),
          .src_mask       (src_mask),
          .src_data       (src_data),
          .ld_req_valid   (ld_req_valid[slot]),
          .ld_req_addr    (ld_req_addr[slot*WORD_ADDR_W+:WORD_ADDR_W]),
          .ld_gnt         (ld_gnt[slot]),
          .ld_rsp_valid   (ld_rsp_valid[slot]),
          .ld_rsp_data    (ld_rsp_data[slot*DATA_W+:DATA_W]),
          .ld_rsp_err     (ld_rsp_err[slot*2+:2]),
          .ex2_pending    (ex2_pending[slot]),
          .ex3_store_valid(ex3_store_valid[slot]),
          .ex3_word       (ex3_store_word[slot*WORD_ADDR_W+:WORD_ADDR_W]),
          .ex3_mask       (ex3_store_mask[slot*BYTES_W+:BYTES_W]),
          .ex3_data       (ex3_store_data[slot*DATA_W+:DATA_W]),
          .ex3_ld_data    (ex3_ld_data[slot*DATA_W+:DATA_W]),
          .ex3_mc         (ex3_mc[slot]),
          .wb_store_valid (wb_store_valid[slot]),
          .wb_word        (wb_store_word[slot*WORD_ADDR_W+:WORD_ADDR_W]),
          .wb_mask        (wb_store_mask[slot*BYTES_W+:BYTES_W]),
          .wb_data        (wb_store_data[slot*DATA_W+:DATA_W]),
          .wb_mmio_valid  (wb_mmio_valid[slot]),
          .wb_mmio_write  (wb_mmio_write[slot]),
          .wb_mmio_offset (wb_mmio_offset[slot*MMIO_OFFSET_W+:MMIO_OFFSET_W]),
          .wb_mmio_wdata  (wb_mmio_wdata[slot*WORD_W+:WORD_W])
      );
    end
  endgenerate

  assign stall_ex2 = |ex2_pending;

  // ===========================================================================
  // Register-space access at WB
  // ===========================================================================
  // A request whose bundle is flushed, or whose core is soft reset, before
  // the acknowledge is kept until the acknowledge, because the register bus
  // cannot withdraw it. Its result is dropped.
  reg mmio_req_reg;
  reg mmio_done_reg;
  reg mmio_orphan_reg;
  reg [WORD_W-1:0] mmio_rdata_reg;
  reg mmio_err_reg;

  wire wb_mmio_any = |wb_mmio_valid;
  wire mmio_slot = wb_mmio_valid[1];
  wire mmio_start = wb_mmio_any && wb_mmio_go && !mmio_done_reg && !mmio_req_reg && sb_empty &&
                    !pipe_flush;
  wire [MMIO_OFFSET_W-1:0] mmio_offset = mmio_slot ? wb_mmio_offset[MMIO_OFFSET_W+:MMIO_OFFSET_W] :
                                                    wb_mmio_offset[0+:MMIO_OFFSET_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      mmio_req_reg <= 1'b0;
      mmio_write <= 1'b0;
      mmio_wstrb <= 4'h0;
      mmio_done_reg <= 1'b0;
      mmio_orphan_reg <= 1'b0;
      mmio_err_reg <= 1'b0;
    end else begin
      if (mmio_start) begin
        mmio_req_reg <= 1'b1;
        mmio_write   <= wb_mmio_write[mmio_slot];
        mmio_wstrb   <= wb_mmio_write[mmio_slot] ? 4'hF : 4'h0;
      end else if (mmio_req_reg && mmio_ack) begin
        mmio_req_reg <= 1'b0;
        mmio_orphan_reg <= 1'b0;
      end

      if (mmio_req_reg && mmio_ack && !mmio_orphan_reg && !pipe_flush) begin
        mmio_done_reg <= 1'b1;
        mmio_err_reg  <= mmio_err;
      end else if (pipe_flush || wb_commit) begin
        mmio_done_reg <= 1'b0;
      end

      if (pipe_flush && mmio_req_reg && !mmio_ack) mmio_orphan_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (mmio_start) begin
      mmio_addr  <= {{(RB_ADDR_W - MMIO_OFFSET_W) {1'b0}}, mmio_offset};
      mmio_wdata <= mmio_slot ? wb_mmio_wdata[WORD_W+:WORD_W] : wb_mmio_wdata[0+:WORD_W];
    end
    if (mmio_req_reg && mmio_ack && !mmio_orphan_reg) mmio_rdata_reg <= mmio_rdata;
  end

  // the drain is raised while WB waits for the buffer
  assign sb_req_urgent = (sb_count == SB_FULL) || sb_space_stall ||
                         (wb_mmio_any && wb_mmio_go && !sb_empty);
  assign wb_stall = (wb_mmio_any && !mmio_done_reg) || sb_space_stall;
  assign mmio_req = rst_n && mmio_req_reg;
  assign wb_mmio_rdata = mmio_rdata_reg;
  assign wb_mmio_err = mmio_err_reg;

endmodule
