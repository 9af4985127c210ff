// =============================================================================
// rdn_dmem_init.v : zero-fill walker of the data memory
// =============================================================================

`include "rdn_defs.vh"

module rdn_dmem_init #(
    parameter BANKS = `RDN_DMEM_BANKS,
    parameter ROW_W = `RDN_DMEM_ROW_W
) (
    input              clk,
    input              rst_n,
    input              start,
    // banks written this cycle
    input  [BANKS-1:0] gnt,
    output             busy,
    output             done,
    output             hold,
    output [ROW_W-1:0] row,
    output [BANKS-1:0] want,
    output             raise
);

  localparam WAIT_W = 3;
  localparam [WAIT_W-1:0] RAISE_WAIT = 3'd7;
  localparam [ROW_W-1:0] LAST_ROW = {ROW_W{1'b1}};

  reg               busy_reg;
  reg               done_reg;
  reg               hold_reg;
  reg  [ ROW_W-1:0] row_reg;
  reg  [ BANKS-1:0] written_reg;
  reg  [WAIT_W-1:0] wait_reg;
  wire [ BANKS-1:0] written_next;
  wire              row_end;

  assign written_next = written_reg | gnt;
  assign row_end      = busy_reg && (&written_next);

  // ===========================================================================
  // Walk
  // ===========================================================================
  // The row moves on only when every bank has written it, so all rows below
  // row_reg hold zero in every bank. The wait count restarts with each row
  // and raises the walk once a row has taken seven cycles. Reset starts a
  // walk that holds every other requester off the banks until it ends.
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg    <= 1'b1;
      done_reg    <= 1'b0;
      hold_reg    <= 1'b1;
      row_reg     <= {ROW_W{1'b0}};
      written_reg <= {BANKS{1'b0}};
      wait_reg    <= {WAIT_W{1'b0}};
    end else if (!busy_reg) begin
      if (start) begin
        busy_reg    <= 1'b1;
        done_reg    <= 1'b0;
        row_reg     <= {ROW_W{1'b0}};
        written_reg <= {BANKS{1'b0}};
        wait_reg    <= {WAIT_W{1'b0}};
      end
    end else if (row_end) begin
      row_reg     <= row_reg + 1'b1;
      written_reg <= {BANKS{1'b0}};
      wait_reg    <= {WAIT_W{1'b0}};
      if (row_reg == LAST_ROW) begin
        busy_reg <= 1'b0;
        done_reg <= 1'b1;
        hold_reg <= 1'b0;
      end
    end else begin
      written_reg <= written_next;
      if (wait_reg != RAISE_WAIT) wait_reg <= wait_reg + 1'b1;
    end
  end

  assign busy  = busy_reg;
  assign done  = done_reg;
  assign hold  = hold_reg;
  assign row   = row_reg;
  assign want  = busy_reg ? ~written_reg : {BANKS{1'b0}};
  assign raise = busy_reg && (wait_reg == RAISE_WAIT);

endmodule
