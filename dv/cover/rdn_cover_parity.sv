// =============================================================================
// rdn_cover_parity.sv : single and double errors in frame parity
// =============================================================================

// A double-bit error in a parity array is one bit in each of two samples,
// because two bits in one sample cancel in its parity bit.
module rdn_cover_fifo_parity #(
    parameter SLOTS = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             check_err,
    input logic [SLOTS-1:0] slot_err
);

  c_fifo_par_single : cover property (@(posedge clk) disable iff (!rst_n)
                                      check_err && $countones(slot_err) == 1);
  c_fifo_par_double : cover property (@(posedge clk) disable iff (!rst_n)
                                      check_err && $countones(slot_err) >= 2);

endmodule

bind rdn_frame_fifo rdn_cover_fifo_parity #(
    .SLOTS(SLOTS)
) u_cover (
    .clk      (rd_clk),
    .rst_n    (rd_rst_n),
    .check_err(rd_check_err),
    .slot_err (slot_err)
);
