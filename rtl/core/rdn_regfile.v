// =============================================================================
// rdn_regfile.v : register files and bypass network
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_core_defs.vh"

module rdn_regfile (
    input  wire                                                              clk,
    input  wire                                                              rst_n,
    // GPR reads at IS
    input  wire [                      `RDN_CORE_GPR_SRC*`RDN_GPR_IDX_W-1:0] rd_gpr_idx,
    output reg  [                          `RDN_CORE_GPR_SRC*`RDN_GPR_W-1:0] rd_gpr_data,
    output reg  [                                     `RDN_CORE_GPR_SRC-1:0] rd_gpr_ready,
    // in-flight GPR results, stage 0 is EX1 and stage 3 is WB
    input  wire [                 `RDN_CORE_BYP_STAGES*`RDN_CORE_GPR_WP-1:0] byp_gpr_we,
    input  wire [  `RDN_CORE_BYP_STAGES*`RDN_CORE_GPR_WP*`RDN_GPR_IDX_W-1:0] byp_gpr_idx,
    input  wire [      `RDN_CORE_BYP_STAGES*`RDN_CORE_GPR_WP*`RDN_CLS_W-1:0] byp_gpr_cls,
    input  wire [      `RDN_CORE_BYP_STAGES*`RDN_CORE_GPR_WP*`RDN_GPR_W-1:0] byp_gpr_data,
    // GPR writes at commit
    input  wire [                                      `RDN_CORE_GPR_WP-1:0] wr_gpr_we,
    input  wire [                       `RDN_CORE_GPR_WP*`RDN_GPR_IDX_W-1:0] wr_gpr_idx,
    input  wire [                           `RDN_CORE_GPR_WP*`RDN_GPR_W-1:0] wr_gpr_data,
    input  wire                                                              div_we,
    input  wire [                                        `RDN_GPR_IDX_W-1:0] div_idx,
    input  wire [                                            `RDN_GPR_W-1:0] div_data,
    // accumulator reads at IS (AEXT, AMOV)
    input  wire [                       `RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] rd_acc_idx,
    output reg  [                           `RDN_CORE_ACC_WP*`RDN_ACC_W-1:0] rd_acc_data,
    output reg  [                                      `RDN_CORE_ACC_WP-1:0] rd_acc_ready,
    // accumulator writes still in EX1 to EX3
    input  wire [                                    3*`RDN_CORE_ACC_WP-1:0] fly_acc_we,
    input  wire [                     3*`RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] fly_acc_idx,
    // accumulator reads for EX3 (MAC, ASET), taken as the bundle enters EX3
    input  wire [                       `RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] ex2_acc_idx,
    input  wire                                                              ex3_acc_load,
    input  wire [                                    2*`RDN_CORE_ACC_WP-1:0] ex3_acc_fwd,
    output reg  [                           `RDN_CORE_ACC_WP*`RDN_ACC_W-1:0] ex3_acc_data,
    // accumulator results at WB, and their commit
    input  wire [                                      `RDN_CORE_ACC_WP-1:0] wb_acc_we,
    input  wire [                       `RDN_CORE_ACC_WP*`RDN_ACC_IDX_W-1:0] wb_acc_idx,
    input  wire [                           `RDN_CORE_ACC_WP*`RDN_ACC_W-1:0] wb_acc_data,
    input  wire                                                              wb_commit,
    // address registers of the LS slots, {p, m, b, l} of index n
    input  wire [                                  `RDN_CORE_LS_SLOTS*3-1:0] rd_areg_n,
    output reg  [                               `RDN_CORE_LS_SLOTS*4*32-1:0] rd_areg_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // the EX1 results are forwarded beside the address units instead
    input  wire [                `RDN_CORE_BYP_STAGES*`RDN_CORE_AREG_WP-1:0] byp_areg_we,
    input  wire [`RDN_CORE_BYP_STAGES*`RDN_CORE_AREG_WP*`RDN_AREG_IDX_W-1:0] byp_areg_idx,
    input  wire [             `RDN_CORE_BYP_STAGES*`RDN_CORE_AREG_WP*32-1:0] byp_areg_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam integer STAGES = `RDN_CORE_BYP_STAGES;
  localparam integer GWP = `RDN_CORE_GPR_WP;
  localparam integer GSRC = `RDN_CORE_GPR_SRC;
  localparam integer GW = `RDN_GPR_W;
  localparam integer GI = `RDN_GPR_IDX_W;
  localparam integer CW = `RDN_CLS_W;
  localparam integer AW = `RDN_ACC_W;
  localparam integer AI = `RDN_ACC_IDX_W;
  localparam integer AWP = `RDN_CORE_ACC_WP;
  localparam integer RWP = `RDN_CORE_AREG_WP;
  localparam integer RI = `RDN_AREG_IDX_W;
  localparam integer GPR_N = 32;
  localparam integer ACC_N = 8;
  localparam integer AREG_N = 32;
  localparam integer AREG_KINDS = 4;
  localparam integer STAGE_WB = 3;

  // ===========================================================================
  // Storage
  // ===========================================================================
  reg [GW-1:0] gpr_reg[0:GPR_N-1];
  reg [AW-1:0] acc_reg[0:ACC_N-1];
  reg [31:0] areg_reg[0:AREG_N-1];
  integer r;
  integer w;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < GPR_N; r = r + 1) gpr_reg[r] <= {GW{1'b0}};
    end else begin
      if (div_we && (div_idx != 5'd0)) gpr_reg[div_idx] <= div_data;
      for (w = 0; w < GWP; w = w + 1) begin
        if (wr_gpr_we[w] && (wr_gpr_idx[w*GI+:GI] != 5'd0))
          gpr_reg[wr_gpr_idx[w*GI+:GI]] <= wr_gpr_data[w*GW+:GW];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < ACC_N; r = r + 1) acc_reg[r] <= {AW{1'b0}};
    end else if (wb_commit) begin
      for (w = 0; w < AWP; w = w + 1) begin
        if (wb_acc_we[w]) acc_reg[wb_acc_idx[w*AI+:AI]] <= wb_acc_data[w*AW+:AW];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < AREG_N; r = r + 1) areg_reg[r] <= 32'd0;
    end else if (wb_commit) begin
      for (w = 0; w < RWP; w = w + 1) begin
        if (byp_areg_we[STAGE_WB*RWP+w])
          areg_reg[byp_areg_idx[(STAGE_WB*RWP+w)*RI+:RI]] <= byp_areg_data[(STAGE_WB*RWP+w)*32+:32];
      end
    end
  end


  // ===========================================================================
  // GPR bypass
  // ===========================================================================
  // Each source takes its data as an AND-OR over one-hot selects, which are
  // built from registered indices only, so the EX1 result passes a single
  // select level. The youngest stage with a matching write wins, and a legal
  // bundle has at most one write per register, so the ports of one stage
  // are combined by OR. EX1 and EX2 forward only EX1 results, and an EX2
  // result waits for its EX3 register.
  reg     [STAGES*GWP-1:0] match;
  reg     [STAGES*GWP-1:0] gpr_sel;
  reg     [    STAGES-1:0] stage_hit;
  reg     [    STAGES-1:0] younger_hit;
  reg     [        GW-1:0] gpr_base;
  reg     [        GI-1:0] idx;
  integer                  j;
  integer                  s;
  integer                  p;

  always @* begin
    for (j = 0; j < GSRC; j = j + 1) begin
      idx = rd_gpr_idx[j*GI+:GI];
      for (s = 0; s < STAGES; s = s + 1) begin
        for (p = 0; p < GWP; p = p + 1) begin
          match[s*GWP+p] = byp_gpr_we[s*GWP+p] && (byp_gpr_idx[(s*GWP+p)*GI+:GI] == idx);
        end
        stage_hit[s] = |match[s*GWP+:GWP];
      end

      younger_hit[0] = 1'b0;
      for (s = 1; s < STAGES; s = s + 1) younger_hit[s] = younger_hit[s-1] || stage_hit[s-1];
      for (s = 0; s < STAGES; s = s + 1) begin
        for (p = 0; p < GWP; p = p + 1) gpr_sel[s*GWP+p] = match[s*GWP+p] && !younger_hit[s];
      end

      // A pending divide blocks every younger writer of its destination, so its
      // result never competes with an in-flight stage.
      if (div_we && (div_idx == idx)) gpr_base = div_data;
      else gpr_base = gpr_reg[idx];

      rd_gpr_data[j*GW+:GW] = gpr_base & {GW{!(|stage_hit)}};
      rd_gpr_ready[j] = 1'b1;
      for (s = 0; s < STAGES; s = s + 1) begin
        for (p = 0; p < GWP; p = p + 1) begin
          rd_gpr_data[j*GW+:GW] = rd_gpr_data[j*GW+:GW] |
              (byp_gpr_data[(s*GWP+p)*GW+:GW] & {GW{gpr_sel[s*GWP+p]}});
          if (gpr_sel[s*GWP+p] &&
              (byp_gpr_cls[(s*GWP+p)*CW+:CW] > ((s < 2) ? `RDN_CLS_EX1 : `RDN_CLS_EX3)))
            rd_gpr_ready[j] = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Accumulator bypass
  // ===========================================================================
  // AEXT and AMOV read at IS and take results only from WB. MAC and ASET use
  // the accumulator at EX3, where WB is the only older stage. The register
  // value is read as the bundle enters EX3, with the write of the bundle
  // that commits on that edge, and the WB match is decided by the issue
  // logic on the same edge. The base is cleared when the bundle ahead writes
  // the same accumulator, so EX3 merges the WB result with an OR and the
  // match drives only the gates on the WB side.
  reg     [AWP*AW-1:0] ex3_base_reg;
  reg     [AWP*AW-1:0] ex3_base_next;
  reg                  ahead_hit;
  integer              e;
  integer              c;

  always @* begin
    for (e = 0; e < AWP; e = e + 1) begin
      ex3_base_next[e*AW+:AW] = acc_reg[ex2_acc_idx[e*AI+:AI]];
      ahead_hit = 1'b0;
      for (c = 0; c < AWP; c = c + 1) begin
        if (wb_commit && wb_acc_we[c] && (wb_acc_idx[c*AI+:AI] == ex2_acc_idx[e*AI+:AI]))
          ex3_base_next[e*AW+:AW] = wb_acc_data[c*AW+:AW];
        if (fly_acc_we[2*AWP+c] && (fly_acc_idx[(2*AWP+c)*AI+:AI] == ex2_acc_idx[e*AI+:AI]))
          ahead_hit = 1'b1;
      end
      if (ahead_hit) ex3_base_next[e*AW+:AW] = {AW{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (ex3_acc_load) ex3_base_reg <= ex3_base_next;
  end

  reg     [AI-1:0] aidx;
  reg              fly_hit;
  integer          a;
  integer          q;

  always @* begin
    for (a = 0; a < AWP; a = a + 1) begin
      aidx = rd_acc_idx[a*AI+:AI];
      fly_hit = 1'b0;
      for (q = 0; q < 3 * AWP; q = q + 1) begin
        if (fly_acc_we[q] && (fly_acc_idx[q*AI+:AI] == aidx)) fly_hit = 1'b1;
      end
      rd_acc_ready[a] = !fly_hit;
      rd_acc_data[a*AW+:AW] = acc_reg[aidx];
      for (q = 0; q < AWP; q = q + 1) begin
        if (wb_acc_we[q] && (wb_acc_idx[q*AI+:AI] == aidx))
          rd_acc_data[a*AW+:AW] = wb_acc_data[q*AW+:AW];
      end

      ex3_acc_data[a*AW+:AW] = ex3_base_reg[a*AW+:AW];
      for (q = 0; q < AWP; q = q + 1) begin
        ex3_acc_data[a*AW+:AW] = ex3_acc_data[a*AW+:AW] |
            (wb_acc_data[q*AW+:AW] & {AW{ex3_acc_fwd[a*AWP+q]}});
      end
    end
  end

  // ===========================================================================
  // Address-register bypass
  // ===========================================================================
  // Every address-register result is ready after EX1, so this path never
  // interlocks. A result still in EX1 is left out here: the issue stage
  // forwards it to the next bundle from its EX2 register, so the post-modify
  // sum never passes this bypass. The selects are one-hot and come from
  // registered indices. The youngest stage wins, and port 1 wins within a
  // stage.
  reg     [        RI-1:0] ridx;
  reg     [STAGES*RWP-1:0] areg_match;
  reg     [STAGES*RWP-1:0] areg_sel;
  reg     [  STAGES*RWP:0] areg_younger;
  reg     [          31:0] rval;
  integer                  k;
  integer                  kind;
  integer                  t;
  integer                  u;

  always @* begin
    for (k = 0; k < `RDN_CORE_LS_SLOTS; k = k + 1) begin
      for (kind = 0; kind < AREG_KINDS; kind = kind + 1) begin
        ridx = {kind[1:0], rd_areg_n[k*3+:3]};
        for (t = 0; t < STAGES * RWP; t = t + 1) begin
          areg_match[t] = (t >= RWP) && byp_areg_we[t] && (byp_areg_idx[t*RI+:RI] == ridx);
        end

        // entries ordered youngest first: EX1 port 1, EX1 port 0, EX2 port 1
        areg_younger[0] = 1'b0;
        for (t = 0; t < STAGES; t = t + 1) begin
          for (u = RWP - 1; u >= 0; u = u - 1) begin
            areg_sel[t*RWP+u] = areg_match[t*RWP+u] && !areg_younger[t*RWP+(RWP-1-u)];
            areg_younger[t*RWP+(RWP-u)] = areg_younger[t*RWP+(RWP-1-u)] || areg_match[t*RWP+u];
          end
        end

        rval = areg_reg[ridx] & {32{!areg_younger[STAGES*RWP]}};
        for (t = 0; t < STAGES * RWP; t = t + 1) begin
          rval = rval | (byp_areg_data[t*32+:32] & {32{areg_sel[t]}});
        end
        rd_areg_data[(k*4+kind)*32+:32] = rval;
      end
    end
  end

endmodule
