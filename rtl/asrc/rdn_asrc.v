// =============================================================================
// rdn_asrc.v : sample-rate converter top
// =============================================================================
`include "rdn_asrc_regs.vh"

module rdn_asrc #(
    parameter [3:0] WINDOW = 4'h9
) (
    input wire clk,
    input wire rst_n,

    // register bus
    input  wire        rb_req,
    input  wire        rb_write,
    input  wire [19:0] rb_addr,
    input  wire [31:0] rb_wdata,
    input  wire [ 3:0] rb_wstrb,
    output wire        rb_ack,
    output wire [31:0] rb_rdata,
    output wire        rb_err,

    // port frame events
    input wire [  3:0] frame_event,
    input wire [127:0] frame_time,

    // group endpoints
    input  wire [  3:0] s_in_valid,
    output wire [  3:0] s_in_ready,
    output wire [  3:0] s_in_closed,
    input  wire [127:0] s_in_data,
    input  wire [  3:0] s_in_par,
    input  wire [  3:0] s_in_last,
    output wire [  3:0] m_out_valid,
    input  wire [  3:0] m_out_ready,
    output wire [127:0] m_out_data,
    output wire [  3:0] m_out_par,
    output wire [  3:0] m_out_last,

    // error event and interrupt
    output wire        err_valid,
    output wire        err_uncorr,
    output wire [ 7:0] err_synd,
    output wire [31:0] err_addr,
    output wire        irq
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer CHANNELS = `RDN_ASRC_CHANNELS;
  localparam integer GROUPS = `RDN_ASRC_GROUPS;

  // ===========================================================================
  // Registers
  // ===========================================================================
  wire [           3:0] gen_en;
  wire [         127:0] gen_period;
  wire [           7:0] cfg_lock_count;
  wire [           4:0] cfg_lock_sh;
  wire [           4:0] cfg_unlock_sh;
  wire [           4:0] cfg_kp_acq;
  wire [           4:0] cfg_ki_acq;
  wire [           4:0] cfg_kp_trk;
  wire [           4:0] cfg_ki_trk;
  wire [          16:0] cfg_step;
  wire [  CHANNELS-1:0] ch_active;
  wire [  CHANNELS-1:0] ch_clear_req;
  wire [  CHANNELS-1:0] ch_clearing;
  wire [CHANNELS*3-1:0] ch_in_src;
  wire [CHANNELS*3-1:0] ch_out_src;
  wire [ CHANNELS*3-1:0] ch_state;
  wire [   CHANNELS-1:0] ch_form;
  wire [CHANNELS*32-1:0] ch_ratio;
  wire [CHANNELS*32-1:0] ch_phase;
  wire [CHANNELS*16-1:0] ch_gain;
  wire                   status_valid;
  wire [            3:0] status_channel;
  wire [            7:0] status_bits;
  wire [   CHANNELS-1:0] evt_ovf;
  wire [   CHANNELS-1:0] out_ovf;
  wire [   CHANNELS-1:0] out_pushed;
  wire [            1:0] lane_mult;
  wire [            3:0] par_valid;
  wire [            3:0] par_corr;
  wire [           27:0] par_synd;
  wire [           47:0] par_addr;
  wire [            3:0] par_ready;
  wire [            1:0] par_half;

  rdn_asrc_regs #(
      .WINDOW  (WINDOW),
      .CHANNELS(CHANNELS)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .rb_req             (rb_req),
      .rb_write           (rb_write),
      .rb_addr            (rb_addr),
      .rb_wdata           (rb_wdata),
      .rb_wstrb           (rb_wstrb),
      .rb_ack             (rb_ack),
      .rb_rdata           (rb_rdata),
      .rb_err             (rb_err),
      .gen_en             (gen_en),
      .gen_period         (gen_period),
      .cfg_lock_count     (cfg_lock_count),
      .cfg_lock_sh        (cfg_lock_sh),
      .cfg_unlock_sh      (cfg_unlock_sh),
      .cfg_kp_acq         (cfg_kp_acq),
      .cfg_ki_acq         (cfg_ki_acq),
      .cfg_kp_trk         (cfg_kp_trk),
      .cfg_ki_trk         (cfg_ki_trk),
      .cfg_step           (cfg_step),
      .ch_active          (ch_active),
      .ch_clear_req       (ch_clear_req),
      .ch_in_src          (ch_in_src),
      .ch_out_src         (ch_out_src),
      .ch_clearing        (ch_clearing),
      .ch_state           (ch_state),
      .ch_form            (ch_form),
      .ch_ratio           (ch_ratio),
      .ch_phase           (ch_phase),
      .ch_gain            (ch_gain),
      .proc_status_valid  (status_valid),
      .proc_status_channel(status_channel),
      .proc_status_bits   (status_bits),
      .evt_ovf            (evt_ovf),
      .out_ovf            (out_ovf),
      .out_pushed         (out_pushed),
      .lane_mult          (lane_mult),
      .par_valid          (par_valid),
      .par_corr           (par_corr),
      .par_half           (par_half),
      .par_synd           (par_synd),
      .par_addr           (par_addr),
      .par_ready          (par_ready),
      .err_valid          (err_valid),
      .err_uncorr         (err_uncorr),
      .err_synd           (err_synd),
      .err_addr           (err_addr),
      .irq                (irq)
  );

  // ===========================================================================
  // Event capture and queues
  // ===========================================================================
  wire [   CHANNELS-1:0] head_valid;
  wire [   CHANNELS-1:0] head_output;
  wire [   CHANNELS-1:0] head_given;
  wire [   CHANNELS-1:0] head_marked;
  wire [CHANNELS*32-1:0] head_time;
  wire [   CHANNELS-1:0] head_pop;
  wire [   CHANNELS-1:0] in_available;
  wire [   CHANNELS-1:0] in_queued;

  rdn_asrc_events #(
      .CHANNELS(CHANNELS)
  ) u_events (
      .clk         (clk),
      .rst_n       (rst_n),
      .frame_event (frame_event),
      .frame_time  (frame_time),
      .gen_en      (gen_en),
      .gen_period  (gen_period),
      .ch_active   (ch_active),
      .ch_in_src   (ch_in_src),
      .ch_out_src  (ch_out_src),
      .in_available(in_available),
      .in_queued   (in_queued),
      .head_valid  (head_valid),
      .head_output (head_output),
      .head_given  (head_given),
      .head_marked (head_marked),
      .head_time   (head_time),
      .pop         (head_pop),
      .evt_ovf     (evt_ovf)
  );

  // ===========================================================================
  // Sample FIFOs and group endpoints
  // ===========================================================================
  wire [ 3:0] in_channel;
  wire        in_pop;
  wire [38:0] in_head;
  wire [ 1:0] in_entry;
  wire        proc_push;
  wire [ 3:0] proc_push_channel;
  wire [23:0] proc_push_data;
  wire [ 1:0] lane_push;
  wire [ 7:0] lane_push_channel;
  wire [47:0] lane_push_data;
  reg  [15:0] ch_open_reg;
  wire        proc_push_open;
  wire        lane0_push_open;
  wire        lane1_push_open;

  // An event or job that began before a channel was disabled or reset can
  // still push its sample after the channel is enabled again. Pushes are
  // dropped until the clearing that the enabling write starts has ended,
  // because the clearing waits for that job and the new run pushes nothing
  // before it. The flag is registered and so changes a cycle late, which is
  // harmless: the FIFO drops pushes to an inactive channel itself, and no
  // push of the new run comes within a cycle of the end of the clearing.
  always @(posedge clk) begin
    if (!rst_n) begin
      ch_open_reg <= 16'd0;
    end else begin
      ch_open_reg <= ch_active & ~ch_clear_req & ~ch_clearing;
    end
  end

  assign proc_push_open  = proc_push && ch_open_reg[proc_push_channel];
  assign lane0_push_open = lane_push[0] && ch_open_reg[lane_push_channel[3:0]];
  assign lane1_push_open = lane_push[1] && ch_open_reg[lane_push_channel[7:4]];

  rdn_asrc_fifo #(
      .CHANNELS(CHANNELS),
      .GROUPS  (GROUPS)
  ) u_fifo (
      .clk               (clk),
      .rst_n             (rst_n),
      .ch_active         (ch_active),
      .s_in_valid        (s_in_valid),
      .s_in_ready        (s_in_ready),
      .s_in_closed       (s_in_closed),
      .s_in_data         (s_in_data),
      .s_in_par          (s_in_par),
      .s_in_last         (s_in_last),
      .m_out_valid       (m_out_valid),
      .m_out_ready       (m_out_ready),
      .m_out_data        (m_out_data),
      .m_out_par         (m_out_par),
      .m_out_last        (m_out_last),
      .in_available      (in_available),
      .in_queued         (in_queued),
      .in_channel        (in_channel),
      .in_pop            (in_pop),
      .in_head           (in_head),
      .in_entry          (in_entry),
      .proc_push         (proc_push_open),
      .proc_push_channel (proc_push_channel),
      .proc_push_data    (proc_push_data),
      .lane0_push        (lane0_push_open),
      .lane0_push_channel(lane_push_channel[3:0]),
      .lane0_push_data   (lane_push_data[23:0]),
      .lane1_push        (lane1_push_open),
      .lane1_push_channel(lane_push_channel[7:4]),
      .lane1_push_data   (lane_push_data[47:24]),
      .out_ovf           (out_ovf),
      .out_pushed        (out_pushed),
      .err_valid         (par_valid[3]),
      .err_corr          (par_corr[3]),
      .err_synd          (par_synd[27:21]),
      .err_addr          (par_addr[47:36]),
      .err_ready         (par_ready[3])
  );

  // ===========================================================================
  // Event processor
  // ===========================================================================
  wire        proc_wr_en;
  wire [ 9:0] proc_wr_addr;
  wire [46:0] proc_wr_data;
  wire        proc_hwr_en;
  wire        proc_hwr_all;
  wire [11:0] proc_hwr_addr;
  wire [46:0] proc_hwr_data;
  wire        job_valid;
  wire        job_ready;
  wire [ 1:0] job_kind;
  wire [ 3:0] job_channel;
  wire [15:0] job_base;
  wire [23:0] job_frac;
  wire [23:0] job_sample;
  wire [25:0] job_scale;
  wire [15:0] job_gain;
  wire [15:0] job_last_emit;
  wire [ 1:0] lane_done;
  wire [ 7:0] lane_done_channel;

  rdn_asrc_proc #(
      .CHANNELS(CHANNELS)
  ) u_proc (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_lock_count    (cfg_lock_count),
      .cfg_lock_sh       (cfg_lock_sh),
      .cfg_unlock_sh     (cfg_unlock_sh),
      .cfg_kp_acq        (cfg_kp_acq),
      .cfg_ki_acq        (cfg_ki_acq),
      .cfg_kp_trk        (cfg_kp_trk),
      .cfg_ki_trk        (cfg_ki_trk),
      .cfg_step          (cfg_step),
      .ch_active         (ch_active),
      .ch_clear_req      (ch_clear_req),
      .ch_clearing       (ch_clearing),
      .head_valid        (head_valid),
      .head_output       (head_output),
      .head_given        (head_given),
      .head_marked       (head_marked),
      .head_time         (head_time),
      .pop               (head_pop),
      .in_channel        (in_channel),
      .in_pop            (in_pop),
      .in_head           (in_head),
      .in_entry          (in_entry),
      .wr_en             (proc_wr_en),
      .wr_addr           (proc_wr_addr),
      .wr_data           (proc_wr_data),
      .hwr_en            (proc_hwr_en),
      .hwr_all           (proc_hwr_all),
      .hwr_addr          (proc_hwr_addr),
      .hwr_data          (proc_hwr_data),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job_kind          (job_kind),
      .job_channel       (job_channel),
      .job_base          (job_base),
      .job_frac          (job_frac),
      .job_sample        (job_sample),
      .job_scale         (job_scale),
      .job_gain          (job_gain),
      .job_last_emit     (job_last_emit),
      .lane0_done        (lane_done[0]),
      .lane0_done_channel(lane_done_channel[3:0]),
      .lane1_done        (lane_done[1]),
      .lane1_done_channel(lane_done_channel[7:4]),
      .push_valid        (proc_push),
      .push_channel      (proc_push_channel),
      .push_data         (proc_push_data),
      .err_valid         (par_valid[0]),
      .err_corr          (par_corr[0]),
      .err_synd          (par_synd[6:0]),
      .err_addr          (par_addr[11:0]),
      .err_ready         (par_ready[0]),
      .status_valid      (status_valid),
      .status_channel    (status_channel),
      .status_bits       (status_bits),
      .ch_state          (ch_state),
      .ch_form           (ch_form),
      .ch_ratio          (ch_ratio),
      .ch_phase          (ch_phase),
      .ch_gain           (ch_gain)
  );

  // ===========================================================================
  // Scheduler and lanes
  // ===========================================================================
  wire [ 1:0] lane_idle;
  wire [ 1:0] lane_start;
  wire [ 1:0] lane_rd_req;
  wire [19:0] lane_rd_addr;
  wire [ 1:0] lane_rd_gnt;
  wire [ 1:0] lane_wr_req;
  wire [19:0] lane_wr_addr;
  wire [93:0] lane_wr_data;
  wire [ 1:0] lane_wr_gnt;
  wire [46:0] buf_rd_data;
  wire [ 1:0] lane_hrd_req;
  wire [23:0] lane_hrd_addr;
  wire [ 1:0] lane_hrd_gnt;
  wire [ 1:0] lane_hwr_req;
  wire [23:0] lane_hwr_addr;
  wire [93:0] lane_hwr_data;
  wire [ 1:0] lane_hwr_gnt;
  wire [46:0] hbuf_rd_data;

  rdn_asrc_sched u_sched (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_valid (job_valid),
      .job_ready (job_ready),
      .lane_idle (lane_idle),
      .lane_start(lane_start)
  );

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      rdn_asrc_lane u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .start        (lane_start[lane]),
          .job_kind     (job_kind),
          .job_channel  (job_channel),
          .job_base     (job_base),
          .job_frac     (job_frac),
          .job_sample   (job_sample),
          .job_scale    (job_scale),
          .job_gain     (job_gain),
          .job_last_emit(job_last_emit),
          .idle         (lane_idle[lane]),
          .done         (lane_done[lane]),
          .done_channel (lane_done_channel[lane*4+:4]),
          .rd_req       (lane_rd_req[lane]),
          .rd_addr      (lane_rd_addr[lane*10+:10]),
          .rd_gnt       (lane_rd_gnt[lane]),
          .rd_data      (buf_rd_data),
          .wr_req       (lane_wr_req[lane]),
          .wr_addr      (lane_wr_addr[lane*10+:10]),
          .wr_data      (lane_wr_data[lane*47+:47]),
          .wr_gnt       (lane_wr_gnt[lane]),
          .hrd_req      (lane_hrd_req[lane]),
          .hrd_addr     (lane_hrd_addr[lane*12+:12]),
          .hrd_gnt      (lane_hrd_gnt[lane]),
          .hrd_data     (hbuf_rd_data),
          .hwr_req      (lane_hwr_req[lane]),
          .hwr_addr     (lane_hwr_addr[lane*12+:12]),
          .hwr_data     (lane_hwr_data[lane*47+:47]),
          .hwr_gnt      (lane_hwr_gnt[lane]),
          .push_valid   (lane_push[lane]),
          .push_channel (lane_push_channel[lane*4+:4]),
          .push_data    (lane_push_data[lane*24+:24]),
          .err_valid    (par_valid[1+lane]),
          .err_corr     (par_corr[1+lane]),
          .err_half     (par_half[lane]),
          .err_synd     (par_synd[(1+lane)*7+:7]),
          .err_addr     (par_addr[(1+lane)*12+:12]),
          .err_ready    (par_ready[1+lane]),
          .mult         (lane_mult[lane])
      );
    end
  endgenerate

  // ===========================================================================
  // Sample buffer
  // ===========================================================================
  rdn_asrc_buf #(
      .ENTRY_W(47),
      .ADDR_W (10)
  ) u_buf (
      .clk          (clk),
      .proc_wr_en   (proc_wr_en),
      .proc_wr_addr (proc_wr_addr),
      .proc_wr_data (proc_wr_data),
      .lane0_rd_req (lane_rd_req[0]),
      .lane0_rd_addr(lane_rd_addr[9:0]),
      .lane0_rd_gnt (lane_rd_gnt[0]),
      .lane0_wr_req (lane_wr_req[0]),
      .lane0_wr_addr(lane_wr_addr[9:0]),
      .lane0_wr_data(lane_wr_data[46:0]),
      .lane0_wr_gnt (lane_wr_gnt[0]),
      .lane1_rd_req (lane_rd_req[1]),
      .lane1_rd_addr(lane_rd_addr[19:10]),
      .lane1_rd_gnt (lane_rd_gnt[1]),
      .lane1_wr_req (lane_wr_req[1]),
      .lane1_wr_addr(lane_wr_addr[19:10]),
      .lane1_wr_data(lane_wr_data[93:47]),
      .lane1_wr_gnt (lane_wr_gnt[1]),
      .rd_data      (buf_rd_data)
  );

  // ===========================================================================
  // Half-band buffer
  // ===========================================================================
  rdn_asrc_hbuf #(
      .ENTRY_W(47),
      .ADDR_W (12)
  ) u_hbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .proc_wr_en   (proc_hwr_en),
      .proc_wr_all  (proc_hwr_all),
      .proc_wr_addr (proc_hwr_addr),
      .proc_wr_data (proc_hwr_data),
      .lane0_rd_req (lane_hrd_req[0]),
      .lane0_rd_addr(lane_hrd_addr[11:0]),
      .lane0_rd_gnt (lane_hrd_gnt[0]),
      .lane0_wr_req (lane_hwr_req[0]),
      .lane0_wr_addr(lane_hwr_addr[11:0]),
      .lane0_wr_data(lane_hwr_data[46:0]),
      .lane0_wr_gnt (lane_hwr_gnt[0]),
      .lane1_rd_req (lane_hrd_req[1]),
      .lane1_rd_addr(lane_hrd_addr[23:12]),
      .lane1_rd_gnt (lane_hrd_gnt[1]),
      .lane1_wr_req (lane_hwr_req[1]),
      .lane1_wr_addr(lane_hwr_addr[23:12]),
      .lane1_wr_data(lane_hwr_data[93:47]),
      .lane1_wr_gnt (lane_hwr_gnt[1]),
      .rd_data      (hbuf_rd_data)
  );

endmodule
