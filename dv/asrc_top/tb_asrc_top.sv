// =============================================================================
// tb_asrc_top.sv : sample-rate converter end to end against its model
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"
`include "rdn_ctrl_regs.vh"
`include "rdn_tdm_regs.vh"
`include "rdn_dma_regs.vh"

module tb_asrc_top;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int          CLK_HALF_PS  = 1389;   // 360 MHz
  localparam int          MCLK_HALF_PS = 10173;  // 49.152 MHz
  localparam int          PORTS        = 4;
  localparam int          GROUPS       = 4;
  localparam int          FRAME        = 4;      // samples of a group frame
  localparam int          SOURCE_PORT  = 0;
  localparam int          USED_GROUPS  = 3;      // groups 0 to 2 run
  localparam int          PLAYED       = 2;      // group g < 2 plays on port g + 1
  localparam logic [31:0] RESULT_ADDR  = 32'h0003_FF00;
  localparam logic [31:0] RESULT_PASS  = 32'h0000_600D;

  // layout of the program's output rings: eight buffers of four frames
  localparam logic [31:0] OUT_BUF[USED_GROUPS]  = '{32'h5200, 32'h5400, 32'h5600};
  localparam logic [31:0] OUT_RING[USED_GROUPS] = '{32'h4100, 32'h4200, 32'h4300};
  localparam logic [31:0] TX_RING[PLAYED]       = '{32'h4180, 32'h4280};
  localparam int          RING_BYTES            = 512;
  localparam int          TX_RING_BYTES         = 32;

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
      .instance_id        (2'd1),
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
  // System memory with the program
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
  // Codecs: tones into port 0, captures of ports 1 and 2
  // ===========================================================================
  logic source_bclk;
  logic source_fsync;
  logic source_sdin;

  tb_asrc_source u_source (
      .bclk (source_bclk),
      .fsync(source_fsync),
      .sdin (source_sdin)
  );

  // The master ports get the codec's bit clock too. Their serial side does not
  // use it, but from a random start a master port whose bit clock input is
  // held low can stay in port reset.
  assign tdm_bclk_i  = {4{source_bclk}};
  assign tdm_fsync_i = {3'b000, source_fsync};
  assign tdm_sdin    = {3'b000, source_sdin};

  tb_audio_sink u_sink1 (
      .bclk    (tdm_bclk_o[1]),
      .fsync   (tdm_fsync_o[1]),
      .sdout   (tdm_sdout[1]),
      .sdout_oe(tdm_sdout_oe[1])
  );

  tb_audio_sink u_sink2 (
      .bclk    (tdm_bclk_o[2]),
      .fsync   (tdm_fsync_o[2]),
      .sdout   (tdm_sdout[2]),
      .sdout_oe(tdm_sdout_oe[2])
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

  // ===========================================================================
  // Probes on documented unit ports
  // ===========================================================================
  wire         trace_valid      = dut.u_core.trace_valid;
  wire [31:0]  trace_pc         = dut.u_core.trace_pc;
  wire         trace_exc        = dut.u_core.trace_exc;
  wire [4:0]   trace_cause      = dut.u_core.trace_cause;
  wire [1:0]   trace_st_we      = dut.u_core.trace_st_we;
  wire [63:0]  trace_st_addr    = dut.u_core.trace_st_addr;
  wire [127:0] trace_st_data    = dut.u_core.trace_st_data;

  wire         mmio_write       = dut.u_core.mmio_write;
  wire [19:0]  mmio_addr        = dut.u_core.mmio_addr;
  wire [31:0]  mmio_wdata       = dut.u_core.mmio_wdata;
  wire         mmio_ack         = dut.u_core.mmio_ack;
  wire         mmio_err         = dut.u_core.mmio_err;

  wire         dma_req_valid    = dut.u_dmem.dma_req_valid;
  wire         dma_req_ready    = dut.u_dmem.dma_req_ready;
  wire         dma_req_write    = dut.u_dmem.dma_req_write;
  wire [14:0]  dma_req_addr     = dut.u_dmem.dma_req_addr;
  wire [63:0]  dma_req_wdata    = dut.u_dmem.dma_req_wdata;
  wire [7:0]   dma_req_mask     = dut.u_dmem.dma_req_mask;

  wire [3:0]   asrc_event       = dut.u_asrc.frame_event;
  wire [127:0] asrc_event_time  = dut.u_asrc.frame_time;
  wire [3:0]   asrc_in_valid    = dut.u_asrc.s_in_valid;
  wire [3:0]   asrc_in_ready    = dut.u_asrc.s_in_ready;
  wire [127:0] asrc_in_data     = dut.u_asrc.s_in_data;
  wire [3:0]   asrc_in_par      = dut.u_asrc.s_in_par;
  wire [3:0]   asrc_in_last     = dut.u_asrc.s_in_last;
  wire [3:0]   asrc_out_valid   = dut.u_asrc.m_out_valid;
  wire [3:0]   asrc_out_ready   = dut.u_asrc.m_out_ready;
  wire [127:0] asrc_out_data    = dut.u_asrc.m_out_data;
  wire [3:0]   asrc_out_par     = dut.u_asrc.m_out_par;
  wire [3:0]   asrc_out_last    = dut.u_asrc.m_out_last;
  wire         asrc_rb_req      = dut.u_asrc.rb_req;
  wire         asrc_rb_write    = dut.u_asrc.rb_write;
  wire [19:0]  asrc_rb_addr     = dut.u_asrc.rb_addr;
  wire [31:0]  asrc_rb_wdata    = dut.u_asrc.rb_wdata;
  wire         asrc_rb_ack      = dut.u_asrc.rb_ack;
  wire         asrc_rb_err      = dut.u_asrc.rb_err;
  wire         asrc_rst_n       = dut.u_asrc.rst_n;

  // ===========================================================================
  // State
  // ===========================================================================
  longint      cycle;
  bit          test_failed;
  bit          program_done;
  longint      program_end;
  bit          recording;
  logic [31:0] program_result;
  bit          program_result_seen;
  int unsigned mmio_exceptions;
  int          trace_fd;
  int unsigned failures;

  function automatic void fail(input string text);
    if (failures < 20) $error("%s", text);
    failures++;
    test_failed = 1;
  endfunction

  // frames seen at the converter, one entry a frame
  bit [127:0]  in_frames[GROUPS][$];
  longint      in_frame_cycle[GROUPS][$];
  bit [127:0]  out_frames[GROUPS][$];
  bit [127:0]  in_partial[GROUPS];
  bit [127:0]  out_partial[GROUPS];
  int          in_position[GROUPS];
  int          out_position[GROUPS];
  int unsigned events_seen[PORTS];
  int unsigned in_waits[GROUPS];
  int unsigned in_held[GROUPS];
  int unsigned out_waits[GROUPS];

  // output words landed in the program's output rings, in order
  bit [31:0]   landed_addr[USED_GROUPS][$];
  bit [31:0]   landed_data[USED_GROUPS][$];

  // port TX descriptors written back, and their substitution counts
  int unsigned tx_done[PLAYED];
  bit [31:0]   tx_status[PLAYED];
  int unsigned tx_late_subst[PLAYED];
  int unsigned rx_subst[USED_GROUPS];

  // model output, one frame a line
  bit [127:0]  expected[GROUPS][$];

  // ===========================================================================
  // Program end, exceptions and port set-up, seen at the core
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && !program_done) begin
      for (int i = 0; i < 2; i++) begin
        if (trace_valid === 1'b1 && trace_st_we[i] === 1'b1 && trace_st_addr[32*i+:32] == RESULT_ADDR) begin
          program_result      = trace_st_data[64*i+:32];
          program_result_seen = 1;
        end
      end
      if (trace_valid === 1'b1 && trace_exc === 1'b1) begin
        if (trace_cause == `RDN_CAUSE_TRAP) begin
          program_done = 1;
          program_end  = cycle;
          if (!program_result_seen || program_result != RESULT_PASS) begin
            fail($sformatf("program reported failure at PC %08h (result %08h)", trace_pc, program_result));
          end
        end else if (trace_cause == `RDN_CAUSE_MMIO) begin
          $display("tb_asrc_top: register error answer taken at PC %08h, cycle %0d", trace_pc, cycle);
          mmio_exceptions++;
        end else begin
          fail($sformatf("unexpected exception, cause %0d at PC %08h", trace_cause, trace_pc));
        end
      end
      if (mmio_ack === 1'b1 && mmio_write === 1'b1 && mmio_err !== 1'b1) port_setup(mmio_addr, mmio_wdata);
    end
  end

  function automatic int slot_bits(input bit [1:0] code);
    case (code)
      `RDN_TDM_SLOT_W16: return 16;
      `RDN_TDM_SLOT_W24: return 24;
      default:           return 32;
    endcase
  endfunction

  function automatic void port_setup(input bit [19:0] addr, input bit [31:0] cfg);
    if (addr[19:16] != 4'h0 || addr[11:0] != `RDN_TDM_CFG) return;
    if (addr[15:12] == `RDN_WIN_TDM1) begin
      u_sink1.fs_delay   = cfg[`RDN_TDM_CFG_FS_DELAY];
      u_sink1.fs_low     = cfg[`RDN_TDM_CFG_FS_LOW];
      u_sink1.bclk_fall  = cfg[`RDN_TDM_CFG_BCLK_FALL];
      u_sink1.slots      = cfg[`RDN_TDM_CFG_SLOTS] + 1;
      u_sink1.slot_bits  = slot_bits(cfg[`RDN_TDM_CFG_SLOT_W]);
      u_sink1.configured = 1;
    end else if (addr[15:12] == `RDN_WIN_TDM2) begin
      u_sink2.fs_delay   = cfg[`RDN_TDM_CFG_FS_DELAY];
      u_sink2.fs_low     = cfg[`RDN_TDM_CFG_FS_LOW];
      u_sink2.bclk_fall  = cfg[`RDN_TDM_CFG_BCLK_FALL];
      u_sink2.slots      = cfg[`RDN_TDM_CFG_SLOTS] + 1;
      u_sink2.slot_bits  = slot_bits(cfg[`RDN_TDM_CFG_SLOT_W]);
      u_sink2.configured = 1;
    end
  endfunction

  // ===========================================================================
  // Converter ports: trace for the model, frame and handshake checks
  // ===========================================================================
  // Trace lines, hex fields, cycles counted from the release of rst_n:
  //   E cycle port time     frame event
  //   W cycle addr data     register write acknowledged without error
  //   I cycle group data par   input sample taken
  //   O cycle group data par   output sample taken
  //   R cycle                  first cycle with the converter's rst_n high
  logic [3:0]   out_valid_q;
  logic [3:0]   out_ready_q;
  logic [127:0] out_data_q;
  logic [3:0]   out_par_q;
  logic [3:0]   out_last_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= '0;
      out_ready_q <= '0;
    end else begin
      out_valid_q <= asrc_out_valid;
      out_ready_q <= asrc_out_ready;
      out_data_q  <= asrc_out_data;
      out_par_q   <= asrc_out_par;
      out_last_q  <= asrc_out_last;
      if (recording) record_cycle();
    end
  end

  bit asrc_released;

  function automatic void record_cycle();
    if (!asrc_released && asrc_rst_n === 1'b1) begin
      $fdisplay(trace_fd, "R %0d", cycle);
      asrc_released = 1;
    end
    for (int p = 0; p < PORTS; p++) begin
      if (asrc_event[p] === 1'b1) begin
        $fdisplay(trace_fd, "E %0d %0d %08h", cycle, p, asrc_event_time[32*p+:32]);
        events_seen[p]++;
      end else if (asrc_event[p] !== 1'b0) begin
        fail($sformatf("frame_event[%0d] is %b at cycle %0d", p, asrc_event[p], cycle));
      end
    end
    if (asrc_rb_req === 1'b1 && asrc_rb_ack === 1'b1 && asrc_rb_write === 1'b1 && asrc_rb_err === 1'b0) begin
      $fdisplay(trace_fd, "W %0d %05h %08h", cycle, asrc_rb_addr, asrc_rb_wdata);
    end
    for (int g = 0; g < GROUPS; g++) begin
      record_input(g);
      record_output(g);
    end
  endfunction

  // the DMA drives one payload for all sinks, read only under valid
  function automatic void record_input(input int g);
    bit [31:0] data;
    if (asrc_in_position_open(g) && asrc_in_ready[g] !== 1'b1) begin
      fail($sformatf("group %0d input dropped ready inside a frame at cycle %0d", g, cycle));
    end
    if (asrc_in_valid[g] === 1'b1 && asrc_in_ready[g] !== 1'b1) in_waits[g]++;
    if (in_frames[g].size() != 0 && asrc_in_ready[g] !== 1'b1) in_held[g]++;
    if (asrc_in_valid[g] !== 1'b1 || asrc_in_ready[g] !== 1'b1) return;
    data = asrc_in_data[32*g+:32];
    if ($isunknown({data, asrc_in_par[g], asrc_in_last[g]})) begin
      fail($sformatf("group %0d input sample unknown at cycle %0d", g, cycle));
      return;
    end
    $fdisplay(trace_fd, "I %0d %0d %08h %0d", cycle, g, data, asrc_in_par[g]);
    in_partial[g][32*in_position[g]+:32] = data;
    if (asrc_in_last[g] !== (in_position[g] == FRAME - 1)) begin
      fail($sformatf("group %0d input last is %b at position %0d", g, asrc_in_last[g], in_position[g]));
    end
    if (in_position[g] == FRAME - 1) begin
      in_frames[g].push_back(in_partial[g]);
      in_frame_cycle[g].push_back(cycle);
      in_position[g] = 0;
    end else begin
      in_position[g]++;
    end
  endfunction

  function automatic bit asrc_in_position_open(input int g);
    return in_position[g] != 0;
  endfunction

  function automatic void record_output(input int g);
    bit [31:0] data;

    // valid held until taken, payload stable meanwhile
    if (out_valid_q[g] === 1'b1 && out_ready_q[g] !== 1'b1) begin
      if (asrc_out_valid[g] !== 1'b1) fail($sformatf("group %0d output dropped valid before ready", g));
      else if (asrc_out_data[32*g+:32] !== out_data_q[32*g+:32] || asrc_out_par[g] !== out_par_q[g] ||
               asrc_out_last[g] !== out_last_q[g]) begin
        fail($sformatf("group %0d output payload changed while waiting", g));
      end
    end
    if (asrc_out_valid[g] === 1'b1 && asrc_out_ready[g] !== 1'b1) out_waits[g]++;
    if (asrc_out_valid[g] !== 1'b1 || asrc_out_ready[g] !== 1'b1) begin
      if (asrc_out_valid[g] !== 1'b0 && asrc_out_valid[g] !== 1'b1) fail($sformatf("group %0d output valid unknown", g));
      return;
    end
    data = asrc_out_data[32*g+:32];
    if ($isunknown({data, asrc_out_par[g], asrc_out_last[g]})) begin
      fail($sformatf("group %0d output sample unknown at cycle %0d", g, cycle));
      return;
    end
    $fdisplay(trace_fd, "O %0d %0d %08h %0d", cycle, g, data, asrc_out_par[g]);
    if (asrc_out_par[g] !== ^data) fail($sformatf("group %0d output parity wrong on %08h", g, data));
    if (data[7:0] != 8'h00) fail($sformatf("group %0d output %08h has bits 7:0 set", g, data));
    out_partial[g][32*out_position[g]+:32] = data;
    if (asrc_out_last[g] !== (out_position[g] == FRAME - 1)) begin
      fail($sformatf("group %0d output last is %b at position %0d", g, asrc_out_last[g], out_position[g]));
    end
    if (out_position[g] == FRAME - 1) begin
      out_frames[g].push_back(out_partial[g]);
      out_position[g] = 0;
    end else begin
      out_position[g]++;
    end
  endfunction

  // ===========================================================================
  // DMA writes: output rings and port TX write-backs
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && recording && dma_req_valid === 1'b1 && dma_req_ready === 1'b1 && dma_req_write === 1'b1) begin
      for (int half = 0; half < 2; half++) begin
        bit [31:0] word_addr;
        bit [31:0] value;
        if (dma_req_mask[4*half+:4] == 4'hF) begin
          word_addr = {14'h0, dma_req_addr, 3'b000} + 4 * half;
          value     = dma_req_wdata[32*half+:32];
          dma_write(word_addr, value);
        end else if (dma_req_mask[4*half+:4] != 4'h0) begin
          fail($sformatf("DMA write with byte mask %02h", dma_req_mask));
        end
      end
    end
  end

  function automatic void dma_write(input bit [31:0] addr, input bit [31:0] value);
    for (int g = 0; g < USED_GROUPS; g++) begin
      if (addr >= OUT_BUF[g] && addr < OUT_BUF[g] + RING_BYTES) begin
        landed_addr[g].push_back(addr);
        landed_data[g].push_back(value);
      end

      // status word, then word 1 with OWN clear
      if (g < PLAYED && addr >= TX_RING[g] && addr < TX_RING[g] + TX_RING_BYTES) begin
        if (addr[3:0] == 4'hC) tx_status[g] = value;
        if (addr[3:0] == 4'h4 && !value[`RDN_DMA_DESC_OWN]) begin
          if (!tx_status[g][`RDN_DMA_DSTAT_DONE] || tx_status[g][`RDN_DMA_DSTAT_DATA_ERR] ||
              tx_status[g][`RDN_DMA_DSTAT_AXI_ERR]) begin
            fail($sformatf("port %0d TX descriptor %08h written back with status %08h", g + 1, addr - 4,
                           tx_status[g]));
          end
          if (tx_done[g] != 0 && tx_status[g][`RDN_DMA_DSTAT_SUBST] != 0) tx_late_subst[g]++;
          tx_done[g]++;
        end
      end
      if (addr >= OUT_RING[g] && addr < OUT_RING[g] + 128 && addr[3:0] == 4'hC) begin
        rx_subst[g] += value[`RDN_DMA_DSTAT_SUBST];
        if (!value[`RDN_DMA_DSTAT_DONE] || value[`RDN_DMA_DSTAT_DATA_ERR] || value[`RDN_DMA_DSTAT_AXI_ERR]) begin
          fail($sformatf("group %0d output descriptor %08h written back with status %08h", g, addr - 12, value));
        end
      end
    end
  endfunction

  // ===========================================================================
  // Fault outputs
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && recording && fault_uncorrectable === 1'b1 && !test_failed) begin
      fail($sformatf("fault_uncorrectable at cycle %0d", cycle));
    end
  end

  a_outputs_known : assert property (@(posedge clk) disable iff (!rst_n)
                                     !$isunknown({irq_host, fault_correctable, fault_uncorrectable,
                                                  m_axi_arvalid, m_axi_awvalid, s_apb_pready}))
  else fail("control output unknown after reset");

  // ===========================================================================
  // Checks after the run
  // ===========================================================================
  function automatic bit frame_zero(input bit [127:0] frame);
    return frame == '0;
  endfunction

  function automatic int nonzero_samples(input bit [127:0] frame);
    int count;
    count = 0;
    for (int i = 0; i < FRAME; i++) if (frame[32*i+:32] != 0) count++;
    return count;
  endfunction

  // every frame taken from a group against the model
  function automatic int check_converter(input int g);
    int checked;
    checked = 0;
    if (out_frames[g].size() != expected[g].size()) begin
      fail($sformatf("group %0d gave %0d output frames, the model %0d", g, out_frames[g].size(),
                     expected[g].size()));
    end
    for (int k = 0; k < out_frames[g].size() && k < expected[g].size(); k++) begin
      for (int i = 0; i < FRAME; i++) begin
        if (out_frames[g][k][32*i+:32] !== expected[g][k][32*i+:32]) begin
          fail($sformatf("group %0d frame %0d channel %0d: model %08h, converter %08h", g, k, 4 * g + i,
                         expected[g][k][32*i+:32], out_frames[g][k][32*i+:32]));
        end else if (expected[g][k][32*i+:32] != 0) begin
          checked++;
        end
      end
    end
    return checked;
  endfunction

  // words landed in ring order, each the model's sample
  function automatic int check_landed(input int g);
    int checked;
    checked = 0;
    for (int j = 0; j < landed_data[g].size(); j++) begin
      bit [31:0] want_addr;
      int        frame_index;
      want_addr   = OUT_BUF[g] + 4 * (j % (RING_BYTES / 4));
      frame_index = j / FRAME;
      if (landed_addr[g][j] != want_addr) begin
        fail($sformatf("group %0d output word %0d landed at %05h, ring order gives %05h", g, j, landed_addr[g][j],
                       want_addr));
        return checked;
      end
      if (frame_index >= expected[g].size()) begin
        fail($sformatf("group %0d output word %0d landed beyond the %0d model frames", g, j, expected[g].size()));
        return checked;
      end
      if (landed_data[g][j] !== expected[g][frame_index][32*(j%FRAME)+:32]) begin
        fail($sformatf("group %0d output word %0d at %05h: model %08h, data memory %08h", g, j, want_addr,
                       expected[g][frame_index][32*(j%FRAME)+:32], landed_data[g][j]));
        return checked;
      end
      if (landed_data[g][j] != 0) checked++;
    end
    return checked;
  endfunction

  // Port frames: silent frames lead, then the played buffers in order, then
  // silence. The model's first frames are zero too, so both sides are
  // aligned on their first frame with sound.
  function automatic int check_port(input int g, input bit [511:0] words[$], input bit [15:0] driven[$]);
    int checked;
    int first_port;
    int first_model;
    int played;
    checked     = 0;
    first_port  = -1;
    first_model = -1;
    played      = FRAME * tx_done[g];
    if (played > expected[g].size()) begin
      fail($sformatf("port %0d played %0d frames, the model has %0d", g + 1, played, expected[g].size()));
      return 0;
    end
    for (int k = 0; k < played && first_model < 0; k++) if (!frame_zero(expected[g][k])) first_model = k;
    for (int k = 0; k < words.size() && first_port < 0; k++) begin
      if (words[k][127:0] != 0) first_port = k;
    end
    if (first_model < 0) begin
      fail($sformatf("port %0d: the model gave only silence in the %0d played frames", g + 1, played));
      return 0;
    end
    if (first_port < 0) begin
      fail($sformatf("port %0d sent no sound", g + 1));
      return 0;
    end
    for (int k = first_model; k < played; k++) begin
      int at;
      at = first_port + k - first_model;
      if (at >= words.size()) begin
        fail($sformatf("port %0d: %0d played frames never left the port", g + 1, played - k));
        return checked;
      end
      if (driven[at][FRAME-1:0] != '1) fail($sformatf("port %0d frame %0d left slots undriven", g + 1, at));
      for (int i = 0; i < FRAME; i++) begin
        if (words[at][32*i+:32] !== expected[g][k][32*i+:32]) begin
          fail($sformatf("port %0d frame %0d slot %0d: model frame %0d gives %08h, port %08h", g + 1, at, i, k,
                         expected[g][k][32*i+:32], words[at][32*i+:32]));
          return checked;
        end
        if (words[at][32*i+:32] != 0) checked++;
      end
    end
    for (int at = first_port + played - first_model; at < words.size(); at++) begin
      if (words[at][127:0] != 0) begin
        fail($sformatf("port %0d frame %0d has sound after the played buffers", g + 1, at));
        return checked;
      end
    end
    return checked;
  endfunction

  // group inputs: the codec's frames in order, with silent frames where the
  // DMA had no buffer; after the program's end no buffer is handed over
  function automatic int check_inputs(input int g, output int silent, output int silent_late);
    int next;
    int checked;
    next        = -1;
    checked     = 0;
    silent      = 0;
    silent_late = 0;
    for (int k = 0; k < in_frames[g].size(); k++) begin
      bit [127:0] want;
      if (frame_zero(in_frames[g][k])) begin
        silent++;
        if (next >= 0 && in_frame_cycle[g][k] < program_end) silent_late++;
        continue;
      end
      if (next < 0) begin
        foreach (u_source.sent[j]) if (next < 0 && u_source.sent[j][127:0] == in_frames[g][k]) next = j;
        if (next < 0) begin
          fail($sformatf("group %0d input frame %0d matches no codec frame", g, k));
          return checked;
        end
      end
      want = u_source.sent[next][127:0];
      if (in_frames[g][k] !== want) begin
        fail($sformatf("group %0d input frame %0d: codec frame %0d expected", g, k, next));
        return checked;
      end
      next++;
      checked++;
    end
    return checked;
  endfunction

  // ===========================================================================
  // Model run and its output
  // ===========================================================================
  function automatic void read_expected(input string path);
    int fd;
    int group;
    int index;
    bit [31:0] sample[FRAME];
    int got;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("model output %s missing", path));
      return;
    end
    while (!$feof(fd)) begin
      got = $fscanf(fd, "%d %d %h %h %h %h\n", group, index, sample[0], sample[1], sample[2], sample[3]);
      if (got != 6) begin
        if (!$feof(fd)) fail($sformatf("model output %s has an unreadable line", path));
        break;
      end
      if (group < 0 || group >= GROUPS || index != expected[group].size()) begin
        fail($sformatf("model output line for group %0d frame %0d out of order", group, index));
        break;
      end
      expected[group].push_back({sample[3], sample[2], sample[1], sample[0]});
    end
    $fclose(fd);
  endfunction

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  string       program_path;
  string       replay_path;
  string       python;
  int          seed;
  int          timeout_cycles;
  int          drain_cycles;
  int          min_sound;

  initial begin
    int checked_converter[USED_GROUPS];
    int checked_landed[USED_GROUPS];
    int checked_port[PLAYED];
    int checked_inputs[USED_GROUPS];
    int silent_inputs[USED_GROUPS];
    int silent_late[USED_GROUPS];
    int rc;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("prog=%s", program_path)) program_path = "";
    if (!$value$plusargs("replay=%s", replay_path)) replay_path = "";
    if (!$value$plusargs("python=%s", python)) python = "python3";
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 2500000;
    if (!$value$plusargs("drain=%d", drain_cycles)) drain_cycles = 60000;
    if (!$value$plusargs("min_sound=%d", min_sound)) min_sound = 150;

    rst_n               = 1'b0;
    mclk_rst_n          = 1'b0;
    s_apb_psel          = 1'b0;
    s_apb_penable       = 1'b0;
    s_apb_pwrite        = 1'b0;
    s_apb_paddr         = '0;
    s_apb_pwdata        = '0;
    s_apb_pstrb         = '0;
    s_apb_pprot         = '0;
    test_failed         = 0;
    program_done        = 0;
    program_result_seen = 0;
    recording           = 0;
    failures            = 0;
    for (int g = 0; g < GROUPS; g++) begin
      in_position[g]  = 0;
      out_position[g] = 0;
    end

    if (program_path == "" || replay_path == "") begin
      fail("program or model replay not given (+prog=<hex image> +replay=<script>)");
      $finish;
    end
    if (u_memory.load_hex(program_path) != 0) begin
      fail($sformatf("cannot load program image %s", program_path));
      $finish;
    end
    trace_fd = $fopen("asrc_trace.txt", "w");
    if (trace_fd == 0) begin
      fail("cannot open asrc_trace.txt");
      $finish;
    end

    // resets, then boot over APB
    repeat (20) @(posedge clk);
    fork
      begin
        repeat (3) @(posedge mclk);
        mclk_rst_n <= 1'b1;
      end
    join_none
    rst_n <= 1'b1;
    recording = 1;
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
    end
    apb_write({`RDN_WIN_CTRL, `RDN_CTRL_BOOT_ADDR}, 32'h0);
    apb_write({`RDN_WIN_CTRL, `RDN_CTRL_CORE_CTRL}, 32'h1 << `RDN_CTRL_CORE_RUN);

    // program to its end trap, then the ports play out their queues
    while (!program_done && !test_failed) begin
      @(posedge clk);
      if (cycle > timeout_cycles) fail($sformatf("watchdog: no end of program after %0d cycles", timeout_cycles));
    end
    repeat (drain_cycles) @(posedge clk);
    recording = 0;
    $fclose(trace_fd);

    // the model runs on the trace and writes its frames
    if (!test_failed) begin
      rc = $system($sformatf("%s %s asrc_trace.txt asrc_expected.txt", python, replay_path));
      if (rc != 0) fail($sformatf("model replay exited with %0d (see its lines above)", rc));
      else read_expected("asrc_expected.txt");
    end

    if (!test_failed) begin
      if (mmio_exceptions != 1) fail($sformatf("%0d register error answers, one expected", mmio_exceptions));
      for (int g = 0; g < USED_GROUPS; g++) begin
        checked_converter[g] = check_converter(g);
        checked_landed[g]    = check_landed(g);
        checked_inputs[g]    = check_inputs(g, silent_inputs[g], silent_late[g]);
        if (g < PLAYED) begin
          checked_port[g] = g == 0 ? check_port(g, u_sink1.words, u_sink1.driven) :
                                     check_port(g, u_sink2.words, u_sink2.driven);
          if (tx_late_subst[g] != 0) fail($sformatf("port %0d TX underran inside the stream", g + 1));
        end
        if (silent_late[g] != 0) fail($sformatf("group %0d input got %0d silent frames inside the stream", g,
                                                silent_late[g]));
        if (rx_subst[g] != 0) fail($sformatf("group %0d output frames dropped: %0d", g, rx_subst[g]));
      end
      for (int g = USED_GROUPS; g < GROUPS; g++) begin
        if (in_frames[g].size() != 0 || out_frames[g].size() != 0) fail($sformatf("unused group %0d moved frames", g));
      end
    end

    // a check that saw too little fails
    if (!test_failed) begin
      for (int g = 0; g < USED_GROUPS; g++) begin
        if (checked_converter[g] < min_sound || checked_landed[g] < min_sound ||
            (g < PLAYED && checked_port[g] < min_sound)) begin
          fail($sformatf("group %0d: too few samples with sound checked (%0d, %0d, %0d; %0d needed)", g,
                         checked_converter[g], checked_landed[g], g < PLAYED ? checked_port[g] : 0, min_sound));
        end
        if (checked_inputs[g] == 0) fail($sformatf("group %0d: no input frame checked against the codec", g));
      end
      if (u_sink1.sync_errors != 0 || u_sink2.sync_errors != 0) fail("FSYNC off the frame grid on a TX port");
    end

    $display("tb_asrc_top: %0d cycles, frame events %0d %0d %0d %0d", cycle, events_seen[0], events_seen[1],
             events_seen[2], events_seen[3]);
    for (int g = 0; g < USED_GROUPS; g++) begin
      $display("tb_asrc_top: group %0d: %0d input frames, %0d codec frames in order, %0d silent (%0d after the first)",
               g, in_frames[g].size(), checked_inputs[g], silent_inputs[g], silent_late[g]);
      $display("tb_asrc_top: group %0d: input ready low %0d cycles after the first frame, %0d with a sample offered",
               g, in_held[g], in_waits[g]);
      $display("tb_asrc_top: group %0d: %0d output frames, %0d model frames, %0d samples with sound checked", g,
               out_frames[g].size(), expected[g].size(), checked_converter[g]);
      $display("tb_asrc_top: group %0d: output offered and not taken %0d cycles", g, out_waits[g]);
      $display("tb_asrc_top: group %0d: %0d words in data memory, %0d with sound checked", g,
               landed_data[g].size(), checked_landed[g]);
      if (g < PLAYED) begin
        $display("tb_asrc_top: port %0d: %0d buffers played, %0d samples with sound checked", g + 1, tx_done[g],
                 checked_port[g]);
      end
    end
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

endmodule
