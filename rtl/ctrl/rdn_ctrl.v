// =============================================================================
// rdn_ctrl.v : control unit, APB and MMIO onto the register bus
// =============================================================================

`include "rdn_defs.vh"
`include "rdn_ctrl_regs.vh"

module rdn_ctrl #(
    parameter [15:0] WIN_PRESENT = 16'h03FF
) (
    input                                       clk,
    input                                       rst_n,
    input  [                               1:0] instance_id,
    // APB slave
    input  [                `RDN_RB_ADDR_W-1:0] s_apb_paddr,
    input                                       s_apb_psel,
    input                                       s_apb_penable,
    input                                       s_apb_pwrite,
    input  [                              31:0] s_apb_pwdata,
    input  [                               3:0] s_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // every register allows every protection level
    input  [                               2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output [                              31:0] s_apb_prdata,
    output                                      s_apb_pready,
    output                                      s_apb_pslverr,
    // core MMIO
    input                                       mmio_req,
    input                                       mmio_write,
    input  [                `RDN_RB_ADDR_W-1:0] mmio_addr,
    input  [                              31:0] mmio_wdata,
    input  [                               3:0] mmio_wstrb,
    output                                      mmio_ack,
    output [                              31:0] mmio_rdata,
    output                                      mmio_err,
    // register bus
    output                                      rb_req,
    output                                      rb_write,
    output [                `RDN_RB_ADDR_W-1:0] rb_addr,
    output [                              31:0] rb_wdata,
    output [                               3:0] rb_wstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // the CTRL and ERR slots are answered inside
    input  [                              15:0] rb_unit_ack,
    input  [                         16*32-1:0] rb_unit_rdata,
    input  [                              15:0] rb_unit_err,
    /* verilator lint_on UNUSEDSIGNAL */
    // core control
    output                                      core_run,
    output                                      core_soft_reset,
    output [                              31:0] core_boot_addr,
    output                                      core_irq,
    // interrupts and errors
    input  [                    `RDN_IRQ_N-1:0] irq_src,
    output                                      irq_host,
    input  [                `RDN_ERR_SRC_N-1:0] err_valid,
    input  [                `RDN_ERR_SRC_N-1:0] err_uncorr,
    input  [`RDN_ERR_SRC_N*`RDN_ERR_SYND_W-1:0] err_synd,
    input  [             `RDN_ERR_SRC_N*32-1:0] err_addr,
    output                                      fault_correctable,
    output                                      fault_uncorrectable
);

  localparam ADDR_W = `RDN_RB_ADDR_W;
  localparam [ADDR_W-1:0] DMEM_WINDOW_BASE = `RDN_APB_DMEM_BASE;
  localparam WIN_W = 4;
  localparam TIMEOUT_W = 7;
  localparam [TIMEOUT_W-1:0] TIMEOUT_LAST = `RDN_RB_TIMEOUT_CYCLES - 1;

  localparam OWNER_APB = 1'b0;
  localparam OWNER_MMIO = 1'b1;

  localparam ROUTE_LOCAL = 2'd0;
  localparam ROUTE_UNIT = 2'd1;
  localparam ROUTE_ERROR = 2'd2;

  reg                   busy_reg;
  reg                   owner_reg;
  reg                   last_owner_reg;
  reg  [           1:0] route_reg;
  reg  [     WIN_W-1:0] window_reg;
  reg                   write_reg;
  reg  [    ADDR_W-1:0] addr_reg;
  reg  [          31:0] wdata_reg;
  reg  [           3:0] wstrb_reg;
  reg                   rb_req_reg;
  reg  [ TIMEOUT_W-1:0] wait_count_reg;
  reg                   reply_valid_reg;
  reg                   reply_owner_reg;
  reg                   reply_err_reg;
  reg  [          31:0] reply_rdata_reg;

  wire                  apb_want;
  wire                  mmio_want;
  wire                  grant_apb;
  wire                  grant_mmio;
  wire                  grant;
  wire [    ADDR_W-1:0] grant_addr;
  wire                  grant_mapped;
  wire [     WIN_W-1:0] grant_window;
  reg  [           1:0] grant_route;

  wire                  local_access;
  wire                  unit_ack;
  wire                  unit_err;
  wire [          31:0] unit_rdata;
  wire                  unit_timeout;
  wire [          31:0] wmask;
  wire                  ctrl_access;
  wire                  err_access;
  wire [          31:0] core_rdata;
  wire                  core_hit;
  wire [          31:0] irq_rdata;
  wire                  irq_hit;
  wire [          31:0] err_rdata;
  wire                  err_hit;
  wire                  wdt_irq;
  wire                  wdt_fault;
  wire                  irq_corr;
  wire                  irq_uncorr;
  wire [`RDN_IRQ_N-1:0] irq_event;

  // ===========================================================================
  // Arbitration
  // ===========================================================================
  // APB is taken in its access phase. The requester that was not served last
  // wins when both wait, and APB goes first after reset.
  assign apb_want = s_apb_psel && s_apb_penable &&
      !(reply_valid_reg && (reply_owner_reg == OWNER_APB));
  assign mmio_want = mmio_req && !(reply_valid_reg && (reply_owner_reg == OWNER_MMIO));

  assign grant_apb = !busy_reg && apb_want && (!mmio_want || (last_owner_reg == OWNER_MMIO));
  assign grant_mmio = !busy_reg && mmio_want && (!apb_want || (last_owner_reg == OWNER_APB));
  assign grant = grant_apb || grant_mmio;

  // window decode
  assign grant_addr = grant_apb ? s_apb_paddr : mmio_addr;
  assign grant_mapped = (grant_addr[19:16] == 4'h0) ||
      (grant_addr[19:18] == DMEM_WINDOW_BASE[19:18]);
  assign grant_window = (grant_addr[19:16] == 4'h0) ? grant_addr[15:12] : `RDN_WIN_DMEM_CSR;

  always @(*) begin
    if (!grant_mapped) grant_route = ROUTE_ERROR;
    else if ((grant_window == `RDN_WIN_CTRL) || (grant_window == `RDN_WIN_ERR))
      grant_route = ROUTE_LOCAL;
    else if (WIN_PRESENT[grant_window]) grant_route = ROUTE_UNIT;
    else grant_route = ROUTE_ERROR;
  end

  // ===========================================================================
  // Request and reply
  // ===========================================================================
  assign local_access = busy_reg && (route_reg != ROUTE_UNIT);
  assign unit_ack = rb_req_reg && rb_unit_ack[window_reg];
  assign unit_err = rb_unit_err[window_reg];
  assign unit_rdata = rb_unit_rdata[window_reg*32+:32];
  assign unit_timeout = rb_req_reg && !unit_ack && (wait_count_reg == TIMEOUT_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= 1'b0;
      owner_reg       <= OWNER_APB;
      last_owner_reg  <= OWNER_MMIO;
      route_reg       <= ROUTE_LOCAL;
      window_reg      <= {WIN_W{1'b0}};
      write_reg       <= 1'b0;
      addr_reg        <= {ADDR_W{1'b0}};
      wdata_reg       <= 32'd0;
      wstrb_reg       <= 4'd0;
      rb_req_reg      <= 1'b0;
      wait_count_reg  <= {TIMEOUT_W{1'b0}};
      reply_valid_reg <= 1'b0;
      reply_owner_reg <= OWNER_APB;
      reply_err_reg   <= 1'b0;
      reply_rdata_reg <= 32'd0;
    end else begin
      reply_valid_reg <= 1'b0;

      if (grant) begin
        busy_reg       <= 1'b1;
        owner_reg      <= grant_apb ? OWNER_APB : OWNER_MMIO;
        last_owner_reg <= grant_apb ? OWNER_APB : OWNER_MMIO;
        route_reg      <= grant_route;
        window_reg     <= grant_window;
        write_reg      <= grant_apb ? s_apb_pwrite : mmio_write;
        addr_reg       <= grant_addr;
        wdata_reg      <= grant_apb ? s_apb_pwdata : mmio_wdata;
        wstrb_reg      <= grant_apb ? s_apb_pstrb : mmio_wstrb;
        rb_req_reg     <= (grant_route == ROUTE_UNIT);
        wait_count_reg <= {TIMEOUT_W{1'b0}};
      end else if (local_access) begin
        busy_reg        <= 1'b0;
        reply_valid_reg <= 1'b1;
        reply_owner_reg <= owner_reg;
        if (route_reg == ROUTE_LOCAL) begin
          reply_err_reg <= (window_reg == `RDN_WIN_CTRL) ? !(core_hit || irq_hit) : !err_hit;
          reply_rdata_reg <= write_reg ? 32'd0 :
              ((window_reg == `RDN_WIN_CTRL) ? (core_rdata | irq_rdata) : err_rdata);
        end else begin
          reply_err_reg   <= 1'b1;
          reply_rdata_reg <= 32'd0;
        end
      end else if (unit_ack || unit_timeout) begin
        busy_reg        <= 1'b0;
        rb_req_reg      <= 1'b0;
        reply_valid_reg <= 1'b1;
        reply_owner_reg <= owner_reg;
        reply_err_reg   <= unit_timeout || unit_err;
        reply_rdata_reg <= (unit_ack && !write_reg) ? unit_rdata : 32'd0;
      end else if (rb_req_reg) begin
        wait_count_reg <= wait_count_reg + 1'b1;
      end
    end
  end

  assign rb_req = rb_req_reg;
  assign rb_write = write_reg;
  assign rb_addr = addr_reg;
  assign rb_wdata = wdata_reg;
  assign rb_wstrb = wstrb_reg;

  assign s_apb_pready = reply_valid_reg && (reply_owner_reg == OWNER_APB);
  assign s_apb_pslverr = s_apb_pready && reply_err_reg;
  assign s_apb_prdata = s_apb_pready ? reply_rdata_reg : 32'd0;

  assign mmio_ack = reply_valid_reg && (reply_owner_reg == OWNER_MMIO);
  assign mmio_err = mmio_ack && reply_err_reg;
  assign mmio_rdata = mmio_ack ? reply_rdata_reg : 32'd0;

  // ===========================================================================
  // Local registers
  // ===========================================================================
  assign wmask = {{8{wstrb_reg[3]}}, {8{wstrb_reg[2]}}, {8{wstrb_reg[1]}}, {8{wstrb_reg[0]}}};
  assign ctrl_access = busy_reg && (route_reg == ROUTE_LOCAL) && (window_reg == `RDN_WIN_CTRL);
  assign err_access = busy_reg && (route_reg == ROUTE_LOCAL) && (window_reg == `RDN_WIN_ERR);

  rdn_ctrl_core u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .instance_id    (instance_id),
      .reg_access     (ctrl_access),
      .reg_write      (write_reg),
      .reg_offset     (addr_reg[11:0]),
      .reg_wdata      (wdata_reg),
      .reg_wmask      (wmask),
      .reg_rdata      (core_rdata),
      .reg_hit        (core_hit),
      .core_run       (core_run),
      .core_soft_reset(core_soft_reset),
      .core_boot_addr (core_boot_addr),
      .wdt_irq        (wdt_irq),
      .wdt_fault      (wdt_fault)
  );

  // Sources 21 to 25 are raised here. Their irq_src bits are also taken.
  assign irq_event = irq_src |
      ({{(`RDN_IRQ_N - 1) {1'b0}}, wdt_irq} << `RDN_IRQ_WDT) |
      ({{(`RDN_IRQ_N - 1) {1'b0}}, irq_corr} << `RDN_IRQ_ERR_CORR) |
      ({{(`RDN_IRQ_N - 1) {1'b0}}, irq_uncorr} << `RDN_IRQ_ERR_UNCORR);

  rdn_ctrl_irq u_irq (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_access(ctrl_access),
      .reg_write (write_reg),
      .reg_offset(addr_reg[11:0]),
      .reg_wdata (wdata_reg),
      .reg_wmask (wmask),
      .reg_rdata (irq_rdata),
      .reg_hit   (irq_hit),
      .irq_event (irq_event),
      .core_irq  (core_irq),
      .irq_host  (irq_host)
  );

  rdn_ctrl_err u_err (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_access         (err_access),
      .reg_write          (write_reg),
      .reg_offset         (addr_reg[11:0]),
      .reg_wdata          (wdata_reg),
      .reg_wmask          (wmask),
      .reg_rdata          (err_rdata),
      .reg_hit            (err_hit),
      .err_valid          (err_valid),
      .err_uncorr         (err_uncorr),
      .err_synd           (err_synd),
      .err_addr           (err_addr),
      .wdt_fault          (wdt_fault),
      .fault_correctable  (fault_correctable),
      .fault_uncorrectable(fault_uncorrectable),
      .irq_corr           (irq_corr),
      .irq_uncorr         (irq_uncorr)
  );

endmodule
