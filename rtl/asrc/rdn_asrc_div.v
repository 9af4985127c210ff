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

  // ===========================================================================
  // Constants
  // ===========================================================================
  // Three restoring steps a cycle. The last cycle may produce up to two
  // quotient bits beyond the last one needed, and dropping them gives the
  // same floor.
  localparam integer STEPS = 3;
  localparam integer ROUNDS = (QUOT_W + STEPS - 1) / STEPS;
  localparam integer EXTRA = ROUNDS * STEPS - QUOT_W;
  localparam integer ALL_W = ROUNDS * STEPS;
  localparam integer COUNT_W = $clog2(ROUNDS + 1);
  localparam integer REM_W = WORD_W + 1;
  localparam integer TRIAL_W = WORD_W + 2;
  localparam integer HELD_W = ALL_W - STEPS;

  reg [ REM_W-1:0] remainder_reg;
  reg [WORD_W-1:0] divisor_reg;
  reg [COUNT_W-1:0] count_reg;
  reg              busy_reg;
  reg [HELD_W-1:0] bits_reg;

  // ===========================================================================
  // Steps of one cycle
  // ===========================================================================
  wire [REM_W-1:0] step_in  [0:STEPS];
  wire [STEPS-1:0] step_bit;

  assign step_in[0] = remainder_reg;

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      wire [TRIAL_W-1:0] trial;

      rdn_asrc_add #(
          .WIDTH(TRIAL_W)
      ) u_sub (
          .a       ({1'b0, step_in[step]}),
          .b       (~{2'b00, divisor_reg}),
          .carry_in(1'b1),
          .sum     (trial)
      );

      assign step_bit[STEPS-1-step] = !trial[TRIAL_W-1];

      /* verilator lint_off UNUSEDSIGNAL */
      // the kept remainder is below the divisor, so its top bit is zero
      wire [REM_W-1:0] kept = trial[TRIAL_W-1] ? step_in[step] : trial[REM_W-1:0];
      /* verilator lint_on UNUSEDSIGNAL */
      assign step_in[step+1] = {kept[REM_W-2:0], 1'b0};
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  // the lowest EXTRA bits are dropped
  wire [ALL_W-1:0] quotient_all = {bits_reg, step_bit};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      remainder_reg <= {REM_W{1'b0}};
      divisor_reg   <= {WORD_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
      busy_reg      <= 1'b0;
      bits_reg      <= {HELD_W{1'b0}};
      done          <= 1'b0;
      quotient      <= {QUOT_W{1'b0}};
    end else begin
      done <= 1'b0;
      if (start) begin
        remainder_reg <= {1'b0, dividend};
        divisor_reg   <= divisor;
        count_reg     <= ROUNDS[COUNT_W-1:0];
        busy_reg      <= 1'b1;
        bits_reg      <= {HELD_W{1'b0}};
      end else if (busy_reg) begin
        bits_reg      <= {bits_reg[HELD_W-STEPS-1:0], step_bit};
        remainder_reg <= step_in[STEPS];
        count_reg     <= count_reg - 1'b1;
        if (count_reg == 1) begin
          busy_reg <= 1'b0;
          done     <= 1'b1;
          quotient <= quotient_all[ALL_W-1:EXTRA];
        end
      end
    end
  end

endmodule
