// =============================================================================
// rdn_ctrl_core.v : identity, core control and watchdog registers
// =============================================================================

`include "rdn_defs.vh"
`include "rdn_ctrl_regs.vh"

module rdn_ctrl_core (
    input             clk,
    input             rst_n,
    input      [ 1:0] instance_id,
    // register access
    input             reg_access,
    input             reg_write,
    input      [11:0] reg_offset,
    input      [31:0] reg_wdata,
    input      [31:0] reg_wmask,
    output reg [31:0] reg_rdata,
    output reg        reg_hit,
    // core control
    output            core_run,
    output            core_soft_reset,
    output     [31:0] core_boot_addr,
    // watchdog events
    output            wdt_irq,
    output            wdt_fault
);

  localparam RESET_COUNT_W = 4;
  localparam [RESET_COUNT_W-1:0] RESET_CYCLES = `RDN_CTRL_WDT_RESET_CYCLES;

  reg                      run_reg;
  reg                      soft_reset_reg;
  reg  [             31:0] boot_addr_reg;
  reg  [             31:0] wdt_load_reg;
  reg                      wdt_enable_reg;
  reg  [             31:0] wdt_count_reg;
  reg                      wdt_first_reg;
  reg                      wdt_second_reg;
  reg  [RESET_COUNT_W-1:0] reset_count_reg;
  reg                      wdt_irq_reg;
  reg                      wdt_fault_reg;

  wire                     write_core_ctrl;
  wire                     write_boot_addr;
  wire                     write_wdt_load;
  wire                     write_wdt_ctrl;
  wire                     write_wdt_kick;
  wire                     write_wdt_status;
  wire [             31:0] core_ctrl_value;
  wire [              1:0] core_ctrl_merged;
  wire                     wdt_expire;
  wire                     wdt_second_expire;

  // ===========================================================================
  // Register writes
  // ===========================================================================
  assign write_core_ctrl = reg_access && reg_write && (reg_offset == `RDN_CTRL_CORE_CTRL);
  assign write_boot_addr = reg_access && reg_write && (reg_offset == `RDN_CTRL_BOOT_ADDR);
  assign write_wdt_load = reg_access && reg_write && (reg_offset == `RDN_CTRL_WDT_LOAD);
  assign write_wdt_ctrl = reg_access && reg_write && (reg_offset == `RDN_CTRL_WDT_CTRL);
  assign write_wdt_kick   = reg_access && reg_write && (reg_offset == `RDN_CTRL_WDT_KICK) &&
      (reg_wmask != 32'd0);
  assign write_wdt_status = reg_access && reg_write && (reg_offset == `RDN_CTRL_WDT_STATUS);

  assign core_ctrl_value = {30'd0, soft_reset_reg, run_reg};
  assign core_ctrl_merged = (core_ctrl_value[1:0] & ~reg_wmask[1:0]) | (reg_wdata[1:0] & reg_wmask[1:0]);

  // ===========================================================================
  // Core control
  // ===========================================================================
  // RUN cannot be set while either soft reset source holds the core, so the
  // core always leaves a soft reset stopped.
  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg        <= 1'b0;
      soft_reset_reg <= 1'b0;
      boot_addr_reg  <= 32'd0;
    end else begin
      if (write_core_ctrl) begin
        soft_reset_reg <= core_ctrl_merged[`RDN_CTRL_CORE_SOFT_RESET];
        run_reg <= core_ctrl_merged[`RDN_CTRL_CORE_RUN] &&
            !core_ctrl_merged[`RDN_CTRL_CORE_SOFT_RESET] && (reset_count_reg == 0) &&
            !wdt_second_expire;
      end else if (soft_reset_reg || wdt_second_expire || (reset_count_reg != 0)) begin
        run_reg <= 1'b0;
      end

      if (write_boot_addr) begin
        boot_addr_reg <= ((boot_addr_reg & ~reg_wmask) | (reg_wdata & reg_wmask)) & 32'hFFFF_FFFC;
      end
    end
  end

  assign core_run          = run_reg;
  assign core_soft_reset   = soft_reset_reg || (reset_count_reg != 0);
  assign core_boot_addr    = boot_addr_reg;

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  // A kick in the cycle of expiry wins and reloads the counter.
  assign wdt_expire        = wdt_enable_reg && (wdt_count_reg == 32'd0) && !write_wdt_kick;
  assign wdt_second_expire = wdt_expire && wdt_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wdt_load_reg    <= `RDN_CTRL_WDT_LOAD_RESET;
      wdt_enable_reg  <= 1'b0;
      wdt_count_reg   <= `RDN_CTRL_WDT_LOAD_RESET;
      wdt_first_reg   <= 1'b0;
      wdt_second_reg  <= 1'b0;
      reset_count_reg <= {RESET_COUNT_W{1'b0}};
      wdt_irq_reg     <= 1'b0;
      wdt_fault_reg   <= 1'b0;
    end else begin
      wdt_irq_reg   <= wdt_expire;
      wdt_fault_reg <= wdt_second_expire;

      if (write_wdt_load) begin
        wdt_load_reg <= (wdt_load_reg & ~reg_wmask) | (reg_wdata & reg_wmask);
      end

      // enable, disabled by the second timeout
      if (wdt_second_expire) begin
        wdt_enable_reg <= 1'b0;
      end else if (write_wdt_ctrl && reg_wmask[`RDN_CTRL_WDT_ENABLE]) begin
        wdt_enable_reg <= reg_wdata[`RDN_CTRL_WDT_ENABLE];
      end

      // counter, held at the load value while disabled
      if (!wdt_enable_reg || write_wdt_kick || wdt_expire) begin
        wdt_count_reg <= wdt_load_reg;
      end else begin
        wdt_count_reg <= wdt_count_reg - 32'd1;
      end

      // status, set wins over a clear in the same cycle
      if (wdt_expire && !wdt_first_reg) begin
        wdt_first_reg <= 1'b1;
      end else if (write_wdt_status && reg_wmask[`RDN_CTRL_WDT_FIRST] &&
                   reg_wdata[`RDN_CTRL_WDT_FIRST]) begin
        wdt_first_reg <= 1'b0;
      end

      if (wdt_second_expire) begin
        wdt_second_reg <= 1'b1;
      end else if (write_wdt_status && reg_wmask[`RDN_CTRL_WDT_SECOND] &&
                   reg_wdata[`RDN_CTRL_WDT_SECOND]) begin
        wdt_second_reg <= 1'b0;
      end

      // core reset pulse
      if (wdt_second_expire) begin
        reset_count_reg <= RESET_CYCLES;
      end else if (reset_count_reg != 0) begin
        reset_count_reg <= reset_count_reg - 1'b1;
      end
    end
  end

  assign wdt_irq   = wdt_irq_reg;
  assign wdt_fault = wdt_fault_reg;

  // ===========================================================================
  // Register reads
  // ===========================================================================
  always @(*) begin
    reg_rdata = 32'd0;
    reg_hit   = 1'b1;
    case (reg_offset)
      `RDN_CTRL_ID: begin
        reg_rdata[`RDN_CTRL_ID_BLOCK_F]    = `RDN_CTRL_ID_BLOCK;
        reg_rdata[`RDN_CTRL_ID_VERSION_F]  = `RDN_CTRL_ID_VERSION;
        reg_rdata[`RDN_CTRL_ID_INSTANCE_F] = instance_id;
      end
      `RDN_CTRL_CORE_CTRL: reg_rdata = core_ctrl_value;
      `RDN_CTRL_BOOT_ADDR: reg_rdata = boot_addr_reg;
      `RDN_CTRL_WDT_LOAD: reg_rdata = wdt_load_reg;
      `RDN_CTRL_WDT_CTRL: reg_rdata[`RDN_CTRL_WDT_ENABLE] = wdt_enable_reg;
      `RDN_CTRL_WDT_KICK: reg_rdata = 32'd0;
      `RDN_CTRL_WDT_COUNT: reg_rdata = wdt_count_reg;
      `RDN_CTRL_WDT_STATUS: begin
        reg_rdata[`RDN_CTRL_WDT_FIRST]  = wdt_first_reg;
        reg_rdata[`RDN_CTRL_WDT_SECOND] = wdt_second_reg;
      end
      default: reg_hit = 1'b0;
    endcase
  end

endmodule
