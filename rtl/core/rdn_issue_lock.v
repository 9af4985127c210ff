// =============================================================================
// rdn_issue_lock.v : divide scoreboard and issue interlocks
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_core_defs.vh"

module rdn_issue_lock (
    input  wire                                        clk,
    input  wire                                        rst_n,
    // bundle at IS
    input  wire                                        is_valid,
    input  wire                                        is_issue,
    input  wire [               `RDN_CORE_GPR_SRC-1:0] is_src_en,
    input  wire [`RDN_CORE_GPR_SRC*`RDN_GPR_IDX_W-1:0] is_src_idx,
    input  wire [                `RDN_CORE_ACC_WP-1:0] is_acc_rd_en,
    input  wire [                `RDN_CORE_GPR_WP-1:0] is_gpr_we,
    input  wire [ `RDN_CORE_GPR_WP*`RDN_GPR_IDX_W-1:0] is_gpr_idx,
    input  wire                                        is_div,
    input  wire [                  `RDN_GPR_IDX_W-1:0] is_div_idx,
    input  wire [               `RDN_CORE_GPR_SRC-1:0] rf_rd_gpr_ready,
    input  wire [                `RDN_CORE_ACC_WP-1:0] rf_rd_acc_ready,
    output wire                                        interlock,
    // EX1 and WB
    input  wire                                        ex1_valid,
    input  wire                                        ex1_div,
    input  wire                                        ex1_div_started,
    input  wire [                    `RDN_CAUSE_W-1:0] ex1_cause,
    input  wire                                        wb_valid,
    input  wire                                        wb_div,
    input  wire                                        wb_commit,
    input  wire                                        wb_flush,
    // divider
    output wire                                        div_start,
    output wire                                        div_kill,
    input  wire                                        div_done,
    input  wire [                                31:0] div_result,
    output wire                                        rf_div_we,
    output wire [                  `RDN_GPR_IDX_W-1:0] rf_div_idx,
    output wire [                      `RDN_GPR_W-1:0] rf_div_data,
    output wire                                        trace_div_we,
    output wire [                                 4:0] trace_div_idx,
    output wire [                                31:0] trace_div_data
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer GSRC = `RDN_CORE_GPR_SRC;
  localparam integer GWP = `RDN_CORE_GPR_WP;
  localparam integer GI = `RDN_GPR_IDX_W;
  localparam integer AWP = `RDN_CORE_ACC_WP;
  localparam integer GPR_N = 32;

  integer i;

  // ===========================================================================
  // Interlocks
  // ===========================================================================
  reg  [GPR_N-1:0] div_pend_reg;
  reg              div_active_reg;
  reg              div_committed_reg;
  reg              div_res_valid_reg;
  wire             div_done_now;
  wire             div_write;
  reg              src_wait;
  reg              dst_wait;

  always @* begin
    src_wait = 1'b0;
    dst_wait = 1'b0;
    for (i = 0; i < GSRC; i = i + 1) begin
      if (is_src_en[i] && (!rf_rd_gpr_ready[i] || (div_pend_reg[is_src_idx[i*GI+:GI]] && !div_write)))
        src_wait = 1'b1;
    end
    for (i = 0; i < AWP; i = i + 1) begin
      if (is_acc_rd_en[i] && !rf_rd_acc_ready[i]) src_wait = 1'b1;
    end
    for (i = 0; i < GWP; i = i + 1) begin
      if (is_gpr_we[i] && div_pend_reg[is_gpr_idx[i*GI+:GI]] && !div_write) dst_wait = 1'b1;
    end
    if (is_div && div_active_reg) dst_wait = 1'b1;
  end

  assign interlock = is_valid && (src_wait || dst_wait);

  // ===========================================================================
  // Divider
  // ===========================================================================
  // A committed divide finishes on its own and writes through the divider
  // port; one that is flushed before commit is killed. Its destination stays
  // pending from issue to the write, which blocks readers and writers at IS.
  reg [  31:0] div_res_reg;
  reg [GI-1:0] div_idx_reg;

  assign div_start = ex1_valid && ex1_div && !ex1_div_started && (ex1_cause == `RDN_CAUSE_NONE);
  assign div_kill  = wb_flush && div_active_reg && !div_committed_reg &&
                     !(wb_commit && wb_valid && wb_div);

  // a result that arrives after commit is written in the same cycle
  assign div_done_now = div_done && div_active_reg && !div_res_valid_reg;
  assign div_write = div_committed_reg && (div_res_valid_reg || div_done_now);

  always @(posedge clk) begin
    if (!rst_n) begin
      div_pend_reg      <= {GPR_N{1'b0}};
      div_active_reg    <= 1'b0;
      div_committed_reg <= 1'b0;
      div_res_valid_reg <= 1'b0;
      div_idx_reg       <= {GI{1'b0}};
      div_res_reg       <= 32'd0;
    end else if (div_kill || div_write) begin
      div_pend_reg      <= {GPR_N{1'b0}};
      div_active_reg    <= 1'b0;
      div_committed_reg <= 1'b0;
      div_res_valid_reg <= 1'b0;
    end else begin
      if (is_issue && is_div && (is_div_idx != 5'd0)) begin
        div_pend_reg[is_div_idx] <= 1'b1;
      end
      if (is_issue && is_div) begin
        div_active_reg <= 1'b1;
        div_idx_reg    <= is_div_idx;
      end
      if (wb_commit && wb_div) div_committed_reg <= 1'b1;
      if (div_done_now) begin
        div_res_valid_reg <= 1'b1;
        div_res_reg       <= div_result;
      end
    end
  end

  assign rf_div_we       = div_write;
  assign rf_div_idx      = div_idx_reg;
  assign rf_div_data     = div_res_valid_reg ? div_res_reg : div_result;

  // ===========================================================================
  // Trace
  // ===========================================================================
  // the write in the first cycle of a core soft reset is discarded
  assign trace_div_we    = div_write && rst_n && (div_idx_reg != 5'd0);
  assign trace_div_idx   = div_idx_reg;
  assign trace_div_data  = rf_div_data;

endmodule
