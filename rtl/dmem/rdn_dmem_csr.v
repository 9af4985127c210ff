// =============================================================================
// rdn_dmem_csr.v : DMEM registers, APB data window and scrub walker
// =============================================================================

`include "rdn_defs.vh"
`include "rdn_dmem_regs.vh"

module rdn_dmem_csr #(
    parameter WORD_W = `RDN_DMEM_WORD_ADDR_W,
    parameter BANKS  = `RDN_DMEM_BANKS,
    parameter SYND_W = `RDN_ERR_SYND_W
) (
    input                 clk,
    input                 rst_n,
    // register bus
    input                 rb_req,
    input                 rb_write,
    input  [        19:0] rb_addr,
    input  [        31:0] rb_wdata,
    input  [         3:0] rb_wstrb,
    output                rb_ack,
    output [        31:0] rb_rdata,
    output                rb_err,
    // data window onto the DMA port
    output                win_req,
    output                win_write,
    output [  WORD_W-1:0] win_addr,
    output [        63:0] win_wdata,
    output [         7:0] win_mask,
    input                 win_gnt,
    input                 win_done,
    input  [        63:0] win_rdata,
    input                 win_uncorr,
    // scrub walker
    output                walk_req,
    output [  WORD_W-1:0] walk_addr,
    input                 walk_gnt,
    // error events leaving the queues: load, DMA port, scrubber
    input  [         2:0] evt_valid,
    input  [         2:0] evt_uncorr,
    input  [         2:0] evt_poison,
    input  [3*SYND_W-1:0] evt_synd,
    input  [    3*32-1:0] evt_addr,
    input  [   BANKS-1:0] fix_written,
    input                 fix_dropped,
    input                 event_lost,
    // initialization walk
    output                init_start,
    input                 init_busy,
    input                 init_done
);

  localparam REG_W = 32;
  localparam INTERVAL_W = `RDN_DMEM_SCRUB_INTERVAL_W;
  localparam STATUS_W = `RDN_DMEM_STATUS_W;
  localparam COUNT_W = 32;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [WORD_W-1:0] LAST_WORD = {WORD_W{1'b1}};

  // ===========================================================================
  // Request decode
  // ===========================================================================
  wire        csr_hit;
  wire        win_hit;
  wire        accept;
  wire [11:0] offset;

  reg         busy_reg;
  reg         ack_reg;
  reg         err_reg;
  reg  [31:0] rdata_reg;
  reg         win_req_reg;
  reg         win_wait_reg;

  assign csr_hit = (rb_addr[19:16] == 4'h0) && (rb_addr[15:12] == `RDN_WIN_DMEM_CSR);
  assign win_hit = (rb_addr[19:18] == 2'b01);
  assign accept  = rb_req && !busy_reg && (csr_hit || win_hit);
  assign offset  = rb_addr[11:0];

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg                   scrub_en_reg;
  reg  [INTERVAL_W-1:0] interval_reg;
  reg  [    WORD_W-1:0] walk_pos_reg;
  reg  [   COUNT_W-1:0] passes_reg;
  reg  [  STATUS_W-1:0] status_reg;
  reg  [   COUNT_W-1:0] corr_count_reg;
  reg  [   COUNT_W-1:0] uncorr_count_reg;
  reg  [   COUNT_W-1:0] fixed_count_reg;
  reg  [          31:0] last_addr_reg;
  reg  [          11:0] last_info_reg;

  wire                  csr_write;
  wire                  csr_read;
  reg                   csr_known;
  reg  [     REG_W-1:0] csr_value;

  assign csr_write = accept && csr_hit && rb_write;
  assign csr_read  = accept && csr_hit && !rb_write;

  always @(*) begin
    csr_known = 1'b1;
    csr_value = {REG_W{1'b0}};
    case (offset)
      `RDN_DMEM_REG_SCRUB_CTRL:     csr_value[`RDN_DMEM_SCRUB_CTRL_EN] = scrub_en_reg;
      `RDN_DMEM_REG_SCRUB_INTERVAL: csr_value[INTERVAL_W-1:0] = interval_reg;
      `RDN_DMEM_REG_SCRUB_POS:      csr_value[WORD_W-1:0] = walk_pos_reg;
      `RDN_DMEM_REG_SCRUB_PASSES:   csr_value = passes_reg;
      `RDN_DMEM_REG_ECC_STATUS:     csr_value[STATUS_W-1:0] = status_reg;
      `RDN_DMEM_REG_CORR_COUNT:     csr_value = corr_count_reg;
      `RDN_DMEM_REG_UNCORR_COUNT:   csr_value = uncorr_count_reg;
      `RDN_DMEM_REG_FIXED_COUNT:    csr_value = fixed_count_reg;
      `RDN_DMEM_REG_LAST_ADDR:      csr_value = last_addr_reg;
      `RDN_DMEM_REG_LAST_INFO:      csr_value[11:0] = last_info_reg;
      `RDN_DMEM_REG_INIT_CTRL: begin
        csr_value[`RDN_DMEM_INIT_CTRL_BUSY] = init_busy;
        csr_value[`RDN_DMEM_INIT_CTRL_DONE] = init_done;
      end
      default:                      csr_known = 1'b0;
    endcase
  end

  // ===========================================================================
  // Bus reply
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg     <= 1'b0;
      ack_reg      <= 1'b0;
      err_reg      <= 1'b0;
      rdata_reg    <= 32'd0;
      win_req_reg  <= 1'b0;
      win_wait_reg <= 1'b0;
    end else begin
      ack_reg   <= 1'b0;
      err_reg   <= 1'b0;
      rdata_reg <= 32'd0;

      if (ack_reg) busy_reg <= 1'b0;

      if (accept) begin
        busy_reg <= 1'b1;
        if (csr_hit) begin
          ack_reg   <= 1'b1;
          err_reg   <= !csr_known;
          rdata_reg <= csr_read ? csr_value : 32'd0;
        end else if (init_busy) begin
          ack_reg <= 1'b1;
          err_reg <= 1'b1;
        end else begin
          win_req_reg <= 1'b1;
        end
      end

      if (win_gnt) begin
        win_req_reg  <= 1'b0;
        win_wait_reg <= 1'b1;
      end

      if (win_done && win_wait_reg) begin
        win_wait_reg <= 1'b0;
        ack_reg      <= 1'b1;
        err_reg      <= win_uncorr;
        if (!rb_write && !win_uncorr) rdata_reg <= rb_addr[2] ? win_rdata[63:32] : win_rdata[31:0];
      end
    end
  end

  assign rb_ack    = ack_reg;
  assign rb_err    = err_reg;
  assign rb_rdata  = rdata_reg;

  assign win_req   = win_req_reg;
  assign win_write = rb_write;
  assign win_addr  = rb_addr[WORD_W+2:3];
  assign win_wdata = {rb_wdata, rb_wdata};
  assign win_mask  = rb_addr[2] ? {rb_wstrb, 4'b0000} : {4'b0000, rb_wstrb};

  // ===========================================================================
  // Control registers
  // ===========================================================================
  wire ctrl_we;
  wire interval_we;
  wire pos_we;
  wire status_we;
  wire corr_clear;
  wire uncorr_clear;
  wire fixed_clear;
  wire init_we;

  assign ctrl_we      = csr_write && (offset == `RDN_DMEM_REG_SCRUB_CTRL) && rb_wstrb[0];
  assign interval_we  = csr_write && (offset == `RDN_DMEM_REG_SCRUB_INTERVAL);
  assign pos_we       = csr_write && (offset == `RDN_DMEM_REG_SCRUB_POS);
  assign status_we    = csr_write && (offset == `RDN_DMEM_REG_ECC_STATUS) && rb_wstrb[0];
  assign corr_clear   = csr_write && (offset == `RDN_DMEM_REG_CORR_COUNT) && (|rb_wstrb);
  assign uncorr_clear = csr_write && (offset == `RDN_DMEM_REG_UNCORR_COUNT) && (|rb_wstrb);
  assign fixed_clear  = csr_write && (offset == `RDN_DMEM_REG_FIXED_COUNT) && (|rb_wstrb);
  assign init_we      = csr_write && (offset == `RDN_DMEM_REG_INIT_CTRL) && rb_wstrb[0];
  assign init_start   = init_we && rb_wdata[`RDN_DMEM_INIT_CTRL_START];

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_en_reg <= 1'b0;
      interval_reg <= `RDN_DMEM_SCRUB_INTERVAL_RST;
    end else begin
      if (ctrl_we) scrub_en_reg <= rb_wdata[`RDN_DMEM_SCRUB_CTRL_EN];
      if (interval_we && rb_wstrb[0]) interval_reg[7:0] <= rb_wdata[7:0];
      if (interval_we && rb_wstrb[1]) interval_reg[15:8] <= rb_wdata[15:8];
    end
  end

  // ===========================================================================
  // Scrub walker
  // ===========================================================================
  reg                  walk_req_reg;
  reg [INTERVAL_W-1:0] countdown_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_req_reg  <= 1'b0;
      walk_pos_reg  <= {WORD_W{1'b0}};
      passes_reg    <= {COUNT_W{1'b0}};
      countdown_reg <= `RDN_DMEM_SCRUB_INTERVAL_RST;
    end else begin
      if (walk_gnt) begin
        walk_req_reg  <= 1'b0;
        walk_pos_reg  <= walk_pos_reg + 1'b1;
        countdown_reg <= interval_reg;
        if ((walk_pos_reg == LAST_WORD) && (passes_reg != COUNT_MAX))
          passes_reg <= passes_reg + 1'b1;
      end else if (!scrub_en_reg) begin
        countdown_reg <= interval_reg;
      end else if (!walk_req_reg) begin
        if (countdown_reg == {INTERVAL_W{1'b0}}) walk_req_reg <= 1'b1;
        else countdown_reg <= countdown_reg - 1'b1;
      end

      if (pos_we && rb_wstrb[0]) walk_pos_reg[7:0] <= rb_wdata[7:0];
      if (pos_we && rb_wstrb[1]) walk_pos_reg[WORD_W-1:8] <= rb_wdata[WORD_W-1:8];
    end
  end

  assign walk_req  = walk_req_reg;
  assign walk_addr = walk_pos_reg;

  // ===========================================================================
  // Error status and counters
  // ===========================================================================
  reg     [ 1:0] corr_events;
  reg     [ 1:0] uncorr_events;
  reg     [ 3:0] fixed_events;
  reg            last_found;
  reg     [31:0] last_addr_next;
  reg     [11:0] last_info_next;
  integer        source;
  integer        bank;

  always @(*) begin
    corr_events    = 2'd0;
    uncorr_events  = 2'd0;
    last_found     = 1'b0;
    last_addr_next = last_addr_reg;
    last_info_next = last_info_reg;
    for (source = 2; source >= 0; source = source - 1) begin
      if (evt_valid[source]) begin
        if (evt_uncorr[source]) uncorr_events = uncorr_events + 1'b1;
        else corr_events = corr_events + 1'b1;
        last_found = 1'b1;
        last_addr_next = evt_addr[source*32+:32];
        last_info_next = {
          source[1:0], evt_poison[source], evt_uncorr[source], evt_synd[source*SYND_W+:SYND_W]
        };
      end
    end
    fixed_events = 4'd0;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (fix_written[bank]) fixed_events = fixed_events + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg       <= {STATUS_W{1'b0}};
      corr_count_reg   <= {COUNT_W{1'b0}};
      uncorr_count_reg <= {COUNT_W{1'b0}};
      fixed_count_reg  <= {COUNT_W{1'b0}};
      last_addr_reg    <= 32'd0;
      last_info_reg    <= 12'd0;
    end else begin
      if (status_we) status_reg <= status_reg & ~rb_wdata[STATUS_W-1:0];
      if (corr_events != 2'd0) status_reg[`RDN_DMEM_STATUS_CORR] <= 1'b1;
      if (uncorr_events != 2'd0) status_reg[`RDN_DMEM_STATUS_UNCORR] <= 1'b1;
      if (|(evt_valid & evt_poison)) status_reg[`RDN_DMEM_STATUS_POISON] <= 1'b1;
      if (fix_dropped) status_reg[`RDN_DMEM_STATUS_FIX_DROP] <= 1'b1;
      if (event_lost) status_reg[`RDN_DMEM_STATUS_EVENT_LOST] <= 1'b1;

      if (corr_clear) corr_count_reg <= {COUNT_W{1'b0}};
      else corr_count_reg <= saturate_add(corr_count_reg, {2'd0, corr_events});
      if (uncorr_clear) uncorr_count_reg <= {COUNT_W{1'b0}};
      else uncorr_count_reg <= saturate_add(uncorr_count_reg, {2'd0, uncorr_events});
      if (fixed_clear) fixed_count_reg <= {COUNT_W{1'b0}};
      else fixed_count_reg <= saturate_add(fixed_count_reg, fixed_events);

      if (last_found) begin
        last_addr_reg <= last_addr_next;
        last_info_reg <= last_info_next;
      end
    end
  end

  function [COUNT_W-1:0] saturate_add;
    input [COUNT_W-1:0] count;
    input [3:0] increment;
    reg [COUNT_W:0] sum;
    begin
      sum = {1'b0, count} + {{(COUNT_W - 3) {1'b0}}, increment};
      saturate_add = sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
    end
  endfunction

endmodule
