// =============================================================================
// tb_audio.sv : end-to-end audio through Redondo-DSP against the ISS
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"
`include "rdn_ctrl_regs.vh"
`include "rdn_tdm_regs.vh"
`include "rdn_dma_regs.vh"
`include "rdn_dmem_regs.vh"

module tb_audio;

  // ===========================================================================
  // ISS entry points
  // ===========================================================================
  import "DPI-C" function int iss_init(input int instance_id);
  import "DPI-C" function int iss_load(input string path, input int data);
  import "DPI-C" function void iss_reset(input int boot_pc);
  import "DPI-C" function void iss_step();
  import "DPI-C" function void iss_mmio_push(input int write, input int addr, input int wdata,
                                             input int rdata, input int err);
  import "DPI-C" function int iss_mmio_pending();
  import "DPI-C" function int iss_mmio_mismatches();
  import "DPI-C" function string iss_message();
  import "DPI-C" function int iss_rec(input int field, input int index);
  import "DPI-C" function void iss_set_gpr(input int index, input int value);
  import "DPI-C" function int iss_dmem(input int addr);
  import "DPI-C" function void iss_dmem_write(input int addr, input int word);

  localparam int REC_PC         = 0;
  localparam int REC_EXC        = 1;
  localparam int REC_CAUSE      = 2;
  localparam int REC_BADADDR    = 3;
  localparam int REC_GPR_N      = 4;
  localparam int REC_GPR_IDX    = 5;
  localparam int REC_GPR_DATA   = 6;
  localparam int REC_GPR_FREE   = 7;
  localparam int REC_ACC_N      = 8;
  localparam int REC_ACC_IDX    = 9;
  localparam int REC_ACC_LO     = 10;
  localparam int REC_ACC_MID    = 11;
  localparam int REC_ACC_HI     = 12;
  localparam int REC_AREG_N     = 13;
  localparam int REC_AREG_IDX   = 14;
  localparam int REC_AREG_DATA  = 15;
  localparam int REC_ST_N       = 16;
  localparam int REC_ST_ADDR    = 17;
  localparam int REC_ST_DATA_LO = 18;
  localparam int REC_ST_DATA_HI = 19;
  localparam int REC_ST_SIZE    = 20;
  localparam int REC_SR_WE      = 21;
  localparam int REC_SR_IDX     = 22;
  localparam int REC_SR_DATA    = 23;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int          CLK_HALF_PS  = 1389;   // 360 MHz
  localparam int          MCLK_HALF_PS = 10173;  // 49.152 MHz
  localparam int          PORTS        = 4;
  localparam int          CHANNELS     = 16;
  localparam int          SOURCE_PORT  = 0;      // codec to port 0, slave
  localparam int          STREAM_PORT  = 1;      // filtered stream, master
  localparam int          ORDER_PORT   = 2;      // ordering case, master
  localparam logic [31:0] PASS_CODE    = 32'h0000_0FF0;
  localparam logic [31:0] FAIL_CODE    = 32'h0000_0FF1;
  localparam logic [19:0] MMIO_DMA     = {`RDN_WIN_DMA, 12'h000};

  // ===========================================================================
  // Clocks
  // ===========================================================================
  logic clk;
  logic mclk;
  logic rst_n;
  logic mclk_rst_n;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = ~clk;
  end

  initial begin
    mclk = 1'b0;
    #(3217);
    forever #(MCLK_HALF_PS) mclk = ~mclk;
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic [19:0]      s_apb_paddr;
  logic             s_apb_psel;
  logic             s_apb_penable;
  logic             s_apb_pwrite;
  logic [31:0]      s_apb_pwdata;
  logic [3:0]       s_apb_pstrb;
  logic [2:0]       s_apb_pprot;
  logic [31:0]      s_apb_prdata;
  logic             s_apb_pready;
  logic             s_apb_pslverr;

  logic [3:0]       m_axi_awid;
  logic [31:0]      m_axi_awaddr;
  logic [7:0]       m_axi_awlen;
  logic [2:0]       m_axi_awsize;
  logic [1:0]       m_axi_awburst;
  logic             m_axi_awlock;
  logic [3:0]       m_axi_awcache;
  logic [2:0]       m_axi_awprot;
  logic             m_axi_awvalid;
  logic             m_axi_awready;
  logic [127:0]     m_axi_wdata;
  logic [15:0]      m_axi_wstrb;
  logic             m_axi_wlast;
  logic             m_axi_wvalid;
  logic             m_axi_wready;
  logic [3:0]       m_axi_bid;
  logic [1:0]       m_axi_bresp;
  logic             m_axi_bvalid;
  logic             m_axi_bready;
  logic [3:0]       m_axi_arid;
  logic [31:0]      m_axi_araddr;
  logic [7:0]       m_axi_arlen;
  logic [2:0]       m_axi_arsize;
  logic [1:0]       m_axi_arburst;
  logic             m_axi_arlock;
  logic [3:0]       m_axi_arcache;
  logic [2:0]       m_axi_arprot;
  logic             m_axi_arvalid;
  logic             m_axi_arready;
  logic [3:0]       m_axi_rid;
  logic [127:0]     m_axi_rdata;
  logic [1:0]       m_axi_rresp;
  logic             m_axi_rlast;
  logic             m_axi_rvalid;
  logic             m_axi_rready;

  logic [PORTS-1:0] tdm_bclk_i;
  logic [PORTS-1:0] tdm_bclk_o;
  logic [PORTS-1:0] tdm_bclk_oe;
  logic [PORTS-1:0] tdm_fsync_i;
  logic [PORTS-1:0] tdm_fsync_o;
  logic [PORTS-1:0] tdm_fsync_oe;
  logic [PORTS-1:0] tdm_sdin;
  logic [PORTS-1:0] tdm_sdout;
  logic [PORTS-1:0] tdm_sdout_oe;

  logic             irq_host;
  logic             fault_correctable;
  logic             fault_uncorrectable;

  rdn_dsp_top dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .mclk               (mclk),
      .mclk_rst_n         (mclk_rst_n),
      .instance_id        (2'd2),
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
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awlock       (m_axi_awlock),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arlock       (m_axi_arlock),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .tdm_bclk_i         (tdm_bclk_i),
      .tdm_bclk_o         (tdm_bclk_o),
      .tdm_bclk_oe        (tdm_bclk_oe),
      .tdm_fsync_i        (tdm_fsync_i),
      .tdm_fsync_o        (tdm_fsync_o),
      .tdm_fsync_oe       (tdm_fsync_oe),
      .tdm_sdin           (tdm_sdin),
      .tdm_sdout          (tdm_sdout),
      .tdm_sdout_oe       (tdm_sdout_oe),
      .irq_host           (irq_host),
      .fault_correctable  (fault_correctable),
      .fault_uncorrectable(fault_uncorrectable)
  );

  // ===========================================================================
  // System memory
  // ===========================================================================
  tb_axi_mem #(
      .ID_W  (4),
      .DATA_W(128)
  ) u_memory (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (m_axi_awid),
      .s_axi_awaddr (m_axi_awaddr),
      .s_axi_awlen  (m_axi_awlen),
      .s_axi_awsize (m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_wdata  (m_axi_wdata),
      .s_axi_wstrb  (m_axi_wstrb),
      .s_axi_wlast  (m_axi_wlast),
      .s_axi_wvalid (m_axi_wvalid),
      .s_axi_wready (m_axi_wready),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp),
      .s_axi_bvalid (m_axi_bvalid),
      .s_axi_bready (m_axi_bready),
      .s_axi_arid   (m_axi_arid),
      .s_axi_araddr (m_axi_araddr),
      .s_axi_arlen  (m_axi_arlen),
      .s_axi_arsize (m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_rid    (m_axi_rid),
      .s_axi_rdata  (m_axi_rdata),
      .s_axi_rresp  (m_axi_rresp),
      .s_axi_rlast  (m_axi_rlast),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (m_axi_rready)
  );

  // ===========================================================================
  // Codecs
  // ===========================================================================
  logic source_bclk;
  logic source_fsync;
  logic source_sdin;

  tb_audio_source #(
      .SEED(7)
  ) u_source (
      .bclk (source_bclk),
      .fsync(source_fsync),
      .sdin (source_sdin)
  );

  assign tdm_bclk_i  = {3'b000, source_bclk};
  assign tdm_fsync_i = {3'b000, source_fsync};
  assign tdm_sdin    = {3'b000, source_sdin};

  tb_audio_sink u_stream_sink (
      .bclk    (tdm_bclk_o[STREAM_PORT]),
      .fsync   (tdm_fsync_o[STREAM_PORT]),
      .sdout   (tdm_sdout[STREAM_PORT]),
      .sdout_oe(tdm_sdout_oe[STREAM_PORT])
  );

  tb_audio_sink u_order_sink (
      .bclk    (tdm_bclk_o[ORDER_PORT]),
      .fsync   (tdm_fsync_o[ORDER_PORT]),
      .sdout   (tdm_sdout[ORDER_PORT]),
      .sdout_oe(tdm_sdout_oe[ORDER_PORT])
  );

  // ===========================================================================
  // APB driver
  // ===========================================================================
  task automatic apb_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int   wait_cycles;
    logic ready;
    @(posedge clk);
    s_apb_psel    <= 1'b1;
    s_apb_penable <= 1'b0;
    s_apb_pwrite  <= write;
    s_apb_paddr   <= addr;
    s_apb_pwdata  <= write ? wdata : 32'h0;
    s_apb_pstrb   <= write ? 4'hF : 4'h0;
    @(posedge clk);
    s_apb_penable <= 1'b1;
    wait_cycles = 0;

    // sampled at the falling edge, clear of the design's own updates
    do begin
      @(negedge clk);
      ready = s_apb_pready;
      rdata = s_apb_prdata;
      err   = s_apb_pslverr;
      @(posedge clk);
      wait_cycles++;
    end while (ready !== 1'b1 && wait_cycles < 80);
    if (ready !== 1'b1) begin
      $error("APB access to %05h got no PREADY", addr);
      err = 1;
    end
    s_apb_psel    <= 1'b0;
    s_apb_penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [19:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit err;
    apb_access(1'b1, addr, data, unused, err);
    if (err) $error("APB write %05h = %08h answered PSLVERR", addr, data);
  endtask

  task automatic apb_read(input logic [19:0] addr, output logic [31:0] data);
    bit err;
    apb_access(1'b0, addr, 32'h0, data, err);
    if (err) $error("APB read %05h answered PSLVERR", addr);
  endtask

  // ===========================================================================
  // Probes on documented unit ports
  // ===========================================================================
  wire         trace_valid     = dut.u_core.trace_valid;
  wire [31:0]  trace_pc        = dut.u_core.trace_pc;
  wire         trace_exc       = dut.u_core.trace_exc;
  wire [4:0]   trace_cause     = dut.u_core.trace_cause;
  wire [5:0]   trace_gpr_we    = dut.u_core.trace_gpr_we;
  wire [29:0]  trace_gpr_idx   = dut.u_core.trace_gpr_idx;
  wire [191:0] trace_gpr_data  = dut.u_core.trace_gpr_data;
  wire [1:0]   trace_acc_we    = dut.u_core.trace_acc_we;
  wire [5:0]   trace_acc_idx   = dut.u_core.trace_acc_idx;
  wire [143:0] trace_acc_data  = dut.u_core.trace_acc_data;
  wire [1:0]   trace_areg_we   = dut.u_core.trace_areg_we;
  wire [9:0]   trace_areg_idx  = dut.u_core.trace_areg_idx;
  wire [63:0]  trace_areg_data = dut.u_core.trace_areg_data;
  wire [1:0]   trace_st_we     = dut.u_core.trace_st_we;
  wire [63:0]  trace_st_addr   = dut.u_core.trace_st_addr;
  wire [127:0] trace_st_data   = dut.u_core.trace_st_data;
  wire [5:0]   trace_st_size   = dut.u_core.trace_st_size;
  wire         trace_sr_we     = dut.u_core.trace_sr_we;
  wire [4:0]   trace_sr_idx    = dut.u_core.trace_sr_idx;
  wire [31:0]  trace_sr_data   = dut.u_core.trace_sr_data;
  wire         trace_div_we    = dut.u_core.trace_div_we;

  wire         mmio_write      = dut.u_core.mmio_write;
  wire [19:0]  mmio_addr       = dut.u_core.mmio_addr;
  wire [31:0]  mmio_wdata      = dut.u_core.mmio_wdata;
  wire         mmio_ack        = dut.u_core.mmio_ack;
  wire [31:0]  mmio_rdata      = dut.u_core.mmio_rdata;
  wire         mmio_err        = dut.u_core.mmio_err;

  wire         dma_req_valid   = dut.u_dmem.dma_req_valid;
  wire         dma_req_ready   = dut.u_dmem.dma_req_ready;
  wire         dma_req_write   = dut.u_dmem.dma_req_write;
  wire [14:0]  dma_req_addr    = dut.u_dmem.dma_req_addr;
  wire [63:0]  dma_req_wdata   = dut.u_dmem.dma_req_wdata;
  wire [7:0]   dma_req_mask    = dut.u_dmem.dma_req_mask;

  wire         sb_req_valid    = dut.u_dmem.sb_req_valid;
  wire         sb_req_ready    = dut.u_dmem.sb_req_ready;
  wire [14:0]  sb_req_addr     = dut.u_dmem.sb_req_addr;
  wire [63:0]  sb_req_data     = dut.u_dmem.sb_req_data;
  wire [7:0]   sb_req_mask     = dut.u_dmem.sb_req_mask;

  // ===========================================================================
  // State
  // ===========================================================================
  longint      cycle;
  longint      last_commit_cycle;
  bit          lockstep_on;
  bit          program_done;
  bit          test_failed;
  int unsigned bundles;

  function automatic void fail(input string text);
    $error("%s", text);
    test_failed = 1;
  endfunction

  // register settings seen on the core's register-space port
  bit [31:0]   port_cfg[PORTS];
  bit [15:0]   port_rx_en[PORTS];
  bit [15:0]   port_tx_en[PORTS];
  bit [63:0]   port_rx_map[PORTS];
  bit [63:0]   port_tx_map[PORTS];
  bit [31:0]   channel_ctrl[CHANNELS];
  bit [31:0]   channel_ring[CHANNELS];
  bit          channel_ring_set[CHANNELS];

  // descriptors handed to the DMA and not yet written back
  typedef struct packed {
    bit [31:0] desc;
    bit [31:0] buffer;
    bit [31:0] frames;
    bit [31:0] width;
    bit [31:0] channel;
    bit [31:0] status;
    bit [31:0] serial;
  } handoff_t;

  handoff_t    pending[$];
  int          first_handoff[CHANNELS];
  int unsigned handoffs;

  // frames expected on each TX port, in order
  typedef struct packed {
    bit [511:0] samples;
    bit [31:0]  width;
    bit [31:0]  serial;
  } tx_frame_t;

  tx_frame_t   tx_expected[PORTS][$];

  // results
  int          rx_next_frame;
  int unsigned rx_frames_checked;
  int unsigned rx_samples_checked;
  int unsigned tx_frames_checked[PORTS];
  int unsigned tx_samples_checked[PORTS];
  int unsigned tx_started[PORTS];
  int unsigned tx_gap_frames[PORTS];
  int unsigned tx_lead_frames[PORTS];
  int unsigned dma_words_mirrored;
  int unsigned completions;
  int unsigned status_subst[PORTS];
  longint      own_landed[bit [31:0]];
  longint      own_to_read_min[PORTS];
  int unsigned own_to_read_count[PORTS];

  // ===========================================================================
  // Lockstep comparison
  // ===========================================================================
  function automatic void mismatch(input string field, input logic [71:0] expected, input logic [71:0] seen);
    fail($sformatf("lockstep mismatch at PC %08h (bundle %0d): %s expected %0h, seen %0h", trace_pc, bundles,
                   field, expected, seen));
  endfunction

  function automatic logic [63:0] size_mask(input logic [2:0] size);
    case (size)
      `RDN_LS_B, `RDN_LS_BU: return 64'h0000_0000_0000_00FF;
      `RDN_LS_H, `RDN_LS_HU: return 64'h0000_0000_0000_FFFF;
      `RDN_LS_W:             return 64'h0000_0000_FFFF_FFFF;
      default:               return 64'hFFFF_FFFF_FFFF_FFFF;
    endcase
  endfunction

  function automatic int size_bytes(input logic [2:0] size);
    case (size)
      `RDN_LS_B, `RDN_LS_BU: return 1;
      `RDN_LS_H, `RDN_LS_HU: return 2;
      `RDN_LS_W:             return 4;
      default:               return 8;
    endcase
  endfunction

  // GPR, accumulator and address-register writes come as sets
  function automatic void compare_gprs();
    bit used[6];
    for (int i = 0; i < 6; i++) used[i] = !trace_gpr_we[i] || trace_gpr_idx[5*i+:5] == 5'd0;
    for (int k = 0; k < iss_rec(REC_GPR_N, 0); k++) begin
      int          index;
      int          found;
      logic [31:0] expected;
      index    = iss_rec(REC_GPR_IDX, k);
      expected = iss_rec(REC_GPR_DATA, k);
      found    = -1;
      for (int i = 0; i < 6; i++) begin
        if (!used[i] && trace_gpr_idx[5*i+:5] == index[4:0] && found < 0) found = i;
      end
      if (found < 0) begin
        mismatch($sformatf("write of r%0d", index), expected, 'x);
        return;
      end
      used[found] = 1;
      if (iss_rec(REC_GPR_FREE, k) != 0) iss_set_gpr(index, trace_gpr_data[32*found+:32]);
      else if (trace_gpr_data[32*found+:32] !== expected) begin
        mismatch($sformatf("r%0d", index), expected, trace_gpr_data[32*found+:32]);
        return;
      end
    end
    for (int i = 0; i < 6; i++) begin
      if (!used[i]) begin
        mismatch($sformatf("unexpected write of r%0d", trace_gpr_idx[5*i+:5]), 'x, trace_gpr_data[32*i+:32]);
        return;
      end
    end
  endfunction

  function automatic void compare_accs();
    bit used[2];
    for (int i = 0; i < 2; i++) used[i] = !trace_acc_we[i];
    for (int k = 0; k < iss_rec(REC_ACC_N, 0); k++) begin
      int          index;
      int          found;
      logic [71:0] expected;
      index    = iss_rec(REC_ACC_IDX, k);
      expected = {8'(iss_rec(REC_ACC_HI, k)), 32'(iss_rec(REC_ACC_MID, k)), 32'(iss_rec(REC_ACC_LO, k))};
      found    = -1;
      for (int i = 0; i < 2; i++) begin
        if (!used[i] && trace_acc_idx[3*i+:3] == index[2:0] && found < 0) found = i;
      end
      if (found < 0) begin
        mismatch($sformatf("write of a%0d", index), expected, 'x);
        return;
      end
      used[found] = 1;
      if (trace_acc_data[72*found+:72] !== expected) begin
        mismatch($sformatf("a%0d", index), expected, trace_acc_data[72*found+:72]);
        return;
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (!used[i]) begin
        mismatch($sformatf("unexpected write of a%0d", trace_acc_idx[3*i+:3]), 'x, trace_acc_data[72*i+:72]);
        return;
      end
    end
  endfunction

  function automatic void compare_aregs();
    bit used[2];
    for (int i = 0; i < 2; i++) used[i] = !trace_areg_we[i];
    for (int k = 0; k < iss_rec(REC_AREG_N, 0); k++) begin
      int          index;
      int          found;
      logic [31:0] expected;
      index    = iss_rec(REC_AREG_IDX, k);
      expected = iss_rec(REC_AREG_DATA, k);
      found    = -1;
      for (int i = 0; i < 2; i++) begin
        if (!used[i] && trace_areg_idx[5*i+:5] == index[4:0] && found < 0) found = i;
      end
      if (found < 0) begin
        mismatch($sformatf("write of address register %0d", index), expected, 'x);
        return;
      end
      used[found] = 1;
      if (trace_areg_data[32*found+:32] !== expected) begin
        mismatch($sformatf("address register %0d", index), expected, trace_areg_data[32*found+:32]);
        return;
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (!used[i]) begin
        mismatch($sformatf("unexpected write of address register %0d", trace_areg_idx[5*i+:5]), 'x,
                 trace_areg_data[32*i+:32]);
        return;
      end
    end
  endfunction

  function automatic void compare_stores();
    int seen;
    seen = 0;
    for (int i = 0; i < 2; i++) begin
      if (trace_st_we[i]) begin
        logic [31:0] addr;
        logic [63:0] data;
        logic [2:0]  size;
        if (seen >= iss_rec(REC_ST_N, 0)) begin
          mismatch("unexpected store", 'x, trace_st_addr[32*i+:32]);
          return;
        end
        addr = iss_rec(REC_ST_ADDR, seen);
        size = iss_rec(REC_ST_SIZE, seen);
        data = {iss_rec(REC_ST_DATA_HI, seen), iss_rec(REC_ST_DATA_LO, seen)};
        if (trace_st_addr[32*i+:32] !== addr) begin
          mismatch("store address", addr, trace_st_addr[32*i+:32]);
          return;
        end
        if (trace_st_size[3*i+:3] !== size) begin
          mismatch("store size", size, trace_st_size[3*i+:3]);
          return;
        end
        if ((trace_st_data[64*i+:64] & size_mask(size)) !== data) begin
          mismatch("store data", data, trace_st_data[64*i+:64] & size_mask(size));
          return;
        end
        seen++;
      end
    end
    if (seen != iss_rec(REC_ST_N, 0)) mismatch("store count", iss_rec(REC_ST_N, 0), seen);
  endfunction

  function automatic void compare_sr();
    if (trace_sr_we !== (iss_rec(REC_SR_WE, 0) != 0)) begin
      mismatch("system register write enable", iss_rec(REC_SR_WE, 0), trace_sr_we);
    end else if (trace_sr_we) begin
      if (trace_sr_idx !== iss_rec(REC_SR_IDX, 0)) mismatch("MTSR register", iss_rec(REC_SR_IDX, 0), trace_sr_idx);
      else if (trace_sr_data !== iss_rec(REC_SR_DATA, 0)) mismatch("MTSR data", iss_rec(REC_SR_DATA, 0), trace_sr_data);
    end
  endfunction

  // ===========================================================================
  // Descriptor hand-off: a committed store that sets OWN in word 1
  // ===========================================================================
  // The expected contents are those of the ISS memory at that commit, so
  // every sample the program stored before the OWN bit must reach the port.
  function automatic int ring_channel(input bit [31:0] word_addr, output bit [31:0] desc);
    for (int c = 0; c < CHANNELS; c++) begin
      if (channel_ring_set[c] && word_addr >= channel_ring[c] && word_addr < channel_ring[c] + 256 &&
          (word_addr - channel_ring[c]) % 16 == 4) begin
        desc = word_addr - 4;
        return c;
      end
    end
    desc = 0;
    return -1;
  endfunction

  function automatic void handoff(input int channel, input bit [31:0] desc);
    handoff_t    entry;
    bit [31:0]   word1;
    bit [31:0]   kind;
    int          port;
    word1         = iss_dmem(desc + 4);
    entry         = '0;
    entry.desc    = desc;
    entry.buffer  = iss_dmem(desc);
    entry.frames  = word1[`RDN_DMA_DESC_LEN];
    entry.width   = word1[`RDN_DMA_DESC_WIDTH] + 1;
    entry.channel = channel;
    entry.serial  = handoffs;
    kind          = channel_ctrl[channel][`RDN_DMA_CTRL_KIND];
    port          = channel_ctrl[channel][`RDN_DMA_CTRL_EP];
    foreach (pending[i]) begin
      if (pending[i].desc == desc) fail($sformatf("descriptor %05h handed over again before its write-back", desc));
    end
    pending.push_back(entry);
    if (first_handoff[channel] < 0) first_handoff[channel] = entry.serial;
    handoffs++;
    if (kind == `RDN_DMA_KIND_TX) begin
      for (int f = 0; f < entry.frames; f++) begin
        tx_frame_t frame;
        frame.samples = '0;
        frame.width   = entry.width;
        frame.serial  = entry.serial;
        for (int s = 0; s < entry.width; s++) begin
          frame.samples[32*s+:32] = iss_dmem(entry.buffer + 4 * (f * entry.width + s));
        end
        if (port < PORTS) tx_expected[port].push_back(frame);
      end
    end
  endfunction

  function automatic void find_handoffs();
    for (int k = 0; k < iss_rec(REC_ST_N, 0); k++) begin
      bit [31:0] addr;
      int        bytes;
      addr  = iss_rec(REC_ST_ADDR, k);
      bytes = size_bytes(iss_rec(REC_ST_SIZE, k));
      for (bit [31:0] word = addr & ~32'h3; word < addr + bytes; word += 4) begin
        bit [31:0] desc;
        bit [31:0] value;
        int        channel;
        channel = ring_channel(word, desc);
        value   = iss_dmem(word);
        if (channel >= 0 && value[`RDN_DMA_DESC_OWN]) handoff(channel, desc);
      end
    end
  endfunction

  // ===========================================================================
  // Register settings the program writes
  // ===========================================================================
  function automatic void register_write(input bit [19:0] addr, input bit [31:0] data);
    int port;
    int channel;
    if (addr[19:16] == 4'h0 && addr[15:12] >= `RDN_WIN_TDM0 && addr[15:12] <= `RDN_WIN_TDM3) begin
      port = addr[15:12] - `RDN_WIN_TDM0;
      case (addr[11:0])
        `RDN_TDM_CFG:     port_cfg[port] = data;
        `RDN_TDM_RX_EN:   port_rx_en[port] = data[15:0];
        `RDN_TDM_TX_EN:   port_tx_en[port] = data[15:0];
        `RDN_TDM_RX_MAP0: port_rx_map[port][31:0] = data;
        `RDN_TDM_RX_MAP1: port_rx_map[port][63:32] = data;
        `RDN_TDM_TX_MAP0: port_tx_map[port][31:0] = data;
        `RDN_TDM_TX_MAP1: port_tx_map[port][63:32] = data;
        default: ;
      endcase
      if (addr[11:0] == `RDN_TDM_CFG) configure_sink(port);
    end
    if (addr[19:12] == MMIO_DMA[19:12] && addr[11:0] >= `RDN_DMA_CH_BASE) begin
      channel = (addr[11:0] - `RDN_DMA_CH_BASE) / `RDN_DMA_CH_STRIDE;
      if (channel < CHANNELS) begin
        case ((addr[11:0] - `RDN_DMA_CH_BASE) % `RDN_DMA_CH_STRIDE)
          `RDN_DMA_CH_CTRL: channel_ctrl[channel] = data;
          `RDN_DMA_CH_RING: begin
            channel_ring[channel]     = {14'h0, data[17:4], 4'h0};
            channel_ring_set[channel] = 1;
          end
          default: ;
        endcase
      end
    end
  endfunction

  function automatic void configure_sink(input int port);
    bit [31:0] cfg;
    cfg = port_cfg[port];
    if (port == STREAM_PORT || port == ORDER_PORT) begin
      case (port)
        STREAM_PORT: begin
          u_stream_sink.fs_delay   = cfg[`RDN_TDM_CFG_FS_DELAY];
          u_stream_sink.fs_low     = cfg[`RDN_TDM_CFG_FS_LOW];
          u_stream_sink.bclk_fall  = cfg[`RDN_TDM_CFG_BCLK_FALL];
          u_stream_sink.slots      = cfg[`RDN_TDM_CFG_SLOTS] + 1;
          u_stream_sink.slot_bits  = slot_bits(cfg[`RDN_TDM_CFG_SLOT_W]);
          u_stream_sink.configured = 1;
        end
        default: begin
          u_order_sink.fs_delay   = cfg[`RDN_TDM_CFG_FS_DELAY];
          u_order_sink.fs_low     = cfg[`RDN_TDM_CFG_FS_LOW];
          u_order_sink.bclk_fall  = cfg[`RDN_TDM_CFG_BCLK_FALL];
          u_order_sink.slots      = cfg[`RDN_TDM_CFG_SLOTS] + 1;
          u_order_sink.slot_bits  = slot_bits(cfg[`RDN_TDM_CFG_SLOT_W]);
          u_order_sink.configured = 1;
        end
      endcase
    end
  endfunction

  function automatic int slot_bits(input bit [1:0] code);
    case (code)
      `RDN_TDM_SLOT_W16: return 16;
      `RDN_TDM_SLOT_W24: return 24;
      default:           return 32;
    endcase
  endfunction

  // ===========================================================================
  // Frame models of the ports
  // ===========================================================================
  // An enabled RX slot lands at its mapped position and a later slot wins.
  // Positions above RX_CH read zero, and narrow slots keep their top bits.
  function automatic bit [511:0] rx_frame_model(input bit [511:0] codec_frame);
    bit [31:0]  cfg;
    bit [511:0] frame;
    bit [31:0]  keep;
    int         slots;
    cfg   = port_cfg[SOURCE_PORT];
    slots = cfg[`RDN_TDM_CFG_SLOTS] + 1;
    keep  = ~(32'hFFFF_FFFF >> slot_bits(cfg[`RDN_TDM_CFG_SLOT_W]));
    frame = '0;
    for (int s = 0; s < slots; s++) begin
      int position;
      position = port_rx_map[SOURCE_PORT][4*s+:4];
      if (port_rx_en[SOURCE_PORT][s] && position <= cfg[`RDN_TDM_CFG_RX_CH]) begin
        frame[32*position+:32] = codec_frame[32*s+:32] & keep;
      end
    end
    return frame;
  endfunction

  // TX: an enabled slot sends its mapped position, zero above TX_CH
  function automatic bit [511:0] tx_wire_model(input int port, input bit [511:0] samples);
    bit [31:0]  cfg;
    bit [511:0] wire_words;
    cfg        = port_cfg[port];
    wire_words = '0;
    for (int s = 0; s <= cfg[`RDN_TDM_CFG_SLOTS]; s++) begin
      int position;
      position = port_tx_map[port][4*s+:4];
      if (port_tx_en[port][s] && position <= cfg[`RDN_TDM_CFG_TX_CH]) begin
        wire_words[32*s+:32] = samples[32*position+:32];
      end
    end
    return wire_words;
  endfunction

  // ===========================================================================
  // RX check at the write-back of an RX descriptor
  // ===========================================================================
  function automatic void check_rx_buffer(input handoff_t entry);
    for (int f = 0; f < entry.frames; f++) begin
      bit [511:0] seen;
      bit [511:0] expected;
      seen = '0;
      for (int s = 0; s < entry.width; s++) seen[32*s+:32] = iss_dmem(entry.buffer + 4 * (f * entry.width + s));

      // the first frame delivered fixes the position in the codec's stream
      if (rx_next_frame < 0) begin
        foreach (u_source.sent[k]) begin
          if (rx_next_frame < 0 && rx_frame_model(u_source.sent[k]) == seen) rx_next_frame = k;
        end
        if (rx_next_frame < 0) begin
          fail($sformatf("RX frame at %05h matches no frame the codec sent", entry.buffer + 4 * f * entry.width));
          return;
        end
        $display("tb_audio: first RX frame delivered is codec frame %0d", rx_next_frame);
      end
      if (rx_next_frame >= u_source.sent.size()) begin
        fail($sformatf("RX frame at %05h written before the codec sent it", entry.buffer));
        return;
      end
      expected = rx_frame_model(u_source.sent[rx_next_frame]);
      for (int s = 0; s < entry.width; s++) begin
        if (seen[32*s+:32] !== expected[32*s+:32]) begin
          fail($sformatf("RX codec frame %0d position %0d: expected %08h, seen %08h in DMEM at %05h", rx_next_frame,
                         s, expected[32*s+:32], seen[32*s+:32], entry.buffer + 4 * (f * entry.width + s)));
          return;
        end
      end
      rx_next_frame++;
      rx_frames_checked++;
      rx_samples_checked += entry.width;
    end
  endfunction

  // ===========================================================================
  // DMA port: mirror every write into the ISS, catch write-backs
  // ===========================================================================
  function automatic void descriptor_writeback(input bit [31:0] word_addr, input bit [31:0] value);
    foreach (pending[i]) begin
      if (word_addr == pending[i].desc + 12) begin
        pending[i].status = value;
        return;
      end
      if (word_addr == pending[i].desc + 4) begin
        handoff_t  entry;
        bit [31:0] status;
        int        port;
        entry  = pending[i];
        status = entry.status;
        port   = channel_ctrl[entry.channel][`RDN_DMA_CTRL_EP];
        pending.delete(i);
        completions++;
        if (value[`RDN_DMA_DESC_OWN]) fail($sformatf("write-back of descriptor %05h left OWN set", entry.desc));
        if (!status[`RDN_DMA_DSTAT_DONE] || status[`RDN_DMA_DSTAT_AXI_ERR] || status[`RDN_DMA_DSTAT_DATA_ERR]) begin
          fail($sformatf("descriptor %05h written back with status %08h", entry.desc, status));
        end
        if (port < PORTS) status_subst[port] += status[`RDN_DMA_DSTAT_SUBST];
        if (channel_ctrl[entry.channel][`RDN_DMA_CTRL_KIND] == `RDN_DMA_KIND_RX) begin
          if (status[`RDN_DMA_DSTAT_SUBST] != 0) fail($sformatf("RX descriptor %05h dropped %0d frames",
                                                                 entry.desc, status[`RDN_DMA_DSTAT_SUBST]));
          check_rx_buffer(entry);
        end else if (port == STREAM_PORT && status[`RDN_DMA_DSTAT_SUBST] != 0) begin
          fail($sformatf("stream TX descriptor %05h substituted %0d frames", entry.desc,
                         status[`RDN_DMA_DSTAT_SUBST]));
        end else if (port == ORDER_PORT && entry.serial == first_handoff[entry.channel] &&
                     status[`RDN_DMA_DSTAT_SUBST] != 0) begin
          fail($sformatf("doorbell descriptor %05h found unowned (%0d frames substituted)", entry.desc,
                         status[`RDN_DMA_DSTAT_SUBST]));
        end
        return;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && dma_req_valid === 1'b1 && dma_req_ready === 1'b1 && dma_req_write === 1'b1) begin
      for (int half = 0; half < 2; half++) begin
        bit [3:0]  strobes;
        bit [31:0] word_addr;
        bit [31:0] value;
        strobes = dma_req_mask[4*half+:4];
        if (strobes != 0) begin
          word_addr = {14'h0, dma_req_addr, 3'b000} + 4 * half;
          value     = iss_dmem(word_addr);
          for (int b = 0; b < 4; b++) begin
            if (strobes[b]) value[8*b+:8] = dma_req_wdata[32*half+8*b+:8];
          end
          iss_dmem_write(word_addr, value);
          dma_words_mirrored++;
          descriptor_writeback(word_addr, value);
        end
      end
    end
  end

  // ===========================================================================
  // Time from an OWN word reaching DMEM to the DMA reading its buffer
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      foreach (pending[i]) begin
        bit [31:0] desc;
        int        port;
        desc = pending[i].desc;
        port = channel_ctrl[pending[i].channel][`RDN_DMA_CTRL_EP];
        if (channel_ctrl[pending[i].channel][`RDN_DMA_CTRL_KIND] != `RDN_DMA_KIND_TX || port >= PORTS) continue;
        if (sb_req_valid === 1'b1 && sb_req_ready === 1'b1 && sb_req_addr == desc[17:3] && sb_req_mask[7] &&
            sb_req_data[63]) begin
          own_landed[desc] = cycle;
        end
        if (dma_req_valid === 1'b1 && dma_req_ready === 1'b1 && dma_req_write === 1'b0 &&
            dma_req_addr == pending[i].buffer[17:3] && own_landed.exists(desc)) begin
          if (own_to_read_count[port] == 0 || cycle - own_landed[desc] < own_to_read_min[port]) begin
            own_to_read_min[port] = cycle - own_landed[desc];
          end
          own_to_read_count[port]++;
          own_landed.delete(desc);
        end
      end
    end
  end

  // ===========================================================================
  // Commit stream and register-space replay
  // ===========================================================================
  function automatic void commit_one();
    iss_step();
    bundles++;
    if (trace_pc !== iss_rec(REC_PC, 0)) begin
      mismatch("PC", iss_rec(REC_PC, 0), trace_pc);
      return;
    end
    if (trace_exc !== (iss_rec(REC_EXC, 0) != 0)) begin
      mismatch("exception", iss_rec(REC_CAUSE, 0), trace_exc ? trace_cause : 0);
      return;
    end
    if (trace_exc) begin
      if (trace_cause !== iss_rec(REC_CAUSE, 0)) mismatch("cause", iss_rec(REC_CAUSE, 0), trace_cause);
      else if (trace_cause == `RDN_CAUSE_TRAP && iss_rec(REC_BADADDR, 0) == PASS_CODE) program_done = 1;
      else if (trace_cause == `RDN_CAUSE_TRAP && iss_rec(REC_BADADDR, 0) == FAIL_CODE) begin
        fail($sformatf("program reported failure at PC %08h", trace_pc));
      end else fail($sformatf("unexpected exception, cause %0d at PC %08h", trace_cause, trace_pc));
      return;
    end
    compare_gprs();
    if (!test_failed) compare_accs();
    if (!test_failed) compare_aregs();
    if (!test_failed) compare_stores();
    if (!test_failed) compare_sr();
    if (!test_failed) find_handoffs();
    if (iss_mmio_mismatches() != 0) fail($sformatf("lockstep mismatch at PC %08h: %s", trace_pc, iss_message()));
    if (iss_mmio_pending() != 0) fail($sformatf("register-space access at PC %08h not made by the program", trace_pc));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (lockstep_on && !program_done && !test_failed) begin
        if (mmio_ack === 1'b1) begin
          iss_mmio_push(mmio_write, mmio_addr, mmio_wdata, mmio_rdata, mmio_err);
          if (mmio_write && !mmio_err) register_write(mmio_addr, mmio_wdata);
        end
        if (trace_valid === 1'b1) begin
          commit_one();
          last_commit_cycle = cycle;
        end else if (trace_valid !== 1'b0) begin
          fail($sformatf("trace_valid is %b at cycle %0d", trace_valid, cycle));
        end
        if (trace_div_we === 1'b1) fail("divide write seen, the program has no divide");
      end
    end
  end

  // ===========================================================================
  // TX ports: every captured frame against the expected stream
  // ===========================================================================
  // The stream port must play its frames back to back once the first one
  // is out. The ordering port may show silent frames between them, which
  // the DMA sends when the next descriptor is not yet owned.
  function automatic void check_tx_frame(input int port, input bit [511:0] words, input bit [15:0] driven);
    bit [31:0]  cfg;
    bit [15:0]  enabled;
    bit         silent;
    bit [511:0] expected;
    tx_frame_t  frame;
    cfg     = port_cfg[port];
    enabled = port_tx_en[port] & 16'((32'h1 << (cfg[`RDN_TDM_CFG_SLOTS] + 1)) - 1);

    // disabled slots never drive SDOUT
    if ((driven & ~enabled & 16'((32'h1 << (cfg[`RDN_TDM_CFG_SLOTS] + 1)) - 1)) != 0) begin
      fail($sformatf("port %0d drove disabled slots %04h", port, driven & ~enabled));
    end
    if ((driven & enabled) != enabled) begin
      if (tx_started[port] != 0 && tx_expected[port].size() != 0) begin
        fail($sformatf("port %0d left enabled slots %04h undriven in the stream", port, enabled & ~driven));
      end
      tx_lead_frames[port]++;
      return;
    end
    silent = 1;
    for (int s = 0; s < 16; s++) if (enabled[s] && words[32*s+:32] != 0) silent = 0;
    if (tx_expected[port].size() == 0) begin
      if (!silent && tx_started[port] == 0) fail($sformatf("port %0d sent samples before any were handed over", port));
      return;
    end
    if (silent) begin
      if (tx_started[port] == 0) tx_lead_frames[port]++;
      else if (port == STREAM_PORT) fail($sformatf("port %0d sent a silent frame inside the stream", port));
      else tx_gap_frames[port]++;
      return;
    end
    frame    = tx_expected[port].pop_front();
    expected = tx_wire_model(port, frame.samples);
    tx_started[port]++;
    for (int s = 0; s < 16; s++) begin
      if (enabled[s] && words[32*s+:32] !== expected[32*s+:32]) begin
        fail($sformatf("port %0d frame %0d (descriptor %0d) slot %0d: expected %08h, seen %08h", port,
                       tx_frames_checked[port], frame.serial, s, expected[32*s+:32], words[32*s+:32]));
        return;
      end
    end
    tx_frames_checked[port]++;
    tx_samples_checked[port] += frame.width;
  endfunction

  always @(posedge clk) begin
    while (u_stream_sink.words.size() != 0) begin
      check_tx_frame(STREAM_PORT, u_stream_sink.words.pop_front(), u_stream_sink.driven.pop_front());
    end
    while (u_order_sink.words.size() != 0) begin
      check_tx_frame(ORDER_PORT, u_order_sink.words.pop_front(), u_order_sink.driven.pop_front());
    end
  end

  // ===========================================================================
  // Fault outputs
  // ===========================================================================
  int unsigned correctable_rises;
  logic        fault_correctable_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_correctable_q <= 1'b0;
    end else begin
      fault_correctable_q <= fault_correctable;
      if (fault_correctable === 1'b1 && fault_correctable_q !== 1'b1) correctable_rises++;
      if (fault_uncorrectable === 1'b1 && !test_failed) fail($sformatf("fault_uncorrectable at cycle %0d", cycle));
    end
  end

  a_outputs_known : assert property (@(posedge clk) disable iff (!rst_n)
                                     !$isunknown({irq_host, fault_correctable, fault_uncorrectable,
                                                  m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready,
                                                  m_axi_bready, s_apb_pready, tdm_bclk_oe, tdm_fsync_oe}))
  else fail("control output unknown after reset");

  // SDOUT enables come from the serial side, which is reset through its own
  // synchronizers in the 1,023 cycles after rst_n
  a_sdout_oe_known : assert property (@(posedge clk) disable iff (!rst_n)
                                      cycle > 1100 |-> !$isunknown(tdm_sdout_oe))
  else fail($sformatf("tdm_sdout_oe is %b at cycle %0d", tdm_sdout_oe, cycle));

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  string       program_path;
  int          seed;
  int          timeout_cycles;
  int          hang_cycles;
  int          drain_cycles;

  task automatic report_unit(input string name, input logic [19:0] addr);
    logic [31:0] value;
    apb_read(addr, value);
    $display("tb_audio: %s %0d", name, value);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("prog=%s", program_path)) program_path = "";
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 600000;
    if (!$value$plusargs("hang=%d", hang_cycles)) hang_cycles = 20000;
    if (!$value$plusargs("drain=%d", drain_cycles)) drain_cycles = 120000;

    rst_n         = 1'b0;
    mclk_rst_n    = 1'b0;
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b0;
    s_apb_paddr   = '0;
    s_apb_pwdata  = '0;
    s_apb_pstrb   = '0;
    s_apb_pprot   = '0;
    lockstep_on   = 0;
    program_done  = 0;
    test_failed   = 0;
    rx_next_frame = -1;
    for (int c = 0; c < CHANNELS; c++) begin
      channel_ring_set[c] = 0;
      channel_ctrl[c]     = 0;
      first_handoff[c]    = -1;
    end

    if (program_path == "") begin
      fail("no program given (+prog=<hex image>)");
      $finish;
    end
    if (u_memory.load_hex(program_path) != 0 || iss_init(2) != 0 || iss_load(program_path, 0) != 0) begin
      fail($sformatf("cannot load program image %s", program_path));
      $finish;
    end
    iss_reset(0);

    // resets, then boot over APB
    repeat (20) @(posedge clk);
    fork
      begin
        repeat (3) @(posedge mclk);
        mclk_rst_n <= 1'b1;
      end
    join_none
    rst_n <= 1'b1;
    begin
      logic [31:0] id;
      bit          err;
      int          tries;
      tries = 0;
      do begin
        apb_access(1'b0, {`RDN_WIN_CTRL, `RDN_CTRL_ID}, 32'h0, id, err);
        tries++;
      end while (err && tries < 16);
      if (err || id[`RDN_CTRL_ID_BLOCK_F] !== `RDN_CTRL_ID_BLOCK) fail($sformatf("ID read gave %08h", id));

      // the data memory takes no access until the walk that rst_n starts is done
      do apb_access(1'b0, {`RDN_WIN_DMEM_CSR, `RDN_DMEM_REG_INIT_CTRL}, 32'h0, id, err);
      while (err || !id[`RDN_DMEM_INIT_CTRL_DONE]);
    end
    apb_write({`RDN_WIN_CTRL, `RDN_CTRL_BOOT_ADDR}, 32'h0);
    lockstep_on       = 1;
    last_commit_cycle = cycle;
    apb_write({`RDN_WIN_CTRL, `RDN_CTRL_CORE_CTRL}, 32'h1 << `RDN_CTRL_CORE_RUN);

    // program to its end trap
    while (!program_done && !test_failed) begin
      @(posedge clk);
      if (cycle > timeout_cycles) fail($sformatf("watchdog: no end of program after %0d cycles", timeout_cycles));
      else if (cycle - last_commit_cycle > hang_cycles) begin
        fail($sformatf("watchdog: no commit for %0d cycles, last PC %08h", hang_cycles, trace_pc));
      end
    end

    // the ports play out what is still queued
    if (!test_failed) begin
      longint drain_end;
      drain_end = cycle + drain_cycles;
      while ((tx_expected[STREAM_PORT].size() != 0 || tx_expected[ORDER_PORT].size() != 0) && !test_failed &&
             cycle < drain_end) begin
        @(posedge clk);
      end
      if (tx_expected[STREAM_PORT].size() != 0 || tx_expected[ORDER_PORT].size() != 0) begin
        fail($sformatf("%0d stream and %0d ordering frames never left their ports",
                       tx_expected[STREAM_PORT].size(), tx_expected[ORDER_PORT].size()));
      end
    end

    // a check that saw nothing fails
    if (!test_failed) begin
      if (rx_frames_checked == 0) fail("no RX frame was checked");
      if (tx_frames_checked[STREAM_PORT] == 0) fail("no stream frame was checked");
      if (tx_frames_checked[ORDER_PORT] == 0) fail("no ordering frame was checked");
      if (u_stream_sink.sync_errors != 0 || u_order_sink.sync_errors != 0) begin
        fail($sformatf("FSYNC off the frame grid: %0d on port %0d, %0d on port %0d", u_stream_sink.sync_errors,
                       STREAM_PORT, u_order_sink.sync_errors, ORDER_PORT));
      end
    end

    $display("tb_audio: %0d bundles in lockstep, %0d cycles, %0d descriptors handed over, %0d written back",
             bundles, cycle, handoffs, completions);
    $display("tb_audio: RX port %0d: %0d frames, %0d samples checked against the codec", SOURCE_PORT,
             rx_frames_checked, rx_samples_checked);
    $display("tb_audio: TX port %0d (filter): %0d frames, %0d samples checked, %0d silent before", STREAM_PORT,
             tx_frames_checked[STREAM_PORT], tx_samples_checked[STREAM_PORT], tx_lead_frames[STREAM_PORT]);
    $display("tb_audio: TX port %0d (ordering): %0d frames, %0d samples checked, %0d silent between, %0d substituted",
             ORDER_PORT, tx_frames_checked[ORDER_PORT], tx_samples_checked[ORDER_PORT], tx_gap_frames[ORDER_PORT],
             status_subst[ORDER_PORT]);
    for (int port = STREAM_PORT; port <= ORDER_PORT; port++) begin
      $display("tb_audio: port %0d: %0d buffers read after their OWN word landed, the soonest %0d cycles after",
               port, own_to_read_count[port], own_to_read_min[port]);
    end
    $display("tb_audio: %0d DMA words mirrored into the ISS, %0d rises of fault_correctable", dma_words_mirrored,
             correctable_rises);
    $display("tb_audio: BCLK edges %0d on port %0d, %0d on port %0d", u_stream_sink.bclk_edges, STREAM_PORT,
             u_order_sink.bclk_edges, ORDER_PORT);
    report_unit("port 0 CTRL", {`RDN_WIN_TDM0, `RDN_TDM_CTRL});
    report_unit("port 1 CTRL", {`RDN_WIN_TDM1, `RDN_TDM_CTRL});
    report_unit("port 2 CTRL", {`RDN_WIN_TDM2, `RDN_TDM_CTRL});
    report_unit("port 0 SYNC_CNT", {`RDN_WIN_TDM0, `RDN_TDM_SYNC_CNT});
    report_unit("port 0 OVF_CNT", {`RDN_WIN_TDM0, `RDN_TDM_OVF_CNT});
    report_unit("port 1 UNF_CNT", {`RDN_WIN_TDM1, `RDN_TDM_UNF_CNT});
    report_unit("port 2 UNF_CNT", {`RDN_WIN_TDM2, `RDN_TDM_UNF_CNT});
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end

endmodule
