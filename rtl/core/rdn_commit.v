// =============================================================================
// rdn_commit.v : WB commit, exceptions and system registers
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_core_defs.vh"

module rdn_commit (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      core_run,
    input  wire                      core_irq,
    input  wire [               1:0] instance_id,
    // LSU at WB
    input  wire                      sb_empty,
    input  wire                      lsu_wb_stall,
    input  wire [              31:0] lsu_mmio_rdata,
    input  wire                      lsu_mmio_err,
    output wire                      wb_mmio_go,
    // bundle at WB
    input  wire                      wb_valid,
    input  wire [              31:0] wb_pc,
    input  wire [              31:0] wb_seq_pc,
    input  wire [              31:0] wb_syl3,
    input  wire                      wb_ctrl,
    input  wire [  `RDN_CAUSE_W-1:0] wb_cause,
    input  wire [              31:0] wb_badaddr,
    input  wire                      wb_taken,
    input  wire [              31:0] wb_target,
    input  wire [              31:0] wb_ctrl_data,
    input  wire [               1:0] wb_mmio,
    input  wire [              63:0] wb_ea,
    input  wire [               1:0] wb_mac,
    // outcome
    output wire                      wb_hold,
    output wire                      wb_finish,
    output wire                      wb_commit,
    output wire                      wb_flush,
    output wire [              31:0] wb_redirect_pc,
    output wire [              31:0] wb_late_data,
    output wire [`RDN_LOOP_ST_W-1:0] arch_loop_state,
    output wire                      wb_exc,
    output wire [  `RDN_CAUSE_W-1:0] wb_exc_cause,
    output wire                      trace_sr_we,
    output wire [               4:0] trace_sr_idx,
    output wire [              31:0] trace_sr_data
);

  `include "rdn_loop_func.vh"

  // ===========================================================================
  // Bundle at WB
  // ===========================================================================
  localparam integer LOOP_N_BIT = 25;
  localparam integer LOOP_IMM_BIT = 24;

  wire [4:0] op3 = wb_syl3[`RDN_SYL_OP];
  wire [3:0] sys_func = wb_syl3[3:0];
  wire [4:0] sr_idx = wb_syl3[20:16];
  wire is_sys = wb_ctrl && (op3 == `RDN_OP_SYS);
  wire is_wait = is_sys && (sys_func == `RDN_SYS_WAIT);
  wire is_barrier = is_sys && (sys_func == `RDN_SYS_BARRIER);
  wire is_mfsr = is_sys && (sys_func == `RDN_SYS_MFSR);
  wire is_mtsr = is_sys && (sys_func == `RDN_SYS_MTSR);
  wire is_ei = is_sys && (sys_func == `RDN_SYS_EI);
  wire is_di = is_sys && (sys_func == `RDN_SYS_DI);
  wire is_reti = wb_ctrl && (op3 == `RDN_OP_JR) && (wb_syl3[1:0] == `RDN_JR_RETI);
  wire is_loop = wb_ctrl && (op3 == `RDN_OP_LOOP);
  wire has_exc = (wb_cause != `RDN_CAUSE_NONE);
  wire has_mmio = |wb_mmio;
  wire mtsr_loop = is_mtsr && (sr_idx >= `RDN_SR_LS0) && (sr_idx <= `RDN_SR_LC1);

  // ===========================================================================
  // System registers
  // ===========================================================================
  reg ie_reg;
  reg pie_reg;
  reg [31:0] epc_reg;
  reg [4:0] cause_reg;
  reg [31:0] badaddr_reg;
  reg [31:0] evec_reg;
  reg [31:0] cycle_reg;
  reg [31:0] bundles_reg;
  reg [31:0] macs_reg;
  reg [`RDN_LOOP_ST_W-1:0] loop_reg;
  reg started_reg;

  // ===========================================================================
  // Hold, interrupt and exception
  // ===========================================================================
  // The bundle at WB in the first cycle of a core soft reset does not commit,
  // so it is kept from finishing and from the trace. The LSU drops its stores
  // in that cycle.
  wire wb_live = wb_valid && rst_n;

  // An MMIO access or a wait that has begun is finished before an interrupt
  // can be taken, because the register access may have side effects.
  wire irq_pending = ie_reg && core_irq;
  wire take_irq = wb_live && irq_pending && !started_reg;

  // The LSU holds WB while the store buffer has no room for the bundle's
  // stores and until a register access started by wb_mmio_go has finished.
  assign wb_mmio_go = wb_live && has_mmio && !has_exc && (started_reg || (sb_empty && !irq_pending));

  assign wb_hold = wb_live && !take_irq && !has_exc &&
                   (lsu_wb_stall || (has_mmio && !wb_mmio_go) || (is_barrier && !sb_empty) ||
                    (is_wait && !core_irq));
  assign wb_finish = wb_live && !wb_hold;

  wire exc_now = has_exc || (has_mmio && lsu_mmio_err);
  wire take_exc = wb_finish && !take_irq && exc_now;
  assign wb_commit = wb_finish && !take_irq && !exc_now;
  assign wb_exc = take_irq || take_exc;
  assign wb_exc_cause = take_irq ? `RDN_CAUSE_IRQ : (has_exc ? wb_cause : `RDN_CAUSE_MMIO);

  wire [31:0] mmio_ea = wb_mmio[0] ? wb_ea[31:0] : wb_ea[63:32];
  wire [31:0] exc_badaddr = has_exc ? wb_badaddr : mmio_ea;

  // ===========================================================================
  // Next PC and loop state
  // ===========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  // the back-edge flag matters only to fetch
  wire [`RDN_LOOP_ST_W+32:0] step = rdn_loop_step(loop_reg, wb_seq_pc);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] step_pc = step[`RDN_LOOP_ST_W+:32];
  wire [`RDN_LOOP_ST_W-1:0] step_state = step[`RDN_LOOP_ST_W-1:0];
  wire [31:0] next_pc = wb_taken ? wb_target : step_pc;

  wire [31:0] loop_le = wb_pc + {18'd0, wb_syl3[11:0], 2'b00};
  wire [31:0] loop_lc = wb_syl3[LOOP_IMM_BIT] ? {20'd0, wb_syl3[23:12]} : wb_ctrl_data;

  reg [`RDN_LOOP_ST_W-1:0] loop_next;
  always @* begin
    loop_next = loop_reg;
    if (wb_commit) begin
      if (is_loop) begin
        if (wb_syl3[LOOP_N_BIT]) begin
          loop_next[`RDN_LOOP_LS1] = wb_seq_pc;
          loop_next[`RDN_LOOP_LE1] = loop_le;
          loop_next[`RDN_LOOP_LC1] = loop_lc;
        end else begin
          loop_next[`RDN_LOOP_LS0] = wb_seq_pc;
          loop_next[`RDN_LOOP_LE0] = loop_le;
          loop_next[`RDN_LOOP_LC0] = loop_lc;
        end
      end else if (!wb_taken && !is_reti) begin
        loop_next = step_state;
      end
      if (mtsr_loop) loop_next[(sr_idx-`RDN_SR_LS0)*32+:32] = wb_ctrl_data;
    end
  end

  // Fetch samples this with wb_redirect_pc, so it carries the write of a
  // committing MTSR in the same cycle.
  assign arch_loop_state = loop_next;

  // ===========================================================================
  // Redirect
  // ===========================================================================
  assign wb_flush = wb_exc || (wb_commit && (is_reti || mtsr_loop));
  assign wb_redirect_pc = wb_exc ? evec_reg : (is_reti ? epc_reg : next_pc);

  // ===========================================================================
  // MFSR and late results
  // ===========================================================================
  reg [31:0] sr_value;
  always @* begin
    case (sr_idx)
      `RDN_SR_STATUS:  sr_value = {30'd0, pie_reg, ie_reg};
      `RDN_SR_EPC:     sr_value = epc_reg;
      `RDN_SR_CAUSE:   sr_value = {27'd0, cause_reg};
      `RDN_SR_BADADDR: sr_value = badaddr_reg;
      `RDN_SR_EVEC:    sr_value = evec_reg;
      `RDN_SR_CYCLE:   sr_value = cycle_reg;
      `RDN_SR_BUNDLES: sr_value = bundles_reg;
      `RDN_SR_MACS:    sr_value = macs_reg;
      `RDN_SR_LS0:     sr_value = loop_reg[`RDN_LOOP_LS0];
      `RDN_SR_LE0:     sr_value = loop_reg[`RDN_LOOP_LE0];
      `RDN_SR_LC0:     sr_value = loop_reg[`RDN_LOOP_LC0];
      `RDN_SR_LS1:     sr_value = loop_reg[`RDN_LOOP_LS1];
      `RDN_SR_LE1:     sr_value = loop_reg[`RDN_LOOP_LE1];
      `RDN_SR_LC1:     sr_value = loop_reg[`RDN_LOOP_LC1];
      `RDN_SR_ID:      sr_value = {30'd0, instance_id};
      default:         sr_value = 32'd0;
    endcase
  end

  assign wb_late_data = is_mfsr ? sr_value : lsu_mmio_rdata;

  // ===========================================================================
  // Register updates
  // ===========================================================================
  wire       sr_write = wb_commit && is_mtsr;
  wire [1:0] mac_count = {1'b0, wb_mac[0]} + {1'b0, wb_mac[1]};

  always @(posedge clk) begin
    if (!rst_n) begin
      ie_reg      <= 1'b0;
      pie_reg     <= 1'b0;
      epc_reg     <= 32'd0;
      cause_reg   <= 5'd0;
      badaddr_reg <= 32'd0;
      evec_reg    <= 32'd0;
      cycle_reg   <= 32'd0;
      bundles_reg <= 32'd0;
      macs_reg    <= 32'd0;
      loop_reg    <= {`RDN_LOOP_ST_W{1'b0}};
      started_reg <= 1'b0;
    end else begin
      loop_reg <= loop_next;

      // counters
      if (sr_write && (sr_idx == `RDN_SR_CYCLE)) cycle_reg <= wb_ctrl_data;
      else if (core_run) cycle_reg <= cycle_reg + 32'd1;
      if (sr_write && (sr_idx == `RDN_SR_BUNDLES)) bundles_reg <= wb_ctrl_data;
      else if (wb_commit) bundles_reg <= bundles_reg + 32'd1;
      if (sr_write && (sr_idx == `RDN_SR_MACS)) macs_reg <= wb_ctrl_data;
      else if (wb_commit) macs_reg <= macs_reg + {30'd0, mac_count};

      // status, entry and return
      if (wb_exc) begin
        pie_reg   <= ie_reg;
        ie_reg    <= 1'b0;
        epc_reg   <= wb_pc;
        cause_reg <= wb_exc_cause;
        if (take_exc) badaddr_reg <= exc_badaddr;
      end else if (wb_commit) begin
        if (is_ei) ie_reg <= 1'b1;
        if (is_di) ie_reg <= 1'b0;
        if (is_reti) ie_reg <= pie_reg;
        if (sr_write) begin
          case (sr_idx)
            `RDN_SR_STATUS: begin
              ie_reg  <= wb_ctrl_data[0];
              pie_reg <= wb_ctrl_data[1];
            end
            `RDN_SR_EPC:     epc_reg <= wb_ctrl_data;
            `RDN_SR_CAUSE:   cause_reg <= wb_ctrl_data[4:0];
            `RDN_SR_BADADDR: badaddr_reg <= wb_ctrl_data;
            `RDN_SR_EVEC:    evec_reg <= wb_ctrl_data;
            default:         ;
          endcase
        end
      end

      // an access or wait in progress at WB
      if (wb_finish) started_reg <= 1'b0;
      else if (wb_mmio_go || (wb_valid && is_wait && !take_irq)) started_reg <= 1'b1;
    end
  end

  // ===========================================================================
  // Trace
  // ===========================================================================
  assign trace_sr_we   = sr_write;
  assign trace_sr_idx  = sr_idx;
  assign trace_sr_data = wb_ctrl_data;

endmodule
