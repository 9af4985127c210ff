// =============================================================================
// rdn_issue_stages.v : EX2, EX3 and WB stages and bypass sources
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_core_defs.vh"

module rdn_issue_stages (
    input  wire                                                              clk,
    input  wire                                                              rst_n,
    input  wire                                                              adv_ex,
    input  wire                                                              adv_wb,
    input  wire                                                              wb_flush,
    input  wire                                                              wb_commit,
    // EX1 bundle
    input  wire                                                              ex1_valid,
    input  wire [                                                      31:0] ex1_pc,
    input  wire [                                                      31:0] ex1_seq_pc,
    input  wire [                                                      31:0] ex1_syl3,
    input  wire                                                              ex1_ctrl,
    input  wire [                                      `RDN_CORE_GPR_WP-1:0] ex1_gpr_we,
    input  wire [                       `RDN_CORE_GPR_WP*`RDN_GPR_IDX_W-1:0] ex1_gpr_idx,
    input  wire [                           `RDN_CORE_GPR_WP*`RDN_CLS_W-1:0] ex1_gpr_cls,
    input  wire [                           `RDN_CORE_GPR_WP*`RDN_CLS_W-1:0] ex1_cls_out,
    input  wire [                           `RDN_CORE_GPR_WP*`RDN_GPR_W-1:0] ex1_gpr_data,
    input  wire [                                      `RDN_CORE_ACC_WP-1:0] ex1_acc_we,
    input  wire [                       `RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] ex1_acc_idx,
    input  wire [                                      `RDN_CORE_ACC_WP-1:0] ex1_mac,
    input  wire [                                     `RDN_CORE_AREG_WP-1:0] ex1_areg_we,
    input  wire [                     `RDN_CORE_AREG_WP*`RDN_AREG_IDX_W-1:0] ex1_areg_idx,
    input  wire [                                          `RDN_CAUSE_W-1:0] ex1_cause_out,
    input  wire [                                                      31:0] ex1_badaddr_out,
    input  wire                                                              ex1_taken,
    input  wire [                                                      31:0] ex1_target,
    input  wire [                                                      31:0] ctl_a,
    input  wire [                                                       1:0] ex1_st_we,
    input  wire [                                                     127:0] ex1_st_data,
    input  wire [                                                       5:0] ex1_st_size,
    input  wire                                                              ex1_div,
    // execution units
    input  wire [                                                       1:0] lsu_ex1_valid,
    input  wire [                                                       1:0] lsu_ex1_mmio,
    input  wire [                                                      63:0] lsu_ex1_badaddr,
    input  wire [                                                      63:0] lsu_ex1_aux_data,
    input  wire [                                                      63:0] mac_ex2_result,
    input  wire [                                                     127:0] lsu_ex3_ld_data,
    input  wire [                                                       1:0] lsu_ex3_mc,
    input  wire [                                                     143:0] mac_ex3_acc_result,
    input  wire [                                                      31:0] lsu_wb_mmio_rdata,
    input  wire [                                                      31:0] wb_late_data,
    // stage state
    output reg                                                               wb_valid,
    output reg  [                                  `RDN_CORE_AREG_WP*32-1:0] ex2_areg_data,
    output reg  [                                                      31:0] wb_pc,
    output reg  [                                                      31:0] wb_seq_pc,
    output reg  [                                                      31:0] wb_syl3,
    output reg                                                               wb_ctrl,
    output reg  [                                          `RDN_CAUSE_W-1:0] wb_cause,
    output reg  [                                                      31:0] wb_badaddr,
    output reg                                                               wb_taken,
    output reg  [                                                      31:0] wb_target,
    output reg  [                                                      31:0] wb_ctrl_data,
    output reg  [                                                       1:0] wb_mmio,
    output reg  [                                                      63:0] wb_ea,
    output reg  [                                      `RDN_CORE_ACC_WP-1:0] wb_mac,
    output reg                                                               wb_div,
    // register file
    output wire [                 `RDN_CORE_BYP_STAGES*`RDN_CORE_GPR_WP-1:0] rf_byp_gpr_we,
    output wire [  `RDN_CORE_BYP_STAGES*`RDN_CORE_GPR_WP*`RDN_GPR_IDX_W-1:0] rf_byp_gpr_idx,
    output wire [      `RDN_CORE_BYP_STAGES*`RDN_CORE_GPR_WP*`RDN_CLS_W-1:0] rf_byp_gpr_cls,
    output wire [      `RDN_CORE_BYP_STAGES*`RDN_CORE_GPR_WP*`RDN_GPR_W-1:0] rf_byp_gpr_data,
    output wire [                                      `RDN_CORE_GPR_WP-1:0] rf_wr_gpr_we,
    output wire [                       `RDN_CORE_GPR_WP*`RDN_GPR_IDX_W-1:0] rf_wr_gpr_idx,
    output wire [                           `RDN_CORE_GPR_WP*`RDN_GPR_W-1:0] rf_wr_gpr_data,
    output wire [                                    3*`RDN_CORE_ACC_WP-1:0] rf_fly_acc_we,
    output wire [                     3*`RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] rf_fly_acc_idx,
    output wire [                       `RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] rf_ex2_acc_idx,
    output wire                                                              rf_ex3_acc_load,
    output reg  [                                    2*`RDN_CORE_ACC_WP-1:0] rf_ex3_acc_fwd,
    output wire [                                      `RDN_CORE_ACC_WP-1:0] rf_wb_acc_we,
    output wire [                       `RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] rf_wb_acc_idx,
    output wire [                           `RDN_CORE_ACC_WP*`RDN_ACC_W-1:0] rf_wb_acc_data,
    output wire                                                              rf_wb_commit,
    output wire [                `RDN_CORE_BYP_STAGES*`RDN_CORE_AREG_WP-1:0] rf_byp_areg_we,
    output wire [`RDN_CORE_BYP_STAGES*`RDN_CORE_AREG_WP*`RDN_AREG_IDX_W-1:0] rf_byp_areg_idx,
    output wire [             `RDN_CORE_BYP_STAGES*`RDN_CORE_AREG_WP*32-1:0] rf_byp_areg_data,
    // commit trace
    output wire [                                                       5:0] trace_gpr_we,
    output wire [                                                      29:0] trace_gpr_idx,
    output wire [                                                     191:0] trace_gpr_data,
    output wire [                                                       1:0] trace_acc_we,
    output wire [                                                       5:0] trace_acc_idx,
    output wire [                                                     143:0] trace_acc_data,
    output wire [                                                       1:0] trace_areg_we,
    output wire [                                                       9:0] trace_areg_idx,
    output wire [                                                      63:0] trace_areg_data,
    output wire [                                                       1:0] trace_st_we,
    output wire [                                                      63:0] trace_st_addr,
    output wire [                                                     127:0] trace_st_data,
    output wire [                                                       5:0] trace_st_size
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer GWP = `RDN_CORE_GPR_WP;
  localparam integer GI = `RDN_GPR_IDX_W;
  localparam integer GW = `RDN_GPR_W;
  localparam integer CW = `RDN_CLS_W;
  localparam integer AWP = `RDN_CORE_ACC_WP;
  localparam integer AI = `RDN_ACC_IDX_W;
  localparam integer AW = `RDN_ACC_W;
  localparam integer RWP = `RDN_CORE_AREG_WP;
  localparam integer RI = `RDN_AREG_IDX_W;
  localparam integer XW = `RDN_CAUSE_W;

  genvar g;
  integer i;

  // ===========================================================================
  // Stage registers
  // ===========================================================================
  reg ex2_valid;
  reg ex3_valid;
  reg [31:0] ex2_pc, ex3_pc;
  reg [31:0] ex2_seq_pc, ex3_seq_pc;
  reg [31:0] ex2_syl3, ex3_syl3;
  reg ex2_ctrl, ex3_ctrl;
  reg [GWP-1:0] ex2_gpr_we, ex3_gpr_we, wb_gpr_we;
  reg [GWP*GI-1:0] ex2_gpr_idx, ex3_gpr_idx, wb_gpr_idx;
  reg [GWP*CW-1:0] ex2_gpr_cls, ex3_gpr_cls, wb_gpr_cls;
  reg [GWP*GW-1:0] ex2_gpr_data, ex3_gpr_data, wb_gpr_data;
  reg [AWP-1:0] ex2_acc_we, ex3_acc_we, wb_acc_we;
  reg [AWP*AI-1:0] ex2_acc_idx, ex3_acc_idx, wb_acc_idx;
  reg [AWP*AW-1:0] wb_acc_data;
  reg [AWP-1:0] ex2_mac, ex3_mac;
  reg [RWP-1:0] ex2_areg_we, ex3_areg_we, wb_areg_we;
  reg [RWP*RI-1:0] ex2_areg_idx, ex3_areg_idx, wb_areg_idx;
  reg [RWP*32-1:0] ex3_areg_data, wb_areg_data;
  reg [XW-1:0] ex2_cause, ex3_cause;
  reg [31:0] ex2_badaddr, ex3_badaddr;
  reg ex2_taken, ex3_taken;
  reg [31:0] ex2_target, ex3_target;
  reg [31:0] ex2_ctrl_data, ex3_ctrl_data;
  reg [1:0] ex2_mmio, ex3_mmio;
  reg [63:0] ex2_ea, ex3_ea;
  reg [1:0] ex2_st_we, ex3_st_we, wb_st_we;
  reg [127:0] ex2_st_data, ex3_st_data, wb_st_data;
  reg [5:0] ex2_st_size, ex3_st_size, wb_st_size;
  reg ex2_div, ex3_div;

  // EX2 and EX3 results
  reg [GWP*GW-1:0] ex2_gpr_out;
  reg [GWP*GW-1:0] ex3_gpr_out;
  always @* begin
    ex2_gpr_out = ex2_gpr_data;
    for (i = 0; i < 2; i = i + 1) begin
      if (ex2_gpr_cls[i*CW+:CW] == `RDN_CLS_EX2) ex2_gpr_out[i*GW+:GW] = mac_ex2_result[i*32+:32];
    end
    ex3_gpr_out = ex3_gpr_data;
    for (i = 0; i < 2; i = i + 1) begin
      if (ex3_gpr_cls[(2+2*i)*CW+:CW] == `RDN_CLS_EX3)
        ex3_gpr_out[(2+2*i)*GW+:GW] = lsu_ex3_ld_data[i*64+:32];
      if (ex3_gpr_cls[(3+2*i)*CW+:CW] == `RDN_CLS_EX3)
        ex3_gpr_out[(3+2*i)*GW+:GW] = lsu_ex3_ld_data[i*64+32+:32];
    end
  end

  reg [XW-1:0] ex3_cause_out;
  reg [  31:0] ex3_badaddr_out;
  always @* begin
    ex3_cause_out   = ex3_cause;
    ex3_badaddr_out = ex3_badaddr;
    if (ex3_cause == `RDN_CAUSE_NONE) begin
      if (lsu_ex3_mc[0]) begin
        ex3_cause_out   = `RDN_CAUSE_DATA_MC;
        ex3_badaddr_out = ex3_ea[31:0];
      end else if (lsu_ex3_mc[1]) begin
        ex3_cause_out   = `RDN_CAUSE_DATA_MC;
        ex3_badaddr_out = ex3_ea[63:32];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ex2_valid <= 1'b0;
      ex3_valid <= 1'b0;
      wb_valid  <= 1'b0;
    end else if (wb_flush) begin
      ex2_valid <= 1'b0;
      ex3_valid <= 1'b0;
      wb_valid  <= 1'b0;
    end else begin
      if (adv_ex) ex2_valid <= ex1_valid;
      if (adv_ex) ex3_valid <= ex2_valid;
      else if (adv_wb) ex3_valid <= 1'b0;
      if (adv_wb) wb_valid <= ex3_valid;
    end
  end

  always @(posedge clk) begin
    if (adv_ex) begin
      ex2_pc        <= ex1_pc;
      ex2_seq_pc    <= ex1_seq_pc;
      ex2_syl3      <= ex1_syl3;
      ex2_ctrl      <= ex1_ctrl;
      ex2_gpr_we    <= ex1_gpr_we;
      ex2_gpr_idx   <= ex1_gpr_idx;
      ex2_gpr_cls   <= ex1_cls_out;
      ex2_gpr_data  <= ex1_gpr_data;
      ex2_acc_we    <= ex1_acc_we;
      ex2_acc_idx   <= ex1_acc_idx;
      ex2_mac       <= ex1_mac;
      ex2_areg_we   <= ex1_areg_we;
      ex2_areg_idx  <= ex1_areg_idx;
      ex2_areg_data <= lsu_ex1_aux_data;
      ex2_cause     <= ex1_cause_out;
      ex2_badaddr   <= ex1_badaddr_out;
      ex2_taken     <= ex1_taken;
      ex2_target    <= ex1_target;
      ex2_ctrl_data <= ctl_a;
      ex2_mmio      <= lsu_ex1_mmio & lsu_ex1_valid;
      ex2_ea        <= lsu_ex1_badaddr;
      ex2_st_we     <= ex1_st_we;
      ex2_st_data   <= ex1_st_data;
      ex2_st_size   <= ex1_st_size;
      ex2_div       <= ex1_div;

      ex3_pc        <= ex2_pc;
      ex3_seq_pc    <= ex2_seq_pc;
      ex3_syl3      <= ex2_syl3;
      ex3_ctrl      <= ex2_ctrl;
      ex3_gpr_we    <= ex2_gpr_we;
      ex3_gpr_idx   <= ex2_gpr_idx;
      ex3_gpr_cls   <= ex2_gpr_cls;
      ex3_gpr_data  <= ex2_gpr_out;
      ex3_acc_we    <= ex2_acc_we;
      ex3_acc_idx   <= ex2_acc_idx;
      ex3_mac       <= ex2_mac;
      ex3_areg_we   <= ex2_areg_we;
      ex3_areg_idx  <= ex2_areg_idx;
      ex3_areg_data <= ex2_areg_data;
      ex3_cause     <= ex2_cause;
      ex3_badaddr   <= ex2_badaddr;
      ex3_taken     <= ex2_taken;
      ex3_target    <= ex2_target;
      ex3_ctrl_data <= ex2_ctrl_data;
      ex3_mmio      <= ex2_mmio;
      ex3_ea        <= ex2_ea;
      ex3_st_we     <= ex2_st_we;
      ex3_st_data   <= ex2_st_data;
      ex3_st_size   <= ex2_st_size;
      ex3_div       <= ex2_div;
    end
  end

  // The bundle in WB while a bundle sits in EX3 is the one that was in EX3
  // when it entered, so its accumulator match is registered on entry.
  integer fwd_slot;
  integer fwd_port;
  always @(posedge clk) begin
    if (adv_ex) begin
      for (fwd_slot = 0; fwd_slot < AWP; fwd_slot = fwd_slot + 1) begin
        for (fwd_port = 0; fwd_port < AWP; fwd_port = fwd_port + 1) begin
          rf_ex3_acc_fwd[fwd_slot*AWP+fwd_port] <= ex3_valid && ex3_acc_we[fwd_port] &&
                                     (ex3_acc_idx[fwd_port*AI+:AI] == ex2_acc_idx[fwd_slot*AI+:AI]);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (adv_wb) begin
      wb_pc        <= ex3_pc;
      wb_seq_pc    <= ex3_seq_pc;
      wb_syl3      <= ex3_syl3;
      wb_ctrl      <= ex3_ctrl;
      wb_gpr_we    <= ex3_gpr_we;
      wb_gpr_idx   <= ex3_gpr_idx;
      wb_gpr_cls   <= ex3_gpr_cls;
      wb_gpr_data  <= ex3_gpr_out;
      wb_acc_we    <= ex3_acc_we;
      wb_acc_idx   <= ex3_acc_idx;
      wb_acc_data  <= mac_ex3_acc_result;
      wb_mac       <= ex3_mac;
      wb_areg_we   <= ex3_areg_we;
      wb_areg_idx  <= ex3_areg_idx;
      wb_areg_data <= ex3_areg_data;
      wb_cause     <= ex3_cause_out;
      wb_badaddr   <= ex3_badaddr_out;
      wb_taken     <= ex3_taken;
      wb_target    <= ex3_target;
      wb_ctrl_data <= ex3_ctrl_data;
      wb_mmio      <= ex3_mmio;
      wb_ea        <= ex3_ea;
      wb_st_we     <= ex3_st_we;
      wb_st_data   <= ex3_st_data;
      wb_st_size   <= ex3_st_size;
      wb_div       <= ex3_div;
    end
  end

  // ===========================================================================
  // Bypass sources
  // ===========================================================================
  wire [GWP*GW-1:0] wb_late_gpr;

  // An MFSR always writes through slot 3's first port, and a register-space
  // load in the same bundle then sits in slot 2, so only that port takes the
  // system-register value.
  generate
    for (g = 0; g < GWP; g = g + 1) begin : g_late
      if (g == `RDN_WP_SLOT3_LO) begin : g_sys
        assign wb_late_gpr[g*GW+:GW] = (wb_gpr_cls[g*CW+:CW] == `RDN_CLS_LATE) ?
                                       wb_late_data : wb_gpr_data[g*GW+:GW];
      end else begin : g_mmio
        assign wb_late_gpr[g*GW+:GW] = (wb_gpr_cls[g*CW+:CW] == `RDN_CLS_LATE) ?
                                       lsu_wb_mmio_rdata : wb_gpr_data[g*GW+:GW];
      end
    end
  endgenerate

  assign rf_byp_gpr_we = {
    wb_valid ? wb_gpr_we : {GWP{1'b0}},
    ex3_valid ? ex3_gpr_we : {GWP{1'b0}},
    ex2_valid ? ex2_gpr_we : {GWP{1'b0}},
    ex1_valid ? ex1_gpr_we : {GWP{1'b0}}
  };
  assign rf_byp_gpr_idx = {wb_gpr_idx, ex3_gpr_idx, ex2_gpr_idx, ex1_gpr_idx};
  // A load is never ready in EX1, so the MMIO class change is left out of the
  // EX1 bypass entry to keep the address decode off the interlock path.
  assign rf_byp_gpr_cls = {wb_gpr_cls, ex3_gpr_cls, ex2_gpr_cls, ex1_gpr_cls};
  // An EX2 result is forwarded from the EX3 register only, because the
  // product sum and the bypass select do not fit one cycle together.
  assign rf_byp_gpr_data = {wb_gpr_data, ex3_gpr_out, ex2_gpr_data, ex1_gpr_data};

  assign rf_fly_acc_we = {
    ex3_valid ? ex3_acc_we : {AWP{1'b0}},
    ex2_valid ? ex2_acc_we : {AWP{1'b0}},
    ex1_valid ? ex1_acc_we : {AWP{1'b0}}
  };
  assign rf_fly_acc_idx = {ex3_acc_idx, ex2_acc_idx, ex1_acc_idx};
  assign rf_ex2_acc_idx = ex2_acc_idx;
  assign rf_ex3_acc_load = adv_ex;
  assign rf_wb_acc_we = wb_valid ? wb_acc_we : {AWP{1'b0}};
  assign rf_wb_acc_idx = wb_acc_idx;
  assign rf_wb_acc_data = wb_acc_data;
  assign rf_wb_commit = wb_commit;

  assign rf_byp_areg_we = {
    wb_valid ? wb_areg_we : {RWP{1'b0}},
    ex3_valid ? ex3_areg_we : {RWP{1'b0}},
    ex2_valid ? ex2_areg_we : {RWP{1'b0}},
    ex1_valid ? ex1_areg_we : {RWP{1'b0}}
  };
  assign rf_byp_areg_idx = {wb_areg_idx, ex3_areg_idx, ex2_areg_idx, ex1_areg_idx};
  assign rf_byp_areg_data = {wb_areg_data, ex3_areg_data, ex2_areg_data, lsu_ex1_aux_data};

  assign rf_wr_gpr_we = wb_commit ? wb_gpr_we : {GWP{1'b0}};
  assign rf_wr_gpr_idx = wb_gpr_idx;
  assign rf_wr_gpr_data = wb_late_gpr;

  // ===========================================================================
  // Trace
  // ===========================================================================
  assign trace_gpr_we    = rf_wr_gpr_we;
  assign trace_gpr_idx   = wb_gpr_idx;
  assign trace_gpr_data  = wb_late_gpr;
  assign trace_acc_we    = wb_commit ? wb_acc_we : 2'b00;
  assign trace_acc_idx   = wb_acc_idx;
  assign trace_acc_data  = wb_acc_data;
  assign trace_areg_we   = wb_commit ? wb_areg_we : 2'b00;
  assign trace_areg_idx  = wb_areg_idx;
  assign trace_areg_data = wb_areg_data;
  assign trace_st_we     = wb_commit ? wb_st_we : 2'b00;
  assign trace_st_addr   = wb_ea;
  assign trace_st_data   = wb_st_data;
  assign trace_st_size   = wb_st_size;

endmodule
