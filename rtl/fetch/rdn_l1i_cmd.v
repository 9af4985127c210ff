// =============================================================================
// rdn_l1i_cmd.v : L1 cache command sequencer and tag lookup
// =============================================================================

`include "rdn_defs.vh"

module rdn_l1i_cmd #(
    parameter SET_W = 7
) (
    input clk,
    input rst_n,

    // command port
    input         l1_cmd_valid,
    output        l1_cmd_ready,
    input  [ 2:0] l1_cmd_op,
    input         l1_cmd_force,
    input  [25:0] l1_cmd_addr,
    output        l1_cmd_done,

    // tag word read for the command, and tag writes of its set
    input  [2*(26-SET_W+8)-1:0] tag_word,
    input                       tag_wr_en,
    input  [         SET_W-1:0] tag_wr_set,
    input  [2*(26-SET_W+8)-1:0] tag_wr_word,
    output                      cmd_read,

    // valid and lock bits of the command set
    input [1:0] set_valid,
    input [1:0] set_lock,

    // way claim, fill and lock preload request
    input             claim_now,
    input             fill_way,
    input [SET_W-1:0] fill_set,
    input             fill_active,
    input [     25:0] fill_line,
    input             fill_complete,
    input             issue_lock,

    // command results
    output [         SET_W-1:0] cmd_set,
    output [              25:0] cmd_line,
    output [2*(26-SET_W+8)-1:0] cmd_word,
    output                      cmd_force,
    output                      cmd_inv_all,
    output                      cmd_inv_line,
    output                      cmd_unlock_all,
    output                      cmd_lock_req,
    output                      cmd_lock_wait,
    output [               1:0] cmd_match,
    output [               1:0] cmd_hit,
    output                      cmd_hit_way,
    output                      cmd_lock_hit,
    output [               1:0] cmd_lock_free,
    output [               1:0] cmd_lock_set,
    output                      cmd_fill_match
);

  // ===========================================================================
  // Geometry and states
  // ===========================================================================
  localparam WAYS = 2;
  localparam LINE_W = 26;
  localparam TAG_W = LINE_W - SET_W;
  localparam ECC_W = 8;
  localparam TAG_ENC_W = TAG_W + ECC_W;
  localparam WORD_W = WAYS * TAG_ENC_W;

  localparam CMD_IDLE = 3'd0;
  localparam CMD_READ = 3'd1;
  localparam CMD_EXEC = 3'd2;
  localparam CMD_LOCK_REQ = 3'd3;
  localparam CMD_LOCK_FILL = 3'd4;

  reg  [       2:0] state_reg;
  reg  [       2:0] op_reg;
  reg               force_reg;
  reg  [LINE_W-1:0] addr_reg;
  reg               done_reg;
  reg               open_reg;
  reg  [WORD_W-1:0] word_reg;

  // ===========================================================================
  // Decoded operation
  // ===========================================================================
  wire              exec;
  wire              lock_line;

  assign exec = (state_reg == CMD_EXEC);
  assign cmd_inv_all = exec && (op_reg == `RDN_L1_CMD_INV_ALL);
  assign cmd_inv_line = exec && (op_reg == `RDN_L1_CMD_INV_LINE);
  assign cmd_unlock_all = exec && (op_reg == `RDN_L1_CMD_UNLOCK_ALL);
  assign lock_line = exec && (op_reg == `RDN_L1_CMD_LOCK_LINE);
  assign cmd_lock_req = (state_reg == CMD_LOCK_REQ);
  assign cmd_lock_wait = cmd_lock_req || (state_reg == CMD_LOCK_FILL);
  assign cmd_read = (state_reg == CMD_READ);

  assign cmd_set = addr_reg[SET_W-1:0];
  assign cmd_line = addr_reg;
  assign cmd_force = force_reg;
  assign cmd_fill_match = fill_active && (fill_line == addr_reg);

  // ===========================================================================
  // Tag lookup
  // ===========================================================================
  // The word read in the read cycle is used in the execute cycle. Afterwards
  // the held copy follows every tag write of the set.
  wire [TAG_W-1:0] tag;
  wire [ WAYS-1:0] claim_way;

  assign cmd_word = exec ? tag_word : word_reg;
  assign tag = addr_reg[LINE_W-1:SET_W];

  // A way claimed in this cycle still shows its old line, which a lock
  // command must not take as a hit.
  assign claim_way[0] = claim_now && !fill_way && (fill_set == cmd_set);
  assign claim_way[1] = claim_now && fill_way && (fill_set == cmd_set);

  // A way whose tag fails its check is dropped by an invalidate as well,
  // because its line is not known. It is never taken as a hit.
  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire [TAG_ENC_W-1:0] raw;
      wire [    ECC_W-1:0] expected;
      wire                 present;
      wire                 in_error;
      wire                 exact;

      assign raw = cmd_word[way*TAG_ENC_W+:TAG_ENC_W];

      rdn_secded_enc u_enc (
          .data ({{(64 - TAG_W) {1'b0}}, raw[TAG_W-1:0]}),
          .check(expected)
      );

      assign present        = set_valid[way] || set_lock[way];
      assign in_error       = expected != raw[TAG_ENC_W-1:TAG_W];
      assign exact          = present && !in_error && (raw[TAG_W-1:0] == tag);
      assign cmd_match[way] = exact || (present && in_error);
      assign cmd_hit[way]   = exact && set_valid[way] && !claim_way[way];
    end
  endgenerate

  assign cmd_hit_way = !cmd_hit[0];

  // A line that arrived while the preload waited for the port is locked
  // where it is, so the set never holds it twice.
  assign cmd_lock_hit = (lock_line || cmd_lock_req) && (cmd_hit != {WAYS{1'b0}});

  // The lock of the other way is read from the command set alone, so that
  // only the hit reaches the lock write.
  assign cmd_lock_free[0] = !set_lock[1];
  assign cmd_lock_free[1] = !set_lock[0];
  assign cmd_lock_set[0] = cmd_lock_hit && cmd_hit[0] && cmd_lock_free[0];
  assign cmd_lock_set[1] = cmd_lock_hit && !cmd_hit[0] && cmd_lock_free[1];

  always @(posedge clk) begin
    if ((state_reg != CMD_IDLE) && (state_reg != CMD_READ)) begin
      word_reg <= (tag_wr_en && (tag_wr_set == cmd_set)) ? tag_wr_word : cmd_word;
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= CMD_IDLE;
      done_reg  <= 1'b0;
      open_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      open_reg <= 1'b1;
      case (state_reg)
        CMD_IDLE: begin
          if (l1_cmd_valid && open_reg) begin
            state_reg <= CMD_READ;
            op_reg    <= l1_cmd_op;
            force_reg <= l1_cmd_force;
            addr_reg  <= l1_cmd_addr;
          end
        end
        CMD_READ: state_reg <= CMD_EXEC;
        CMD_EXEC: begin
          if (lock_line && (cmd_hit == {WAYS{1'b0}})) begin
            state_reg <= CMD_LOCK_REQ;
          end else begin
            state_reg <= CMD_IDLE;
            done_reg  <= 1'b1;
          end
        end
        CMD_LOCK_REQ: begin
          if (cmd_lock_hit) begin
            state_reg <= CMD_IDLE;
            done_reg  <= 1'b1;
          end else if (issue_lock) begin
            state_reg <= CMD_LOCK_FILL;
          end
        end
        default: begin
          if (fill_complete) begin
            state_reg <= CMD_IDLE;
            done_reg  <= 1'b1;
          end
        end
      endcase
    end
  end

  // no command is taken in reset or in the cycle after it
  assign l1_cmd_ready = open_reg && (state_reg == CMD_IDLE);
  assign l1_cmd_done  = done_reg;

endmodule
