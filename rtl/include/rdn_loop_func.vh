// =============================================================================
// rdn_loop_func.vh : zero-overhead loop end rule, included in module scope
// =============================================================================
// Returns {back_edge, next_pc[31:0], state[191:0]} for a bundle that falls
// through sequentially to seq_pc. Loop 0 is checked first; loop 1 only when
// loop 0 does not branch back.

function [`RDN_LOOP_ST_W+32:0] rdn_loop_step;
  input [`RDN_LOOP_ST_W-1:0] state;
  input [31:0]               seq_pc;
  reg   [`RDN_LOOP_ST_W-1:0] next_state;
  reg                        back_edge;
  reg   [31:0]               next_pc;
  begin
    next_state = state;
    back_edge  = 1'b0;
    next_pc    = seq_pc;

    // inner loop
    if ((state[`RDN_LOOP_LC0] != 32'd0) && (seq_pc == state[`RDN_LOOP_LE0])) begin
      if (state[`RDN_LOOP_LC0] != 32'd1) begin
        back_edge = 1'b1;
        next_pc   = state[`RDN_LOOP_LS0];
      end
      next_state[`RDN_LOOP_LC0] = state[`RDN_LOOP_LC0] - 32'd1;
    end

    // outer loop
    if (!back_edge && (state[`RDN_LOOP_LC1] != 32'd0) &&
        (seq_pc == state[`RDN_LOOP_LE1])) begin
      if (state[`RDN_LOOP_LC1] != 32'd1) begin
        back_edge = 1'b1;
        next_pc   = state[`RDN_LOOP_LS1];
      end
      next_state[`RDN_LOOP_LC1] = state[`RDN_LOOP_LC1] - 32'd1;
    end

    rdn_loop_step = {back_edge, next_pc, next_state};
  end
endfunction
