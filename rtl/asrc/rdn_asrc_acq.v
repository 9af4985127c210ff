// =============================================================================
// rdn_asrc_acq.v : converter form choice and acquisition step
// =============================================================================

module rdn_asrc_acq #(
    parameter integer TIME_W = 32,
    parameter integer FRAC_W = 25
) (
    input wire clk,
    input wire rst_n,

    // choice over the two measured periods
    input  wire              start,
    input  wire [TIME_W-1:0] in_period,
    input  wire [TIME_W-1:0] out_period,
    output reg               done,
    output reg               form,
    output reg  [FRAC_W-1:0] step,

    // shared divider
    output reg               div_start,
    output wire [TIME_W-1:0] div_dividend,
    output wire [TIME_W-1:0] div_divisor,
    input  wire              div_done,
    input  wire [FRAC_W-1:0] quotient
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  // EDGE is 16 x 1125 cycles. The direct form below one needs
  // Tin x 2^24 <= (R0 - 2^23) x EDGE, taken as Tin <= ((R0 - 2^23) x 1125) >> 20.
  localparam [FRAC_W-1:0] HALF = 25'h080_0000;
  localparam integer EDGE_W = 34;
  localparam integer EDGE_SHIFT = 20;
  localparam [2:0] LAST_TERM = 3'd4;

  localparam [2:0] A_IDLE = 3'd0;
  localparam [2:0] A_DIVIDE = 3'd1;
  localparam [2:0] A_WAIT = 3'd2;
  localparam [2:0] A_EDGE = 3'd3;
  localparam [2:0] A_COMPARE = 3'd4;

  reg [2:0] state_reg;
  reg       second_reg;
  reg [EDGE_W-1:0] edge_reg;
  reg [2:0] term_reg;

  // ===========================================================================
  // Division: Tout / Tin for the direct form, else Tin / Tout
  // ===========================================================================
  wire longer_out = out_period > in_period;
  wire divide_direct = second_reg || !longer_out;

  assign div_dividend = divide_direct ? out_period : in_period;
  assign div_divisor  = divide_direct ? in_period : out_period;

  // ===========================================================================
  // Threshold of the direct form below one
  // ===========================================================================
  wire [FRAC_W-1:0] excess = step - HALF;
  wire [EDGE_W-1:0] excess_wide = {{(EDGE_W - FRAC_W) {1'b0}}, excess};
  reg  [EDGE_W-1:0] edge_term;
  wire [EDGE_W-1:0] edge_sum;
  wire [EDGE_W-1:0] edge_limit = edge_reg >> EDGE_SHIFT;
  wire edge_direct = (step > HALF) && ({{(EDGE_W - TIME_W) {1'b0}}, in_period} <= edge_limit);

  always @* begin
    case (term_reg)
      3'd0:    edge_term = excess_wide << 10;
      3'd1:    edge_term = excess_wide << 6;
      3'd2:    edge_term = excess_wide << 5;
      3'd3:    edge_term = excess_wide << 2;
      default: edge_term = excess_wide;
    endcase
  end

  rdn_asrc_add #(
      .WIDTH(EDGE_W)
  ) u_edge (
      .a       (edge_reg),
      .b       (edge_term),
      .carry_in(1'b0),
      .sum     (edge_sum)
  );

  // ===========================================================================
  // Sequence
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= A_IDLE;
      second_reg <= 1'b0;
      edge_reg   <= {EDGE_W{1'b0}};
      term_reg   <= 3'd0;
      div_start  <= 1'b0;
      done       <= 1'b0;
      form       <= 1'b0;
      step       <= {FRAC_W{1'b0}};
    end else begin
      div_start <= 1'b0;
      done      <= 1'b0;
      case (state_reg)
        A_IDLE: begin
          if (start) begin
            second_reg <= 1'b0;
            state_reg  <= A_DIVIDE;
          end
        end

        A_DIVIDE: begin
          div_start <= 1'b1;
          state_reg <= A_WAIT;
        end

        A_WAIT: begin
          if (div_done) begin
            step     <= quotient;
            form     <= !divide_direct;
            edge_reg <= {EDGE_W{1'b0}};
            term_reg <= 3'd0;
            if (divide_direct) begin
              done      <= 1'b1;
              state_reg <= A_IDLE;
            end else begin
              state_reg <= A_EDGE;
            end
          end
        end

        // (R0 - 2^23) x 1125 as five shifted terms
        A_EDGE: begin
          edge_reg <= edge_sum;
          term_reg <= term_reg + 3'd1;
          if (term_reg == LAST_TERM) begin
            state_reg <= A_COMPARE;
          end
        end

        A_COMPARE: begin
          if (edge_direct) begin
            second_reg <= 1'b1;
            state_reg  <= A_DIVIDE;
          end else begin
            done      <= 1'b1;
            state_reg <= A_IDLE;
          end
        end

        default: begin
          state_reg <= A_IDLE;
        end
      endcase
    end
  end

endmodule
