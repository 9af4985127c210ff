// =============================================================================
// rdn_asrc_sva.sv : bound checkers of the converter handshakes and FIFOs
// =============================================================================
`include "rdn_asrc_regs.vh"

// =============================================================================
// Unit ports
// =============================================================================
module rdn_asrc_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         rb_req,
    input logic         rb_ack,
    input logic [ 31:0] rb_rdata,
    input logic         rb_err,
    input logic [  3:0] s_in_valid,
    input logic [  3:0] s_in_ready,
    input logic [  3:0] s_in_closed,
    input logic [  3:0] s_in_last,
    input logic [  3:0] m_out_valid,
    input logic [  3:0] m_out_ready,
    input logic [127:0] m_out_data,
    input logic [  3:0] m_out_par,
    input logic [  3:0] m_out_last,
    input logic         err_valid,
    input logic         err_uncorr,
    input logic [  7:0] err_synd
);

  default clocking @(posedge clk); endclocking
  default disable iff (rst_n !== 1'b1);

  // register bus
  a_rb_one_cycle : assert property (rb_ack |=> !rb_ack);
  a_rb_not_combinational : assert property (rb_ack |-> $past(rb_req));
  a_rb_quiet : assert property (!rb_ack |-> (rb_rdata == 32'd0) && !rb_err);

  // an uncorrectable error names its storage, a corrected one carries a
  // single-bit syndrome, which has odd weight
  a_err_class : assert property (err_valid && err_uncorr |->
      (err_synd inside {`RDN_ASRC_SYND_BUF, `RDN_ASRC_SYND_IN, `RDN_ASRC_SYND_OUT, `RDN_ASRC_SYND_HALF}));
  a_err_corrected : assert property (err_valid && !err_uncorr |->
      !err_synd[7] && (^err_synd[6:0]));

  genvar group;
  generate
    for (group = 0; group < 4; group = group + 1) begin : g_group
      // a sink that started a frame stays ready to its end, unless it closes
      a_in_whole_frame : assert property (s_in_valid[group] && s_in_ready[group] &&
          !s_in_last[group] |=> s_in_ready[group] || s_in_closed[group]);
      a_in_closed_not_ready : assert property (!(s_in_closed[group] && s_in_ready[group]));

      // a source holds its sample until taken, with good parity
      a_out_hold : assert property (m_out_valid[group] && !m_out_ready[group] |=>
          m_out_valid[group] && $stable(m_out_data[group*32+:32]) &&
          $stable(m_out_last[group]));
      a_out_parity : assert property (m_out_valid[group] |->
          m_out_par[group] == ^m_out_data[group*32+:32]);
      a_out_low_byte : assert property (m_out_valid[group] |->
          m_out_data[group*32+:8] == 8'd0);

      // four samples a frame, then valid drops for a cycle at least
      a_out_frame_end : assert property (m_out_valid[group] && m_out_ready[group] &&
          m_out_last[group] |=> !m_out_valid[group]);
    end
  endgenerate

endmodule

bind rdn_asrc rdn_asrc_sva u_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .rb_req     (rb_req),
    .rb_ack     (rb_ack),
    .rb_rdata   (rb_rdata),
    .rb_err     (rb_err),
    .s_in_valid (s_in_valid),
    .s_in_ready (s_in_ready),
    .s_in_closed(s_in_closed),
    .s_in_last  (s_in_last),
    .m_out_valid(m_out_valid),
    .m_out_ready(m_out_ready),
    .m_out_data (m_out_data),
    .m_out_par  (m_out_par),
    .m_out_last (m_out_last),
    .err_valid  (err_valid),
    .err_uncorr (err_uncorr),
    .err_synd   (err_synd)
);

// =============================================================================
// Restart: no sample of an earlier run enters a channel's output FIFO
// =============================================================================
// A run of a channel ends when the channel leaves the active set. An event
// belongs to the run in which the processor picked it, one cycle before its
// queue pop, and a job to the run of the event that issued it.
module rdn_asrc_run_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] ch_active,
    input logic [15:0] head_pop,
    input logic [ 1:0] lane_start,
    input logic        proc_push,
    input logic [ 3:0] proc_push_channel,
    input logic [ 1:0] lane_push,
    input logic [ 7:0] lane_push_channel,
    input logic [15:0] out_pushed
);

  default clocking @(posedge clk); endclocking
  default disable iff (rst_n !== 1'b1);

  logic [15:0] active_q;
  logic [ 3:0] run_reg    [16];
  logic [ 3:0] run_q      [16];
  logic [ 3:0] event_run;
  logic [ 3:0] lane_run   [ 2];

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      active_q  <= 16'd0;
      event_run <= 4'd0;
      lane_run  <= '{2{4'd0}};
      run_reg   <= '{16{4'd0}};
      run_q     <= '{16{4'd0}};
    end else begin
      active_q <= ch_active;
      for (int ch = 0; ch < 16; ch++) begin
        run_q[ch] <= run_reg[ch];
        if (active_q[ch] && !ch_active[ch]) begin
          run_reg[ch] <= run_reg[ch] + 4'd1;
        end
        if (head_pop[ch]) begin
          event_run <= run_q[ch];
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_start[lane]) begin
          lane_run[lane] <= event_run;
        end
      end
    end
  end

  wire proc_stale = proc_push && (event_run != run_reg[proc_push_channel]);
  wire lane0_stale = lane_push[0] && (lane_run[0] != run_reg[lane_push_channel[3:0]]);
  wire lane1_stale = lane_push[1] && (lane_run[1] != run_reg[lane_push_channel[7:4]]);

  a_proc_push_run : assert property (proc_stale |=> !out_pushed[$past(proc_push_channel)]);
  a_lane0_push_run : assert property (lane0_stale |=> !out_pushed[$past(lane_push_channel[3:0])]);
  a_lane1_push_run : assert property (lane1_stale |=> !out_pushed[$past(lane_push_channel[7:4])]);

endmodule

bind rdn_asrc rdn_asrc_run_sva u_run_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .ch_active        (ch_active),
    .head_pop         (head_pop),
    .lane_start       (lane_start),
    .proc_push        (proc_push),
    .proc_push_channel(proc_push_channel),
    .lane_push        (lane_push),
    .lane_push_channel(lane_push_channel),
    .out_pushed       (out_pushed)
);

// =============================================================================
// Event processor: jobs, channel ownership and buffer writes
// =============================================================================
module rdn_asrc_proc_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        job_valid,
    input logic        job_ready,
    input logic [ 1:0] job_kind,
    input logic [ 3:0] job_channel,
    input logic [15:0] job_base,
    input logic [23:0] job_frac,
    input logic [15:0] job_gain,
    input logic [15:0] busy_reg,
    input logic [15:0] pop,
    input logic        lane0_done,
    input logic [ 3:0] lane0_done_channel,
    input logic        lane1_done,
    input logic [ 3:0] lane1_done_channel
);

  default clocking @(posedge clk); endclocking
  default disable iff (rst_n !== 1'b1);

  // a job is held with its payload until a lane takes it
  a_job_hold : assert property (job_valid && !job_ready |=> job_valid &&
      $stable({job_kind, job_channel, job_base, job_frac, job_gain}));

  // one job per channel in flight, so its jobs finish in event order
  a_job_owner : assert property (job_valid |-> !busy_reg[job_channel]);
  a_done_owner0 : assert property (lane0_done |-> busy_reg[lane0_done_channel]);
  a_done_owner1 : assert property (lane1_done |-> busy_reg[lane1_done_channel]);
  a_done_apart : assert property (lane0_done && lane1_done |->
      lane0_done_channel != lane1_done_channel);

  // one queue popped at a time, and only for a channel without a job
  a_pop_onehot : assert property ($onehot0(pop));
  a_pop_idle : assert property (pop != 16'd0 |-> (pop & busy_reg) == 16'd0);

endmodule

bind rdn_asrc_proc rdn_asrc_proc_sva u_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .job_valid         (job_valid),
    .job_ready         (job_ready),
    .job_kind          (job_kind),
    .job_channel       (job_channel),
    .job_base          (job_base),
    .job_frac          (job_frac),
    .job_gain          (job_gain),
    .busy_reg          (busy_reg),
    .pop               (pop),
    .lane0_done        (lane0_done),
    .lane0_done_channel(lane0_done_channel),
    .lane1_done        (lane1_done),
    .lane1_done_channel(lane1_done_channel)
);

// =============================================================================
// Lane: start while idle, bounded pipeline, granted buffer traffic
// =============================================================================
module rdn_asrc_lane_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       idle,
    input logic [2:0] inflight_reg,
    input logic       rd_req,
    input logic       wr_req,
    input logic       hrd_req,
    input logic       hwr_req,
    input logic       err_valid,
    input logic       err_ready
);

  default clocking @(posedge clk); endclocking
  default disable iff (rst_n !== 1'b1);

  a_start_idle : assert property (start |-> idle);
  a_pipeline_bound : assert property (inflight_reg <= 3'd5);
  a_no_read_write : assert property (!((rd_req || hrd_req) && (wr_req || hwr_req)));
  a_one_buffer_read : assert property (!(rd_req && hrd_req));
  a_one_buffer_write : assert property (!(wr_req && hwr_req));
  a_err_hold : assert property (err_valid && !err_ready |=> err_valid);
  a_idle_quiet : assert property (idle |-> !rd_req && !wr_req && !hrd_req && !hwr_req && !err_valid);
  a_job_ends : assert property (start |-> ##[1:400] idle);

endmodule

bind rdn_asrc_lane rdn_asrc_lane_sva u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .idle        (idle),
    .inflight_reg(inflight_reg),
    .rd_req      (rd_req),
    .wr_req      (wr_req),
    .hrd_req     (hrd_req),
    .hwr_req     (hwr_req),
    .err_valid   (err_valid),
    .err_ready   (err_ready)
);

// =============================================================================
// Sample FIFOs: occupancy and pushes
// =============================================================================
module rdn_asrc_fifo_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] ch_active,
    input logic [ 3:0] s_in_closed,
    input logic [15:0] in_full,
    input logic [15:0] in_push,
    input logic [15:0] out_pop,
    input logic        err_valid,
    input logic        err_ready
);

  default clocking @(posedge clk); endclocking
  default disable iff (rst_n !== 1'b1);

  a_in_no_overflow : assert property ((in_push & in_full) == 16'd0);
  a_in_active_only : assert property ((in_push & ~ch_active) == 16'd0);
  a_out_active_only : assert property ((out_pop & ~ch_active) == 16'd0);
  a_err_hold : assert property (err_valid && !err_ready |=> err_valid);

  // a group sink is closed exactly when its group had no active channel
  genvar group;
  generate
    for (group = 0; group < 4; group = group + 1) begin : g_closed
      a_in_closed_idle : assert property (s_in_closed[group] == $past(ch_active[group*4+:4] == 4'd0));
    end
  endgenerate

endmodule

bind rdn_asrc_fifo rdn_asrc_fifo_sva u_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .ch_active  (ch_active),
    .s_in_closed(s_in_closed),
    .in_full    (in_full),
    .in_push    (in_push),
    .out_pop    (out_pop),
    .err_valid  (err_valid),
    .err_ready  (err_ready)
);

// =============================================================================
// Scheduler: one idle lane a job
// =============================================================================
module rdn_asrc_sched_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       job_valid,
    input logic [1:0] lane_idle,
    input logic [1:0] lane_start
);

  default clocking @(posedge clk); endclocking
  default disable iff (rst_n !== 1'b1);

  a_start_onehot : assert property ($onehot0(lane_start));
  a_start_idle : assert property ((lane_start & ~lane_idle) == 2'd0);
  a_start_served : assert property (job_valid && (lane_idle != 2'd0) |-> lane_start != 2'd0);

endmodule

bind rdn_asrc_sched rdn_asrc_sched_sva u_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .job_valid (job_valid),
    .lane_idle (lane_idle),
    .lane_start(lane_start)
);
