// =============================================================================
// rdn_l2_front.v : L2 request sources and stage A arbiter
// =============================================================================

`include "rdn_defs.vh"

module rdn_l2_front #(
    parameter LINE_W = 26,
    parameter MSHRS  = 4,
    parameter ID_W   = 2
) (
    input clk,
    input rst_n,
    input run,
    input a_open,

    // L1 requests
    input               l1_req_valid,
    output              l1_req_ready,
    input  [LINE_W-1:0] l1_req_addr,
    input  [       1:0] l1_req_kind,
    input               l1_last_beat,
    output              l1_take,
    output              l1_demand,
    output              l1_lock,

    // other sources
    input [       MSHRS-1:0] mshr_done,
    input [MSHRS*LINE_W-1:0] mshr_line,
    input                    ctl_valid,
    input [      LINE_W-1:0] ctl_line,
    input                    prefetch_en,
    input                    prefetch_valid,
    input [      LINE_W-1:0] prefetch_line,
    input                    poison_mark,
    input [      LINE_W-1:0] poison_line,

    // verdict of stage C
    input verdict_valid,
    input verdict_l1,
    input verdict_fix,
    input verdict_retry,
    input mshr_freed,

    // grant
    output reg              cpl_found,
    output reg [  ID_W-1:0] cpl_pick,
    output                  grant_cpl,
    output                  grant_l1,
    output                  grant_fix,
    output                  grant_ctl,
    output                  grant_pf,
    output                  grant,
    output     [LINE_W-1:0] grant_line
);

  // ===========================================================================
  // Source registers
  // ===========================================================================
  reg              l1_busy_reg;
  reg              l1_hold_reg;
  reg              l1_inflight_reg;
  reg              l1_sleep_reg;
  reg [LINE_W-1:0] l1_line_reg;
  reg              l1_demand_reg;
  reg              l1_lock_reg;

  reg              fix_valid_reg;
  reg              fix_inflight_reg;
  reg              fix_sleep_reg;
  reg [LINE_W-1:0] fix_line_reg;

  reg              pf_valid_reg;
  reg [LINE_W-1:0] pf_line_reg;

  assign l1_take      = l1_req_valid && l1_req_ready;
  assign l1_req_ready = run && !l1_busy_reg;
  assign l1_demand    = l1_demand_reg;
  assign l1_lock      = l1_lock_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1_busy_reg      <= 1'b0;
      l1_hold_reg      <= 1'b0;
      l1_inflight_reg  <= 1'b0;
      l1_sleep_reg     <= 1'b0;
      fix_valid_reg    <= 1'b0;
      fix_inflight_reg <= 1'b0;
      fix_sleep_reg    <= 1'b0;
      pf_valid_reg     <= 1'b0;
    end else begin
      // the L1 request is held until its decision and busy until its last beat
      if (l1_take) begin
        l1_busy_reg <= 1'b1;
        l1_hold_reg <= 1'b1;
      end else if (l1_last_beat) begin
        l1_busy_reg <= 1'b0;
      end
      if (grant_l1) l1_inflight_reg <= 1'b1;
      if (verdict_valid && verdict_l1) begin
        l1_inflight_reg <= 1'b0;
        if (verdict_retry) l1_sleep_reg <= 1'b1;
        else l1_hold_reg <= 1'b0;
      end else if (mshr_freed) begin
        l1_sleep_reg <= 1'b0;
      end

      // refetch of a poisoned line
      if (poison_mark && !fix_valid_reg) fix_valid_reg <= 1'b1;
      if (grant_fix) fix_inflight_reg <= 1'b1;
      if (verdict_valid && verdict_fix) begin
        fix_inflight_reg <= 1'b0;
        if (verdict_retry) fix_sleep_reg <= 1'b1;
        else fix_valid_reg <= 1'b0;
      end else if (mshr_freed) begin
        fix_sleep_reg <= 1'b0;
      end

      // next-line prefetch, newest trigger wins
      if (prefetch_valid && prefetch_en) pf_valid_reg <= 1'b1;
      else if (grant_pf) pf_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (l1_take) begin
      l1_line_reg   <= l1_req_addr;
      l1_demand_reg <= (l1_req_kind == `RDN_L1_REQ_DEMAND);
      l1_lock_reg   <= (l1_req_kind == `RDN_L1_REQ_LOCK);
    end
    if (poison_mark && !fix_valid_reg) fix_line_reg <= poison_line;
    if (prefetch_valid) pf_line_reg <= prefetch_line;
  end

  // ===========================================================================
  // Arbiter
  // ===========================================================================
  // Completions first, then L1, the poisoned-line refetch, the control window
  // and the lock walker, and the prefetcher last.
  integer scan;

  always @(*) begin
    cpl_found = 1'b0;
    cpl_pick  = {ID_W{1'b0}};
    for (scan = MSHRS - 1; scan >= 0; scan = scan - 1) begin
      if (mshr_done[scan]) begin
        cpl_found = 1'b1;
        cpl_pick  = scan[ID_W-1:0];
      end
    end
  end

  wire want_l1;
  wire want_fix;
  wire want_pf;

  assign want_l1 = l1_hold_reg && !l1_inflight_reg && !l1_sleep_reg;
  assign want_fix = fix_valid_reg && !fix_inflight_reg && !fix_sleep_reg;
  assign want_pf = pf_valid_reg && prefetch_en;

  assign grant_cpl = a_open && cpl_found;
  assign grant_l1 = a_open && !cpl_found && want_l1;
  assign grant_fix = a_open && !cpl_found && !want_l1 && want_fix;
  assign grant_ctl = a_open && !cpl_found && !want_l1 && !want_fix && ctl_valid;
  assign grant_pf = a_open && !cpl_found && !want_l1 && !want_fix && !ctl_valid && want_pf;
  assign grant = grant_cpl || grant_l1 || grant_fix || grant_ctl || grant_pf;

  assign grant_line = grant_cpl ? mshr_line[cpl_pick*LINE_W+:LINE_W] :
                      grant_l1  ? l1_line_reg :
                      grant_fix ? fix_line_reg :
                      grant_ctl ? ctl_line : pf_line_reg;

endmodule
