// =============================================================================
// rdn_core.v : VLIW core with fetch, issue and execution slots
// =============================================================================
`include "rdn_defs.vh"
`include "rdn_core_defs.vh"

module rdn_core (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         core_run,
    input  wire         core_soft_reset,
    input  wire [ 31:0] core_boot_addr,
    input  wire         core_irq,
    input  wire [  1:0] instance_id,
    // L1 to L2
    output wire         l1_req_valid,
    input  wire         l1_req_ready,
    output wire [ 25:0] l1_req_addr,
    output wire [  1:0] l1_req_kind,
    input  wire         l1_rsp_valid,
    input  wire         l1_rsp_beat,
    input  wire [255:0] l1_rsp_data,
    input  wire [  1:0] l1_rsp_status,
    input  wire         l1_cmd_valid,
    output wire         l1_cmd_ready,
    input  wire [  2:0] l1_cmd_op,
    input  wire         l1_cmd_force,
    input  wire [ 25:0] l1_cmd_addr,
    output wire         l1_cmd_done,
    output wire         l1_fault_valid,
    output wire [ 25:0] l1_fault_line,
    // DMEM load ports
    output wire [  1:0] ld_req_valid,
    output wire [ 29:0] ld_req_addr,
    input  wire [  1:0] ld_gnt,
    input  wire [  1:0] ld_rsp_valid,
    input  wire [127:0] ld_rsp_data,
    input  wire [  3:0] ld_rsp_err,
    // store-buffer drain
    output wire         sb_req_valid,
    input  wire         sb_req_ready,
    output wire [ 14:0] sb_req_addr,
    output wire [ 63:0] sb_req_data,
    output wire [  7:0] sb_req_mask,
    output wire         sb_req_urgent,
    // register space
    output wire         mmio_req,
    output wire         mmio_write,
    output wire [ 19:0] mmio_addr,
    output wire [ 31:0] mmio_wdata,
    output wire [  3:0] mmio_wstrb,
    input  wire         mmio_ack,
    input  wire [ 31:0] mmio_rdata,
    input  wire         mmio_err,
    // L1 error events, sources 0 and 1
    output wire [  1:0] err_valid,
    output wire [  1:0] err_uncorr,
    output wire [ 15:0] err_synd,
    output wire [ 63:0] err_addr,
    // commit trace
    output wire         trace_valid,
    output wire [ 31:0] trace_pc,
    output wire         trace_exc,
    output wire [  4:0] trace_cause,
    output wire [  5:0] trace_gpr_we,
    output wire [ 29:0] trace_gpr_idx,
    output wire [191:0] trace_gpr_data,
    output wire [  1:0] trace_acc_we,
    output wire [  5:0] trace_acc_idx,
    output wire [143:0] trace_acc_data,
    output wire [  1:0] trace_areg_we,
    output wire [  9:0] trace_areg_idx,
    output wire [ 63:0] trace_areg_data,
    output wire [  1:0] trace_st_we,
    output wire [ 63:0] trace_st_addr,
    output wire [127:0] trace_st_data,
    output wire [  5:0] trace_st_size,
    output wire         trace_sr_we,
    output wire [  4:0] trace_sr_idx,
    output wire [ 31:0] trace_sr_data,
    output wire         trace_div_we,
    output wire [  4:0] trace_div_idx,
    output wire [ 31:0] trace_div_data
);

  // ===========================================================================
  // Pipeline reset
  // ===========================================================================
  // Soft reset holds the whole pipeline and every architectural register.
  // Fetch takes it on its own port so that the L1 keeps its lines and locks.
  wire                      pipe_rst_n = rst_n && !core_soft_reset;

  // ===========================================================================
  // Fetch to decode
  // ===========================================================================
  wire                      fd_valid;
  wire                      fd_ready;
  wire [              31:0] fd_pc;
  wire [             127:0] fd_syl;
  wire [               2:0] fd_count;
  wire                      fd_nostop;
  wire [               1:0] fd_fault;
  wire [              31:0] fd_next_pc;
  wire                      fd_pred_taken;
  wire [`RDN_LOOP_ST_W-1:0] fd_loop_state;
  wire                      ex_redirect_valid;
  wire [              31:0] ex_redirect_pc;
  wire                      ex_redirect_seq;
  wire [`RDN_LOOP_ST_W-1:0] ex_redirect_loop;
  wire                      wb_redirect_valid;
  wire [              31:0] wb_redirect_pc;
  wire [`RDN_LOOP_ST_W-1:0] arch_loop_state;
  wire                      btb_upd_valid;
  wire [              31:0] btb_upd_pc;
  wire [              31:0] btb_upd_target;
  wire                      btb_upd_taken;

  wire                      wb_bus_fault;

  assign wb_bus_fault = trace_exc && (trace_cause == `RDN_CAUSE_FETCH_BUS);

  rdn_fetch u_fetch (
      .clk              (clk),
      .rst_n            (rst_n),
      .core_run         (core_run),
      .core_soft_reset  (core_soft_reset),
      .core_boot_addr   (core_boot_addr),
      .l1_req_valid     (l1_req_valid),
      .l1_req_ready     (l1_req_ready),
      .l1_req_addr      (l1_req_addr),
      .l1_req_kind      (l1_req_kind),
      .l1_rsp_valid     (l1_rsp_valid),
      .l1_rsp_beat      (l1_rsp_beat),
      .l1_rsp_data      (l1_rsp_data),
      .l1_rsp_status    (l1_rsp_status),
      .l1_cmd_valid     (l1_cmd_valid),
      .l1_cmd_ready     (l1_cmd_ready),
      .l1_cmd_op        (l1_cmd_op),
      .l1_cmd_force     (l1_cmd_force),
      .l1_cmd_addr      (l1_cmd_addr),
      .l1_cmd_done      (l1_cmd_done),
      .l1_fault_valid   (l1_fault_valid),
      .l1_fault_line    (l1_fault_line),
      .fd_valid         (fd_valid),
      .fd_ready         (fd_ready),
      .fd_pc            (fd_pc),
      .fd_syl           (fd_syl),
      .fd_count         (fd_count),
      .fd_nostop        (fd_nostop),
      .fd_fault         (fd_fault),
      .fd_next_pc       (fd_next_pc),
      .fd_pred_taken    (fd_pred_taken),
      .fd_loop_state    (fd_loop_state),
      .ex_redirect_valid(ex_redirect_valid),
      .ex_redirect_pc   (ex_redirect_pc),
      .ex_redirect_seq  (ex_redirect_seq),
      .ex_redirect_loop (ex_redirect_loop),
      .wb_redirect_valid(wb_redirect_valid),
      .wb_redirect_pc   (wb_redirect_pc),
      .arch_loop_state  (arch_loop_state),
      .wb_bus_fault     (wb_bus_fault),
      .btb_upd_valid    (btb_upd_valid),
      .btb_upd_pc       (btb_upd_pc),
      .btb_upd_target   (btb_upd_target),
      .btb_upd_taken    (btb_upd_taken),
      .err_valid        (err_valid),
      .err_uncorr       (err_uncorr),
      .err_synd         (err_synd),
      .err_addr         (err_addr)
  );

  // ===========================================================================
  // Decode
  // ===========================================================================
  wire [   `RDN_CORE_SLOTS-1:0] dec_slot_valid;
  wire [`RDN_CORE_SLOTS*32-1:0] dec_slot_syl;
  wire [                   1:0] dec_ls;
  wire                          dec_ctrl;
  wire [                   7:0] dec_src_en;
  wire [                  39:0] dec_src_idx;
  wire [                   1:0] dec_acc_rd_en;
  wire [                   5:0] dec_acc_rd_idx;
  wire [                   5:0] dec_gpr_we;
  wire [                  29:0] dec_gpr_idx;
  wire [                  11:0] dec_gpr_cls;
  wire [                   1:0] dec_acc_we;
  wire [                   5:0] dec_acc_idx;
  wire [                   1:0] dec_mac;
  wire [                   1:0] dec_areg_we;
  wire [                   9:0] dec_areg_idx;
  wire                          dec_div;
  wire [                   4:0] dec_div_idx;
  wire [                   4:0] dec_cause;
  wire [                  31:0] dec_seq_pc;

  rdn_decode #(
      .DIV_EN(1)
  ) u_decode (
      .fd_pc         (fd_pc),
      .fd_syl        (fd_syl),
      .fd_count      (fd_count),
      .fd_nostop     (fd_nostop),
      .fd_fault      (fd_fault),
      .dec_slot_valid(dec_slot_valid),
      .dec_slot_syl  (dec_slot_syl),
      .dec_ls        (dec_ls),
      .dec_ctrl      (dec_ctrl),
      .dec_src_en    (dec_src_en),
      .dec_src_idx   (dec_src_idx),
      .dec_acc_rd_en (dec_acc_rd_en),
      .dec_acc_rd_idx(dec_acc_rd_idx),
      .dec_gpr_we    (dec_gpr_we),
      .dec_gpr_idx   (dec_gpr_idx),
      .dec_gpr_cls   (dec_gpr_cls),
      .dec_acc_we    (dec_acc_we),
      .dec_acc_idx   (dec_acc_idx),
      .dec_mac       (dec_mac),
      .dec_areg_we   (dec_areg_we),
      .dec_areg_idx  (dec_areg_idx),
      .dec_div       (dec_div),
      .dec_div_idx   (dec_div_idx),
      .dec_cause     (dec_cause),
      .dec_seq_pc    (dec_seq_pc)
  );

  // ===========================================================================
  // Issue and commit
  // ===========================================================================
  wire [ 39:0] rf_rd_gpr_idx;
  wire [255:0] rf_rd_gpr_data;
  wire [  7:0] rf_rd_gpr_ready;
  wire [ 23:0] rf_byp_gpr_we;
  wire [119:0] rf_byp_gpr_idx;
  wire [ 47:0] rf_byp_gpr_cls;
  wire [767:0] rf_byp_gpr_data;
  wire [  5:0] rf_wr_gpr_we;
  wire [ 29:0] rf_wr_gpr_idx;
  wire [191:0] rf_wr_gpr_data;
  wire         rf_div_we;
  wire [  4:0] rf_div_idx;
  wire [ 31:0] rf_div_data;
  wire [  5:0] rf_rd_acc_idx;
  wire [143:0] rf_rd_acc_data;
  wire [  1:0] rf_rd_acc_ready;
  wire [  5:0] rf_fly_acc_we;
  wire [ 17:0] rf_fly_acc_idx;
  wire [  5:0] rf_ex2_acc_idx;
  wire         rf_ex3_acc_load;
  wire [  3:0] rf_ex3_acc_fwd;
  wire [143:0] rf_ex3_acc_data;
  wire [  1:0] rf_wb_acc_we;
  wire [  5:0] rf_wb_acc_idx;
  wire [143:0] rf_wb_acc_data;
  wire         rf_wb_commit;
  wire [  5:0] rf_rd_areg_n;
  wire [255:0] rf_rd_areg_data;
  wire [  7:0] rf_byp_areg_we;
  wire [ 39:0] rf_byp_areg_idx;
  wire [255:0] rf_byp_areg_data;

  wire         mac_ex1_en;
  wire         mac_ex2_en;
  wire [ 63:0] mac_ex1_syl;
  wire [ 63:0] mac_ex1_a;
  wire [ 63:0] mac_ex1_b;
  wire [271:0] mac_ex1_mul_op;
  wire [143:0] mac_ex1_acc;
  wire [ 63:0] mac_ex1_result;
  wire [ 63:0] mac_ex2_result;
  wire [143:0] mac_ex3_acc_result;

  wire [  1:0] lsu_ex1_valid;
  wire [ 63:0] lsu_ex1_syl;
  wire [ 63:0] lsu_ex1_p;
  wire [ 63:0] lsu_ex1_m;
  wire [ 63:0] lsu_ex1_b;
  wire [ 63:0] lsu_ex1_l;
  wire [ 63:0] lsu_ex1_gpr;
  wire [127:0] lsu_ex1_sdata;
  wire         lsu_adv_ex2;
  wire         lsu_adv_ex3;
  wire         lsu_adv_wb;
  wire         lsu_flush_all;
  wire         lsu_wb_commit;
  wire [  1:0] lsu_ex1_aux_we;
  wire [  9:0] lsu_ex1_aux_idx;
  wire [ 63:0] lsu_ex1_aux_data;
  wire [ 63:0] lsu_ex1_gpr_data;
  wire [  9:0] lsu_ex1_exc;
  wire [ 63:0] lsu_ex1_badaddr;
  wire [  1:0] lsu_ex1_mmio;
  wire         lsu_stall_ex2;
  wire [127:0] lsu_ex3_ld_data;
  wire [  1:0] lsu_ex3_mc;
  wire         lsu_wb_mmio_go;
  wire         lsu_wb_stall;
  wire [ 31:0] lsu_wb_mmio_rdata;
  wire         lsu_wb_mmio_err;
  wire         lsu_sb_empty;

  wire         div_start;
  // only the function and destination fields reach the divider
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 31:0] div_syl;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 31:0] div_a;
  wire [ 31:0] div_b;
  wire         div_kill;
  wire         div_done;
  wire [ 31:0] div_result;

  rdn_issue u_issue (
      .clk               (clk),
      .rst_n             (pipe_rst_n),
      .core_run          (core_run),
      .core_irq          (core_irq),
      .instance_id       (instance_id),
      .fd_valid          (fd_valid),
      .fd_ready          (fd_ready),
      .fd_pc             (fd_pc),
      .fd_next_pc        (fd_next_pc),
      .fd_pred_taken     (fd_pred_taken),
      .fd_loop_state     (fd_loop_state),
      .ex_redirect_valid (ex_redirect_valid),
      .ex_redirect_pc    (ex_redirect_pc),
      .ex_redirect_seq   (ex_redirect_seq),
      .ex_redirect_loop  (ex_redirect_loop),
      .wb_redirect_valid (wb_redirect_valid),
      .wb_redirect_pc    (wb_redirect_pc),
      .arch_loop_state   (arch_loop_state),
      .btb_upd_valid     (btb_upd_valid),
      .btb_upd_pc        (btb_upd_pc),
      .btb_upd_target    (btb_upd_target),
      .btb_upd_taken     (btb_upd_taken),
      .dec_slot_valid    (dec_slot_valid),
      .dec_slot_syl      (dec_slot_syl),
      .dec_ls            (dec_ls),
      .dec_ctrl          (dec_ctrl),
      .dec_src_en        (dec_src_en),
      .dec_src_idx       (dec_src_idx),
      .dec_acc_rd_en     (dec_acc_rd_en),
      .dec_acc_rd_idx    (dec_acc_rd_idx),
      .dec_gpr_we        (dec_gpr_we),
      .dec_gpr_idx       (dec_gpr_idx),
      .dec_gpr_cls       (dec_gpr_cls),
      .dec_acc_we        (dec_acc_we),
      .dec_acc_idx       (dec_acc_idx),
      .dec_mac           (dec_mac),
      .dec_areg_we       (dec_areg_we),
      .dec_areg_idx      (dec_areg_idx),
      .dec_div           (dec_div),
      .dec_div_idx       (dec_div_idx),
      .dec_cause         (dec_cause),
      .dec_seq_pc        (dec_seq_pc),
      .rf_rd_gpr_idx     (rf_rd_gpr_idx),
      .rf_rd_gpr_data    (rf_rd_gpr_data),
      .rf_rd_gpr_ready   (rf_rd_gpr_ready),
      .rf_byp_gpr_we     (rf_byp_gpr_we),
      .rf_byp_gpr_idx    (rf_byp_gpr_idx),
      .rf_byp_gpr_cls    (rf_byp_gpr_cls),
      .rf_byp_gpr_data   (rf_byp_gpr_data),
      .rf_wr_gpr_we      (rf_wr_gpr_we),
      .rf_wr_gpr_idx     (rf_wr_gpr_idx),
      .rf_wr_gpr_data    (rf_wr_gpr_data),
      .rf_div_we         (rf_div_we),
      .rf_div_idx        (rf_div_idx),
      .rf_div_data       (rf_div_data),
      .rf_rd_acc_idx     (rf_rd_acc_idx),
      .rf_rd_acc_data    (rf_rd_acc_data),
      .rf_rd_acc_ready   (rf_rd_acc_ready),
      .rf_fly_acc_we     (rf_fly_acc_we),
      .rf_fly_acc_idx    (rf_fly_acc_idx),
      .rf_ex2_acc_idx    (rf_ex2_acc_idx),
      .rf_ex3_acc_load   (rf_ex3_acc_load),
      .rf_ex3_acc_fwd    (rf_ex3_acc_fwd),
      .rf_wb_acc_we      (rf_wb_acc_we),
      .rf_wb_acc_idx     (rf_wb_acc_idx),
      .rf_wb_acc_data    (rf_wb_acc_data),
      .rf_wb_commit      (rf_wb_commit),
      .rf_rd_areg_n      (rf_rd_areg_n),
      .rf_rd_areg_data   (rf_rd_areg_data),
      .rf_byp_areg_we    (rf_byp_areg_we),
      .rf_byp_areg_idx   (rf_byp_areg_idx),
      .rf_byp_areg_data  (rf_byp_areg_data),
      .mac_ex1_en        (mac_ex1_en),
      .mac_ex2_en        (mac_ex2_en),
      .mac_ex1_syl       (mac_ex1_syl),
      .mac_ex1_a         (mac_ex1_a),
      .mac_ex1_b         (mac_ex1_b),
      .mac_ex1_mul_op    (mac_ex1_mul_op),
      .mac_ex1_acc       (mac_ex1_acc),
      .mac_ex1_result    (mac_ex1_result),
      .mac_ex2_result    (mac_ex2_result),
      .mac_ex3_acc_result(mac_ex3_acc_result),
      .lsu_ex1_valid     (lsu_ex1_valid),
      .lsu_ex1_syl       (lsu_ex1_syl),
      .lsu_ex1_p         (lsu_ex1_p),
      .lsu_ex1_m         (lsu_ex1_m),
      .lsu_ex1_b         (lsu_ex1_b),
      .lsu_ex1_l         (lsu_ex1_l),
      .lsu_ex1_gpr       (lsu_ex1_gpr),
      .lsu_ex1_sdata     (lsu_ex1_sdata),
      .lsu_adv_ex2       (lsu_adv_ex2),
      .lsu_adv_ex3       (lsu_adv_ex3),
      .lsu_adv_wb        (lsu_adv_wb),
      .lsu_flush_all     (lsu_flush_all),
      .lsu_wb_commit     (lsu_wb_commit),
      .lsu_ex1_aux_we    (lsu_ex1_aux_we),
      .lsu_ex1_aux_idx   (lsu_ex1_aux_idx),
      .lsu_ex1_aux_data  (lsu_ex1_aux_data),
      .lsu_ex1_gpr_data  (lsu_ex1_gpr_data),
      .lsu_ex1_exc       (lsu_ex1_exc),
      .lsu_ex1_badaddr   (lsu_ex1_badaddr),
      .lsu_ex1_mmio      (lsu_ex1_mmio),
      .lsu_stall_ex2     (lsu_stall_ex2),
      .lsu_ex3_ld_data   (lsu_ex3_ld_data),
      .lsu_ex3_mc        (lsu_ex3_mc),
      .lsu_wb_mmio_go    (lsu_wb_mmio_go),
      .lsu_wb_stall      (lsu_wb_stall),
      .lsu_wb_mmio_rdata (lsu_wb_mmio_rdata),
      .lsu_wb_mmio_err   (lsu_wb_mmio_err),
      .lsu_sb_empty      (lsu_sb_empty),
      .div_start         (div_start),
      .div_syl           (div_syl),
      .div_a             (div_a),
      .div_b             (div_b),
      .div_kill          (div_kill),
      .div_done          (div_done),
      .div_result        (div_result),
      .trace_valid       (trace_valid),
      .trace_pc          (trace_pc),
      .trace_exc         (trace_exc),
      .trace_cause       (trace_cause),
      .trace_gpr_we      (trace_gpr_we),
      .trace_gpr_idx     (trace_gpr_idx),
      .trace_gpr_data    (trace_gpr_data),
      .trace_acc_we      (trace_acc_we),
      .trace_acc_idx     (trace_acc_idx),
      .trace_acc_data    (trace_acc_data),
      .trace_areg_we     (trace_areg_we),
      .trace_areg_idx    (trace_areg_idx),
      .trace_areg_data   (trace_areg_data),
      .trace_st_we       (trace_st_we),
      .trace_st_addr     (trace_st_addr),
      .trace_st_data     (trace_st_data),
      .trace_st_size     (trace_st_size),
      .trace_sr_we       (trace_sr_we),
      .trace_sr_idx      (trace_sr_idx),
      .trace_sr_data     (trace_sr_data),
      .trace_div_we      (trace_div_we),
      .trace_div_idx     (trace_div_idx),
      .trace_div_data    (trace_div_data)
  );

  // ===========================================================================
  // Register files
  // ===========================================================================
  rdn_regfile u_regfile (
      .clk          (clk),
      .rst_n        (pipe_rst_n),
      .rd_gpr_idx   (rf_rd_gpr_idx),
      .rd_gpr_data  (rf_rd_gpr_data),
      .rd_gpr_ready (rf_rd_gpr_ready),
      .byp_gpr_we   (rf_byp_gpr_we),
      .byp_gpr_idx  (rf_byp_gpr_idx),
      .byp_gpr_cls  (rf_byp_gpr_cls),
      .byp_gpr_data (rf_byp_gpr_data),
      .wr_gpr_we    (rf_wr_gpr_we),
      .wr_gpr_idx   (rf_wr_gpr_idx),
      .wr_gpr_data  (rf_wr_gpr_data),
      .div_we       (rf_div_we),
      .div_idx      (rf_div_idx),
      .div_data     (rf_div_data),
      .rd_acc_idx   (rf_rd_acc_idx),
      .rd_acc_data  (rf_rd_acc_data),
      .rd_acc_ready (rf_rd_acc_ready),
      .fly_acc_we   (rf_fly_acc_we),
      .fly_acc_idx  (rf_fly_acc_idx),
      .ex2_acc_idx  (rf_ex2_acc_idx),
      .ex3_acc_load (rf_ex3_acc_load),
      .ex3_acc_fwd  (rf_ex3_acc_fwd),
      .ex3_acc_data (rf_ex3_acc_data),
      .wb_acc_we    (rf_wb_acc_we),
      .wb_acc_idx   (rf_wb_acc_idx),
      .wb_acc_data  (rf_wb_acc_data),
      .wb_commit    (rf_wb_commit),
      .rd_areg_n    (rf_rd_areg_n),
      .rd_areg_data (rf_rd_areg_data),
      .byp_areg_we  (rf_byp_areg_we),
      .byp_areg_idx (rf_byp_areg_idx),
      .byp_areg_data(rf_byp_areg_data)
  );

  // ===========================================================================
  // MAC/ALU slots
  // ===========================================================================
  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_mac
      rdn_mac_alu u_mac_alu (
          .clk           (clk),
          .rst_n         (pipe_rst_n),
          .ex1_en        (mac_ex1_en),
          .ex2_en        (mac_ex2_en),
          .ex1_syl       (mac_ex1_syl[g*32+:32]),
          .ex1_a         (mac_ex1_a[g*32+:32]),
          .ex1_b         (mac_ex1_b[g*32+:32]),
          .ex1_mul_op    (mac_ex1_mul_op[g*136+:136]),
          .ex1_acc       (mac_ex1_acc[g*72+:72]),
          .ex3_acc       (rf_ex3_acc_data[g*72+:72]),
          .ex1_result    (mac_ex1_result[g*32+:32]),
          .ex2_result    (mac_ex2_result[g*32+:32]),
          .ex3_acc_result(mac_ex3_acc_result[g*72+:72])
      );
    end
  endgenerate

  // ===========================================================================
  // Divide and square root
  // ===========================================================================
  // Issue keeps its own busy, destination and pending state for the divider.
  /* verilator lint_off UNUSEDSIGNAL */
  wire       div_busy;
  wire [4:0] div_done_dest;
  /* verilator lint_on UNUSEDSIGNAL */

  rdn_divsqrt u_divsqrt (
      .clk      (clk),
      .rst_n    (pipe_rst_n),
      .start    (div_start),
      .func     (div_syl[2:0]),
      .dest     (div_syl[25:21]),
      .a        (div_a),
      .b        (div_b),
      .kill     (div_kill),
      .busy     (div_busy),
      .done     (div_done),
      .done_dest(div_done_dest),
      .result   (div_result)
  );

  // ===========================================================================
  // Load-store unit
  // ===========================================================================
  rdn_lsu u_lsu (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_reset   (core_soft_reset),
      .ex1_valid    (lsu_ex1_valid),
      .ex1_syl      (lsu_ex1_syl),
      .ex1_p        (lsu_ex1_p),
      .ex1_m        (lsu_ex1_m),
      .ex1_b        (lsu_ex1_b),
      .ex1_l        (lsu_ex1_l),
      .ex1_gpr      (lsu_ex1_gpr),
      .ex1_sdata    (lsu_ex1_sdata),
      .adv_ex2      (lsu_adv_ex2),
      .adv_ex3      (lsu_adv_ex3),
      .adv_wb       (lsu_adv_wb),
      .flush_all    (lsu_flush_all),
      .wb_commit    (lsu_wb_commit),
      .ex1_aux_we   (lsu_ex1_aux_we),
      .ex1_aux_idx  (lsu_ex1_aux_idx),
      .ex1_aux_data (lsu_ex1_aux_data),
      .ex1_gpr_data (lsu_ex1_gpr_data),
      .ex1_exc      (lsu_ex1_exc),
      .ex1_badaddr  (lsu_ex1_badaddr),
      .ex1_mmio     (lsu_ex1_mmio),
      .stall_ex2    (lsu_stall_ex2),
      .ex3_ld_data  (lsu_ex3_ld_data),
      .ex3_mc       (lsu_ex3_mc),
      .wb_mmio_go   (lsu_wb_mmio_go),
      .wb_stall     (lsu_wb_stall),
      .wb_mmio_rdata(lsu_wb_mmio_rdata),
      .wb_mmio_err  (lsu_wb_mmio_err),
      .sb_empty     (lsu_sb_empty),
      .ld_req_valid (ld_req_valid),
      .ld_req_addr  (ld_req_addr),
      .ld_gnt       (ld_gnt),
      .ld_rsp_valid (ld_rsp_valid),
      .ld_rsp_data  (ld_rsp_data),
      .ld_rsp_err   (ld_rsp_err),
      .sb_req_valid (sb_req_valid),
      .sb_req_ready (sb_req_ready),
      .sb_req_addr  (sb_req_addr),
      .sb_req_data  (sb_req_data),
      .sb_req_mask  (sb_req_mask),
      .sb_req_urgent(sb_req_urgent),
      .mmio_req     (mmio_req),
      .mmio_write   (mmio_write),
      .mmio_addr    (mmio_addr),
      .mmio_wdata   (mmio_wdata),
      .mmio_wstrb   (mmio_wstrb),
      .mmio_ack     (mmio_ack),
      .mmio_rdata   (mmio_rdata),
      .mmio_err     (mmio_err)
  );

endmodule
