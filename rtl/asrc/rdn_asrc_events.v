// =============================================================================
// rdn_asrc_events.v : converter rate generators and event queues
// =============================================================================
`include "rdn_asrc_regs.vh"

module rdn_asrc_events #(
    parameter integer CHANNELS = 16
) (
    input wire clk,
    input wire rst_n,

    // port frame events
    input wire [  3:0] frame_event,
    input wire [127:0] frame_time,

    // rate generators
    input wire [  3:0] gen_en,
    input wire [127:0] gen_period,

    // channel sources and activity
    input wire [CHANNELS-1:0]   ch_active,
    input wire [CHANNELS*3-1:0] ch_in_src,
    input wire [CHANNELS*3-1:0] ch_out_src,

    // input samples free to be given, and the input events queued
    input  wire [CHANNELS-1:0] in_available,
    output wire [CHANNELS-1:0] in_queued,

    // queue heads toward the event processor
    output wire [   CHANNELS-1:0] head_valid,
    output wire [   CHANNELS-1:0] head_output,
    output wire [   CHANNELS-1:0] head_given,
    output wire [   CHANNELS-1:0] head_marked,
    output wire [CHANNELS*32-1:0] head_time,
    input  wire [   CHANNELS-1:0] pop,

    // event dropped on a full queue
    output reg [CHANNELS-1:0] evt_ovf
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer PORTS = 4;
  localparam integer GENS = `RDN_ASRC_GENS;
  localparam integer SOURCES = PORTS + GENS;
  localparam integer TIME_W = 32;
  localparam integer FRAC_W = 8;
  localparam integer NEXT_W = TIME_W + FRAC_W;
  localparam integer ENTRY_W = TIME_W + 3;
  localparam integer OUTPUT_BIT = TIME_W;
  localparam integer GIVEN_BIT = TIME_W + 1;
  localparam integer MARK_BIT = TIME_W + 2;

  // ===========================================================================
  // Cycle count
  // ===========================================================================
  reg [TIME_W-1:0] count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {TIME_W{1'b0}};
    end else begin
      count_reg <= count_reg + 1'b1;
    end
  end

  // ===========================================================================
  // Rate generators
  // ===========================================================================
  reg [  GENS-1:0] gen_run_reg;
  reg [NEXT_W-1:0] gen_next_reg[0:GENS-1];
  wire [GENS-1:0] gen_fire;

  genvar gen;
  generate
    for (gen = 0; gen < GENS; gen = gen + 1) begin : g_gen
      wire [NEXT_W-1:0] period = {{FRAC_W{1'b0}}, gen_period[gen*TIME_W+:TIME_W]};
      assign gen_fire[gen] = gen_run_reg[gen] &&
          (gen_next_reg[gen][NEXT_W-1:FRAC_W] == count_reg);

      wire starting = gen_en[gen] && !gen_run_reg[gen];
      wire [NEXT_W-1:0] next_base = starting ? {count_reg, {FRAC_W{1'b0}}} : gen_next_reg[gen];
      wire [NEXT_W-1:0] next_time;

      rdn_asrc_add #(
          .WIDTH(NEXT_W)
      ) u_add (
          .a       (next_base),
          .b       (period),
          .carry_in(1'b0),
          .sum     (next_time)
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          gen_run_reg[gen]  <= 1'b0;
          gen_next_reg[gen] <= {NEXT_W{1'b0}};
        end else begin
          gen_run_reg[gen] <= gen_en[gen];
          if (starting || gen_fire[gen]) begin
            gen_next_reg[gen] <= next_time;
          end
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Source stage
  // ===========================================================================
  reg [ SOURCES-1:0] src_valid_reg;
  reg [TIME_W-1:0] src_time_reg[0:SOURCES-1];

  integer source;
  always @(posedge clk) begin
    if (!rst_n) begin
      src_valid_reg <= {SOURCES{1'b0}};
      for (source = 0; source < SOURCES; source = source + 1) begin
        src_time_reg[source] <= {TIME_W{1'b0}};
      end
    end else begin
      src_valid_reg <= {gen_fire, frame_event};
      for (source = 0; source < PORTS; source = source + 1) begin
        src_time_reg[source] <= frame_time[source*TIME_W+:TIME_W];
      end
      for (source = 0; source < GENS; source = source + 1) begin
        src_time_reg[PORTS+source] <= count_reg;
      end
    end
  end

  // ===========================================================================
  // Queues, two events each
  // ===========================================================================
  // An input event is given its sample as it is queued, and the first event
  // queued after a drop carries a mark.
  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_queue
      wire [2:0] in_src = ch_in_src[channel*3+:3];
      wire [2:0] out_src = ch_out_src[channel*3+:3];
      wire in_hit = ch_active[channel] && src_valid_reg[in_src];
      wire out_hit = ch_active[channel] && src_valid_reg[out_src];
      reg [ENTRY_W-1:0] head_reg;
      reg [ENTRY_W-1:0] tail_reg;
      reg [        1:0] count_q;
      reg               dropped_reg;

      // entries left after the pop, and the pushes that fit
      wire [1:0] kept = count_q - {1'b0, pop[channel] && (count_q != 2'd0)};
      wire [ENTRY_W-1:0] kept_head = (pop[channel] && (count_q != 2'd0)) ? tail_reg : head_reg;
      wire in_fits = in_hit && (kept != 2'd2);
      wire [1:0] after_in = kept + {1'b0, in_fits};
      wire out_fits = out_hit && (after_in != 2'd2);
      wire drop = (in_hit && !in_fits) || (out_hit && !out_fits);
      wire [ENTRY_W-1:0] in_entry = {dropped_reg, in_available[channel], 1'b0, src_time_reg[in_src]};
      wire [ENTRY_W-1:0] out_entry = {dropped_reg && !in_fits, 2'b01, src_time_reg[out_src]};
      wire [ENTRY_W-1:0] first_push = in_fits ? in_entry : out_entry;

      always @(posedge clk) begin
        if (!rst_n) begin
          head_reg         <= {ENTRY_W{1'b0}};
          tail_reg         <= {ENTRY_W{1'b0}};
          count_q          <= 2'd0;
          dropped_reg      <= 1'b0;
          evt_ovf[channel] <= 1'b0;
        end else if (!ch_active[channel]) begin
          count_q          <= 2'd0;
          dropped_reg      <= 1'b0;
          evt_ovf[channel] <= 1'b0;
        end else begin
          count_q          <= after_in + {1'b0, out_fits};
          dropped_reg      <= drop || (dropped_reg && !in_fits && !out_fits);
          evt_ovf[channel] <= drop;
          case (kept)
            2'd0: begin
              head_reg <= first_push;
              tail_reg <= out_entry;
            end
            2'd1: begin
              head_reg <= kept_head;
              tail_reg <= first_push;
            end
            default: begin
              head_reg <= kept_head;
              tail_reg <= tail_reg;
            end
          endcase
        end
      end

      assign in_queued[channel] = in_fits;
      assign head_valid[channel] = count_q != 2'd0;
      assign head_output[channel] = head_reg[OUTPUT_BIT];
      assign head_given[channel] = head_reg[GIVEN_BIT];
      assign head_marked[channel] = head_reg[MARK_BIT];
      assign head_time[channel*TIME_W+:TIME_W] = head_reg[TIME_W-1:0];
    end
  endgenerate

endmodule
