// =============================================================================
// rdn_frame_fifo_props_sva.sv : frame FIFO order and data, bound assertions
// =============================================================================

module rdn_frame_fifo_props_sva #(
    parameter int FRAMES = 4,
    parameter int SLOTS  = 16,
    parameter int SLOT_W = 4,
    parameter int DATA_W = 32
) (
    input logic              wr_clk,
    input logic              wr_rst_n,
    input logic              wr_en,
    input logic [SLOT_W-1:0] wr_slot,
    input logic [  DATA_W:0] wr_data,
    input logic              wr_commit,
    input logic              wr_full,
    input logic              rd_clk,
    input logic              rd_rst_n,
    input logic [SLOT_W-1:0] rd_slot,
    input logic [  DATA_W:0] rd_data,
    input logic [ SLOTS-1:0] rd_check,
    input logic              rd_check_err,
    input logic              rd_empty,
    input logic              rd_release
);

  localparam int WIDTH = DATA_W + 1;

  typedef struct packed {
    logic [SLOTS*WIDTH-1:0] data;
    logic [SLOTS-1:0]       written;
  } frame_t;

  // ===========================================================================
  // Reference queue of committed frames
  // ===========================================================================
  // The frame being written keeps the samples of an aborted frame, as the
  // storage does, and only its written slots are compared later.
  frame_t           open_frame = '0;
  frame_t           committed[$];
  frame_t           head;
  logic             head_valid;
  int               occupancy;

  function automatic void update_head();
    head_valid = committed.size() != 0;
    head       = head_valid ? committed[0] : '0;
  endfunction

  // Checks start once both sides have been through a reset together, and a
  // reset of either side empties the reference.
  logic             wr_reset_seen = 1'b0;
  logic             rd_reset_seen = 1'b0;
  wire              both_running = wr_reset_seen && rd_reset_seen &&
                                   (wr_rst_n === 1'b1) && (rd_rst_n === 1'b1);

  always @(posedge wr_clk) begin
    if (wr_rst_n !== 1'b1) begin
      wr_reset_seen <= 1'b1;
      open_frame.written = '0;
      committed.delete();
    end else if (rd_rst_n !== 1'b1) begin
      committed.delete();
    end else begin
      if (wr_en && !wr_full) begin
        open_frame.data[wr_slot*WIDTH+:WIDTH] = wr_data;
        open_frame.written[wr_slot] = 1'b1;
      end
      if (wr_commit && !wr_full) begin
        committed.push_back(open_frame);
        open_frame.written = '0;
      end
    end
    occupancy <= committed.size();
    update_head();
  end

  always @(posedge rd_clk) begin
    if (rd_rst_n !== 1'b1) begin
      rd_reset_seen <= 1'b1;
      committed.delete();
    end else if (rd_release && !rd_empty && committed.size() != 0) begin
      void'(committed.pop_front());
    end
    update_head();
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // a frame leaves only after it was committed, so none is duplicated
  a_release_committed :
  assert property (@(posedge rd_clk) disable iff (!both_running)
      rd_release && !rd_empty |-> head_valid);

  // a frame the read side sees was committed
  a_head_committed :
  assert property (@(posedge rd_clk) disable iff (!both_running) !rd_empty |-> head_valid);

  // The head holds the oldest committed frame, so none is dropped. A checked
  // sample reads exactly as written, with a single flipped bit corrected.
  // Otherwise its frame is reported uncorrectable and the sample leaves with
  // bad parity, also when it was damaged after the frame was judged.
  a_head_data :
  assert property (@(posedge rd_clk) disable iff (!both_running)
      !rd_empty && head_valid && head.written[rd_slot] && rd_check[rd_slot] |->
      (rd_data == head.data[rd_slot*WIDTH+:WIDTH]) || (rd_check_err && ^rd_data));

  // committed frames never exceed the storage
  a_committed_frames :
  assert property (@(posedge wr_clk) disable iff (!both_running) occupancy <= FRAMES);

endmodule

bind rdn_frame_fifo rdn_frame_fifo_props_sva #(
    .FRAMES(FRAMES),
    .SLOTS (SLOTS),
    .SLOT_W(SLOT_W),
    .DATA_W(DATA_W)
) u_props_sva (
    .wr_clk      (wr_clk),
    .wr_rst_n    (wr_rst_n),
    .wr_en       (wr_en),
    .wr_slot     (wr_slot),
    .wr_data     (wr_data),
    .wr_commit   (wr_commit),
    .wr_full     (wr_full),
    .rd_clk      (rd_clk),
    .rd_rst_n    (rd_rst_n),
    .rd_slot     (rd_slot),
    .rd_data     (rd_data),
    .rd_check    (rd_check),
    .rd_check_err(rd_check_err),
    .rd_empty    (rd_empty),
    .rd_release  (rd_release)
);
