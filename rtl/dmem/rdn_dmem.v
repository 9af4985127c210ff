// =============================================================================
// rdn_dmem.v : eight-bank ECC data memory with arbiter and scrubber
// =============================================================================

`include "rdn_defs.vh"

module rdn_dmem #(
    parameter WORD_W = `RDN_DMEM_WORD_ADDR_W,
    parameter SYND_W = `RDN_ERR_SYND_W
) (
    input                 clk,
    input                 rst_n,
    // load slots
    input  [         1:0] ld_req_valid,
    input  [2*WORD_W-1:0] ld_req_addr,
    output [         1:0] ld_gnt,
    output [         1:0] ld_rsp_valid,
    output [       127:0] ld_rsp_data,
    output [         3:0] ld_rsp_err,
    // store-buffer drain
    input                 sb_req_valid,
    output                sb_req_ready,
    input  [  WORD_W-1:0] sb_req_addr,
    input  [        63:0] sb_req_data,
    input  [         7:0] sb_req_mask,
    input                 sb_req_urgent,
    // DMA port
    input                 dma_req_valid,
    output                dma_req_ready,
    input                 dma_req_write,
    input  [  WORD_W-1:0] dma_req_addr,
    input  [        63:0] dma_req_wdata,
    input  [         7:0] dma_req_mask,
    output                dma_rsp_valid,
    output [        63:0] dma_rsp_data,
    output [         1:0] dma_rsp_err,
    // register bus
    input                 rb_req,
    input                 rb_write,
    input  [        19:0] rb_addr,
    input  [        31:0] rb_wdata,
    input  [         3:0] rb_wstrb,
    output                rb_ack,
    output [        31:0] rb_rdata,
    output                rb_err,
    // error events: load, DMA port, scrubber
    output [         2:0] err_valid,
    output [         2:0] err_uncorr,
    output [3*SYND_W-1:0] err_synd,
    output [    3*32-1:0] err_addr
);

  localparam BANKS = `RDN_DMEM_BANKS;
  localparam BANK_W = 3;
  localparam ROW_W = `RDN_DMEM_ROW_W;
  localparam DATA_W = 64;
  localparam CHECK_W = 8;
  localparam MASK_W = 8;
  localparam WAIT_W = 3;
  localparam SLOTS = 2;
  localparam EVENT_W = 1 + 1 + SYND_W + 32;
  localparam [WAIT_W-1:0] RAISE_WAIT = 3'd7;
  localparam [MASK_W-1:0] FULL_MASK = 8'hFF;

  localparam SRC_LOAD = 0;
  localparam SRC_PORT = 1;
  localparam SRC_SCRUB = 2;

  // ===========================================================================
  // Registers and data window
  // ===========================================================================
  wire                 win_req;
  wire                 win_write;
  wire [   WORD_W-1:0] win_addr;
  wire [   DATA_W-1:0] win_wdata;
  wire [   MASK_W-1:0] win_mask;
  wire                 win_gnt;
  wire                 win_done;
  wire [   DATA_W-1:0] win_rdata;
  wire                 win_uncorr;
  wire                 walk_req;
  wire [   WORD_W-1:0] walk_addr;
  wire                 walk_gnt;
  wire [          2:0] evt_valid;
  wire [EVENT_W*3-1:0] evt_data;
  wire [          2:0] evt_lost;
  wire [    BANKS-1:0] fix_written;
  wire [    BANKS-1:0] fix_dropped;
  wire                 init_start;
  wire                 init_busy;
  wire                 init_done;

  wire [          2:0] evt_uncorr;
  wire [          2:0] evt_poison;
  wire [ 3*SYND_W-1:0] evt_synd;
  wire [     3*32-1:0] evt_addr;

  genvar source;
  generate
    for (source = 0; source < 3; source = source + 1) begin : g_evt
      assign evt_poison[source] = evt_data[source*EVENT_W+EVENT_W-1];
      assign evt_uncorr[source] = evt_data[source*EVENT_W+EVENT_W-2];
      assign evt_synd[source*SYND_W+:SYND_W] = evt_data[source*EVENT_W+32+:SYND_W];
      assign evt_addr[source*32+:32] = evt_data[source*EVENT_W+:32];
    end
  endgenerate

  rdn_dmem_csr u_csr (
      .clk        (clk),
      .rst_n      (rst_n),
      .rb_req     (rb_req),
      .rb_write   (rb_write),
      .rb_addr    (rb_addr),
      .rb_wdata   (rb_wdata),
      .rb_wstrb   (rb_wstrb),
      .rb_ack     (rb_ack),
      .rb_rdata   (rb_rdata),
      .rb_err     (rb_err),
      .win_req    (win_req),
      .win_write  (win_write),
      .win_addr   (win_addr),
      .win_wdata  (win_wdata),
      .win_mask   (win_mask),
      .win_gnt    (win_gnt),
      .win_done   (win_done),
      .win_rdata  (win_rdata),
      .win_uncorr (win_uncorr),
      .walk_req   (walk_req),
      .walk_addr  (walk_addr),
      .walk_gnt   (walk_gnt),
      .evt_valid  (evt_valid),
      .evt_uncorr (evt_uncorr),
      .evt_poison (evt_poison),
      .evt_synd   (evt_synd),
      .evt_addr   (evt_addr),
      .fix_written(fix_written),
      .fix_dropped(|fix_dropped),
      .event_lost (|evt_lost),
      .init_start (init_start),
      .init_busy  (init_busy),
      .init_done  (init_done)
  );

  // ===========================================================================
  // Initialization walk
  // ===========================================================================
  // While the walk runs, a request to a row it has not reached is not
  // presented to the banks, so it waits and never sees the old contents.
  // During the walk started by reset no request is presented at all.
  wire [BANKS-1:0] init_want;
  wire [BANKS-1:0] gnt_init;
  wire [ROW_W-1:0] init_row;
  wire             init_raise;
  wire             init_hold;
  wire [SLOTS-1:0] ld_reached;
  wire             sb_reached;
  wire             win_ask;
  wire             dma_ask;
  wire             walk_reached;

  rdn_dmem_init u_init (
      .clk  (clk),
      .rst_n(rst_n),
      .start(init_start),
      .gnt  (gnt_init),
      .busy (init_busy),
      .done (init_done),
      .hold (init_hold),
      .row  (init_row),
      .want (init_want),
      .raise(init_raise)
  );

  function row_reached;
    input busy;
    input hold;
    input [ROW_W-1:0] walk_row;
    input [ROW_W-1:0] row;
    begin
      row_reached = !busy || (!hold && (row < walk_row));
    end
  endfunction

  assign ld_reached[0] = row_reached(init_busy, init_hold, init_row, ld_req_addr[BANK_W+:ROW_W]);
  assign ld_reached[1] = row_reached(
      init_busy, init_hold, init_row, ld_req_addr[WORD_W+BANK_W+:ROW_W]
  );
  assign sb_reached = row_reached(init_busy, init_hold, init_row, sb_req_addr[WORD_W-1:BANK_W]);
  assign walk_reached = row_reached(init_busy, init_hold, init_row, walk_addr[WORD_W-1:BANK_W]);
  assign win_ask = win_req &&
      row_reached(init_busy, init_hold, init_row, win_addr[WORD_W-1:BANK_W]);
  assign dma_ask = dma_req_valid &&
      row_reached(init_busy, init_hold, init_row, dma_req_addr[WORD_W-1:BANK_W]);

  // ===========================================================================
  // DMA port sources
  // ===========================================================================
  // The port keeps its source until the request is granted, so the wait count
  // and bank of a waiting request never change under it.
  reg                port_lock_reg;
  reg                port_apb_reg;
  reg                apb_turn_reg;
  wire               port_apb;
  wire               port_valid;
  wire               port_write;
  wire [ WORD_W-1:0] port_addr;
  wire [ DATA_W-1:0] port_wdata;
  wire [ MASK_W-1:0] port_mask;
  wire [ BANK_W-1:0] port_bank;
  wire               port_full;
  wire               port_gnt;
  wire [CHECK_W-1:0] port_check;

  assign port_apb   = port_lock_reg ? port_apb_reg : (win_req && (!dma_req_valid || apb_turn_reg));
  assign port_valid = rst_n && (port_apb ? win_ask : dma_ask);
  assign port_write = port_apb ? win_write : dma_req_write;
  assign port_addr  = port_apb ? win_addr : dma_req_addr;
  assign port_wdata = port_apb ? win_wdata : dma_req_wdata;
  assign port_mask  = port_apb ? win_mask : dma_req_mask;
  assign port_bank  = port_addr[BANK_W-1:0];
  assign port_full  = (port_mask == FULL_MASK);

  rdn_secded_enc u_port_enc (
      .data (port_wdata),
      .check(port_check)
  );

  assign dma_req_ready = port_gnt && !port_apb;
  assign win_gnt       = port_gnt && port_apb;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_lock_reg <= 1'b0;
      port_apb_reg  <= 1'b0;
      apb_turn_reg  <= 1'b0;
    end else begin
      port_lock_reg <= port_valid && !port_gnt;
      port_apb_reg  <= port_apb;
      if (port_gnt) apb_turn_reg <= !port_apb;
    end
  end

  // ===========================================================================
  // Wait counters
  // ===========================================================================
  reg  [ WAIT_W-1:0] port_wait_reg;
  reg  [ BANK_W-1:0] port_wait_bank_reg;
  reg  [ WAIT_W-1:0] sb_wait_reg;
  wire               sb_valid;
  wire [ BANK_W-1:0] sb_bank;
  wire               sb_full;
  wire [CHECK_W-1:0] sb_check;

  assign sb_valid = sb_req_valid && sb_reached;
  assign sb_bank  = sb_req_addr[BANK_W-1:0];
  assign sb_full  = (sb_req_mask == FULL_MASK);

  rdn_secded_enc u_sb_enc (
      .data (sb_req_data),
      .check(sb_check)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      port_wait_reg      <= {WAIT_W{1'b0}};
      port_wait_bank_reg <= {BANK_W{1'b0}};
      sb_wait_reg        <= {WAIT_W{1'b0}};
    end else begin
      port_wait_bank_reg <= port_bank;
      if (port_valid && !port_gnt && (port_wait_reg != RAISE_WAIT))
        port_wait_reg <= port_wait_reg + 1'b1;
      else if (!port_valid || port_gnt) port_wait_reg <= {WAIT_W{1'b0}};
      if (sb_valid && !sb_req_ready && (sb_wait_reg != RAISE_WAIT))
        sb_wait_reg <= sb_wait_reg + 1'b1;
      else if (!sb_valid || sb_req_ready) sb_wait_reg <= {WAIT_W{1'b0}};
    end
  end

  // ===========================================================================
  // Bank arbitration
  // ===========================================================================
  wire [BANK_W-1:0] ld_bank   [0:SLOTS-1];
  wire [ BANKS-1:0] held;
  wire [ BANKS-1:0] block;
  wire [ BANKS-1:0] fix_valid;
  wire [ ROW_W-1:0] fix_row   [0:BANKS-1];
  wire [BANK_W-1:0] walk_bank;

  assign ld_bank[0] = ld_req_addr[BANK_W-1:0];
  assign ld_bank[1] = ld_req_addr[WORD_W+:BANK_W];
  assign walk_bank  = walk_addr[BANK_W-1:0];

  wire [SLOTS-1:0] ld_valid;
  wire [BANKS-1:0] gnt_load0;
  wire [BANKS-1:0] gnt_load1;
  wire [BANKS-1:0] gnt_sb;
  wire [BANKS-1:0] gnt_port;
  wire [BANKS-1:0] gnt_scrub;
  wire [BANKS-1:0] scrub_rcw;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound assertions
  wire [BANKS-1:0] scrub_req;
  /* verilator lint_on UNUSEDSIGNAL */

  // Load grants see only registered state, the row compare against the
  // registered walk and the store buffer's raise, so they stay short. Any
  // raised request keeps loads off its bank, even one that the atomic guard
  // stops this cycle.
  assign ld_valid = ld_req_valid & ld_reached;
  assign ld_gnt[0] = rst_n && ld_valid[0] && !block[ld_bank[0]];
  assign ld_gnt[1] = rst_n && ld_valid[1] && !block[ld_bank[1]] &&
      !(ld_valid[0] && (ld_bank[0] == ld_bank[1]));

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_arb
      rdn_dmem_arb #(
          .BANK  (bank),
          .BANK_W(BANK_W),
          .WAIT_W(WAIT_W)
      ) u_arb (
          .clk           (clk),
          .rst_n         (rst_n),
          .ld_valid      (ld_valid),
          .ld_bank       ({ld_bank[1], ld_bank[0]}),
          .sb_valid      (sb_valid),
          .sb_bank       (sb_bank),
          .sb_full       (sb_full),
          .sb_urgent     (sb_req_urgent),
          .sb_wait       (sb_wait_reg),
          .port_valid    (port_valid),
          .port_bank     (port_bank),
          .port_wait     (port_wait_reg),
          .port_wait_bank(port_wait_bank_reg),
          .fix_valid     (fix_valid[bank]),
          .walk_valid    (walk_req && walk_reached),
          .walk_bank     (walk_bank),
          .init_raise    (init_raise),
          .init_want     (init_want[bank]),
          .held          (held[bank]),
          .block         (block[bank]),
          .scrub_rcw     (scrub_rcw[bank]),
          .scrub_req     (scrub_req[bank]),
          .gnt_load0     (gnt_load0[bank]),
          .gnt_load1     (gnt_load1[bank]),
          .gnt_sb        (gnt_sb[bank]),
          .gnt_port      (gnt_port[bank]),
          .gnt_scrub     (gnt_scrub[bank]),
          .gnt_init      (gnt_init[bank])
      );
    end
  endgenerate

  assign sb_req_ready = |gnt_sb;
  assign port_gnt     = |gnt_port;
  assign walk_gnt     = |(gnt_scrub & ~scrub_rcw);

  // ===========================================================================
  // Banks
  // ===========================================================================
  wire [DATA_W-1:0] rd_data    [0:BANKS-1];
  wire [SYND_W-1:0] rd_syndrome[0:BANKS-1];
  wire [ BANKS-1:0] rd_single;
  wire [ BANKS-1:0] rd_double;
  wire [ BANKS-1:0] rd_poison;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire               acc_read;
      wire               acc_write;
      wire               acc_rmw;
      wire               acc_rcw;
      reg  [  ROW_W-1:0] acc_row;
      reg  [ DATA_W-1:0] acc_wdata;
      reg  [CHECK_W-1:0] acc_check;
      reg  [ MASK_W-1:0] acc_mask;

      assign acc_read  = gnt_load0[bank] || gnt_load1[bank] ||
          (gnt_port[bank] && !port_write) || (gnt_scrub[bank] && !scrub_rcw[bank]);
      assign acc_write = (gnt_sb[bank] && sb_full) ||
          (gnt_port[bank] && port_write && port_full) || gnt_init[bank];
      assign acc_rmw = (gnt_sb[bank] && !sb_full) || (gnt_port[bank] && port_write && !port_full);
      assign acc_rcw = gnt_scrub[bank] && scrub_rcw[bank];

      always @(*) begin
        acc_row   = walk_addr[WORD_W-1:BANK_W];
        acc_wdata = port_wdata;
        acc_check = port_check;
        acc_mask  = port_mask;
        if (gnt_load0[bank]) acc_row = ld_req_addr[BANK_W+:ROW_W];
        else if (gnt_load1[bank]) acc_row = ld_req_addr[WORD_W+BANK_W+:ROW_W];
        else if (gnt_port[bank]) acc_row = port_addr[WORD_W-1:BANK_W];
        else if (gnt_sb[bank]) acc_row = sb_req_addr[WORD_W-1:BANK_W];
        else if (gnt_init[bank]) acc_row = init_row;
        else if (scrub_rcw[bank]) acc_row = fix_row[bank];
        if (gnt_sb[bank]) begin
          acc_wdata = sb_req_data;
          acc_check = sb_check;
          acc_mask  = sb_req_mask;
        end
        // the Hsiao check bits of zero data are zero
        if (gnt_init[bank]) begin
          acc_wdata = {DATA_W{1'b0}};
          acc_check = {CHECK_W{1'b0}};
        end
      end

      rdn_dmem_bank u_bank (
          .clk        (clk),
          .rst_n      (rst_n),
          .acc_read   (acc_read),
          .acc_write  (acc_write),
          .acc_rmw    (acc_rmw),
          .acc_rcw    (acc_rcw),
          .acc_row    (acc_row),
          .acc_wdata  (acc_wdata),
          .acc_check  (acc_check),
          .acc_mask   (acc_mask),
          .held       (held[bank]),
          .rd_data    (rd_data[bank]),
          .rd_syndrome(rd_syndrome[bank]),
          .rd_single  (rd_single[bank]),
          .rd_double  (rd_double[bank]),
          .rd_poison  (rd_poison[bank]),
          .fix_valid  (fix_valid[bank]),
          .fix_row    (fix_row[bank]),
          .fix_written(fix_written[bank]),
          .fix_dropped(fix_dropped[bank])
      );
    end
  endgenerate

  // ===========================================================================
  // Stage B1 routing
  // ===========================================================================
  reg [ SLOTS-1:0] ld_pend_reg;
  reg [BANK_W-1:0] ld_pend_bank_reg   [0:SLOTS-1];
  reg              port_pend_reg;
  reg              port_pend_read_reg;
  reg              port_pend_apb_reg;
  reg [BANK_W-1:0] port_pend_bank_reg;
  reg [WORD_W-1:0] port_pend_addr_reg;
  reg              sb_pend_reg;
  reg [BANK_W-1:0] sb_pend_bank_reg;
  reg [WORD_W-1:0] sb_pend_addr_reg;
  reg              walk_pend_reg;
  reg [BANK_W-1:0] walk_pend_bank_reg;
  reg [WORD_W-1:0] walk_pend_addr_reg;
  reg [WORD_W-1:0] ld_pend_addr_reg   [0:SLOTS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      ld_pend_reg   <= {SLOTS{1'b0}};
      port_pend_reg <= 1'b0;
      sb_pend_reg   <= 1'b0;
      walk_pend_reg <= 1'b0;
    end else begin
      ld_pend_reg   <= ld_gnt;
      port_pend_reg <= port_gnt && !(port_write && port_full);
      sb_pend_reg   <= sb_req_ready && !sb_full;
      walk_pend_reg <= walk_gnt;
    end
  end

  always @(posedge clk) begin
    ld_pend_bank_reg[0] <= ld_bank[0];
    ld_pend_bank_reg[1] <= ld_bank[1];
    ld_pend_addr_reg[0] <= ld_req_addr[WORD_W-1:0];
    ld_pend_addr_reg[1] <= ld_req_addr[WORD_W+:WORD_W];
    port_pend_read_reg  <= !port_write;
    port_pend_apb_reg   <= port_apb;
    port_pend_bank_reg  <= port_bank;
    port_pend_addr_reg  <= port_addr;
    sb_pend_bank_reg    <= sb_bank;
    sb_pend_addr_reg    <= sb_req_addr;
    walk_pend_bank_reg  <= walk_bank;
    walk_pend_addr_reg  <= walk_addr;
  end

  // ===========================================================================
  // Responses
  // ===========================================================================
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_ld_rsp
      wire [BANK_W-1:0] rsp_bank;

      assign rsp_bank = ld_pend_bank_reg[slot];
      assign ld_rsp_valid[slot] = ld_pend_reg[slot];
      assign ld_rsp_data[slot*DATA_W+:DATA_W] =
          ld_pend_reg[slot] ? rd_data[rsp_bank] : {DATA_W{1'b0}};
      assign ld_rsp_err[slot*2+:2] = error_code(
          ld_pend_reg[slot], rd_single[rsp_bank], rd_double[rsp_bank]
      );
    end
  endgenerate

  assign dma_rsp_valid = port_pend_reg && port_pend_read_reg && !port_pend_apb_reg;
  assign dma_rsp_data = dma_rsp_valid ? rd_data[port_pend_bank_reg] : {DATA_W{1'b0}};
  assign dma_rsp_err = error_code(
      dma_rsp_valid, rd_single[port_pend_bank_reg], rd_double[port_pend_bank_reg]
  );

  assign win_done = port_pend_reg && port_pend_apb_reg;
  assign win_rdata = rd_data[port_pend_bank_reg];
  assign win_uncorr = rd_double[port_pend_bank_reg];

  function [1:0] error_code;
    input valid;
    input single;
    input double;
    begin
      if (!valid) error_code = `RDN_DMEM_ERR_NONE;
      else if (double) error_code = `RDN_DMEM_ERR_UNCORR;
      else if (single) error_code = `RDN_DMEM_ERR_CORR;
      else error_code = `RDN_DMEM_ERR_NONE;
    end
  endfunction

  // ===========================================================================
  // Error events
  // ===========================================================================
  // Read-correct-write re-reads report nothing, because the read that queued
  // them has already reported the error.
  wire [          2:0] load_evt_valid;
  wire [3*EVENT_W-1:0] load_evt_data;
  wire                 port_evt_valid;
  wire [  EVENT_W-1:0] port_evt_data;
  wire                 walk_evt_valid;
  wire [  EVENT_W-1:0] walk_evt_data;

  assign load_evt_valid[0] = ld_pend_reg[0] &&
      (rd_single[ld_pend_bank_reg[0]] || rd_double[ld_pend_bank_reg[0]]);
  assign load_evt_valid[1] = ld_pend_reg[1] &&
      (rd_single[ld_pend_bank_reg[1]] || rd_double[ld_pend_bank_reg[1]]);
  assign load_evt_valid[2] = sb_pend_reg &&
      (rd_single[sb_pend_bank_reg] || rd_double[sb_pend_bank_reg]);
  assign load_evt_data[0*EVENT_W+:EVENT_W] = event_word(
      rd_poison[ld_pend_bank_reg[0]],
      rd_double[ld_pend_bank_reg[0]],
      rd_syndrome[ld_pend_bank_reg[0]],
      ld_pend_addr_reg[0]
  );
  assign load_evt_data[1*EVENT_W+:EVENT_W] = event_word(
      rd_poison[ld_pend_bank_reg[1]],
      rd_double[ld_pend_bank_reg[1]],
      rd_syndrome[ld_pend_bank_reg[1]],
      ld_pend_addr_reg[1]
  );
  assign load_evt_data[2*EVENT_W+:EVENT_W] = event_word(
      rd_poison[sb_pend_bank_reg],
      rd_double[sb_pend_bank_reg],
      rd_syndrome[sb_pend_bank_reg],
      sb_pend_addr_reg
  );

  assign port_evt_valid = port_pend_reg &&
      (rd_single[port_pend_bank_reg] || rd_double[port_pend_bank_reg]);
  assign port_evt_data = event_word(
      rd_poison[port_pend_bank_reg],
      rd_double[port_pend_bank_reg],
      rd_syndrome[port_pend_bank_reg],
      port_pend_addr_reg
  );

  assign walk_evt_valid = walk_pend_reg &&
      (rd_single[walk_pend_bank_reg] || rd_double[walk_pend_bank_reg]);
  assign walk_evt_data = event_word(
      rd_poison[walk_pend_bank_reg],
      rd_double[walk_pend_bank_reg],
      rd_syndrome[walk_pend_bank_reg],
      walk_pend_addr_reg
  );

  function [EVENT_W-1:0] event_word;
    input poison;
    input double;
    input [SYND_W-1:0] syndrome;
    input [WORD_W-1:0] word;
    begin
      event_word = {poison, double, syndrome, {(32 - WORD_W - 3) {1'b0}}, word, 3'b000};
    end
  endfunction

  rdn_dmem_errq #(
      .INPUTS(3),
      .DEPTH (4),
      .WIDTH (EVENT_W)
  ) u_load_evq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_evt_valid),
      .in_data  (load_evt_data),
      .out_valid(evt_valid[SRC_LOAD]),
      .out_data (evt_data[SRC_LOAD*EVENT_W+:EVENT_W]),
      .lost     (evt_lost[SRC_LOAD])
  );

  rdn_dmem_errq #(
      .INPUTS(1),
      .DEPTH (2),
      .WIDTH (EVENT_W)
  ) u_port_evq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (port_evt_valid),
      .in_data  (port_evt_data),
      .out_valid(evt_valid[SRC_PORT]),
      .out_data (evt_data[SRC_PORT*EVENT_W+:EVENT_W]),
      .lost     (evt_lost[SRC_PORT])
  );

  rdn_dmem_errq #(
      .INPUTS(1),
      .DEPTH (2),
      .WIDTH (EVENT_W)
  ) u_scrub_evq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walk_evt_valid),
      .in_data  (walk_evt_data),
      .out_valid(evt_valid[SRC_SCRUB]),
      .out_data (evt_data[SRC_SCRUB*EVENT_W+:EVENT_W]),
      .lost     (evt_lost[SRC_SCRUB])
  );

  assign err_valid  = evt_valid;
  assign err_uncorr = evt_uncorr & evt_valid;
  assign err_synd   = evt_synd;
  assign err_addr   = evt_addr;

endmodule
