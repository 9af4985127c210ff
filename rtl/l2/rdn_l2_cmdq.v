// =============================================================================
// rdn_l2_cmdq.v : queue of cache commands sent to L1
// =============================================================================

`include "rdn_defs.vh"

module rdn_l2_cmdq #(
    parameter LINE_W = 26
) (
    input clk,
    input rst_n,

    // invalidates from evictions and the control window
    input               push_valid,
    input  [       2:0] push_op,
    input               push_force,
    input  [LINE_W-1:0] push_addr,
    output              full,
    input               owe_inv_all,

    // lock walker
    input               lock_valid,
    input  [LINE_W-1:0] lock_addr,
    output              lock_ready,
    output              lock_done,

    output idle,

    // L1 command port
    output              l1_cmd_valid,
    input               l1_cmd_ready,
    output [       2:0] l1_cmd_op,
    output              l1_cmd_force,
    output [LINE_W-1:0] l1_cmd_addr,
    input               l1_cmd_done
);

  localparam DEPTH = 4;
  localparam PTR_W = 2;
  localparam ENTRY_W = 3 + 1 + LINE_W;

  // ===========================================================================
  // Invalidate queue
  // ===========================================================================
  reg  [ENTRY_W-1:0] entry_reg      [0:DEPTH-1];
  reg  [  PTR_W-1:0] head_reg;
  reg  [  PTR_W-1:0] tail_reg;
  reg  [    PTR_W:0] count_reg;
  reg                owe_reg;

  // one command outstanding until L1 reports it done
  reg                send_valid_reg;
  reg                wait_done_reg;
  reg  [ENTRY_W-1:0] send_reg;
  reg                send_lock_reg;

  wire               port_idle;
  wire               pop;
  wire               pick_owe;
  wire               pick_queue;
  wire               pick_lock;

  assign port_idle  = !send_valid_reg && !wait_done_reg;
  assign pick_owe   = port_idle && owe_reg;
  assign pick_queue = port_idle && !owe_reg && (count_reg != 0);
  assign pick_lock  = port_idle && !owe_reg && (count_reg == 0) && lock_valid;
  assign pop        = pick_queue;
  assign full       = (count_reg == DEPTH);

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {(PTR_W + 1) {1'b0}};
      owe_reg   <= 1'b0;
    end else begin
      if (push_valid && !full) tail_reg <= tail_reg + 1'b1;
      if (pop) head_reg <= head_reg + 1'b1;
      count_reg <= count_reg + {{PTR_W{1'b0}}, push_valid && !full} - {{PTR_W{1'b0}}, pop};
      if (pick_owe) owe_reg <= 1'b0;
      else if (owe_inv_all) owe_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (push_valid && !full) entry_reg[tail_reg] <= {push_op, push_force, push_addr};
  end

  // ===========================================================================
  // Command port
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      send_valid_reg <= 1'b0;
      wait_done_reg  <= 1'b0;
      send_lock_reg  <= 1'b0;
    end else begin
      if (pick_owe || pick_queue || pick_lock) begin
        send_valid_reg <= 1'b1;
        send_lock_reg  <= pick_lock;
      end else if (send_valid_reg && l1_cmd_ready) begin
        send_valid_reg <= 1'b0;
        wait_done_reg  <= 1'b1;
      end else if (wait_done_reg && l1_cmd_done) begin
        wait_done_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pick_owe) send_reg <= {`RDN_L1_CMD_INV_ALL, 1'b0, {LINE_W{1'b0}}};
    else if (pick_queue) send_reg <= entry_reg[head_reg];
    else if (pick_lock) send_reg <= {`RDN_L1_CMD_LOCK_LINE, 1'b0, lock_addr};
  end

  assign lock_ready   = pick_lock;
  assign lock_done    = wait_done_reg && l1_cmd_done && send_lock_reg;
  assign idle         = port_idle && !owe_reg && (count_reg == 0);

  assign l1_cmd_valid = send_valid_reg;
  assign l1_cmd_op    = send_reg[ENTRY_W-1-:3];
  assign l1_cmd_force = send_reg[LINE_W];
  assign l1_cmd_addr  = send_reg[LINE_W-1:0];

endmodule
