// =============================================================================
// rdn_l2_events.v : L2 error events and bus error logging
// =============================================================================

module rdn_l2_events #(
    parameter LINE_W = 26,
    parameter SET_W  = 9,
    parameter WAYS   = 4,
    parameter WAY_W  = 2
) (
    input clk,
    input rst_n,

    // completion in C
    input              fire_cpl,
    input [LINE_W-1:0] cpl_line,
    input              cpl_bus_error,
    input              cpl_prefetch,
    input              cpl_l1_wait,
    input              cpl_walk_wait,
    input              cpl_lock_wait,
    input              cpl_pin_wait,
    input              l1_lock,

    // L1 requests and reports
    input              l1_take,
    input [LINE_W-1:0] l1_req_addr,
    input              l1_fault_valid,
    input [LINE_W-1:0] l1_fault_line,

    // decision in C
    input              c_go,
    input [LINE_W-1:0] c_line,
    input              tag_error,
    input [  WAYS-1:0] tag_bad,
    input [ WAY_W-1:0] tag_event_way,
    input [WAYS*8-1:0] tag_synd,
    input              state_single,
    input              state_double,
    input [       7:0] state_synd,
    input              lock_lost,
    input              verdict_refused,

    // invalidate walk
    input             walk_visit,
    input [SET_W-1:0] walk_set,
    input             walk_single,
    input             walk_double,
    input [      7:0] walk_synd,

    // read in E
    input              e_first,
    input              e_read,
    input              e_single,
    input              e_double,
    input [       7:0] e_synd,
    input [LINE_W-1:0] e_line,

    output        err_data_valid,
    output        err_data_uncorr,
    output [ 7:0] err_data_synd,
    output [31:0] err_data_addr,
    output        err_tag_valid,
    output        err_tag_uncorr,
    output [ 7:0] err_tag_synd,
    output [31:0] err_tag_addr,
    output        err_bus_valid,
    output        err_bus_uncorr,
    output [ 7:0] err_bus_synd,
    output [31:0] err_bus_addr,
    output        err_lock_valid,
    output        err_lock_uncorr,
    output [ 7:0] err_lock_synd,
    output [31:0] err_lock_addr
);

  localparam TAG_W = LINE_W - SET_W;

  localparam [7:0] LOCK_SYND_LOST = 8'h01;
  localparam [7:0] LOCK_SYND_REFUSED = 8'h02;

  // ===========================================================================
  // Error events
  // ===========================================================================
  reg               ev_data_valid_reg;
  reg               ev_data_uncorr_reg;
  reg  [       7:0] ev_data_synd_reg;
  reg  [      31:0] ev_data_addr_reg;
  reg               ev_tag_valid_reg;
  reg               ev_tag_uncorr_reg;
  reg  [       7:0] ev_tag_synd_reg;
  reg  [      31:0] ev_tag_addr_reg;
  reg               ev_bus_valid_reg;
  reg  [      31:0] ev_bus_addr_reg;
  reg               ev_lock_valid_reg;
  reg               ev_lock_uncorr_reg;
  reg  [       7:0] ev_lock_synd_reg;
  reg  [      31:0] ev_lock_addr_reg;

  // ---------------------------------------------------------------------------
  // Bus error events
  // ---------------------------------------------------------------------------
  // A demand or refetch fill for L1 alone may belong to a path that is never
  // executed, so its bus error is logged only when L1 reports that a bundle
  // took the faulted packet. A fill with any other requester is logged at
  // completion. When L1 shares such a logged fill, its line is remembered so
  // that the later report of the same error is dropped.
  wire              cpl_failed;
  wire              cpl_log;
  wire              cpl_l1_only;
  wire              cpl_shared;
  wire              report_seen;
  wire              report_log;
  wire              report_now;

  reg               report_pend_reg;
  reg  [LINE_W-1:0] report_line_reg;
  reg               shared_valid_reg;
  reg  [LINE_W-1:0] shared_line_reg;

  assign cpl_failed = fire_cpl && cpl_bus_error && !cpl_prefetch;
  assign cpl_l1_only = cpl_l1_wait && !l1_lock && !cpl_walk_wait && !cpl_lock_wait && !cpl_pin_wait;
  assign cpl_log = cpl_failed && !cpl_l1_only;
  assign cpl_shared = cpl_log && cpl_l1_wait && !l1_lock;
  assign report_seen = shared_valid_reg && (shared_line_reg == l1_fault_line);
  assign report_log = l1_fault_valid && !report_seen;
  assign report_now = !cpl_log && (report_pend_reg || report_log);

  always @(posedge clk) begin
    if (!rst_n) begin
      report_pend_reg  <= 1'b0;
      shared_valid_reg <= 1'b0;
    end else begin
      // a report that meets a completion event waits one cycle
      if (report_log) report_pend_reg <= cpl_log;
      else if (report_now) report_pend_reg <= 1'b0;

      // a new request for the shared line reads it again
      if (cpl_shared) shared_valid_reg <= 1'b1;
      else if (l1_fault_valid && report_seen) shared_valid_reg <= 1'b0;
      else if (l1_take && (l1_req_addr == shared_line_reg)) shared_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (report_log) report_line_reg <= l1_fault_line;
    if (cpl_shared) shared_line_reg <= cpl_line;
  end

  // ---------------------------------------------------------------------------
  // Event registers
  // ---------------------------------------------------------------------------
  // A line state error is reported as a tag error of the set, and a
  // double-bit one as a lost lock too, because the lock bits are unknown.
  wire state_bad;
  wire state_error;
  wire set_lock_lost;

  assign state_bad     = state_single || state_double;
  assign state_error   = tag_error || state_bad;
  assign set_lock_lost = lock_lost || state_double;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_data_valid_reg <= 1'b0;
      ev_tag_valid_reg  <= 1'b0;
      ev_bus_valid_reg  <= 1'b0;
      ev_lock_valid_reg <= 1'b0;
    end else begin
      ev_data_valid_reg <= e_first && e_read && (e_single || e_double);
      ev_tag_valid_reg  <= (c_go && state_error) || walk_single || walk_double;
      ev_bus_valid_reg  <= cpl_log || report_now;
      ev_lock_valid_reg <= (c_go && (set_lock_lost || verdict_refused)) || walk_double;
    end
  end

  always @(posedge clk) begin
    ev_data_uncorr_reg <= e_double;
    ev_data_synd_reg   <= e_synd;
    ev_data_addr_reg   <= {e_line, 6'd0};
    if (walk_visit) begin
      ev_tag_uncorr_reg <= walk_double;
      ev_tag_synd_reg   <= walk_synd;
      ev_tag_addr_reg   <= {{TAG_W{1'b0}}, walk_set, 6'd0};
    end else begin
      ev_tag_uncorr_reg <= (tag_bad != {WAYS{1'b0}}) || state_double;
      ev_tag_synd_reg   <= state_bad ? state_synd : tag_synd[tag_event_way*8+:8];
      ev_tag_addr_reg   <= {c_line, 6'd0};
    end
    if (cpl_log) ev_bus_addr_reg <= {cpl_line, 6'd0};
    else if (report_pend_reg) ev_bus_addr_reg <= {report_line_reg, 6'd0};
    else ev_bus_addr_reg <= {l1_fault_line, 6'd0};
    ev_lock_uncorr_reg <= set_lock_lost || walk_visit;
    ev_lock_synd_reg   <= (set_lock_lost || walk_visit) ? LOCK_SYND_LOST : LOCK_SYND_REFUSED;
    ev_lock_addr_reg   <= walk_visit ? {{TAG_W{1'b0}}, walk_set, 6'd0} : {c_line, 6'd0};
  end

  assign err_data_valid  = ev_data_valid_reg;
  assign err_data_uncorr = ev_data_uncorr_reg;
  assign err_data_synd   = ev_data_synd_reg;
  assign err_data_addr   = ev_data_addr_reg;
  assign err_tag_valid   = ev_tag_valid_reg;
  assign err_tag_uncorr  = ev_tag_uncorr_reg;
  assign err_tag_synd    = ev_tag_synd_reg;
  assign err_tag_addr    = ev_tag_addr_reg;
  assign err_bus_valid   = ev_bus_valid_reg;
  assign err_bus_uncorr  = 1'b1;
  assign err_bus_synd    = 8'd0;
  assign err_bus_addr    = ev_bus_addr_reg;
  assign err_lock_valid  = ev_lock_valid_reg;
  assign err_lock_uncorr = ev_lock_uncorr_reg;
  assign err_lock_synd   = ev_lock_synd_reg;
  assign err_lock_addr   = ev_lock_addr_reg;

endmodule
