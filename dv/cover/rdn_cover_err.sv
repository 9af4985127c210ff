// =============================================================================
// rdn_cover_err.sv : cover points of the error log sources
// =============================================================================
`include "rdn_defs.vh"

module rdn_cover_err (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] err_valid,
    input logic [15:0] err_uncorr,
    input logic [127:0] err_synd
);

  function automatic logic [7:0] synd(input int source);
    return err_synd[source*8+:8];
  endfunction

  function automatic logic single(input int source);
    return err_valid[source] && !err_uncorr[source];
  endfunction

  // a poisoned word reports syndrome 0x7F and is not a double-bit error
  function automatic logic double(input int source);
    return err_valid[source] && err_uncorr[source] && synd(source) != 8'h03;
  endfunction

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // L1 parity: one syndrome bit per failing syllable
  c_err_l1i_data_single : cover property (err_valid[0] && $countones(synd(0)) == 1);
  c_err_l1i_data_double : cover property (err_valid[0] && $countones(synd(0)) >= 2);

  // SECDED arrays
  c_err_l1i_tag_single    : cover property (single(1));
  c_err_l1i_tag_double    : cover property (double(1));
  c_err_l2_data_single    : cover property (single(2));
  c_err_l2_data_double    : cover property (double(2));
  c_err_l2_tag_single     : cover property (single(3));
  c_err_l2_tag_double     : cover property (double(3));
  c_err_dmem_load_single  : cover property (single(5));
  c_err_dmem_load_double  : cover property (double(5));
  c_err_dmem_dma_single   : cover property (single(6));
  c_err_dmem_dma_double   : cover property (double(6));
  c_err_dmem_scrub_single : cover property (single(7));
  c_err_dmem_scrub_double : cover property (double(7));

  c_err_l2_bus : cover property (err_valid[4]);

  // TDM frame FIFOs: muted frames (RX_PAR, TX_PAR) and corrected frames
  // (RX_CORR, TX_CORR)
  c_err_tdm0_rx_par  : cover property (err_valid[8] && synd(8) == 8'h01);
  c_err_tdm0_tx_par  : cover property (err_valid[8] && synd(8) == 8'h02);
  c_err_tdm0_rx_corr : cover property (err_valid[8] && synd(8) == 8'h03);
  c_err_tdm0_tx_corr : cover property (err_valid[8] && synd(8) == 8'h04);
  c_err_tdm1_rx_par  : cover property (err_valid[9] && synd(9) == 8'h01);
  c_err_tdm1_tx_par  : cover property (err_valid[9] && synd(9) == 8'h02);
  c_err_tdm1_rx_corr : cover property (err_valid[9] && synd(9) == 8'h03);
  c_err_tdm1_tx_corr : cover property (err_valid[9] && synd(9) == 8'h04);
  c_err_tdm2_rx_par  : cover property (err_valid[10] && synd(10) == 8'h01);
  c_err_tdm2_tx_par  : cover property (err_valid[10] && synd(10) == 8'h02);
  c_err_tdm2_rx_corr : cover property (err_valid[10] && synd(10) == 8'h03);
  c_err_tdm2_tx_corr : cover property (err_valid[10] && synd(10) == 8'h04);
  c_err_tdm3_rx_par  : cover property (err_valid[11] && synd(11) == 8'h01);
  c_err_tdm3_tx_par  : cover property (err_valid[11] && synd(11) == 8'h02);
  c_err_tdm3_rx_corr : cover property (err_valid[11] && synd(11) == 8'h03);
  c_err_tdm3_tx_corr : cover property (err_valid[11] && synd(11) == 8'h04);

endmodule

bind rdn_ctrl_err rdn_cover_err u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .err_valid (err_valid),
    .err_uncorr(err_uncorr),
    .err_synd  (err_synd)
);

// A flip of one bit of a syllable gives a syndrome of odd weight and a flip
// of two bits one of even weight. Both are logged alike on L1I_DATA, so they
// are told apart here.
module rdn_cover_l1i_check #(
    parameter SYLLABLES = 4,
    parameter CHECK_W   = 7
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           check_err,
    input logic [SYLLABLES*CHECK_W-1:0] syndromes
);

  function automatic logic weight_seen(input logic odd);
    weight_seen = 1'b0;
    for (int syllable = 0; syllable < SYLLABLES; syllable++) begin
      if (syndromes[syllable*CHECK_W+:CHECK_W] != '0 &&
          ^syndromes[syllable*CHECK_W+:CHECK_W] == odd) begin
        weight_seen = 1'b1;
      end
    end
  endfunction

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  c_l1i_syllable_single : cover property (check_err && weight_seen(1'b1));
  c_l1i_syllable_double : cover property (check_err && weight_seen(1'b0));

endmodule

bind rdn_l1i rdn_cover_l1i_check #(
    .SYLLABLES(SYL_N),
    .CHECK_W  (SYL_CHECK_W)
) u_cover_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .check_err(f2_check_err && !f2_tag_err),
    .syndromes(f2_check_calc ^ f2_check_stored)
);

// L1 tag RAM: a word forwarded past its read, and a correction that gave
// way to a claim
module rdn_cover_l1i_tags (
    input logic clk,
    input logic rst_n,
    input logic forward,
    input logic fix_deferred
);

  c_l1i_tag_forward : cover property (@(posedge clk) disable iff (!rst_n) forward);
  c_l1i_tag_fix_deferred : cover property (@(posedge clk) disable iff (!rst_n) fix_deferred);

endmodule

bind rdn_l1i rdn_cover_l1i_tags u_cover_tags (
    .clk         (clk),
    .rst_n       (rst_n),
    .forward     (tag_rd_en && tag_wr_en && (tag_wr_set == tag_rd_set)),
    .fix_deferred(f2_tag_err && !f2_double[f2_bad_way] && claim_write)
);

// Locks, the DMA and the converter are exercised in their own testbenches,
// so their sources are covered at the unit's error output.
module rdn_cover_err_lock (
    input logic       clk,
    input logic       rst_n,
    input logic       err_valid,
    input logic [7:0] err_synd
);

  c_err_lock_lost    : cover property (@(posedge clk) disable iff (!rst_n) err_valid && err_synd == 8'h01);
  c_err_lock_refused : cover property (@(posedge clk) disable iff (!rst_n) err_valid && err_synd == 8'h02);

endmodule

bind rdn_l2 rdn_cover_err_lock u_cover_err (
    .clk      (clk),
    .rst_n    (rst_n),
    .err_valid(err_lock_valid),
    .err_synd (err_lock_synd)
);

// Line state errors are logged as L2 tag errors, so they are told apart at
// the unit, for an access and for the invalidate walk.
module rdn_cover_l2_state (
    input logic clk,
    input logic rst_n,
    input logic access_single,
    input logic access_double,
    input logic walk_single,
    input logic walk_double
);

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  c_err_l2_state_single      : cover property (access_single);
  c_err_l2_state_double      : cover property (access_double);
  c_err_l2_walk_single       : cover property (walk_single);
  c_err_l2_walk_double       : cover property (walk_double);

endmodule

bind rdn_l2 rdn_cover_l2_state u_cover_state (
    .clk          (clk),
    .rst_n        (rst_n),
    .access_single(c_go && state_single),
    .access_double(c_go && state_double),
    .walk_single  (walk_single),
    .walk_double  (walk_double)
);

module rdn_cover_err_dma (
    input logic       clk,
    input logic       rst_n,
    input logic       err_valid,
    input logic [7:0] err_synd
);

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  c_err_dma_data    : cover property (err_valid && err_synd == 8'h01);
  c_err_dma_axi     : cover property (err_valid && err_synd == 8'h02);
  c_err_dma_refused : cover property (err_valid && err_synd == 8'h03);
  c_err_dma_corr    : cover property (err_valid && err_synd == 8'h04);

endmodule

bind rdn_dma rdn_cover_err_dma u_cover_err (
    .clk      (clk),
    .rst_n    (rst_n),
    .err_valid(err_valid),
    .err_synd (err_synd)
);

module rdn_cover_err_asrc (
    input logic        clk,
    input logic        rst_n,
    input logic        err_valid,
    input logic        err_uncorr,
    input logic [ 7:0] err_synd,
    input logic [31:0] err_addr
);

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  c_err_asrc_buffer : cover property (err_valid && err_uncorr && err_synd == 8'h01);
  c_err_asrc_in     : cover property (err_valid && err_uncorr && err_synd == 8'h02);
  c_err_asrc_out    : cover property (err_valid && err_uncorr && err_synd == 8'h03);
  c_err_asrc_half   : cover property (err_valid && err_uncorr && err_synd == 8'h04);

  // corrected errors name their storage in address bits 14:12
  c_err_asrc_buffer_corr : cover property (err_valid && !err_uncorr && err_addr[14:12] == 3'd1);
  c_err_asrc_in_corr     : cover property (err_valid && !err_uncorr && err_addr[14:12] == 3'd2);
  c_err_asrc_out_corr    : cover property (err_valid && !err_uncorr && err_addr[14:12] == 3'd3);
  c_err_asrc_half_corr   : cover property (err_valid && !err_uncorr && err_addr[14:12] == 3'd4);

endmodule

bind rdn_asrc rdn_cover_err_asrc u_cover_err (
    .clk       (clk),
    .rst_n     (rst_n),
    .err_valid (err_valid),
    .err_uncorr(err_uncorr),
    .err_synd  (err_synd),
    .err_addr  (err_addr)
);
