// =============================================================================
// rdn_l2_ctrl.v : cache control window, invalidate walker and lock walker
// =============================================================================

`include "rdn_defs.vh"
`include "rdn_l2_regs.vh"

module rdn_l2_ctrl #(
    parameter LINE_W = 26,
    parameter SLOTS  = 4,
    parameter SLOT_W = 2
) (
    input clk,
    input rst_n,

    // register bus
    input                       rb_req,
    input                       rb_write,
    input  [`RDN_RB_ADDR_W-1:0] rb_addr,
    input  [              31:0] rb_wdata,
    input  [               3:0] rb_wstrb,
    output                      rb_ack,
    output [              31:0] rb_rdata,
    output                      rb_err,

    output prefetch_en,

    // one request at a time into the lookup pipeline
    output              req_valid,
    output              req_inv_all,
    output              req_inv_line,
    output              req_walk,
    output [LINE_W-1:0] req_line,
    output              req_force,
    output              req_pin,
    output [SLOT_W-1:0] req_slot,
    input               req_grant,

    // outcome of that request
    input verdict_valid,
    input verdict_done,
    input verdict_retry,
    input verdict_locked,
    input verdict_fill,
    input verdict_refused,

    // fills that the walker waits on
    input              fill_valid,
    input [SLOT_W-1:0] fill_slot,
    input              fill_ok,

    // L1 lock commands
    output              lock_valid,
    output [LINE_W-1:0] lock_addr,
    input               lock_ready,
    input               lock_done,

    input cmdq_idle,
    input mshr_freed
);

  // ===========================================================================
  // States
  // ===========================================================================
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_INV_ALL = 3'd1;
  localparam [STATE_W-1:0] STATE_INV_RANGE = 3'd2;
  localparam [STATE_W-1:0] STATE_WALK = 3'd3;
  localparam [STATE_W-1:0] STATE_DRAIN = 3'd4;

  localparam SLOT_STATE_W = 3;
  localparam [SLOT_STATE_W-1:0] SLOT_FREE = 3'd0;
  localparam [SLOT_STATE_W-1:0] SLOT_ISSUE = 3'd1;
  localparam [SLOT_STATE_W-1:0] SLOT_LOOKUP = 3'd2;
  localparam [SLOT_STATE_W-1:0] SLOT_FILL = 3'd3;
  localparam [SLOT_STATE_W-1:0] SLOT_L1_LOCK = 3'd4;
  localparam [SLOT_STATE_W-1:0] SLOT_L1_WAIT = 3'd5;

  localparam OFFSET_W = 12;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg                 prefetch_en_reg;
  reg  [         1:0] cmd_op_reg;
  reg                 cmd_force_reg;
  reg  [        31:0] start_reg;
  reg  [        31:0] end_reg;
  reg                 refused_reg;
  reg                 failed_reg;
  reg  [ STATE_W-1:0] state_reg;

  reg                 ack_reg;
  reg                 err_reg;
  reg  [        31:0] rdata_reg;

  wire                selected;
  wire                first;
  wire [OFFSET_W-1:0] offset;
  wire                busy;
  wire                start_cmd;
  wire                known;

  assign selected = rb_req && (rb_addr[19:16] == 4'h0) && (rb_addr[15:12] == `RDN_WIN_CACHE);
  assign first = selected && !ack_reg;
  assign offset = rb_addr[OFFSET_W-1:0];
  assign busy = (state_reg != STATE_IDLE);
  assign known     = (offset == `RDN_L2_REG_CTRL) || (offset == `RDN_L2_REG_CMD) ||
                     (offset == `RDN_L2_REG_START) || (offset == `RDN_L2_REG_END) ||
                     (offset == `RDN_L2_REG_STATUS);
  assign start_cmd = first && rb_write && (offset == `RDN_L2_REG_CMD) && rb_wstrb[0] && !busy;

  function [31:0] merge;
    input [31:0] old;
    input [31:0] data;
    input [3:0] strobe;
    integer lane;
    begin
      for (lane = 0; lane < 4; lane = lane + 1) begin
        merge[lane*8+:8] = strobe[lane] ? data[lane*8+:8] : old[lane*8+:8];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg         <= 1'b0;
      err_reg         <= 1'b0;
      rdata_reg       <= 32'd0;
      prefetch_en_reg <= 1'b1;
      cmd_op_reg      <= 2'd0;
      cmd_force_reg   <= 1'b0;
      start_reg       <= 32'd0;
      end_reg         <= 32'd0;
    end else begin
      ack_reg <= first;
      err_reg   <= first && (!known || (rb_write && (offset == `RDN_L2_REG_CMD) && busy) ||
                             (rb_write && (offset == `RDN_L2_REG_STATUS)));
      rdata_reg <= 32'd0;
      if (first && !rb_write) begin
        case (offset)
          `RDN_L2_REG_CTRL:   rdata_reg <= {31'd0, prefetch_en_reg};
          `RDN_L2_REG_CMD:    rdata_reg <= {27'd0, cmd_force_reg, 2'd0, cmd_op_reg};
          `RDN_L2_REG_START:  rdata_reg <= start_reg;
          `RDN_L2_REG_END:    rdata_reg <= end_reg;
          `RDN_L2_REG_STATUS: rdata_reg <= {29'd0, failed_reg, refused_reg, busy};
          default:            rdata_reg <= 32'd0;
        endcase
      end
      if (first && rb_write) begin
        if ((offset == `RDN_L2_REG_CTRL) && rb_wstrb[0])
          prefetch_en_reg <= rb_wdata[`RDN_L2_CTRL_PF_EN];
        if (offset == `RDN_L2_REG_START) start_reg <= merge(start_reg, rb_wdata, rb_wstrb);
        if (offset == `RDN_L2_REG_END) end_reg <= merge(end_reg, rb_wdata, rb_wstrb);
      end
      if (start_cmd) begin
        cmd_op_reg    <= rb_wdata[`RDN_L2_CMD_OP];
        cmd_force_reg <= rb_wdata[`RDN_L2_CMD_FORCE];
      end
    end
  end

  // ===========================================================================
  // Command sequencer
  // ===========================================================================
  reg     [      LINE_W-1:0] next_line_reg;
  reg     [      LINE_W-1:0] last_line_reg;
  reg                        remain_reg;
  reg                        inflight_reg;
  reg                        sleep_reg;
  reg                        pin_mode_reg;

  reg     [SLOT_STATE_W-1:0] slot_state_reg[0:SLOTS-1];
  reg     [      LINE_W-1:0] slot_line_reg [0:SLOTS-1];

  // slot choices
  reg                        free_found;
  reg     [      SLOT_W-1:0] free_slot;
  reg                        issue_found;
  reg     [      SLOT_W-1:0] issue_slot;
  reg                        lock_found;
  reg     [      SLOT_W-1:0] lock_slot;
  reg                        all_free;
  reg     [      SLOT_W-1:0] lookup_slot;
  integer                    scan;

  always @(*) begin
    free_found  = 1'b0;
    free_slot   = {SLOT_W{1'b0}};
    issue_found = 1'b0;
    issue_slot  = {SLOT_W{1'b0}};
    lock_found  = 1'b0;
    lock_slot   = {SLOT_W{1'b0}};
    lookup_slot = {SLOT_W{1'b0}};
    all_free    = 1'b1;
    for (scan = SLOTS - 1; scan >= 0; scan = scan - 1) begin
      if (slot_state_reg[scan] == SLOT_FREE) begin
        free_found = 1'b1;
        free_slot  = scan[SLOT_W-1:0];
      end else begin
        all_free = 1'b0;
      end
      if (slot_state_reg[scan] == SLOT_ISSUE) begin
        issue_found = 1'b1;
        issue_slot  = scan[SLOT_W-1:0];
      end
      if (slot_state_reg[scan] == SLOT_L1_LOCK) begin
        lock_found = 1'b1;
        lock_slot  = scan[SLOT_W-1:0];
      end
      if (slot_state_reg[scan] == SLOT_LOOKUP) lookup_slot = scan[SLOT_W-1:0];
    end
  end

  wire [LINE_W-1:0] start_line;
  wire [LINE_W-1:0] end_line;
  wire              range_step;
  wire              slot_load;
  wire              walk_issue;

  assign start_line = start_reg[31:6];
  assign end_line = end_reg[31:6];
  assign slot_load = (state_reg == STATE_WALK) && remain_reg && free_found;
  assign walk_issue = (state_reg == STATE_WALK) && issue_found && !inflight_reg && !sleep_reg;
  assign range_step = ((state_reg == STATE_INV_RANGE) && verdict_valid && verdict_done) || slot_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= STATE_IDLE;
      remain_reg   <= 1'b0;
      inflight_reg <= 1'b0;
      sleep_reg    <= 1'b0;
      pin_mode_reg <= 1'b0;
      refused_reg  <= 1'b0;
      failed_reg   <= 1'b0;
    end else begin
      if (req_grant) inflight_reg <= 1'b1;
      else if (verdict_valid) inflight_reg <= 1'b0;

      // a walker lookup that has to wait is tried again once an MSHR is freed
      if ((state_reg == STATE_WALK) && verdict_valid && verdict_retry) sleep_reg <= 1'b1;
      else if (mshr_freed) sleep_reg <= 1'b0;

      if (range_step) begin
        if (next_line_reg == last_line_reg) remain_reg <= 1'b0;
      end

      if (verdict_valid && verdict_refused) refused_reg <= 1'b1;
      if (fill_valid && !fill_ok) failed_reg <= 1'b1;

      case (state_reg)
        STATE_IDLE: begin
          if (start_cmd) begin
            refused_reg  <= 1'b0;
            failed_reg   <= 1'b0;
            pin_mode_reg <= (rb_wdata[`RDN_L2_CMD_OP] == `RDN_L2_OP_LOCK_L1);
            remain_reg   <= (start_line <= end_line);
            case (rb_wdata[`RDN_L2_CMD_OP])
              `RDN_L2_OP_INV_ALL:   state_reg <= STATE_INV_ALL;
              `RDN_L2_OP_INV_RANGE: state_reg <= STATE_INV_RANGE;
              default:              state_reg <= STATE_WALK;
            endcase
          end
        end
        STATE_INV_ALL: begin
          if (verdict_valid && verdict_done) state_reg <= STATE_DRAIN;
        end
        STATE_INV_RANGE: begin
          if (!remain_reg && !inflight_reg) state_reg <= STATE_DRAIN;
        end
        STATE_WALK: begin
          if (!remain_reg && all_free) state_reg <= STATE_DRAIN;
        end
        default: begin
          if (cmdq_idle) state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (start_cmd) begin
      next_line_reg <= start_line;
      last_line_reg <= end_line;
    end else if (range_step) begin
      next_line_reg <= next_line_reg + 1'b1;
    end
  end

  // ===========================================================================
  // Lock walker slots
  // ===========================================================================
  // A slot holds one line from lookup to lock. Up to four of them can wait on
  // fills, and in L1 mode each then sends one lock command to L1.
  integer slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) slot_state_reg[slot] <= SLOT_FREE;
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (slot_load && (free_slot == slot[SLOT_W-1:0])) slot_state_reg[slot] <= SLOT_ISSUE;
        if (walk_issue && req_grant && (issue_slot == slot[SLOT_W-1:0]))
          slot_state_reg[slot] <= SLOT_LOOKUP;
        if ((state_reg == STATE_WALK) && verdict_valid && (lookup_slot == slot[SLOT_W-1:0]) &&
            (slot_state_reg[slot] == SLOT_LOOKUP)) begin
          if (verdict_retry) slot_state_reg[slot] <= SLOT_ISSUE;
          else if (verdict_fill) slot_state_reg[slot] <= SLOT_FILL;
          else if (verdict_locked && pin_mode_reg) slot_state_reg[slot] <= SLOT_L1_LOCK;
          else slot_state_reg[slot] <= SLOT_FREE;
        end
        if (fill_valid && (fill_slot == slot[SLOT_W-1:0]) && (slot_state_reg[slot] == SLOT_FILL))
          slot_state_reg[slot] <= (fill_ok && pin_mode_reg) ? SLOT_L1_LOCK : SLOT_FREE;
        if (lock_ready && (lock_slot == slot[SLOT_W-1:0])) slot_state_reg[slot] <= SLOT_L1_WAIT;
        if (lock_done && (slot_state_reg[slot] == SLOT_L1_WAIT)) slot_state_reg[slot] <= SLOT_FREE;
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (slot_load && (free_slot == slot[SLOT_W-1:0])) slot_line_reg[slot] <= next_line_reg;
    end
  end

  // ===========================================================================
  // Requests
  // ===========================================================================
  wire inv_all_issue;
  wire inv_line_issue;

  assign inv_all_issue  = (state_reg == STATE_INV_ALL) && !inflight_reg;
  assign inv_line_issue = (state_reg == STATE_INV_RANGE) && remain_reg && !inflight_reg;

  assign req_valid      = inv_all_issue || inv_line_issue || walk_issue;
  assign req_inv_all    = inv_all_issue;
  assign req_inv_line   = inv_line_issue;
  assign req_walk       = walk_issue;
  assign req_line       = walk_issue ? slot_line_reg[issue_slot] : next_line_reg;
  assign req_force      = cmd_force_reg;
  assign req_pin        = pin_mode_reg;
  assign req_slot       = issue_slot;

  assign lock_valid     = lock_found;
  assign lock_addr      = slot_line_reg[lock_slot];

  assign prefetch_en    = prefetch_en_reg;
  assign rb_ack         = ack_reg;
  assign rb_rdata       = rdata_reg;
  assign rb_err         = err_reg;

endmodule
