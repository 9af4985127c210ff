// =============================================================================
// rdn_asrc_div.v : converter sequential fraction divider
// =============================================================================

module rdn_asrc_div #(
    parameter integer WORD_W = 32,
    parameter integer QUOT_W = 25
) (
    input wire clk,
    input wire rst_n,

    // quotient of dividend x 2^(QUOT_W - 1) / divisor, for dividend below
    // twice the divisor
    input  wire              start,
    input  wire [WORD_W-1:0] dividend,
    input  wire [WORD_W-1:0] divisor,
    output reg               done,
    output reg  [QUOT_W-1:0] quotient
);

  localparam integer COUNT_W = $clog2(QUOT_W + 1);

  reg [  WORD_W:0] remainder_reg;
  reg [WORD_W-1:0] divisor_reg;
  reg [COUNT_W-1:0] count_reg;
  reg              busy_reg;

  // one quotient bit a cycle, restoring
  wire [WORD_W+1:0] trial = {1'b0, remainder_reg} - {2'b00, divisor_reg};
  wire              fits = !trial[WORD_W+1];
  /* verilator lint_off UNUSEDSIGNAL */
  // the kept remainder is below the divisor, so its top bit is zero
  wire [  WORD_W:0] kept = fits ? trial[WORD_W:0] : remainder_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      remainder_reg <= {(WORD_W + 1) {1'b0}};
      divisor_reg   <= {WORD_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
      busy_reg      <= 1'b0;
      done          <= 1'b0;
      quotient      <= {QUOT_W{1'b0}};
    end else begin
      done <= 1'b0;
      if (start) begin
        remainder_reg <= {1'b0, dividend};
        divisor_reg   <= divisor;
        count_reg     <= QUOT_W[COUNT_W-1:0];
        busy_reg      <= 1'b1;
        quotient      <= {QUOT_W{1'b0}};
      end else if (busy_reg) begin
        quotient      <= {quotient[QUOT_W-2:0], fits};
        remainder_reg <= {kept[WORD_W-1:0], 1'b0};
        count_reg     <= count_reg - 1'b1;
        if (count_reg == 1) begin
          busy_reg <= 1'b0;
          done     <= 1'b1;
        end
      end
    end
  end

endmodule
