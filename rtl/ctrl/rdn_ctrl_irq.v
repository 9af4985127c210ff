// =============================================================================
// rdn_ctrl_irq.v : interrupt controller with priorities and doorbells
// =============================================================================

`include "rdn_defs.vh"
`include "rdn_ctrl_regs.vh"

module rdn_ctrl_irq (
    input             clk,
    input             rst_n,
    // register access
    input             reg_access,
    input             reg_write,
    input      [11:0] reg_offset,
    input      [31:0] reg_wdata,
    input      [31:0] reg_wmask,
    output reg [31:0] reg_rdata,
    output reg        reg_hit,
    // sources and targets
    input      [31:0] irq_event,
    output            core_irq,
    output            irq_host
);

  localparam IRQ_N = `RDN_IRQ_N;
  localparam PRIO_W = 2;
  localparam ID_W = 5;
  localparam PRIO_LEVELS = 4;

  reg  [       IRQ_N-1:0] pending_reg;
  reg  [       IRQ_N-1:0] enable_reg;
  reg  [       IRQ_N-1:0] core_mask_reg;
  reg  [       IRQ_N-1:0] host_mask_reg;
  reg  [IRQ_N*PRIO_W-1:0] prio_reg;
  reg                     claim_valid_reg;
  reg  [        ID_W-1:0] claim_id_reg;
  reg                     core_irq_reg;
  reg                     irq_host_reg;

  wire                    write_pending;
  wire [       IRQ_N-1:0] doorbells;
  wire [       IRQ_N-1:0] all_events;
  wire [       IRQ_N-1:0] core_eligible;
  wire [       IRQ_N-1:0] host_eligible;

  // ===========================================================================
  // Register writes
  // ===========================================================================
  function [31:0] merge;
    input [31:0] current;
    input [31:0] data;
    input [31:0] mask;
    begin
      merge = (current & ~mask) | (data & mask);
    end
  endfunction

  assign write_pending = reg_access && reg_write && (reg_offset == `RDN_CTRL_IRQ_PENDING);

  assign doorbells = {IRQ_N{1'b0}} |
      ({{(IRQ_N - 1) {1'b0}}, reg_access && reg_write &&
        (reg_offset == `RDN_CTRL_HOST_DOORBELL) && reg_wmask[`RDN_CTRL_DOORBELL_RING] &&
        reg_wdata[`RDN_CTRL_DOORBELL_RING]} << `RDN_IRQ_HOST_DOORBELL) |
      ({{(IRQ_N - 1) {1'b0}}, reg_access && reg_write &&
        (reg_offset == `RDN_CTRL_CORE_DOORBELL) && reg_wmask[`RDN_CTRL_DOORBELL_RING] &&
        reg_wdata[`RDN_CTRL_DOORBELL_RING]} << `RDN_IRQ_CORE_DOORBELL);

  assign all_events = irq_event | doorbells;

  // A source event in the cycle of its write-one-to-clear leaves it pending.
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg   <= {IRQ_N{1'b0}};
      enable_reg    <= {IRQ_N{1'b0}};
      core_mask_reg <= {IRQ_N{1'b0}};
      host_mask_reg <= {IRQ_N{1'b0}};
      prio_reg      <= {IRQ_N * PRIO_W{1'b0}};
    end else begin
      pending_reg <= (pending_reg & ~(write_pending ? (reg_wdata & reg_wmask) : {IRQ_N{1'b0}})) |
          all_events;

      if (reg_access && reg_write) begin
        case (reg_offset)
          `RDN_CTRL_IRQ_ENABLE:    enable_reg <= merge(enable_reg, reg_wdata, reg_wmask);
          `RDN_CTRL_IRQ_CORE_MASK: core_mask_reg <= merge(core_mask_reg, reg_wdata, reg_wmask);
          `RDN_CTRL_IRQ_HOST_MASK: host_mask_reg <= merge(host_mask_reg, reg_wdata, reg_wmask);
          `RDN_CTRL_IRQ_PRIO_LO:   prio_reg[31:0] <= merge(prio_reg[31:0], reg_wdata, reg_wmask);
          `RDN_CTRL_IRQ_PRIO_HI:   prio_reg[63:32] <= merge(prio_reg[63:32], reg_wdata, reg_wmask);
          default:                 ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Targets and claim
  // ===========================================================================
  assign core_eligible = pending_reg & enable_reg & core_mask_reg;
  assign host_eligible = pending_reg & enable_reg & host_mask_reg;

  // Highest priority level first, lowest source number within a level.
  reg                claim_valid_next;
  reg     [ID_W-1:0] claim_id_next;
  reg                level_found;
  integer            level;
  integer            source;

  always @(*) begin
    claim_valid_next = 1'b0;
    claim_id_next    = {ID_W{1'b0}};
    for (level = PRIO_LEVELS - 1; level >= 0; level = level - 1) begin
      level_found = 1'b0;
      for (source = IRQ_N - 1; source >= 0; source = source - 1) begin
        if (core_eligible[source] && (prio_reg[source*PRIO_W+:PRIO_W] == level[PRIO_W-1:0]) &&
            !claim_valid_next) begin
          level_found   = 1'b1;
          claim_id_next = source[ID_W-1:0];
        end
      end
      if (level_found) claim_valid_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      claim_valid_reg <= 1'b0;
      claim_id_reg    <= {ID_W{1'b0}};
      core_irq_reg    <= 1'b0;
      irq_host_reg    <= 1'b0;
    end else begin
      claim_valid_reg <= claim_valid_next;
      claim_id_reg    <= claim_id_next;
      core_irq_reg    <= |core_eligible;
      irq_host_reg    <= |host_eligible;
    end
  end

  assign core_irq = core_irq_reg;
  assign irq_host = irq_host_reg;

  // ===========================================================================
  // Register reads
  // ===========================================================================
  always @(*) begin
    reg_rdata = 32'd0;
    reg_hit   = 1'b1;
    case (reg_offset)
      `RDN_CTRL_IRQ_PENDING: reg_rdata = pending_reg;
      `RDN_CTRL_IRQ_ENABLE: reg_rdata = enable_reg;
      `RDN_CTRL_IRQ_CORE_MASK: reg_rdata = core_mask_reg;
      `RDN_CTRL_IRQ_HOST_MASK: reg_rdata = host_mask_reg;
      `RDN_CTRL_IRQ_PRIO_LO: reg_rdata = prio_reg[31:0];
      `RDN_CTRL_IRQ_PRIO_HI: reg_rdata = prio_reg[63:32];
      `RDN_CTRL_IRQ_CLAIM: begin
        reg_rdata[`RDN_CTRL_CLAIM_VALID] = claim_valid_reg;
        reg_rdata[`RDN_CTRL_CLAIM_ID_F]  = claim_id_reg;
      end
      `RDN_CTRL_IRQ_STATUS: begin
        reg_rdata[`RDN_CTRL_IRQ_STATUS_CORE] = core_irq_reg;
        reg_rdata[`RDN_CTRL_IRQ_STATUS_HOST] = irq_host_reg;
      end
      `RDN_CTRL_HOST_DOORBELL:
      reg_rdata[`RDN_CTRL_DOORBELL_RING] = pending_reg[`RDN_IRQ_HOST_DOORBELL];
      `RDN_CTRL_CORE_DOORBELL:
      reg_rdata[`RDN_CTRL_DOORBELL_RING] = pending_reg[`RDN_IRQ_CORE_DOORBELL];
      default: reg_hit = 1'b0;
    endcase
  end

endmodule
