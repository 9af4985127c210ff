// =============================================================================
// rdn_l2_mshr.v : L2 miss registers, one per AXI read ID
// =============================================================================

`include "rdn_defs.vh"

module rdn_l2_mshr #(
    parameter MSHRS  = 4,
    parameter LINE_W = 26,
    parameter SET_W  = 9,
    parameter WAY_W  = 2,
    parameter ID_W   = 2,
    parameter SLOT_W = 2
) (
    input clk,
    input rst_n,

    // allocation and joins from the decide stage
    input              alloc_valid,
    input [  ID_W-1:0] alloc_index,
    input [LINE_W-1:0] alloc_line,
    input [ WAY_W-1:0] alloc_way,
    input              join_valid,
    input [  ID_W-1:0] join_index,
    input              set_l1,
    input              set_lock,
    input              set_pin,
    input              set_walk,
    input              set_prefetch,
    input [SLOT_W-1:0] set_slot,
    input [ MSHRS-1:0] cancel,
    input              free_valid,
    input [  ID_W-1:0] free_index,
    input              again_valid,
    input [  ID_W-1:0] again_index,

    // completion requests into the pipeline
    output [MSHRS-1:0] done,
    input              done_take,
    input  [ ID_W-1:0] done_index,

    // state seen by the decide stage
    output [MSHRS-1:0] busy,
    output [MSHRS*LINE_W-1:0] line,
    output [MSHRS*WAY_W-1:0] way,
    output [MSHRS-1:0] no_install,
    output [MSHRS-1:0] bus_error,
    output [MSHRS-1:0] prefetch,
    output [MSHRS-1:0] l1_wait,
    output [MSHRS-1:0] lock_wait,
    output [MSHRS-1:0] pin_wait,
    output [MSHRS-1:0] walk_wait,
    output [MSHRS*SLOT_W-1:0] walk_slot,

    // AXI read address and data
    output             ar_valid,
    input              ar_ready,
    output [ ID_W-1:0] ar_id,
    output [     31:0] ar_addr,
    input              r_accept,
    input  [ ID_W-1:0] r_id,
    input  [      1:0] r_resp,
    input              r_last,
    output [SET_W-1:0] r_set,
    output [WAY_W-1:0] r_way,
    output [      1:0] r_beat
);

  // ===========================================================================
  // Entries
  // ===========================================================================
  reg                  busy_reg     [0:MSHRS-1];
  reg     [LINE_W-1:0] line_reg     [0:MSHRS-1];
  reg     [ WAY_W-1:0] way_reg      [0:MSHRS-1];
  reg                  ar_pend_reg  [0:MSHRS-1];
  reg     [       1:0] beat_reg     [0:MSHRS-1];
  reg                  err_reg      [0:MSHRS-1];
  reg                  done_reg     [0:MSHRS-1];
  reg                  taken_reg    [0:MSHRS-1];
  reg                  cancel_reg   [0:MSHRS-1];
  reg                  l1_reg       [0:MSHRS-1];
  reg                  lock_reg     [0:MSHRS-1];
  reg                  pin_reg      [0:MSHRS-1];
  reg                  walk_reg     [0:MSHRS-1];
  reg                  pf_reg       [0:MSHRS-1];
  reg     [SLOT_W-1:0] slot_reg     [0:MSHRS-1];

  reg                  ar_valid_reg;
  reg     [  ID_W-1:0] ar_id_reg;
  reg     [LINE_W-1:0] ar_line_reg;

  // lowest entry still waiting for its read address
  reg                  ar_found;
  reg     [  ID_W-1:0] ar_pick;
  integer              scan;

  always @(*) begin
    ar_found = 1'b0;
    ar_pick  = {ID_W{1'b0}};
    for (scan = MSHRS - 1; scan >= 0; scan = scan - 1) begin
      if (busy_reg[scan] && ar_pend_reg[scan]) begin
        ar_found = 1'b1;
        ar_pick  = scan[ID_W-1:0];
      end
    end
  end

  wire ar_load;
  assign ar_load = ar_found && (!ar_valid_reg || ar_ready);

  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < MSHRS; index = index + 1) begin
        busy_reg[index]    <= 1'b0;
        ar_pend_reg[index] <= 1'b0;
        done_reg[index]    <= 1'b0;
        taken_reg[index]   <= 1'b0;
        cancel_reg[index]  <= 1'b0;
        l1_reg[index]      <= 1'b0;
        lock_reg[index]    <= 1'b0;
        pin_reg[index]     <= 1'b0;
        walk_reg[index]    <= 1'b0;
        pf_reg[index]      <= 1'b0;
        err_reg[index]     <= 1'b0;
        beat_reg[index]    <= 2'd0;
      end
    end else begin
      for (index = 0; index < MSHRS; index = index + 1) begin
        // allocate
        if (alloc_valid && (alloc_index == index[ID_W-1:0])) begin
          busy_reg[index]    <= 1'b1;
          ar_pend_reg[index] <= 1'b1;
          done_reg[index]    <= 1'b0;
          taken_reg[index]   <= 1'b0;
          cancel_reg[index]  <= 1'b0;
          err_reg[index]     <= 1'b0;
          beat_reg[index]    <= 2'd0;
          l1_reg[index]      <= set_l1;
          lock_reg[index]    <= set_lock;
          pin_reg[index]     <= set_pin;
          walk_reg[index]    <= set_walk;
          pf_reg[index]      <= set_prefetch;
        end

        // join
        if (join_valid && (join_index == index[ID_W-1:0])) begin
          if (set_l1) l1_reg[index] <= 1'b1;
          if (set_lock) lock_reg[index] <= 1'b1;
          if (set_pin) pin_reg[index] <= 1'b1;
          if (set_walk) walk_reg[index] <= 1'b1;
        end

        // an invalidate met the fill, so no install and no lock
        if (cancel[index] && busy_reg[index]) begin
          cancel_reg[index] <= 1'b1;
          lock_reg[index]   <= 1'b0;
          pin_reg[index]    <= 1'b0;
        end

        // read address sent
        if (ar_load && (ar_pick == index[ID_W-1:0])) ar_pend_reg[index] <= 1'b0;

        // data beats
        if (r_accept && (r_id == index[ID_W-1:0])) begin
          beat_reg[index] <= beat_reg[index] + 2'd1;
          if (r_resp != `RDN_AXI_RESP_OKAY) err_reg[index] <= 1'b1;
          if (r_last) done_reg[index] <= 1'b1;
        end

        if (done_take && (done_index == index[ID_W-1:0])) taken_reg[index] <= 1'b1;
        if (free_valid && (free_index == index[ID_W-1:0])) busy_reg[index] <= 1'b0;

        // a failed prefetch with joined requesters reads the line again
        if (again_valid && (again_index == index[ID_W-1:0])) begin
          ar_pend_reg[index] <= 1'b1;
          done_reg[index]    <= 1'b0;
          taken_reg[index]   <= 1'b0;
          err_reg[index]     <= 1'b0;
          beat_reg[index]    <= 2'd0;
          pf_reg[index]      <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < MSHRS; index = index + 1) begin
      if (alloc_valid && (alloc_index == index[ID_W-1:0])) begin
        line_reg[index] <= alloc_line;
        way_reg[index]  <= alloc_way;
        slot_reg[index] <= set_slot;
      end
      if (join_valid && (join_index == index[ID_W-1:0]) && set_walk) slot_reg[index] <= set_slot;
    end
  end

  // ===========================================================================
  // Read address
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_load) begin
      ar_valid_reg <= 1'b1;
    end else if (ar_ready) begin
      ar_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_id_reg   <= ar_pick;
      ar_line_reg <= line_reg[ar_pick];
    end
  end

  assign ar_valid = ar_valid_reg;
  assign ar_id    = ar_id_reg;
  assign ar_addr  = {ar_line_reg, 6'd0};

  // ===========================================================================
  // Outputs
  // ===========================================================================
  genvar entry;
  generate
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin : g_out
      assign done[entry] = busy_reg[entry] && done_reg[entry] && !taken_reg[entry];
      assign busy[entry] = busy_reg[entry];
      assign line[entry*LINE_W+:LINE_W] = line_reg[entry];
      assign way[entry*WAY_W+:WAY_W] = way_reg[entry];
      assign no_install[entry] = cancel_reg[entry];
      assign bus_error[entry] = err_reg[entry];
      assign prefetch[entry] = pf_reg[entry];
      assign l1_wait[entry] = l1_reg[entry];
      assign lock_wait[entry] = lock_reg[entry];
      assign pin_wait[entry] = pin_reg[entry];
      assign walk_wait[entry] = walk_reg[entry];
      assign walk_slot[entry*SLOT_W+:SLOT_W] = slot_reg[entry];
    end
  endgenerate

  assign r_set  = line_reg[r_id][SET_W-1:0];
  assign r_way  = way_reg[r_id];
  assign r_beat = beat_reg[r_id];

endmodule
