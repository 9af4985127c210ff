// =============================================================================
// rdn_fetch.v : instruction fetch, F1 to F3
// =============================================================================

`include "rdn_defs.vh"

module rdn_fetch (
    input clk,
    input rst_n,

    // core control
    input        core_run,
    input        core_soft_reset,
    /* verilator lint_off UNUSEDSIGNAL */
    // bundles are word aligned, so address bits 1:0 are not used
    input [31:0] core_boot_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    // bundles to decode
    output                      fd_valid,
    input                       fd_ready,
    output [              31:0] fd_pc,
    output [             127:0] fd_syl,
    output [               2:0] fd_count,
    output                      fd_nostop,
    output [               1:0] fd_fault,
    output [              31:0] fd_next_pc,
    output                      fd_pred_taken,
    output [`RDN_LOOP_ST_W-1:0] fd_loop_state,

    // redirects
    input                      ex_redirect_valid,
    input [              31:0] ex_redirect_pc,
    input                      ex_redirect_seq,
    input [`RDN_LOOP_ST_W-1:0] ex_redirect_loop,
    input                      wb_redirect_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // bundles are word aligned, so address bits 1:0 are not used
    input [              31:0] wb_redirect_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input [`RDN_LOOP_ST_W-1:0] arch_loop_state,

    // bundle with an instruction bus error taken at WB
    input wb_bus_fault,

    // branch target updates
    input        btb_upd_valid,
    input [31:0] btb_upd_pc,
    input [31:0] btb_upd_target,
    input        btb_upd_taken,

    // L2
    output         l1_req_valid,
    input          l1_req_ready,
    output [ 25:0] l1_req_addr,
    output [  1:0] l1_req_kind,
    input          l1_rsp_valid,
    input          l1_rsp_beat,
    input  [255:0] l1_rsp_data,
    input  [  1:0] l1_rsp_status,
    input          l1_cmd_valid,
    output         l1_cmd_ready,
    input  [  2:0] l1_cmd_op,
    input          l1_cmd_force,
    input  [ 25:0] l1_cmd_addr,
    output         l1_cmd_done,
    output         l1_fault_valid,
    output [ 25:0] l1_fault_line,

    // error events, index 0 RDN_ERR_L1I_DATA, index 1 RDN_ERR_L1I_TAG
    output [ 1:0] err_valid,
    output [ 1:0] err_uncorr,
    output [15:0] err_synd,
    output [63:0] err_addr
);

  `include "rdn_loop_func.vh"

  localparam WORD_W = 30;
  localparam PACKET_W = 27;

  // ===========================================================================
  // Pipeline reset and run
  // ===========================================================================
  // Core soft reset clears the fetch pipeline only. The cache keeps its
  // lines and finishes any fill in flight.
  wire pipe_rst_n;
  reg  run_reg;
  reg  started_reg;
  wire start;
  wire enable;

  assign pipe_rst_n = rst_n && !core_soft_reset;
  assign start      = core_run && !run_reg;
  assign enable     = started_reg && core_run;

  always @(posedge clk) begin
    if (!pipe_rst_n) begin
      run_reg     <= 1'b0;
      started_reg <= 1'b0;
    end else begin
      run_reg <= core_run;
      if (start) started_reg <= 1'b1;
      else if (!core_run) started_reg <= 1'b0;
    end
  end

  // ===========================================================================
  // Redirects
  // ===========================================================================
  // WB wins over EX1. An EX1 redirect that falls through applies the loop
  // end rule to its own loop state, so a loop end in flight is not lost.
  /* verilator lint_off UNUSEDSIGNAL */
  // the back-edge flag and address bits 1:0 of the rule result are not used
  wire [`RDN_LOOP_ST_W+32:0] ex_rule;
  wire [               31:0] ex_pc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ `RDN_LOOP_ST_W-1:0] ex_state;
  wire                       redirect_ext;
  wire                       resteer_valid;
  wire [         WORD_W-1:0] resteer_word;
  wire                       flush;
  wire [         WORD_W-1:0] flush_word;
  wire [ `RDN_LOOP_ST_W-1:0] flush_state;

  assign ex_rule = rdn_loop_step(ex_redirect_loop, ex_redirect_pc);
  assign ex_pc = ex_redirect_seq ? ex_rule[`RDN_LOOP_ST_W+31:`RDN_LOOP_ST_W] : ex_redirect_pc;
  assign ex_state = ex_redirect_seq ? ex_rule[`RDN_LOOP_ST_W-1:0] : ex_redirect_loop;

  assign redirect_ext = wb_redirect_valid || ex_redirect_valid || start;
  assign flush = redirect_ext || resteer_valid;
  assign flush_word   = wb_redirect_valid ? wb_redirect_pc[31:2] :
                        ex_redirect_valid ? ex_pc[31:2] :
                        start ? core_boot_addr[31:2] : resteer_word;
  assign flush_state = arch_loop_state;

  // ===========================================================================
  // F1 fetch context
  // ===========================================================================
  reg  [  WORD_W-1:0] f1_word_reg;
  reg                 f1_extra_reg;
  reg  [  WORD_W-1:0] f1_target_reg;
  reg                 f1_nopred_reg;
  reg                 f1_halt_reg;

  wire [PACKET_W-1:0] f1_packet;
  wire [         2:0] f1_offset;

  assign f1_packet = f1_word_reg[WORD_W-1:3];
  assign f1_offset = f1_word_reg[2:0];

  // ===========================================================================
  // Branch target buffer
  // ===========================================================================
  wire              btb_hit;
  wire [       2:0] btb_offset;
  wire [WORD_W-1:0] btb_target;
  wire [       4:0] btb_index;
  wire              btb_drop_valid;
  wire [       4:0] btb_drop_index;
  wire              btb_trim_valid;
  wire [       4:0] btb_trim_index;
  wire              btb_lookup_extra;
  wire              use_btb;
  wire              btb_extra;

  rdn_fetch_btb u_btb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lookup_packet       (f1_packet),
      .lookup_offset       (f1_offset),
      .lookup_hit          (btb_hit),
      .lookup_bundle_offset(btb_offset),
      .lookup_target       (btb_target),
      .lookup_index        (btb_index),
      .lookup_extra        (btb_lookup_extra),
      .upd_valid           (btb_upd_valid),
      .upd_pc              (btb_upd_pc),
      .upd_target          (btb_upd_target),
      .upd_taken           (btb_upd_taken),
      .drop_valid          (btb_drop_valid),
      .drop_index          (btb_drop_index),
      .trim_valid          (btb_trim_valid),
      .trim_index          (btb_trim_index)
  );

  assign use_btb   = btb_hit && !f1_extra_reg && !f1_nopred_reg;
  assign btb_extra = btb_lookup_extra;

  // ===========================================================================
  // Loop end prediction
  // ===========================================================================
  // Bodies too long for the buffer are followed by their start packet in F1,
  // so their back edge needs no restart.
  /* verilator lint_off UNUSEDSIGNAL */
  // the predictor works on word addresses, so bits 1:0 are not used
  wire [`RDN_LOOP_ST_W-1:0] loop_state;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [               1:0] loop_small;
  wire [               1:0] loop_end_hit;
  wire                      use_loop;
  wire [        WORD_W-1:0] loop_target;

  genvar loop_index;
  generate
    for (loop_index = 0; loop_index < 2; loop_index = loop_index + 1) begin : g_loop_pred
      wire [WORD_W-1:0] end_word;
      wire [      31:0] count_now;
      wire [WORD_W-1:0] last_word;

      assign end_word = loop_state[loop_index*96+34+:WORD_W];
      assign count_now = loop_state[loop_index*96+64+:32];
      assign last_word = end_word - 30'd1;
      assign loop_end_hit[loop_index] = (count_now != 32'd0) && !loop_small[loop_index] &&
          (last_word[WORD_W-1:3] == f1_packet) && (last_word[2:0] >= f1_offset);
    end
  endgenerate

  assign use_loop    = (loop_end_hit != 2'b00) && !f1_extra_reg && !f1_nopred_reg && !use_btb;
  assign loop_target = loop_end_hit[0] ? loop_state[31:2] : loop_state[127:98];

  // ===========================================================================
  // F1 lookup
  // ===========================================================================
  reg               f2_valid_reg;
  wire [       3:0] free_slots;
  wire              space_ok;
  wire              lk_valid;
  wire              lk_ready;
  wire [       1:0] lk_fault;
  wire              f1_look_fire;
  wire              f1_fault_fire;
  wire              f1_fire;
  wire              rewind;
  reg  [WORD_W-1:0] f1_next_word;
  reg               f1_next_extra;

  assign space_ok      = free_slots > {3'b000, f2_valid_reg};
  assign lk_valid      = enable && !f1_halt_reg && space_ok;
  // A lookup moves F1 on before its hit is known, and F2 rewinds a miss.
  assign f1_look_fire  = lk_valid && lk_ready && (lk_fault == `RDN_FILL_GOOD);
  assign f1_fault_fire = lk_valid && (lk_fault != `RDN_FILL_GOOD);
  assign f1_fire       = f1_look_fire || f1_fault_fire;

  always @(*) begin
    f1_next_extra = 1'b0;
    if (f1_extra_reg) begin
      f1_next_word = f1_target_reg;
    end else if (use_btb && btb_extra) begin
      f1_next_word  = {f1_packet + 1'b1, 3'd0};
      f1_next_extra = 1'b1;
    end else if (use_btb) begin
      f1_next_word = btb_target;
    end else if (use_loop) begin
      f1_next_word = loop_target;
    end else begin
      f1_next_word = {f1_packet + 1'b1, 3'd0};
    end
  end

  // ===========================================================================
  // F2 stage
  // ===========================================================================
  reg  [       1:0] f2_fault_reg;
  reg  [WORD_W-1:0] f2_word_reg;
  reg               f2_extra_reg;
  reg  [WORD_W-1:0] f2_target_reg;
  reg               f2_nopred_reg;
  reg               f2_pred_valid_reg;
  reg  [       2:0] f2_pred_offset_reg;
  reg  [WORD_W-1:0] f2_pred_target_reg;
  reg  [       4:0] f2_pred_index_reg;
  reg               f2_pred_extra_reg;

  wire [     255:0] f2_data;
  wire              f2_rewind;
  wire              f2_faulted;
  wire              wr_valid;

  assign f2_faulted = f2_fault_reg != `RDN_FILL_GOOD;
  assign rewind     = f2_valid_reg && !f2_faulted && f2_rewind;
  assign wr_valid   = f2_valid_reg && !rewind;

  always @(posedge clk) begin
    if (!pipe_rst_n) begin
      f2_valid_reg <= 1'b0;
      f2_fault_reg <= `RDN_FILL_GOOD;
    end else begin
      f2_valid_reg <= f1_fire && !flush && !rewind;
      f2_fault_reg <= f1_look_fire ? `RDN_FILL_GOOD : lk_fault;
    end
    if (f1_fire) begin
      f2_word_reg        <= f1_word_reg;
      f2_extra_reg       <= f1_extra_reg;
      f2_target_reg      <= f1_target_reg;
      f2_nopred_reg      <= f1_nopred_reg;
      f2_pred_valid_reg  <= use_btb;
      f2_pred_offset_reg <= btb_offset;
      f2_pred_target_reg <= btb_target;
      f2_pred_index_reg  <= btb_index;
      f2_pred_extra_reg  <= btb_extra;
    end
  end

  // ===========================================================================
  // F1 context update
  // ===========================================================================
  // A miss, check error or tag error in F2 sends F1 back to that packet
  // with the context it was fetched with; the packet behind it is dropped.
  always @(posedge clk) begin
    if (!pipe_rst_n) begin
      f1_word_reg   <= {WORD_W{1'b0}};
      f1_extra_reg  <= 1'b0;
      f1_target_reg <= {WORD_W{1'b0}};
      f1_nopred_reg <= 1'b0;
      f1_halt_reg   <= 1'b0;
    end else if (flush) begin
      f1_word_reg   <= flush_word;
      f1_extra_reg  <= 1'b0;
      f1_nopred_reg <= !redirect_ext;
      f1_halt_reg   <= 1'b0;
    end else if (rewind) begin
      f1_word_reg   <= f2_word_reg;
      f1_extra_reg  <= f2_extra_reg;
      f1_target_reg <= f2_target_reg;
      f1_nopred_reg <= f2_nopred_reg;
    end else begin
      // The target is used only while the extra packet is fetched, so it
      // is loaded in every other cycle, which keeps the BTB hit off its
      // enable.
      if (!f1_extra_reg) f1_target_reg <= btb_target;
      if (f1_fire) begin
        f1_word_reg   <= f1_next_word;
        f1_extra_reg  <= f1_next_extra;
        f1_nopred_reg <= 1'b0;

        // Fetch stops behind a failed fill until a redirect. The packet
        // after a predicted branch is the exception, because the aligner
        // may step over it.
        if (f1_fault_fire && !f1_extra_reg) f1_halt_reg <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // L1 cache
  // ===========================================================================
  rdn_l1i u_l1i (
      .clk          (clk),
      .rst_n        (rst_n),
      .lk_valid     (lk_valid),
      .lk_addr      (f1_packet),
      .lk_flush     (flush),
      .lk_ready     (lk_ready),
      .lk_fault     (lk_fault),
      .f2_data      (f2_data),
      .f2_rewind    (f2_rewind),
      .l1_req_valid (l1_req_valid),
      .l1_req_ready (l1_req_ready),
      .l1_req_addr  (l1_req_addr),
      .l1_req_kind  (l1_req_kind),
      .l1_rsp_valid (l1_rsp_valid),
      .l1_rsp_beat  (l1_rsp_beat),
      .l1_rsp_data  (l1_rsp_data),
      .l1_rsp_status(l1_rsp_status),
      .l1_cmd_valid (l1_cmd_valid),
      .l1_cmd_ready (l1_cmd_ready),
      .l1_cmd_op    (l1_cmd_op),
      .l1_cmd_force (l1_cmd_force),
      .l1_cmd_addr  (l1_cmd_addr),
      .l1_cmd_done  (l1_cmd_done),
      .err_valid    (err_valid),
      .err_uncorr   (err_uncorr),
      .err_synd     (err_synd),
      .err_addr     (err_addr)
  );

  // ===========================================================================
  // Fetch buffer and aligner
  // ===========================================================================
  wire fd_fault_next;

  rdn_fetch_align u_align (
      .clk             (clk),
      .rst_n           (pipe_rst_n),
      .flush           (flush),
      .flush_base      (wb_redirect_valid || start || resteer_valid),
      .flush_word      (flush_word),
      .flush_state_load(wb_redirect_valid || start),
      .flush_state     (flush_state),
      .ex_state_load   (ex_redirect_valid && !wb_redirect_valid),
      .ex_state        (ex_state),
      .kill            (ex_redirect_valid || wb_redirect_valid),
      .enable          (enable),
      .wr_valid        (wr_valid),
      .wr_packet       (f2_word_reg[WORD_W-1:3]),
      .wr_data         (f2_faulted ? 256'd0 : f2_data),
      .wr_fault        (f2_fault_reg),
      .wr_pred_valid   (f2_pred_valid_reg),
      .wr_pred_offset  (f2_pred_offset_reg),
      .wr_pred_target  (f2_pred_target_reg),
      .wr_pred_index   (f2_pred_index_reg),
      .wr_pred_extra   (f2_pred_extra_reg),
      .free_slots      (free_slots),
      .loop_state      (loop_state),
      .loop_small      (loop_small),
      .resteer_valid   (resteer_valid),
      .resteer_word    (resteer_word),
      .btb_drop_valid  (btb_drop_valid),
      .btb_drop_index  (btb_drop_index),
      .btb_trim_valid  (btb_trim_valid),
      .btb_trim_index  (btb_trim_index),
      .fd_valid        (fd_valid),
      .fd_ready        (fd_ready),
      .fd_pc           (fd_pc),
      .fd_syl          (fd_syl),
      .fd_count        (fd_count),
      .fd_nostop       (fd_nostop),
      .fd_fault        (fd_fault),
      .fd_fault_next   (fd_fault_next),
      .fd_next_pc      (fd_next_pc),
      .fd_pred_taken   (fd_pred_taken),
      .fd_loop_state   (fd_loop_state)
  );

  // ===========================================================================
  // Bus error report
  // ===========================================================================
  // The aligner halts behind a faulted bundle until a redirect, so this
  // register holds the line of the one faulted bundle that can reach WB. A
  // straddling bundle faults in the packet after its own, which is in the
  // next line when its own packet is the upper half of a line.
  wire [25:0] fault_line;
  reg  [25:0] fault_line_reg;
  reg         report_valid_reg;
  reg  [25:0] report_line_reg;

  assign fault_line = fd_pc[31:6] + {25'd0, fd_fault_next && fd_pc[5]};

  always @(posedge clk) begin
    if (fd_valid && fd_ready && (fd_fault == `RDN_FILL_BUS_ERROR)) fault_line_reg <= fault_line;
  end

  always @(posedge clk) begin
    if (!rst_n) report_valid_reg <= 1'b0;
    else report_valid_reg <= wb_bus_fault;
    if (wb_bus_fault) report_line_reg <= fault_line_reg;
  end

  assign l1_fault_valid = report_valid_reg;
  assign l1_fault_line  = report_line_reg;

endmodule
