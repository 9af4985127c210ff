// =============================================================================
// rdn_cover_parity.sv : corrected and muted frames of the frame FIFOs
// =============================================================================

// A frame is corrected when its samples hold single-bit errors only, and
// muted when one holds an uncorrectable error.
module rdn_cover_fifo_parity #(
    parameter SLOTS = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             check_err,
    input logic             check_corr,
    input logic [SLOTS-1:0] slot_err
);

  c_fifo_par_single : cover property (@(posedge clk) disable iff (!rst_n) check_corr);
  c_fifo_par_double : cover property (@(posedge clk) disable iff (!rst_n)
                                      check_err && $countones(slot_err) >= 1);

endmodule

bind rdn_frame_fifo rdn_cover_fifo_parity #(
    .SLOTS(SLOTS)
) u_cover (
    .clk       (rd_clk),
    .rst_n     (rd_rst_n),
    .check_err (rd_check_err),
    .check_corr(rd_check_corr),
    .slot_err  (slot_err)
);
