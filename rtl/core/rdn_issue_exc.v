// =============================================================================
// rdn_issue_exc.v : EX1 results, access exceptions and late classes
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_core_defs.vh"

module rdn_issue_exc (
    // EX1 bundle
    input  wire                                   ex1_ls_slot1,
    input  wire [                           31:0] ex1_seq_pc,
    input  wire [               `RDN_CAUSE_W-1:0] ex1_cause,
    input  wire [                           31:0] ex1_badaddr,
    input  wire [`RDN_CORE_GPR_WP*`RDN_CLS_W-1:0] ex1_gpr_cls,
    // slot results
    input  wire [                           63:0] mac_ex1_result,
    input  wire [                            1:0] lsu_ex1_valid,
    input  wire [                           63:0] lsu_ex1_gpr_data,
    input  wire [                            9:0] lsu_ex1_exc,
    input  wire [                           63:0] lsu_ex1_badaddr,
    input  wire [                            1:0] lsu_ex1_mmio,
    // into EX2
    output wire [`RDN_CORE_GPR_WP*`RDN_GPR_W-1:0] ex1_gpr_data,
    output reg  [               `RDN_CAUSE_W-1:0] ex1_cause_out,
    output reg  [                           31:0] ex1_badaddr_out,
    output reg  [`RDN_CORE_GPR_WP*`RDN_CLS_W-1:0] ex1_cls_out
);

  localparam integer GW = `RDN_GPR_W;
  localparam integer CW = `RDN_CLS_W;

  integer i;

  // ===========================================================================
  // GPR results
  // ===========================================================================
  assign ex1_gpr_data[0*GW+:GW] = mac_ex1_result[31:0];
  assign ex1_gpr_data[1*GW+:GW] = mac_ex1_result[63:32];
  assign ex1_gpr_data[2*GW+:GW] = lsu_ex1_gpr_data[31:0];
  assign ex1_gpr_data[3*GW+:GW] = {GW{1'b0}};
  assign ex1_gpr_data[4*GW+:GW] = ex1_ls_slot1 ? lsu_ex1_gpr_data[63:32] : ex1_seq_pc;
  assign ex1_gpr_data[5*GW+:GW] = {GW{1'b0}};

  // ===========================================================================
  // Access exceptions
  // ===========================================================================
  // misaligned outranks access fault, and the lower slot wins among equals
  always @* begin
    ex1_cause_out   = ex1_cause;
    ex1_badaddr_out = ex1_badaddr;
    if (ex1_cause == `RDN_CAUSE_NONE) begin
      if (lsu_ex1_valid[0] && (lsu_ex1_exc[4:0] == `RDN_CAUSE_MISALIGN)) begin
        ex1_cause_out   = `RDN_CAUSE_MISALIGN;
        ex1_badaddr_out = lsu_ex1_badaddr[31:0];
      end else if (lsu_ex1_valid[1] && (lsu_ex1_exc[9:5] == `RDN_CAUSE_MISALIGN)) begin
        ex1_cause_out   = `RDN_CAUSE_MISALIGN;
        ex1_badaddr_out = lsu_ex1_badaddr[63:32];
      end else if (lsu_ex1_valid[0] && (lsu_ex1_exc[4:0] != `RDN_CAUSE_NONE)) begin
        ex1_cause_out   = lsu_ex1_exc[4:0];
        ex1_badaddr_out = lsu_ex1_badaddr[31:0];
      end else if (lsu_ex1_valid[1] && (lsu_ex1_exc[9:5] != `RDN_CAUSE_NONE)) begin
        ex1_cause_out   = lsu_ex1_exc[9:5];
        ex1_badaddr_out = lsu_ex1_badaddr[63:32];
      end
    end
  end

  // ===========================================================================
  // Late classes
  // ===========================================================================
  // an MMIO load lands only at commit
  always @* begin
    ex1_cls_out = ex1_gpr_cls;
    for (i = 0; i < 2; i = i + 1) begin
      if (lsu_ex1_mmio[i] && lsu_ex1_valid[i]) begin
        ex1_cls_out[(2+2*i)*CW+:CW] = `RDN_CLS_LATE;
        ex1_cls_out[(3+2*i)*CW+:CW] = `RDN_CLS_LATE;
      end
    end
  end

endmodule
