// =============================================================================
// rdn_asrc_fifo.v : converter sample FIFOs and group endpoints
// =============================================================================
`include "rdn_asrc_regs.vh"

module rdn_asrc_fifo #(
    parameter integer CHANNELS = 16,
    parameter integer GROUPS   = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [CHANNELS-1:0] ch_active,

    // group input endpoints (DMA sinks)
    input  wire [     GROUPS-1:0] s_in_valid,
    output wire [     GROUPS-1:0] s_in_ready,
    output wire [     GROUPS-1:0] s_in_closed,
    input  wire [  GROUPS*32-1:0] s_in_data,
    input  wire [     GROUPS-1:0] s_in_par,
    input  wire [     GROUPS-1:0] s_in_last,

    // group output endpoints (DMA sources)
    output wire [     GROUPS-1:0] m_out_valid,
    input  wire [     GROUPS-1:0] m_out_ready,
    output wire [  GROUPS*32-1:0] m_out_data,
    output wire [     GROUPS-1:0] m_out_par,
    output wire [     GROUPS-1:0] m_out_last,

    // samples not yet given to an input event, and the events given one
    output wire [CHANNELS-1:0] in_available,
    input  wire [CHANNELS-1:0] in_queued,

    // input FIFO head of one channel, toward the event processor
    input  wire [ 3:0] in_channel,
    input  wire        in_pop,
    output wire [38:0] in_head,
    output wire [ 1:0] in_entry,

    // output pushes from the processor and the two lanes
    input wire        proc_push,
    input wire [ 3:0] proc_push_channel,
    input wire [23:0] proc_push_data,
    input wire        lane0_push,
    input wire [ 3:0] lane0_push_channel,
    input wire [23:0] lane0_push_data,
    input wire        lane1_push,
    input wire [ 3:0] lane1_push_channel,
    input wire [23:0] lane1_push_data,

    // per-channel push results
    output reg [CHANNELS-1:0] out_ovf,
    output reg [CHANNELS-1:0] out_pushed,

    // output FIFO errors, correctable or not
    output wire        err_valid,
    output wire        err_corr,
    output wire [ 6:0] err_synd,
    output wire [11:0] err_addr,
    input  wire        err_ready
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer DEPTH = `RDN_ASRC_FIFO;
  localparam integer CHECK_W = 7;
  localparam integer WORD_W = 32;
  localparam integer SAMPLE_W = 24;
  localparam integer IN_W = WORD_W + CHECK_W;
  localparam integer OUT_W = SAMPLE_W + CHECK_W;
  localparam [CHECK_W-1:0] BAD_MASK = `RDN_ASRC_BAD_MASK;
  localparam integer PER_GROUP = CHANNELS / GROUPS;

  // ===========================================================================
  // Input FIFOs
  // ===========================================================================
  wire [CHANNELS*IN_W-1:0] in_heads;
  reg  [     1:0] in_rd_reg   [0:CHANNELS-1];
  reg  [     1:0] in_wr_reg   [0:CHANNELS-1];
  reg  [     2:0] in_count_reg[0:CHANNELS-1];
  reg  [     1:0] in_given_reg[0:CHANNELS-1];
  wire [CHANNELS-1:0] in_full;
  wire [CHANNELS-1:0] in_push;
  wire [IN_W-1:0] in_push_entry[0:GROUPS-1];

  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_in
      wire popped = in_pop && (in_channel == channel) && (in_count_reg[channel] != 3'd0);
      wire given = in_queued[channel] && in_available[channel];
      assign in_full[channel] = in_count_reg[channel] == DEPTH[2:0];
      assign in_available[channel] = in_count_reg[channel] > {1'b0, in_given_reg[channel]};

      always @(posedge clk) begin
        if (!rst_n || !ch_active[channel]) begin
          in_rd_reg[channel]    <= 2'd0;
          in_wr_reg[channel]    <= 2'd0;
          in_count_reg[channel] <= 3'd0;
          in_given_reg[channel] <= 2'd0;
        end else begin
          in_given_reg[channel] <= in_given_reg[channel] + {1'b0, given} - {1'b0, popped};
          if (in_push[channel]) begin
            in_wr_reg[channel] <= in_wr_reg[channel] + 2'd1;
          end
          if (popped) begin
            in_rd_reg[channel] <= in_rd_reg[channel] + 2'd1;
          end
          in_count_reg[channel] <= in_count_reg[channel] + {2'd0, in_push[channel]} -
              {2'd0, popped};
        end
      end

      reg [IN_W-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (in_push[channel]) begin
          mem[in_wr_reg[channel]] <= in_push_entry[channel/PER_GROUP];
        end
      end

      assign in_heads[channel*IN_W+:IN_W] = mem[in_rd_reg[channel]];
    end
  endgenerate

  assign in_head  = in_heads[in_channel*IN_W+:IN_W];
  assign in_entry = in_rd_reg[in_channel];

  // ===========================================================================
  // Output FIFOs
  // ===========================================================================
  // check bits of the three pushers
  wire [CHECK_W-1:0] proc_check;
  wire [CHECK_W-1:0] lane0_check;
  wire [CHECK_W-1:0] lane1_check;

  rdn_secded7_enc #(
      .DATA_W(SAMPLE_W)
  ) u_proc_enc (
      .data (proc_push_data),
      .check(proc_check)
  );

  rdn_secded7_enc #(
      .DATA_W(SAMPLE_W)
  ) u_lane0_enc (
      .data (lane0_push_data),
      .check(lane0_check)
  );

  rdn_secded7_enc #(
      .DATA_W(SAMPLE_W)
  ) u_lane1_enc (
      .data (lane1_push_data),
      .check(lane1_check)
  );

  wire [CHANNELS*OUT_W-1:0] out_heads;
  reg  [      1:0] out_rd_reg   [0:CHANNELS-1];
  reg  [      1:0] out_wr_reg   [0:CHANNELS-1];
  reg  [      2:0] out_count_reg[0:CHANNELS-1];
  wire [CHANNELS-1:0] out_pop;

  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_out
      wire from_lane0 = lane0_push && (lane0_push_channel == channel);
      wire from_lane1 = lane1_push && (lane1_push_channel == channel);
      wire from_proc = proc_push && (proc_push_channel == channel);
      wire [OUT_W-1:0] entry = from_lane0 ? {lane0_check, lane0_push_data} :
          from_lane1 ? {lane1_check, lane1_push_data} : {proc_check, proc_push_data};
      wire offered = ch_active[channel] && (from_lane0 || from_lane1 || from_proc);
      wire full = out_count_reg[channel] == DEPTH[2:0];
      wire pushed = offered && !full;

      always @(posedge clk) begin
        if (!rst_n || !ch_active[channel]) begin
          out_rd_reg[channel]    <= 2'd0;
          out_wr_reg[channel]    <= 2'd0;
          out_count_reg[channel] <= 3'd0;
          out_ovf[channel]       <= 1'b0;
          out_pushed[channel]    <= 1'b0;
        end else begin
          if (pushed) begin
            out_wr_reg[channel] <= out_wr_reg[channel] + 2'd1;
          end
          if (out_pop[channel]) begin
            out_rd_reg[channel] <= out_rd_reg[channel] + 2'd1;
          end
          out_count_reg[channel] <= out_count_reg[channel] + {2'd0, pushed} -
              {2'd0, out_pop[channel]};
          out_ovf[channel]    <= offered && full;
          out_pushed[channel] <= pushed;
        end
      end

      reg [OUT_W-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (pushed) begin
          mem[out_wr_reg[channel]] <= entry;
        end
      end

      assign out_heads[channel*OUT_W+:OUT_W] = mem[out_rd_reg[channel]];
    end
  endgenerate

  // ===========================================================================
  // Group endpoints
  // ===========================================================================
  reg [ 3:0] err_mask_reg [0:GROUPS-1];
  reg [ 3:0] err_corr_reg [0:GROUPS-1];
  reg [ 7:0] err_entry_reg[0:GROUPS-1];
  reg [27:0] err_synd_reg [0:GROUPS-1];
  wire [GROUPS*4-1:0] err_clear;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam integer FIRST = group * PER_GROUP;
      wire [PER_GROUP-1:0] active = ch_active[FIRST+:PER_GROUP];

      // ---------------------------------------------------------------------
      // Input frames
      // ---------------------------------------------------------------------
      reg [1:0] in_pos_reg;
      reg in_ready_reg;
      reg in_closed_reg;
      wire [PER_GROUP-1:0] in_room;
      wire in_open = |active;
      wire in_start = in_open && (&(~active | in_room));
      wire in_take = in_ready_reg && s_in_valid[group];
      wire in_end = s_in_last[group] || (in_pos_reg == 2'd3);

      // a word that arrives with bad parity is stored marked
      wire [WORD_W-1:0] in_word = s_in_data[group*WORD_W+:WORD_W];
      wire [CHECK_W-1:0] in_check;
      wire in_marked = s_in_par[group] ^ (^in_word);

      rdn_secded7_enc #(
          .DATA_W(WORD_W)
      ) u_in_enc (
          .data (in_word),
          .check(in_check)
      );

      assign in_push_entry[group] = {in_check ^ (in_marked ? BAD_MASK : {CHECK_W{1'b0}}), in_word};
      assign s_in_ready[group]  = in_ready_reg;
      assign s_in_closed[group] = in_closed_reg;

      genvar slot;
      for (slot = 0; slot < PER_GROUP; slot = slot + 1) begin : g_slot
        assign in_room[slot] = !in_full[FIRST+slot];
        assign in_push[FIRST+slot] = in_take && (in_pos_reg == slot) && active[slot] &&
            !in_full[FIRST+slot];
      end

      // A group without an active channel closes its sink, so that the DMA
      // waits between frames instead of feeding it at full rate. A frame cut
      // by the close is dropped by the DMA, and the next one starts at 0.
      always @(posedge clk) begin
        if (!rst_n) begin
          in_pos_reg    <= 2'd0;
          in_ready_reg  <= 1'b0;
          in_closed_reg <= 1'b1;
        end else if (!in_open) begin
          in_pos_reg    <= 2'd0;
          in_ready_reg  <= 1'b0;
          in_closed_reg <= 1'b1;
        end else begin
          in_closed_reg <= 1'b0;
          if (in_take) begin
            if (in_end) begin
              in_pos_reg   <= 2'd0;
              in_ready_reg <= 1'b0;
            end else begin
              in_pos_reg <= in_pos_reg + 2'd1;
            end
          end else if (in_pos_reg == 2'd0) begin
            in_ready_reg <= in_start;
          end
        end
      end

      // ---------------------------------------------------------------------
      // Output frames
      // ---------------------------------------------------------------------
      reg [1:0] out_pos_reg;
      reg out_valid_reg;
      reg [SAMPLE_W-1:0] out_data_reg;
      reg out_par_reg;
      wire [PER_GROUP-1:0] out_ready;

      for (slot = 0; slot < PER_GROUP; slot = slot + 1) begin : g_ready
        assign out_ready[slot] = out_count_reg[FIRST+slot] != 3'd0;
      end

      wire out_start = (|active) && (&(~active | out_ready)) && (err_mask_reg[group] == 4'd0);
      wire out_take = out_valid_reg && m_out_ready[group];
      wire out_load_first = !out_valid_reg && out_start;
      wire out_load_next = out_take && (out_pos_reg != 2'd3);
      wire out_load = out_load_first || out_load_next;
      wire [1:0] load_pos = out_load_first ? 2'd0 : out_pos_reg + 2'd1;
      wire [3:0] load_channel = FIRST[3:0] + {2'd0, load_pos};
      // the channels a frame carries are fixed when it is offered
      reg [PER_GROUP-1:0] out_set_reg;
      wire [PER_GROUP-1:0] out_set = out_load_first ? active : out_set_reg & active;
      wire load_live = out_set[load_pos] && out_ready[load_pos];
      wire [OUT_W-1:0] load_entry = out_heads[load_channel*OUT_W+:OUT_W];
      wire [SAMPLE_W-1:0] load_sample;
      wire [CHECK_W-1:0] load_synd;
      wire load_single;
      wire load_double;

      rdn_secded7_dec #(
          .DATA_W(SAMPLE_W)
      ) u_out_dec (
          .data          (load_entry[SAMPLE_W-1:0]),
          .check         (load_entry[OUT_W-1:SAMPLE_W]),
          .data_corrected(load_sample),
          .syndrome      (load_synd),
          .err_single    (load_single),
          .err_double    (load_double)
      );

      wire load_bad = load_live && load_double;
      wire load_fix = load_live && load_single;

      // The parity of the corrected sample is taken from the stored bits in
      // parallel with the decode, and inverted when a data bit is corrected.
      wire load_flip = |(load_sample ^ load_entry[SAMPLE_W-1:0]);
      wire load_par = (^load_entry[SAMPLE_W-1:0]) ^ load_flip;

      // the offered sample stays in its FIFO until the DMA takes it
      reg out_live_reg;
      reg out_bad_reg;
      reg out_fix_reg;
      reg [CHECK_W-1:0] out_synd_reg;
      reg [1:0] out_entry_reg;

      for (slot = 0; slot < PER_GROUP; slot = slot + 1) begin : g_pop
        assign out_pop[FIRST+slot] = out_take && out_live_reg && active[slot] && (out_pos_reg == slot);
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          out_pos_reg          <= 2'd0;
          out_set_reg          <= {PER_GROUP{1'b0}};
          out_valid_reg        <= 1'b0;
          out_data_reg         <= {SAMPLE_W{1'b0}};
          out_par_reg          <= 1'b0;
          out_live_reg         <= 1'b0;
          out_bad_reg          <= 1'b0;
          out_fix_reg          <= 1'b0;
          out_synd_reg         <= {CHECK_W{1'b0}};
          out_entry_reg        <= 2'd0;
          err_mask_reg[group]  <= 4'd0;
          err_corr_reg[group]  <= 4'd0;
          err_entry_reg[group] <= 8'd0;
          err_synd_reg[group]  <= 28'd0;
        end else begin
          err_mask_reg[group] <= err_mask_reg[group] & ~err_clear[group*4+:4];
          out_set_reg         <= out_set;
          if (out_take && (out_bad_reg || out_fix_reg) && active[out_pos_reg]) begin
            err_mask_reg[group][out_pos_reg] <= 1'b1;
            err_corr_reg[group][out_pos_reg] <= !out_bad_reg;
            err_entry_reg[group][out_pos_reg*2+:2] <= out_entry_reg;
            err_synd_reg[group][out_pos_reg*CHECK_W+:CHECK_W] <= out_synd_reg;
          end
          if (out_load) begin
            out_valid_reg <= 1'b1;
            out_pos_reg   <= load_pos;
            out_live_reg  <= load_live;
            out_bad_reg   <= load_bad;
            out_fix_reg   <= load_fix;
            out_synd_reg  <= load_synd;
            out_entry_reg <= out_rd_reg[load_channel];
            if (load_live && !load_bad) begin
              out_data_reg <= load_sample;
              out_par_reg  <= load_par;
            end else begin
              out_data_reg <= {SAMPLE_W{1'b0}};
              out_par_reg  <= 1'b0;
            end
          end else if (out_take) begin
            out_valid_reg <= 1'b0;
            out_pos_reg   <= 2'd0;
          end else if (!active[out_pos_reg]) begin
            // the offer stays, but no longer belongs to the emptied FIFO
            out_live_reg <= 1'b0;
            out_bad_reg  <= 1'b0;
          end
        end
      end

      // a channel put in reset while on offer still sends the sample offered
      assign m_out_valid[group] = out_valid_reg;
      assign m_out_data[group*32+:32] = {out_data_reg, 8'h00};
      assign m_out_par[group] = out_par_reg;
      assign m_out_last[group] = out_pos_reg == 2'd3;
    end
  endgenerate

  // ===========================================================================
  // Output FIFO errors, lowest group and position first
  // ===========================================================================
  wire [GROUPS*4-1:0] err_pending;
  reg  [         3:0] err_pick;
  integer             scan;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_err
      assign err_pending[group*4+:4] = err_mask_reg[group];
    end
  endgenerate

  always @* begin
    err_pick = 4'd0;
    for (scan = GROUPS * 4 - 1; scan >= 0; scan = scan - 1) begin
      if (err_pending[scan]) begin
        err_pick = scan[3:0];
      end
    end
  end

  wire [ 7:0] pick_entries = err_entry_reg[err_pick[3:2]];
  wire [ 3:0] pick_corr = err_corr_reg[err_pick[3:2]];
  wire [27:0] pick_synd = err_synd_reg[err_pick[3:2]];
  assign err_valid = |err_pending;
  assign err_corr  = pick_corr[err_pick[1:0]];
  assign err_synd  = pick_synd[err_pick[1:0]*CHECK_W+:CHECK_W];
  assign err_addr  = {err_pick, 6'd0, pick_entries[err_pick[1:0]*2+:2]};
  assign err_clear = (err_valid && err_ready) ? (16'd1 << err_pick) : 16'd0;

endmodule
