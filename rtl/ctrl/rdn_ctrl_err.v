// =============================================================================
// rdn_ctrl_err.v : error logs and fault outputs
// =============================================================================

`include "rdn_defs.vh"
`include "rdn_ctrl_regs.vh"

module rdn_ctrl_err (
    input                                           clk,
    input                                           rst_n,
    // register access
    input                                           reg_access,
    input                                           reg_write,
    input      [                              11:0] reg_offset,
    /* verilator lint_off UNUSEDSIGNAL */
    // same register port as the other blocks, only bits 1:0 are writable
    input      [                              31:0] reg_wdata,
    input      [                              31:0] reg_wmask,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg [                              31:0] reg_rdata,
    output reg                                      reg_hit,
    // error events
    input      [                `RDN_ERR_SRC_N-1:0] err_valid,
    input      [                `RDN_ERR_SRC_N-1:0] err_uncorr,
    input      [`RDN_ERR_SRC_N*`RDN_ERR_SYND_W-1:0] err_synd,
    input      [             `RDN_ERR_SRC_N*32-1:0] err_addr,
    input                                           wdt_fault,
    // outputs
    output                                          fault_correctable,
    output                                          fault_uncorrectable,
    output                                          irq_corr,
    output                                          irq_uncorr
);

  localparam SRC_N = `RDN_ERR_SRC_N;
  localparam SYND_W = `RDN_ERR_SYND_W;
  localparam COUNT_W = 8;
  localparam ADDR_W = 32;
  localparam SRC_W = 4;
  localparam [COUNT_W-1:0] COUNT_MAX = `RDN_ERR_COUNT_MAX;
  localparam [11:0] LOG_END = `RDN_ERR_LOG_BASE + SRC_N * `RDN_ERR_LOG_STRIDE;

  reg  [        SRC_N-1:0] valid_reg;
  reg  [        SRC_N-1:0] uncorr_reg;
  reg  [        SRC_N-1:0] overflow_reg;
  reg  [ SRC_N*SYND_W-1:0] synd_reg;
  reg  [SRC_N*COUNT_W-1:0] count_reg;
  reg  [ SRC_N*ADDR_W-1:0] addr_reg;
  reg                      fault_corr_reg;
  reg                      fault_uncorr_reg;

  wire                     write_fault;
  wire                     log_select;
  wire [        SRC_W-1:0] log_source;
  wire                     log_addr_word;
  wire                     any_corr;
  wire                     any_uncorr;

  // ===========================================================================
  // Decode
  // ===========================================================================
  assign write_fault   = reg_access && reg_write && (reg_offset == `RDN_ERR_FAULT);
  assign log_select    = (reg_offset >= `RDN_ERR_LOG_BASE) && (reg_offset < LOG_END);
  assign log_source    = reg_offset[SRC_W+2:3];
  assign log_addr_word = reg_offset[2];

  assign any_corr      = |(err_valid & ~err_uncorr);
  assign any_uncorr    = |(err_valid & err_uncorr);

  // ===========================================================================
  // Per-source logs
  // ===========================================================================
  // An event in the cycle of the clear starts a new log, so nothing is lost.
  genvar source;
  generate
    for (source = 0; source < SRC_N; source = source + 1) begin : g_log
      localparam [SRC_W-1:0] SOURCE_ID = source;
      wire clear;
      wire [COUNT_W-1:0] count;

      assign clear = reg_access && reg_write && log_select && (log_source == SOURCE_ID) &&
          !log_addr_word && reg_wmask[`RDN_ERR_LOG_VALID] && reg_wdata[`RDN_ERR_LOG_VALID];
      assign count = count_reg[source*COUNT_W+:COUNT_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[source]                  <= 1'b0;
          uncorr_reg[source]                 <= 1'b0;
          overflow_reg[source]               <= 1'b0;
          synd_reg[source*SYND_W+:SYND_W]    <= {SYND_W{1'b0}};
          count_reg[source*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          addr_reg[source*ADDR_W+:ADDR_W]    <= {ADDR_W{1'b0}};
        end else if (err_valid[source] && (clear || !valid_reg[source])) begin
          valid_reg[source]                  <= 1'b1;
          uncorr_reg[source]                 <= err_uncorr[source];
          overflow_reg[source]               <= 1'b0;
          synd_reg[source*SYND_W+:SYND_W]    <= err_synd[source*SYND_W+:SYND_W];
          count_reg[source*COUNT_W+:COUNT_W] <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
          addr_reg[source*ADDR_W+:ADDR_W]    <= err_addr[source*ADDR_W+:ADDR_W];
        end else if (err_valid[source]) begin
          overflow_reg[source] <= 1'b1;
          if (count != COUNT_MAX) count_reg[source*COUNT_W+:COUNT_W] <= count + 1'b1;
        end else if (clear) begin
          valid_reg[source]                  <= 1'b0;
          uncorr_reg[source]                 <= 1'b0;
          overflow_reg[source]               <= 1'b0;
          synd_reg[source*SYND_W+:SYND_W]    <= {SYND_W{1'b0}};
          count_reg[source*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          addr_reg[source*ADDR_W+:ADDR_W]    <= {ADDR_W{1'b0}};
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Fault levels
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      fault_corr_reg   <= 1'b0;
      fault_uncorr_reg <= 1'b0;
    end else begin
      if (any_corr) begin
        fault_corr_reg <= 1'b1;
      end else if (write_fault && reg_wmask[`RDN_ERR_FAULT_CORR] &&
                   reg_wdata[`RDN_ERR_FAULT_CORR]) begin
        fault_corr_reg <= 1'b0;
      end

      if (any_uncorr || wdt_fault) begin
        fault_uncorr_reg <= 1'b1;
      end else if (write_fault && reg_wmask[`RDN_ERR_FAULT_UNCORR] &&
                   reg_wdata[`RDN_ERR_FAULT_UNCORR]) begin
        fault_uncorr_reg <= 1'b0;
      end
    end
  end

  assign fault_correctable   = fault_corr_reg;
  assign fault_uncorrectable = fault_uncorr_reg;
  assign irq_corr            = any_corr;
  assign irq_uncorr          = any_uncorr;

  // ===========================================================================
  // Register reads
  // ===========================================================================
  always @(*) begin
    reg_rdata = 32'd0;
    reg_hit   = 1'b1;
    if (log_select) begin
      if (log_addr_word) begin
        reg_rdata = addr_reg[log_source*ADDR_W+:ADDR_W];
      end else begin
        reg_rdata[`RDN_ERR_LOG_VALID]    = valid_reg[log_source];
        reg_rdata[`RDN_ERR_LOG_UNCORR]   = uncorr_reg[log_source];
        reg_rdata[`RDN_ERR_LOG_OVERFLOW] = overflow_reg[log_source];
        reg_rdata[`RDN_ERR_LOG_SYND_F]   = synd_reg[log_source*SYND_W+:SYND_W];
        reg_rdata[`RDN_ERR_LOG_COUNT_F]  = count_reg[log_source*COUNT_W+:COUNT_W];
      end
    end else begin
      case (reg_offset)
        `RDN_ERR_FAULT: begin
          reg_rdata[`RDN_ERR_FAULT_CORR]   = fault_corr_reg;
          reg_rdata[`RDN_ERR_FAULT_UNCORR] = fault_uncorr_reg;
        end
        `RDN_ERR_VALID: reg_rdata[SRC_N-1:0] = valid_reg;
        default:        reg_hit = 1'b0;
      endcase
    end
  end

endmodule
