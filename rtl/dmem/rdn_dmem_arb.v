// =============================================================================
// rdn_dmem_arb.v : request arbiter of one DMEM bank
// =============================================================================

module rdn_dmem_arb #(
    parameter BANK   = 0,
    parameter BANK_W = 3,
    parameter WAIT_W = 3
) (
    input                 clk,
    input                 rst_n,
    // requests
    input  [         1:0] ld_valid,
    input  [2*BANK_W-1:0] ld_bank,
    input                 sb_valid,
    input  [  BANK_W-1:0] sb_bank,
    input                 sb_full,
    input                 sb_urgent,
    input  [  WAIT_W-1:0] sb_wait,
    input                 port_valid,
    input  [  BANK_W-1:0] port_bank,
    input  [  WAIT_W-1:0] port_wait,
    input  [  BANK_W-1:0] port_wait_bank,
    input                 fix_valid,
    input                 walk_valid,
    input  [  BANK_W-1:0] walk_bank,
    input                 init_raise,
    input                 init_want,
    input                 held,
    // grants
    output                block,
    output                scrub_rcw,
    output                scrub_req,
    output                gnt_load0,
    output                gnt_load1,
    output                gnt_sb,
    output                gnt_port,
    output                gnt_scrub,
    output                gnt_init
);

  localparam [BANK_W-1:0] BANK_INDEX = BANK;
  localparam [WAIT_W-1:0] RAISE_WAIT = 3'd7;
  localparam [WAIT_W-1:0] GUARD_WAIT = 3'd6;

  // ===========================================================================
  // Requests to this bank
  // ===========================================================================
  wire load0_here = ld_valid[0] && (ld_bank[0+:BANK_W] == BANK_INDEX);
  wire load1_here = ld_valid[1] && (ld_bank[BANK_W+:BANK_W] == BANK_INDEX);
  wire sb_here = sb_valid && (sb_bank == BANK_INDEX);
  wire port_here = port_valid && (port_bank == BANK_INDEX);
  wire scrub_here = fix_valid || (walk_valid && (walk_bank == BANK_INDEX));

  assign scrub_rcw = fix_valid;
  assign scrub_req = scrub_here;

  // ===========================================================================
  // Raised requests
  // ===========================================================================
  reg [WAIT_W-1:0] scrub_wait_reg;

  wire port_raise = (port_wait == RAISE_WAIT) && (port_wait_bank == BANK_INDEX);
  wire scrub_raise = (scrub_wait_reg == RAISE_WAIT);
  wire sb_raise = sb_here && (sb_urgent || (sb_wait == RAISE_WAIT));
  wire init_raised = init_raise && init_want;

  assign block = held || port_raise || init_raised || scrub_raise || sb_raise;

  // no two-cycle sequence may start once the port has waited six cycles
  wire atomic_ok = !((port_wait >= GUARD_WAIT) && (port_wait_bank == BANK_INDEX));
  wire sb_ok = sb_here && (sb_full || atomic_ok);
  wire scrub_ok = scrub_here && (!scrub_rcw || atomic_ok);

  // ===========================================================================
  // Priority
  // ===========================================================================
  reg  win_load;
  reg  win_sb;
  reg  win_port;
  reg  win_scrub;
  reg  win_init;

  always @(*) begin
    win_load  = 1'b0;
    win_sb    = 1'b0;
    win_port  = 1'b0;
    win_scrub = 1'b0;
    win_init  = 1'b0;
    if (!rst_n || held) begin
      win_port = 1'b0;
    end else if (port_raise && port_here) begin
      win_port = 1'b1;
    end else if (init_raised) begin
      win_init = 1'b1;
    end else if (scrub_raise && scrub_ok) begin
      win_scrub = 1'b1;
    end else if (sb_raise && sb_ok) begin
      win_sb = 1'b1;
    end else if (!block && (load0_here || load1_here)) begin
      win_load = 1'b1;
    end else if (sb_ok) begin
      win_sb = 1'b1;
    end else if (port_here) begin
      win_port = 1'b1;
    end else if (scrub_ok) begin
      win_scrub = 1'b1;
    end else if (init_want) begin
      win_init = 1'b1;
    end
  end

  assign gnt_load0 = win_load && load0_here;
  assign gnt_load1 = win_load && !load0_here;
  assign gnt_sb    = win_sb;
  assign gnt_port  = win_port;
  assign gnt_scrub = win_scrub;
  assign gnt_init  = win_init;

  // ===========================================================================
  // Scrubber wait
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) scrub_wait_reg <= {WAIT_W{1'b0}};
    else if (!scrub_req || win_scrub) scrub_wait_reg <= {WAIT_W{1'b0}};
    else if (scrub_wait_reg != RAISE_WAIT) scrub_wait_reg <= scrub_wait_reg + 1'b1;
  end

endmodule
