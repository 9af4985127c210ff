// =============================================================================
// rdn_dsp_top.v : Redondo-DSP subsystem top level
// =============================================================================

`include "rdn_defs.vh"

module rdn_dsp_top (
    input          clk,
    input          rst_n,
    input          mclk,
    input          mclk_rst_n,
    input  [  1:0] instance_id,
    // APB4 slave
    input  [ 19:0] s_apb_paddr,
    input          s_apb_psel,
    input          s_apb_penable,
    input          s_apb_pwrite,
    input  [ 31:0] s_apb_pwdata,
    input  [  3:0] s_apb_pstrb,
    input  [  2:0] s_apb_pprot,
    output [ 31:0] s_apb_prdata,
    output         s_apb_pready,
    output         s_apb_pslverr,
    // AXI4 master
    output [  3:0] m_axi_awid,
    output [ 31:0] m_axi_awaddr,
    output [  7:0] m_axi_awlen,
    output [  2:0] m_axi_awsize,
    output [  1:0] m_axi_awburst,
    output         m_axi_awlock,
    output [  3:0] m_axi_awcache,
    output [  2:0] m_axi_awprot,
    output         m_axi_awvalid,
    input          m_axi_awready,
    output [127:0] m_axi_wdata,
    output [ 15:0] m_axi_wstrb,
    output         m_axi_wlast,
    output         m_axi_wvalid,
    input          m_axi_wready,
    input  [  3:0] m_axi_bid,
    input  [  1:0] m_axi_bresp,
    input          m_axi_bvalid,
    output         m_axi_bready,
    output [  3:0] m_axi_arid,
    output [ 31:0] m_axi_araddr,
    output [  7:0] m_axi_arlen,
    output [  2:0] m_axi_arsize,
    output [  1:0] m_axi_arburst,
    output         m_axi_arlock,
    output [  3:0] m_axi_arcache,
    output [  2:0] m_axi_arprot,
    output         m_axi_arvalid,
    input          m_axi_arready,
    input  [  3:0] m_axi_rid,
    input  [127:0] m_axi_rdata,
    input  [  1:0] m_axi_rresp,
    input          m_axi_rlast,
    input          m_axi_rvalid,
    output         m_axi_rready,
    // TDM ports
    input  [  3:0] tdm_bclk_i,
    output [  3:0] tdm_bclk_o,
    output [  3:0] tdm_bclk_oe,
    input  [  3:0] tdm_fsync_i,
    output [  3:0] tdm_fsync_o,
    output [  3:0] tdm_fsync_oe,
    input  [  3:0] tdm_sdin,
    output [  3:0] tdm_sdout,
    output [  3:0] tdm_sdout_oe,
    // system
    output         irq_host,
    output         fault_correctable,
    output         fault_uncorrectable
);

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam PORTS        = 4;
  localparam WINDOWS      = 16;
  localparam WORD_W       = 32;
  localparam DMEM_AW      = `RDN_DMEM_WORD_ADDR_W;
  localparam ERR_N        = `RDN_ERR_SRC_N;
  localparam SYND_W       = `RDN_ERR_SYND_W;
  localparam [15:0] WIN_PRESENT = 16'h03FF;

  // ===========================================================================
  // Resets
  // ===========================================================================
  wire core_rst_n;
  wire mclk_sync_rst_n;

  rdn_reset_sync u_core_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n)
  );

  rdn_reset_sync u_mclk_rst_sync (
      .clk      (mclk),
      .rst_in_n (mclk_rst_n),
      .rst_out_n(mclk_sync_rst_n)
  );

  // ===========================================================================
  // Register bus
  // ===========================================================================
  wire                        rb_req;
  wire                        rb_write;
  wire [`RDN_RB_ADDR_W-1:0]   rb_addr;
  wire [WORD_W-1:0]           rb_wdata;
  wire [3:0]                  rb_wstrb;
  wire [WINDOWS-1:0]          rb_unit_ack;
  wire [WINDOWS*WORD_W-1:0]   rb_unit_rdata;
  wire [WINDOWS-1:0]          rb_unit_err;

  wire                        l2_rb_ack;
  wire [WORD_W-1:0]           l2_rb_rdata;
  wire                        l2_rb_err;
  wire                        dmem_rb_ack;
  wire [WORD_W-1:0]           dmem_rb_rdata;
  wire                        dmem_rb_err;
  wire [PORTS-1:0]            tdm_rb_ack;
  wire [PORTS*WORD_W-1:0]     tdm_rb_rdata;
  wire [PORTS-1:0]            tdm_rb_err;
  wire                        dma_rb_ack;
  wire [WORD_W-1:0]           dma_rb_rdata;
  wire                        dma_rb_err;
  wire                        asrc_rb_ack;
  wire [WORD_W-1:0]           asrc_rb_rdata;
  wire                        asrc_rb_err;

  // windows 0 and 1 answer inside the control unit
  assign rb_unit_ack   = {6'd0, asrc_rb_ack, dma_rb_ack, tdm_rb_ack, dmem_rb_ack, l2_rb_ack, 2'd0};
  assign rb_unit_err   = {6'd0, asrc_rb_err, dma_rb_err, tdm_rb_err, dmem_rb_err, l2_rb_err, 2'd0};
  assign rb_unit_rdata = {{6 * WORD_W{1'b0}},
                          asrc_rb_rdata,
                          dma_rb_rdata,
                          tdm_rb_rdata,
                          dmem_rb_rdata,
                          l2_rb_rdata,
                          {2 * WORD_W{1'b0}}};

  // ===========================================================================
  // Error events and interrupts
  // ===========================================================================
  wire [1:0]                  core_err_valid;
  wire [1:0]                  core_err_uncorr;
  wire [2*SYND_W-1:0]         core_err_synd;
  wire [2*32-1:0]             core_err_addr;

  wire                        l2_err_data_valid;
  wire                        l2_err_data_uncorr;
  wire [SYND_W-1:0]           l2_err_data_synd;
  wire [31:0]                 l2_err_data_addr;
  wire                        l2_err_tag_valid;
  wire                        l2_err_tag_uncorr;
  wire [SYND_W-1:0]           l2_err_tag_synd;
  wire [31:0]                 l2_err_tag_addr;
  wire                        l2_err_bus_valid;
  wire                        l2_err_bus_uncorr;
  wire [SYND_W-1:0]           l2_err_bus_synd;
  wire [31:0]                 l2_err_bus_addr;
  wire                        l2_err_lock_valid;
  wire                        l2_err_lock_uncorr;
  wire [SYND_W-1:0]           l2_err_lock_synd;
  wire [31:0]                 l2_err_lock_addr;

  wire [2:0]                  dmem_err_valid;
  wire [2:0]                  dmem_err_uncorr;
  wire [3*SYND_W-1:0]         dmem_err_synd;
  wire [3*32-1:0]             dmem_err_addr;

  wire [PORTS-1:0]            tdm_err_valid;
  wire [PORTS-1:0]            tdm_err_uncorr;
  wire [PORTS*SYND_W-1:0]     tdm_err_synd;
  wire [PORTS*32-1:0]         tdm_err_addr;
  wire [PORTS-1:0]            tdm_irq;

  wire                        dma_err_valid;
  wire                        dma_err_uncorr;
  wire [SYND_W-1:0]           dma_err_synd;
  wire [31:0]                 dma_err_addr;
  wire [15:0]                 dma_irq;
  wire                        asrc_err_valid;
  wire                        asrc_err_uncorr;
  wire [SYND_W-1:0]           asrc_err_synd;
  wire [31:0]                 asrc_err_addr;
  wire                        asrc_irq;

  wire [ERR_N-1:0]            err_valid;
  wire [ERR_N-1:0]            err_uncorr;
  wire [ERR_N*SYND_W-1:0]     err_synd;
  wire [ERR_N*32-1:0]         err_addr;
  wire [`RDN_IRQ_N-1:0]       irq_src;

  // sources in RDN_ERR_* order; the core (14) is idle
  assign err_valid  = {l2_err_lock_valid, 1'b0, asrc_err_valid, dma_err_valid, tdm_err_valid,
                       dmem_err_valid, l2_err_bus_valid, l2_err_tag_valid,
                       l2_err_data_valid, core_err_valid};
  assign err_uncorr = {l2_err_lock_uncorr, 1'b0, asrc_err_uncorr, dma_err_uncorr, tdm_err_uncorr,
                       dmem_err_uncorr, l2_err_bus_uncorr, l2_err_tag_uncorr,
                       l2_err_data_uncorr, core_err_uncorr};
  assign err_synd   = {l2_err_lock_synd, {SYND_W{1'b0}}, asrc_err_synd, dma_err_synd, tdm_err_synd,
                       dmem_err_synd, l2_err_bus_synd, l2_err_tag_synd,
                       l2_err_data_synd, core_err_synd};
  assign err_addr   = {l2_err_lock_addr, 32'd0, asrc_err_addr, dma_err_addr, tdm_err_addr,
                       dmem_err_addr, l2_err_bus_addr, l2_err_tag_addr,
                       l2_err_data_addr, core_err_addr};

  // sources 21 to 25 are raised inside the control unit
  assign irq_src = {11'd0, asrc_irq, tdm_irq, dma_irq};

  // ===========================================================================
  // Control unit
  // ===========================================================================
  wire        core_run;
  wire        core_soft_reset;
  wire [31:0] core_boot_addr;
  wire        core_irq;
  wire        mmio_req;
  wire        mmio_write;
  wire [19:0] mmio_addr;
  wire [31:0] mmio_wdata;
  wire [3:0]  mmio_wstrb;
  wire        mmio_ack;
  wire [31:0] mmio_rdata;
  wire        mmio_err;

  rdn_ctrl #(
      .WIN_PRESENT(WIN_PRESENT)
  ) u_ctrl (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .instance_id        (instance_id),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .mmio_req           (mmio_req),
      .mmio_write         (mmio_write),
      .mmio_addr          (mmio_addr),
      .mmio_wdata         (mmio_wdata),
      .mmio_wstrb         (mmio_wstrb),
      .mmio_ack           (mmio_ack),
      .mmio_rdata         (mmio_rdata),
      .mmio_err           (mmio_err),
      .rb_req             (rb_req),
      .rb_write           (rb_write),
      .rb_addr            (rb_addr),
      .rb_wdata           (rb_wdata),
      .rb_wstrb           (rb_wstrb),
      .rb_unit_ack        (rb_unit_ack),
      .rb_unit_rdata      (rb_unit_rdata),
      .rb_unit_err        (rb_unit_err),
      .core_run           (core_run),
      .core_soft_reset    (core_soft_reset),
      .core_boot_addr     (core_boot_addr),
      .core_irq           (core_irq),
      .irq_src            (irq_src),
      .irq_host           (irq_host),
      .err_valid          (err_valid),
      .err_uncorr         (err_uncorr),
      .err_synd           (err_synd),
      .err_addr           (err_addr),
      .fault_correctable  (fault_correctable),
      .fault_uncorrectable(fault_uncorrectable)
  );

  // ===========================================================================
  // Core
  // ===========================================================================
  wire         l1_req_valid;
  wire         l1_req_ready;
  wire [25:0]  l1_req_addr;
  wire [1:0]   l1_req_kind;
  wire         l1_rsp_valid;
  wire         l1_rsp_beat;
  wire [255:0] l1_rsp_data;
  wire [1:0]   l1_rsp_status;
  wire         l1_cmd_valid;
  wire         l1_cmd_ready;
  wire [2:0]   l1_cmd_op;
  wire         l1_cmd_force;
  wire [25:0]  l1_cmd_addr;
  wire         l1_cmd_done;
  wire         l1_fault_valid;
  wire [25:0]  l1_fault_line;

  wire [1:0]         ld_req_valid;
  wire [2*DMEM_AW-1:0] ld_req_addr;
  wire [1:0]         ld_gnt;
  wire [1:0]         ld_rsp_valid;
  wire [127:0]       ld_rsp_data;
  wire [3:0]         ld_rsp_err;
  wire               sb_req_valid;
  wire               sb_req_ready;
  wire [DMEM_AW-1:0] sb_req_addr;
  wire [63:0]        sb_req_data;
  wire [7:0]         sb_req_mask;
  wire               sb_req_urgent;

  // The commit trace is read only by the testbench.
  /* verilator lint_off UNUSEDSIGNAL */
  wire         trace_valid;
  wire [31:0]  trace_pc;
  wire         trace_exc;
  wire [4:0]   trace_cause;
  wire [5:0]   trace_gpr_we;
  wire [29:0]  trace_gpr_idx;
  wire [191:0] trace_gpr_data;
  wire [1:0]   trace_acc_we;
  wire [5:0]   trace_acc_idx;
  wire [143:0] trace_acc_data;
  wire [1:0]   trace_areg_we;
  wire [9:0]   trace_areg_idx;
  wire [63:0]  trace_areg_data;
  wire [1:0]   trace_st_we;
  wire [63:0]  trace_st_addr;
  wire [127:0] trace_st_data;
  wire [5:0]   trace_st_size;
  wire         trace_sr_we;
  wire [4:0]   trace_sr_idx;
  wire [31:0]  trace_sr_data;
  wire         trace_div_we;
  wire [4:0]   trace_div_idx;
  wire [31:0]  trace_div_data;
  /* verilator lint_on UNUSEDSIGNAL */

  rdn_core u_core (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .core_run       (core_run),
      .core_soft_reset(core_soft_reset),
      .core_boot_addr (core_boot_addr),
      .core_irq       (core_irq),
      .instance_id    (instance_id),
      .l1_req_valid   (l1_req_valid),
      .l1_req_ready   (l1_req_ready),
      .l1_req_addr    (l1_req_addr),
      .l1_req_kind    (l1_req_kind),
      .l1_rsp_valid   (l1_rsp_valid),
      .l1_rsp_beat    (l1_rsp_beat),
      .l1_rsp_data    (l1_rsp_data),
      .l1_rsp_status  (l1_rsp_status),
      .l1_cmd_valid   (l1_cmd_valid),
      .l1_cmd_ready   (l1_cmd_ready),
      .l1_cmd_op      (l1_cmd_op),
      .l1_cmd_force   (l1_cmd_force),
      .l1_cmd_addr    (l1_cmd_addr),
      .l1_cmd_done    (l1_cmd_done),
      .l1_fault_valid (l1_fault_valid),
      .l1_fault_line  (l1_fault_line),
      .ld_req_valid   (ld_req_valid),
      .ld_req_addr    (ld_req_addr),
      .ld_gnt         (ld_gnt),
      .ld_rsp_valid   (ld_rsp_valid),
      .ld_rsp_data    (ld_rsp_data),
      .ld_rsp_err     (ld_rsp_err),
      .sb_req_valid   (sb_req_valid),
      .sb_req_ready   (sb_req_ready),
      .sb_req_addr    (sb_req_addr),
      .sb_req_data    (sb_req_data),
      .sb_req_mask    (sb_req_mask),
      .sb_req_urgent  (sb_req_urgent),
      .mmio_req       (mmio_req),
      .mmio_write     (mmio_write),
      .mmio_addr      (mmio_addr),
      .mmio_wdata     (mmio_wdata),
      .mmio_wstrb     (mmio_wstrb),
      .mmio_ack       (mmio_ack),
      .mmio_rdata     (mmio_rdata),
      .mmio_err       (mmio_err),
      .err_valid      (core_err_valid),
      .err_uncorr     (core_err_uncorr),
      .err_synd       (core_err_synd),
      .err_addr       (core_err_addr),
      .trace_valid    (trace_valid),
      .trace_pc       (trace_pc),
      .trace_exc      (trace_exc),
      .trace_cause    (trace_cause),
      .trace_gpr_we   (trace_gpr_we),
      .trace_gpr_idx  (trace_gpr_idx),
      .trace_gpr_data (trace_gpr_data),
      .trace_acc_we   (trace_acc_we),
      .trace_acc_idx  (trace_acc_idx),
      .trace_acc_data (trace_acc_data),
      .trace_areg_we  (trace_areg_we),
      .trace_areg_idx (trace_areg_idx),
      .trace_areg_data(trace_areg_data),
      .trace_st_we    (trace_st_we),
      .trace_st_addr  (trace_st_addr),
      .trace_st_data  (trace_st_data),
      .trace_st_size  (trace_st_size),
      .trace_sr_we    (trace_sr_we),
      .trace_sr_idx   (trace_sr_idx),
      .trace_sr_data  (trace_sr_data),
      .trace_div_we   (trace_div_we),
      .trace_div_idx  (trace_div_idx),
      .trace_div_data (trace_div_data)
  );

  // ===========================================================================
  // L2 cache
  // ===========================================================================
  wire         l2_ar_valid;
  wire         l2_ar_ready;
  wire [1:0]   l2_ar_id;
  wire [31:0]  l2_ar_addr;
  wire         l2_r_valid;
  wire         l2_r_ready;
  wire [1:0]   l2_r_id;
  wire [127:0] l2_r_data;
  wire [1:0]   l2_r_resp;
  wire         l2_r_last;

  rdn_l2 u_l2 (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .l1_req_valid   (l1_req_valid),
      .l1_req_ready   (l1_req_ready),
      .l1_req_addr    (l1_req_addr),
      .l1_req_kind    (l1_req_kind),
      .l1_rsp_valid   (l1_rsp_valid),
      .l1_rsp_beat    (l1_rsp_beat),
      .l1_rsp_data    (l1_rsp_data),
      .l1_rsp_status  (l1_rsp_status),
      .l1_cmd_valid   (l1_cmd_valid),
      .l1_cmd_ready   (l1_cmd_ready),
      .l1_cmd_op      (l1_cmd_op),
      .l1_cmd_force   (l1_cmd_force),
      .l1_cmd_addr    (l1_cmd_addr),
      .l1_cmd_done    (l1_cmd_done),
      .l1_fault_valid (l1_fault_valid),
      .l1_fault_line  (l1_fault_line),
      .l2_ar_valid    (l2_ar_valid),
      .l2_ar_ready    (l2_ar_ready),
      .l2_ar_id       (l2_ar_id),
      .l2_ar_addr     (l2_ar_addr),
      .l2_r_valid     (l2_r_valid),
      .l2_r_ready     (l2_r_ready),
      .l2_r_id        (l2_r_id),
      .l2_r_data      (l2_r_data),
      .l2_r_resp      (l2_r_resp),
      .l2_r_last      (l2_r_last),
      .rb_req         (rb_req),
      .rb_write       (rb_write),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_wstrb       (rb_wstrb),
      .rb_ack         (l2_rb_ack),
      .rb_rdata       (l2_rb_rdata),
      .rb_err         (l2_rb_err),
      .err_data_valid (l2_err_data_valid),
      .err_data_uncorr(l2_err_data_uncorr),
      .err_data_synd  (l2_err_data_synd),
      .err_data_addr  (l2_err_data_addr),
      .err_tag_valid  (l2_err_tag_valid),
      .err_tag_uncorr (l2_err_tag_uncorr),
      .err_tag_synd   (l2_err_tag_synd),
      .err_tag_addr   (l2_err_tag_addr),
      .err_bus_valid  (l2_err_bus_valid),
      .err_bus_uncorr (l2_err_bus_uncorr),
      .err_bus_synd   (l2_err_bus_synd),
      .err_bus_addr   (l2_err_bus_addr),
      .err_lock_valid (l2_err_lock_valid),
      .err_lock_uncorr(l2_err_lock_uncorr),
      .err_lock_synd  (l2_err_lock_synd),
      .err_lock_addr  (l2_err_lock_addr)
  );

  // ===========================================================================
  // AXI master
  // ===========================================================================
  wire         dma_ar_valid;
  wire         dma_ar_ready;
  wire [1:0]   dma_ar_id;
  wire [31:0]  dma_ar_addr;
  wire [7:0]   dma_ar_len;
  wire         dma_r_valid;
  wire         dma_r_ready;
  wire [1:0]   dma_r_id;
  wire [127:0] dma_r_data;
  wire [1:0]   dma_r_resp;
  wire         dma_r_last;
  wire         dma_aw_valid;
  wire         dma_aw_ready;
  wire [1:0]   dma_aw_id;
  wire [31:0]  dma_aw_addr;
  wire [7:0]   dma_aw_len;
  wire         dma_w_valid;
  wire         dma_w_ready;
  wire [127:0] dma_w_data;
  wire [15:0]  dma_w_strb;
  wire         dma_w_last;
  wire         dma_b_valid;
  wire         dma_b_ready;
  wire [1:0]   dma_b_id;
  wire [1:0]   dma_b_resp;

  rdn_axi_master u_axi (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .l2_ar_valid  (l2_ar_valid),
      .l2_ar_ready  (l2_ar_ready),
      .l2_ar_id     (l2_ar_id),
      .l2_ar_addr   (l2_ar_addr),
      .l2_r_valid   (l2_r_valid),
      .l2_r_ready   (l2_r_ready),
      .l2_r_id      (l2_r_id),
      .l2_r_data    (l2_r_data),
      .l2_r_resp    (l2_r_resp),
      .l2_r_last    (l2_r_last),
      .dma_ar_valid (dma_ar_valid),
      .dma_ar_ready (dma_ar_ready),
      .dma_ar_id    (dma_ar_id),
      .dma_ar_addr  (dma_ar_addr),
      .dma_ar_len   (dma_ar_len),
      .dma_r_valid  (dma_r_valid),
      .dma_r_ready  (dma_r_ready),
      .dma_r_id     (dma_r_id),
      .dma_r_data   (dma_r_data),
      .dma_r_resp   (dma_r_resp),
      .dma_r_last   (dma_r_last),
      .dma_aw_valid (dma_aw_valid),
      .dma_aw_ready (dma_aw_ready),
      .dma_aw_id    (dma_aw_id),
      .dma_aw_addr  (dma_aw_addr),
      .dma_aw_len   (dma_aw_len),
      .dma_w_valid  (dma_w_valid),
      .dma_w_ready  (dma_w_ready),
      .dma_w_data   (dma_w_data),
      .dma_w_strb   (dma_w_strb),
      .dma_w_last   (dma_w_last),
      .dma_b_valid  (dma_b_valid),
      .dma_b_ready  (dma_b_ready),
      .dma_b_id     (dma_b_id),
      .dma_b_resp   (dma_b_resp),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // ===========================================================================
  // Data memory
  // ===========================================================================
  wire               dmem_dma_req_valid;
  wire               dmem_dma_req_ready;
  wire               dmem_dma_req_write;
  wire [DMEM_AW-1:0] dmem_dma_req_addr;
  wire [63:0]        dmem_dma_req_wdata;
  wire [7:0]         dmem_dma_req_mask;
  wire               dmem_dma_rsp_valid;
  wire [63:0]        dmem_dma_rsp_data;
  wire [1:0]         dmem_dma_rsp_err;

  rdn_dmem u_dmem (
      .clk          (clk),
      .rst_n        (core_rst_n),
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
      .dma_req_valid(dmem_dma_req_valid),
      .dma_req_ready(dmem_dma_req_ready),
      .dma_req_write(dmem_dma_req_write),
      .dma_req_addr (dmem_dma_req_addr),
      .dma_req_wdata(dmem_dma_req_wdata),
      .dma_req_mask (dmem_dma_req_mask),
      .dma_rsp_valid(dmem_dma_rsp_valid),
      .dma_rsp_data (dmem_dma_rsp_data),
      .dma_rsp_err  (dmem_dma_rsp_err),
      .rb_req       (rb_req),
      .rb_write     (rb_write),
      .rb_addr      (rb_addr),
      .rb_wdata     (rb_wdata),
      .rb_wstrb     (rb_wstrb),
      .rb_ack       (dmem_rb_ack),
      .rb_rdata     (dmem_rb_rdata),
      .rb_err       (dmem_rb_err),
      .err_valid    (dmem_err_valid),
      .err_uncorr   (dmem_err_uncorr),
      .err_synd     (dmem_err_synd),
      .err_addr     (dmem_err_addr)
  );

  // ===========================================================================
  // TDM ports
  // ===========================================================================
  wire [PORTS-1:0]        rx_valid;
  wire [PORTS-1:0]        rx_ready;
  wire [PORTS*32-1:0]     rx_data;
  wire [PORTS-1:0]        rx_par;
  wire [PORTS-1:0]        rx_last;
  wire [PORTS-1:0]        tx_valid;
  wire [PORTS-1:0]        tx_ready;
  wire [PORTS-1:0]        tx_closed;
  wire [PORTS*32-1:0]     tx_data;
  wire [PORTS-1:0]        tx_par;
  wire [PORTS-1:0]        tx_last;
  wire [PORTS-1:0]        frame_event;
  wire [PORTS*32-1:0]     frame_time;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_tdm
      localparam [3:0] WINDOW = `RDN_WIN_TDM0 + port;

      rdn_tdm_port #(
          .WINDOW(WINDOW)
      ) u_tdm (
          .clk            (clk),
          .rst_n          (core_rst_n),
          .mclk           (mclk),
          .mclk_rst_n     (mclk_sync_rst_n),
          .rb_req         (rb_req),
          .rb_write       (rb_write),
          .rb_addr        (rb_addr),
          .rb_wdata       (rb_wdata),
          .rb_wstrb       (rb_wstrb),
          .rb_ack         (tdm_rb_ack[port]),
          .rb_rdata       (tdm_rb_rdata[port*WORD_W+:WORD_W]),
          .rb_err         (tdm_rb_err[port]),
          .m_rx_valid     (rx_valid[port]),
          .m_rx_ready     (rx_ready[port]),
          .m_rx_data      (rx_data[port*32+:32]),
          .m_rx_par       (rx_par[port]),
          .m_rx_last      (rx_last[port]),
          .s_tx_valid     (tx_valid[port]),
          .s_tx_ready     (tx_ready[port]),
          .s_tx_closed    (tx_closed[port]),
          .s_tx_data      (tx_data[port*32+:32]),
          .s_tx_par       (tx_par[port]),
          .s_tx_last      (tx_last[port]),
          .tdm_frame_event(frame_event[port]),
          .tdm_frame_time (frame_time[port*32+:32]),
          .err_valid      (tdm_err_valid[port]),
          .err_uncorr     (tdm_err_uncorr[port]),
          .err_synd       (tdm_err_synd[port*SYND_W+:SYND_W]),
          .err_addr       (tdm_err_addr[port*32+:32]),
          .irq            (tdm_irq[port]),
          .tdm_bclk_i     (tdm_bclk_i[port]),
          .tdm_bclk_o     (tdm_bclk_o[port]),
          .tdm_bclk_oe    (tdm_bclk_oe[port]),
          .tdm_fsync_i    (tdm_fsync_i[port]),
          .tdm_fsync_o    (tdm_fsync_o[port]),
          .tdm_fsync_oe   (tdm_fsync_oe[port]),
          .tdm_sdin       (tdm_sdin[port]),
          .tdm_sdout      (tdm_sdout[port]),
          .tdm_sdout_oe   (tdm_sdout_oe[port])
      );
    end
  endgenerate

  // ===========================================================================
  // Audio DMA
  // ===========================================================================
  // endpoints 0 to 3 are the ports, 4 to 7 the converter groups
  localparam ENDPOINTS = 8;
  localparam GROUPS = 4;

  wire [GROUPS-1:0]       asrc_in_ready;
  wire [GROUPS-1:0]       asrc_in_closed;
  wire [GROUPS-1:0]       asrc_out_valid;
  wire [GROUPS*32-1:0]    asrc_out_data;
  wire [GROUPS-1:0]       asrc_out_par;
  wire [GROUPS-1:0]       asrc_out_last;

  wire [ENDPOINTS-1:0]    ep_src_valid;
  wire [ENDPOINTS-1:0]    ep_src_ready;
  wire [ENDPOINTS*32-1:0] ep_src_data;
  wire [ENDPOINTS-1:0]    ep_src_par;
  wire [ENDPOINTS-1:0]    ep_src_last;
  wire [ENDPOINTS-1:0]    ep_snk_valid;
  wire [ENDPOINTS-1:0]    ep_snk_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // the sink payload is the same on every sink, so the converter reads the
  // copy of endpoint 4 and the copies above it are left open
  wire [ENDPOINTS*32-1:0] ep_snk_data;
  wire [ENDPOINTS-1:0]    ep_snk_par;
  wire [ENDPOINTS-1:0]    ep_snk_last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ep_src_valid = {asrc_out_valid, rx_valid};
  assign ep_src_data  = {asrc_out_data, rx_data};
  assign ep_src_par   = {asrc_out_par, rx_par};
  assign ep_src_last  = {asrc_out_last, rx_last};
  assign rx_ready     = ep_src_ready[PORTS-1:0];

  assign tx_valid     = ep_snk_valid[PORTS-1:0];
  assign tx_data      = ep_snk_data[PORTS*32-1:0];
  assign tx_par       = ep_snk_par[PORTS-1:0];
  assign tx_last      = ep_snk_last[PORTS-1:0];
  assign ep_snk_ready = {asrc_in_ready, tx_ready};

  rdn_dma u_dma (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .rb_req       (rb_req),
      .rb_write     (rb_write),
      .rb_addr      (rb_addr),
      .rb_wdata     (rb_wdata),
      .rb_wstrb     (rb_wstrb),
      .rb_ack       (dma_rb_ack),
      .rb_rdata     (dma_rb_rdata),
      .rb_err       (dma_rb_err),
      .s_ep_valid   (ep_src_valid),
      .s_ep_ready   (ep_src_ready),
      .s_ep_data    (ep_src_data),
      .s_ep_par     (ep_src_par),
      .s_ep_last    (ep_src_last),
      .m_ep_valid   (ep_snk_valid),
      .m_ep_ready   (ep_snk_ready),
      .m_ep_closed  ({asrc_in_closed, tx_closed}),
      .m_ep_data    (ep_snk_data),
      .m_ep_par     (ep_snk_par),
      .m_ep_last    (ep_snk_last),
      .dma_req_valid(dmem_dma_req_valid),
      .dma_req_ready(dmem_dma_req_ready),
      .dma_req_write(dmem_dma_req_write),
      .dma_req_addr (dmem_dma_req_addr),
      .dma_req_wdata(dmem_dma_req_wdata),
      .dma_req_mask (dmem_dma_req_mask),
      .dma_rsp_valid(dmem_dma_rsp_valid),
      .dma_rsp_data (dmem_dma_rsp_data),
      .dma_rsp_err  (dmem_dma_rsp_err),
      .dma_ar_valid (dma_ar_valid),
      .dma_ar_ready (dma_ar_ready),
      .dma_ar_id    (dma_ar_id),
      .dma_ar_addr  (dma_ar_addr),
      .dma_ar_len   (dma_ar_len),
      .dma_r_valid  (dma_r_valid),
      .dma_r_ready  (dma_r_ready),
      .dma_r_id     (dma_r_id),
      .dma_r_data   (dma_r_data),
      .dma_r_resp   (dma_r_resp),
      .dma_r_last   (dma_r_last),
      .dma_aw_valid (dma_aw_valid),
      .dma_aw_ready (dma_aw_ready),
      .dma_aw_id    (dma_aw_id),
      .dma_aw_addr  (dma_aw_addr),
      .dma_aw_len   (dma_aw_len),
      .dma_w_valid  (dma_w_valid),
      .dma_w_ready  (dma_w_ready),
      .dma_w_data   (dma_w_data),
      .dma_w_strb   (dma_w_strb),
      .dma_w_last   (dma_w_last),
      .dma_b_valid  (dma_b_valid),
      .dma_b_ready  (dma_b_ready),
      .dma_b_id     (dma_b_id),
      .dma_b_resp   (dma_b_resp),
      .err_valid    (dma_err_valid),
      .err_uncorr   (dma_err_uncorr),
      .err_synd     (dma_err_synd),
      .err_addr     (dma_err_addr),
      .irq          (dma_irq)
  );

  // ===========================================================================
  // Sample-rate converter
  // ===========================================================================
  rdn_asrc #(
      .WINDOW(`RDN_WIN_ASRC)
  ) u_asrc (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .rb_req     (rb_req),
      .rb_write   (rb_write),
      .rb_addr    (rb_addr),
      .rb_wdata   (rb_wdata),
      .rb_wstrb   (rb_wstrb),
      .rb_ack     (asrc_rb_ack),
      .rb_rdata   (asrc_rb_rdata),
      .rb_err     (asrc_rb_err),
      .frame_event(frame_event),
      .frame_time (frame_time),
      .s_in_valid (ep_snk_valid[ENDPOINTS-1:PORTS]),
      .s_in_ready (asrc_in_ready),
      .s_in_closed(asrc_in_closed),
      .s_in_data  ({GROUPS{ep_snk_data[PORTS*32+:32]}}),
      .s_in_par   ({GROUPS{ep_snk_par[PORTS]}}),
      .s_in_last  ({GROUPS{ep_snk_last[PORTS]}}),
      .m_out_valid(asrc_out_valid),
      .m_out_ready(ep_src_ready[ENDPOINTS-1:PORTS]),
      .m_out_data (asrc_out_data),
      .m_out_par  (asrc_out_par),
      .m_out_last (asrc_out_last),
      .err_valid  (asrc_err_valid),
      .err_uncorr (asrc_err_uncorr),
      .err_synd   (asrc_err_synd),
      .err_addr   (asrc_err_addr),
      .irq        (asrc_irq)
  );

endmodule
