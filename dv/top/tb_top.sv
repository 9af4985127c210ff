// =============================================================================
// tb_top.sv : Redondo-DSP top level in lockstep with the ISS
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"
`include "rdn_dmem_regs.vh"
`include "tb_top_regs.svh"

`define TB_CORE dut.u_core

module tb_top;

  // ===========================================================================
  // ISS entry points
  // ===========================================================================
  import "DPI-C" function int iss_init(input int instance_id);
  import "DPI-C" function int iss_load(input string path, input int data);
  import "DPI-C" function void iss_reset(input int boot_pc);
  import "DPI-C" function void iss_chip_reset(input int boot_pc);
  import "DPI-C" function void iss_step();
  import "DPI-C" function int iss_interrupt();
  import "DPI-C" function void iss_mmio_push(input int write, input int addr, input int wdata,
                                             input int rdata, input int err);
  import "DPI-C" function int iss_mmio_pending();
  import "DPI-C" function int iss_mmio_mismatches();
  import "DPI-C" function string iss_message();
  import "DPI-C" function int iss_rec(input int field, input int index);
  import "DPI-C" function void iss_set_gpr(input int index, input int value);
  import "DPI-C" function int iss_dmem(input int addr);
  import "DPI-C" function int iss_gpr(input int index);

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
  localparam int REC_DIV_WE     = 24;
  localparam int REC_DIV_IDX    = 25;
  localparam int REC_DIV_DATA   = 26;
  localparam int REC_MACS       = 28;

  // ===========================================================================
  // Test conventions
  // ===========================================================================
  localparam logic [31:0] PASS_CODE       = 32'h0000_0FF0;
  localparam logic [31:0] FAIL_CODE       = 32'h0000_0FF1;
  localparam logic [31:0] RESULT_CYCLES   = 32'h0003_FF00;
  localparam logic [31:0] RESULT_MACS     = 32'h0003_FF04;
  localparam logic [31:0] RESULT_TABLE    = 32'h0003_FE00;
  localparam int          CLK_HALF_PS     = 1389;   // 360 MHz
  localparam int          MCLK_HALF_PS    = 10173;  // 49.152 MHz
  localparam int          PORTS           = 4;

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================
  logic clk;
  logic mclk;
  logic rst_n;
  logic mclk_rst_n;
  logic [1:0] instance_id;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = ~clk;
  end

  initial begin
    mclk = 1'b0;
    #($urandom_range(2 * MCLK_HALF_PS));
    forever #(MCLK_HALF_PS) mclk = ~mclk;
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic [19:0]  s_apb_paddr;
  logic         s_apb_psel;
  logic         s_apb_penable;
  logic         s_apb_pwrite;
  logic [31:0]  s_apb_pwdata;
  logic [3:0]   s_apb_pstrb;
  logic [2:0]   s_apb_pprot;
  logic [31:0]  s_apb_prdata;
  logic         s_apb_pready;
  logic         s_apb_pslverr;

  logic [3:0]   m_axi_awid;
  logic [31:0]  m_axi_awaddr;
  logic [7:0]   m_axi_awlen;
  logic [2:0]   m_axi_awsize;
  logic [1:0]   m_axi_awburst;
  logic         m_axi_awlock;
  logic [3:0]   m_axi_awcache;
  logic [2:0]   m_axi_awprot;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0]  m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [3:0]   m_axi_bid;
  logic [1:0]   m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [3:0]   m_axi_arid;
  logic [31:0]  m_axi_araddr;
  logic [7:0]   m_axi_arlen;
  logic [2:0]   m_axi_arsize;
  logic [1:0]   m_axi_arburst;
  logic         m_axi_arlock;
  logic [3:0]   m_axi_arcache;
  logic [2:0]   m_axi_arprot;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [3:0]   m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0]   m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;

  logic [PORTS-1:0] tdm_bclk_i;
  logic [PORTS-1:0] tdm_bclk_o;
  logic [PORTS-1:0] tdm_bclk_oe;
  logic [PORTS-1:0] tdm_fsync_i;
  logic [PORTS-1:0] tdm_fsync_o;
  logic [PORTS-1:0] tdm_fsync_oe;
  logic [PORTS-1:0] tdm_sdin;
  logic [PORTS-1:0] tdm_sdout;
  logic [PORTS-1:0] tdm_sdout_oe;

  logic irq_host;
  logic fault_correctable;
  logic fault_uncorrectable;

  rdn_dsp_top dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .mclk               (mclk),
      .mclk_rst_n         (mclk_rst_n),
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
  logic codec_enable;

  for (genvar port = 0; port < PORTS; port++) begin : g_codec
    tb_tdm_codec #(
        .PORT(port)
    ) u_codec (
        .enable  (codec_enable),
        .bclk_o  (tdm_bclk_o[port]),
        .bclk_oe (tdm_bclk_oe[port]),
        .fsync_o (tdm_fsync_o[port]),
        .fsync_oe(tdm_fsync_oe[port]),
        .bclk_i  (tdm_bclk_i[port]),
        .fsync_i (tdm_fsync_i[port]),
        .sdin    (tdm_sdin[port]),
        .sdout   (tdm_sdout[port]),
        .sdout_oe(tdm_sdout_oe[port])
    );
  end

  // ===========================================================================
  // APB driver
  // ===========================================================================
  // One process drives every access for all callers, because Verilator
  // copies a task into each place that calls it. The caller itself waits for
  // the closing clock edge, so that it resumes on that edge as a process
  // that drives its own access would.
  int unsigned apb_started;
  int unsigned apb_finished;
  bit          apb_busy;
  bit          apb_op_write;
  logic [19:0] apb_op_addr;
  logic [31:0] apb_op_wdata;
  logic [31:0] apb_op_rdata;
  bit          apb_op_err;

  task automatic apb_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int unsigned ticket;
    while (apb_busy) @(posedge clk);
    apb_busy     = 1'b1;
    apb_op_write = write;
    apb_op_addr  = addr;
    apb_op_wdata = wdata;
    ticket       = apb_started + 1;
    apb_started  = ticket;
    // a wait on the ticket itself would give every copy a trigger of its own
    do @(apb_finished); while (apb_finished != ticket);
    rdata = apb_op_rdata;
    err   = apb_op_err;
    @(posedge clk);
  endtask

  task automatic apb_drive();
    int          wait_cycles;
    bit          last;
    bit          write;
    logic [19:0] addr;
    logic        ready;
    write = apb_op_write;
    addr  = apb_op_addr;
    @(posedge clk);
    s_apb_psel    <= 1'b1;
    s_apb_penable <= 1'b0;
    s_apb_pwrite  <= write;
    s_apb_paddr   <= addr;
    s_apb_pwdata  <= write ? apb_op_wdata : 32'h0;
    s_apb_pstrb   <= write ? 4'hF : 4'h0;
    s_apb_pprot   <= 3'b000;
    @(posedge clk);
    s_apb_penable <= 1'b1;
    wait_cycles = 0;

    // Sample the slave in mid-cycle: a process woken by the clock edge can
    // run after the design's own updates for that edge in some simulators.
    // The caller is released at the last sample and takes the next edge.
    do begin
      @(negedge clk);
      ready        = s_apb_pready;
      apb_op_rdata = s_apb_prdata;
      apb_op_err   = s_apb_pslverr;
      last         = ready === 1'b1 || wait_cycles + 1 > 64;
      if (last) begin
        apb_busy     = 1'b0;
        apb_finished = apb_started;
      end
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 64) begin
        $error("APB %s at %05h got no PREADY", write ? "write" : "read", addr);
        break;
      end
    end while (ready !== 1'b1);
    s_apb_psel    <= 1'b0;
    s_apb_penable <= 1'b0;
  endtask

  initial begin
    forever begin
      wait (apb_started != apb_finished);
      apb_drive();
    end
  end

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
  // Commit trace
  // ===========================================================================
  wire         trace_valid    = `TB_CORE.trace_valid;
  wire [31:0]  trace_pc       = `TB_CORE.trace_pc;
  wire         trace_exc      = `TB_CORE.trace_exc;
  wire [4:0]   trace_cause    = `TB_CORE.trace_cause;
  wire [5:0]   trace_gpr_we   = `TB_CORE.trace_gpr_we;
  wire [29:0]  trace_gpr_idx  = `TB_CORE.trace_gpr_idx;
  wire [191:0] trace_gpr_data = `TB_CORE.trace_gpr_data;
  wire [1:0]   trace_acc_we   = `TB_CORE.trace_acc_we;
  wire [5:0]   trace_acc_idx  = `TB_CORE.trace_acc_idx;
  wire [143:0] trace_acc_data = `TB_CORE.trace_acc_data;
  wire [1:0]   trace_areg_we  = `TB_CORE.trace_areg_we;
  wire [9:0]   trace_areg_idx = `TB_CORE.trace_areg_idx;
  wire [63:0]  trace_areg_data = `TB_CORE.trace_areg_data;
  wire [1:0]   trace_st_we    = `TB_CORE.trace_st_we;
  wire [63:0]  trace_st_addr  = `TB_CORE.trace_st_addr;
  wire [127:0] trace_st_data  = `TB_CORE.trace_st_data;
  wire [5:0]   trace_st_size  = `TB_CORE.trace_st_size;
  wire         trace_sr_we    = `TB_CORE.trace_sr_we;
  wire [4:0]   trace_sr_idx   = `TB_CORE.trace_sr_idx;
  wire [31:0]  trace_sr_data  = `TB_CORE.trace_sr_data;
  wire         trace_div_we   = `TB_CORE.trace_div_we;
  wire [4:0]   trace_div_idx  = `TB_CORE.trace_div_idx;
  wire [31:0]  trace_div_data = `TB_CORE.trace_div_data;

  // register-space accesses of the core, replayed into the ISS
  wire         mmio_req       = `TB_CORE.mmio_req;
  wire         mmio_write     = `TB_CORE.mmio_write;
  wire [19:0]  mmio_addr      = `TB_CORE.mmio_addr;
  wire [31:0]  mmio_wdata     = `TB_CORE.mmio_wdata;
  wire         mmio_ack       = `TB_CORE.mmio_ack;
  wire [31:0]  mmio_rdata     = `TB_CORE.mmio_rdata;
  wire         mmio_err       = `TB_CORE.mmio_err;
  wire         core_soft_reset = `TB_CORE.core_soft_reset;
  logic        core_soft_reset_q;

  // ===========================================================================
  // Lockstep comparison
  // ===========================================================================
  bit          lockstep_on;
  bit          test_done;
  bit          test_failed;
  bit          program_failed;
  logic [31:0] fail_pc;
  longint      cycle;
  longint      last_commit_cycle;
  int unsigned bundles;
  int unsigned exceptions;
  int unsigned interrupts;
  int unsigned divides;
  int unsigned resets;
  int          timeout_cycles;
  int          hang_cycles;

  typedef struct {
    int          index;
    logic [31:0] data;
  } div_write_t;

  div_write_t  div_expected[$];
  div_write_t  div_seen[$];

  function automatic void mismatch(input string field, input logic [71:0] expected,
                                   input logic [71:0] seen);
    $error("lockstep mismatch at PC %08h (bundle %0d): %s expected %0h, seen %0h", trace_pc, bundles,
           field, expected, seen);
    test_failed = 1;
  endfunction

  function automatic logic [63:0] size_mask(input logic [2:0] size);
    case (size)
      `RDN_LS_B, `RDN_LS_BU: return 64'h0000_0000_0000_00FF;
      `RDN_LS_H, `RDN_LS_HU: return 64'h0000_0000_0000_FFFF;
      `RDN_LS_W:             return 64'h0000_0000_FFFF_FFFF;
      default:               return 64'hFFFF_FFFF_FFFF_FFFF;
    endcase
  endfunction

  function automatic void compare_gprs();
    bit used[6];
    int count;
    count = iss_rec(REC_GPR_N, 0);
    for (int i = 0; i < 6; i++) used[i] = !trace_gpr_we[i] || trace_gpr_idx[5*i+:5] == 5'd0;
    for (int k = 0; k < count; k++) begin
      int index;
      int found;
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
      if (iss_rec(REC_GPR_FREE, k) != 0) begin
        iss_set_gpr(index, trace_gpr_data[32*found+:32]);
      end else if (trace_gpr_data[32*found+:32] !== expected) begin
        mismatch($sformatf("r%0d", index), expected, trace_gpr_data[32*found+:32]);
        return;
      end
    end
    for (int i = 0; i < 6; i++) begin
      if (!used[i]) begin
        mismatch($sformatf("unexpected write of r%0d", trace_gpr_idx[5*i+:5]), 'x,
                 trace_gpr_data[32*i+:32]);
        return;
      end
    end
  endfunction

  function automatic void compare_accs();
    bit used[2];
    int count;
    count = iss_rec(REC_ACC_N, 0);
    for (int i = 0; i < 2; i++) used[i] = !trace_acc_we[i];
    for (int k = 0; k < count; k++) begin
      int index;
      int found;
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
        mismatch($sformatf("unexpected write of a%0d", trace_acc_idx[3*i+:3]), 'x,
                 trace_acc_data[72*i+:72]);
        return;
      end
    end
  endfunction

  function automatic string areg_name(input int index);
    string kinds;
    kinds = "pmbl";
    return $sformatf("%s%0d", kinds.substr((index >> 3) & 3, (index >> 3) & 3), index & 7);
  endfunction

  function automatic void compare_aregs();
    bit used[2];
    int count;
    count = iss_rec(REC_AREG_N, 0);
    for (int i = 0; i < 2; i++) used[i] = !trace_areg_we[i];
    for (int k = 0; k < count; k++) begin
      int index;
      int found;
      logic [31:0] expected;
      index    = iss_rec(REC_AREG_IDX, k);
      expected = iss_rec(REC_AREG_DATA, k);
      found    = -1;
      for (int i = 0; i < 2; i++) begin
        if (!used[i] && trace_areg_idx[5*i+:5] == index[4:0] && found < 0) found = i;
      end
      if (found < 0) begin
        mismatch($sformatf("write of %s", areg_name(index)), expected, 'x);
        return;
      end
      used[found] = 1;
      if (trace_areg_data[32*found+:32] !== expected) begin
        mismatch(areg_name(index), expected, trace_areg_data[32*found+:32]);
        return;
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (!used[i]) begin
        mismatch($sformatf("unexpected write of %s", areg_name(trace_areg_idx[5*i+:5])), 'x,
                 trace_areg_data[32*i+:32]);
        return;
      end
    end
  endfunction

  function automatic void compare_stores();
    int count;
    int seen;
    count = iss_rec(REC_ST_N, 0);
    seen  = 0;
    for (int i = 0; i < 2; i++) begin
      if (trace_st_we[i]) begin
        logic [31:0] addr;
        logic [63:0] data;
        logic [2:0]  size;
        if (seen >= count) begin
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
    if (seen != count) mismatch("store count", count, seen);
  endfunction

  function automatic void compare_sr();
    if (trace_sr_we !== (iss_rec(REC_SR_WE, 0) != 0)) begin
      mismatch("system register write enable", iss_rec(REC_SR_WE, 0), trace_sr_we);
    end else if (trace_sr_we) begin
      if (trace_sr_idx !== iss_rec(REC_SR_IDX, 0)) mismatch("MTSR register", iss_rec(REC_SR_IDX, 0), trace_sr_idx);
      else if (trace_sr_data !== iss_rec(REC_SR_DATA, 0)) mismatch("MTSR data", iss_rec(REC_SR_DATA, 0), trace_sr_data);
    end
  endfunction

  function automatic void check_end();
    if (iss_rec(REC_EXC, 0) != 0 && iss_rec(REC_CAUSE, 0) == `RDN_CAUSE_TRAP) begin
      if (iss_rec(REC_BADADDR, 0) == PASS_CODE) begin
        test_done = 1;
      end else if (iss_rec(REC_BADADDR, 0) == FAIL_CODE) begin
        program_failed = 1;
        fail_pc        = trace_pc;
        test_done      = 1;
      end
    end
  endfunction

  function automatic void commit_one();
    // step the ISS; injected faults reach it from the injection code only
    if (trace_exc && trace_cause == `RDN_CAUSE_IRQ) begin
      if (iss_interrupt() != 0) mismatch("interrupt taken with STATUS.IE clear", 1, 0);
      interrupts++;
    end else begin
      inject_pre_commit();
      iss_step();
    end
    bundles++;

    // compare every field
    if (trace_pc !== iss_rec(REC_PC, 0)) begin
      mismatch("PC", iss_rec(REC_PC, 0), trace_pc);
      return;
    end
    if (trace_exc !== (iss_rec(REC_EXC, 0) != 0)) begin
      mismatch("exception", iss_rec(REC_EXC, 0) != 0 ? iss_rec(REC_CAUSE, 0) : 0,
               trace_exc ? trace_cause : 0);
      return;
    end
    if (trace_exc) begin
      exceptions++;
      if (trace_cause !== iss_rec(REC_CAUSE, 0)) begin
        mismatch("cause", iss_rec(REC_CAUSE, 0), trace_cause);
        return;
      end
      if (trace_gpr_we != 0 || trace_acc_we != 0 || trace_areg_we != 0 || trace_st_we != 0 || trace_sr_we) begin
        mismatch("writes of a faulting bundle", 0, {trace_gpr_we, trace_acc_we, trace_areg_we, trace_st_we, trace_sr_we});
        return;
      end
    end else begin
      compare_gprs();
      if (!test_failed) compare_accs();
      if (!test_failed) compare_aregs();
      if (!test_failed) compare_stores();
      if (!test_failed) compare_sr();
      if (iss_rec(REC_DIV_WE, 0) != 0) begin
        div_write_t entry;
        entry.index = iss_rec(REC_DIV_IDX, 0);
        entry.data  = iss_rec(REC_DIV_DATA, 0);
        div_expected.push_back(entry);
        divides++;
      end
    end
    if (iss_mmio_mismatches() != 0) begin
      $error("lockstep mismatch at PC %08h: %s", trace_pc, iss_message());
      test_failed = 1;
    end
    if (iss_mmio_pending() != 0) begin
      $error("lockstep mismatch at PC %08h: register-space access not made by the program", trace_pc);
      test_failed = 1;
    end
    inject_commit_hook();
    check_end();
  endfunction

  function automatic void match_divides();
    while (div_expected.size() != 0 && div_seen.size() != 0) begin
      div_write_t expected;
      div_write_t seen;
      expected = div_expected.pop_front();
      seen     = div_seen.pop_front();
      if (seen.index != expected.index || seen.data !== expected.data) begin
        $error("lockstep mismatch: divide wrote r%0d = %08h, expected r%0d = %08h", seen.index, seen.data,
               expected.index, expected.data);
        test_failed = 1;
      end
    end
  endfunction

  always @(posedge clk) begin
    core_soft_reset_q <= core_soft_reset;
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (lockstep_on && !test_done && !test_failed) begin
        if (mmio_ack) begin
          iss_mmio_push(mmio_write, mmio_addr, mmio_wdata, mmio_rdata, mmio_err);
        end
        if (trace_valid === 1'b1) begin
          commit_one();
          last_commit_cycle = cycle;
        end else if (trace_valid !== 1'b0) begin
          $error("trace_valid is %b at cycle %0d", trace_valid, cycle);
          test_failed = 1;
        end
        if (trace_div_we === 1'b1 && trace_div_idx != 5'd0) begin
          div_write_t entry;
          entry.index = trace_div_idx;
          entry.data  = trace_div_data;
          div_seen.push_back(entry);
        end
        match_divides();

        // the model restarts in the first soft-reset cycle, which traces no bundle
        if (core_soft_reset === 1'b1 && core_soft_reset_q !== 1'b1) restart_model(1'b0);
      end
    end
  end

  // ===========================================================================
  // Fault collector and interrupt monitor
  // ===========================================================================
  int unsigned fault_correctable_count;
  int unsigned fault_uncorrectable_count;
  int unsigned irq_host_count;
  bit          faults_allowed;
  logic        fault_correctable_q;
  logic        fault_uncorrectable_q;
  logic        irq_host_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_correctable_q   <= 1'b0;
      fault_uncorrectable_q <= 1'b0;
      irq_host_q            <= 1'b0;
    end else begin
      fault_correctable_q   <= fault_correctable;
      fault_uncorrectable_q <= fault_uncorrectable;
      irq_host_q            <= irq_host;
      if (fault_correctable === 1'b1 && fault_correctable_q !== 1'b1) fault_correctable_count++;
      if (fault_uncorrectable === 1'b1 && fault_uncorrectable_q !== 1'b1) begin
        fault_uncorrectable_count++;
        if (!faults_allowed) begin
          $error("fault_uncorrectable raised at cycle %0d with no fault injected", cycle);
          test_failed = 1;
        end
      end
      if (irq_host === 1'b1 && irq_host_q !== 1'b1) irq_host_count++;
    end
  end

  // ===========================================================================
  // Error injection
  // ===========================================================================
`include "tb_inject.svh"

  // control outputs must be known once reset is over
  a_outputs_known : assert property (@(posedge clk) disable iff (!rst_n)
                                     !$isunknown({irq_host, fault_correctable, fault_uncorrectable,
                                                  m_axi_arvalid, m_axi_awvalid, m_axi_wvalid,
                                                  m_axi_rready, m_axi_bready, s_apb_pready}))
  else $error("control output unknown after reset");

  // ===========================================================================
  // Cover points
  // ===========================================================================
  wire commit_ok = trace_valid === 1'b1 && trace_exc === 1'b0;
  wire commit_exc = trace_valid === 1'b1 && trace_exc === 1'b1;

  c_illegal_instr : cover property (@(posedge clk) commit_exc && trace_cause == `RDN_CAUSE_ILLEGAL);
  c_illegal_bundle : cover property (@(posedge clk) commit_exc && trace_cause == `RDN_CAUSE_BUNDLE);
  c_fetch_bus : cover property (@(posedge clk) commit_exc && trace_cause == `RDN_CAUSE_FETCH_BUS);
  c_fetch_mc : cover property (@(posedge clk) commit_exc && trace_cause == `RDN_CAUSE_FETCH_MC);
  c_misalign : cover property (@(posedge clk) commit_exc && trace_cause == `RDN_CAUSE_MISALIGN);
  c_access : cover property (@(posedge clk) commit_exc && trace_cause == `RDN_CAUSE_ACCESS);
  c_data_mc : cover property (@(posedge clk) commit_exc && trace_cause == `RDN_CAUSE_DATA_MC);
  c_mmio_err : cover property (@(posedge clk) commit_exc && trace_cause == `RDN_CAUSE_MMIO);
  c_trap : cover property (@(posedge clk) commit_exc && trace_cause == `RDN_CAUSE_TRAP);
  c_interrupt : cover property (@(posedge clk) commit_exc && trace_cause == `RDN_CAUSE_IRQ);
  c_back_to_back : cover property (@(posedge clk) commit_ok ##1 commit_ok ##1 commit_ok ##1 commit_ok);
  c_two_stores : cover property (@(posedge clk) commit_ok && trace_st_we == 2'b11);
  c_two_macs : cover property (@(posedge clk) commit_ok && trace_acc_we == 2'b11);
  c_two_aregs : cover property (@(posedge clk) commit_ok && trace_areg_we == 2'b11);
  c_pair_and_alu : cover property (@(posedge clk) commit_ok && $countones(trace_gpr_we) >= 4);
  c_mtsr : cover property (@(posedge clk) commit_ok && trace_sr_we);
  c_divide : cover property (@(posedge clk) trace_div_we === 1'b1);
  c_divide_with_commit : cover property (@(posedge clk) trace_div_we === 1'b1 && commit_ok);
  c_mmio_read : cover property (@(posedge clk) mmio_ack === 1'b1 && !mmio_write);
  c_mmio_write : cover property (@(posedge clk) mmio_ack === 1'b1 && mmio_write);
  c_axi_error : cover property (@(posedge clk) m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00);
  c_axi_reorder : cover property (@(posedge clk) $changed(u_memory.reordered));

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  string       program_path;
  string       data_path;
  int          seed;
  int          boot_addr;
  int          mac_rate_min;
  int          error_addr;
  int          strap;
  int          error_count;
  bit          error_addr_given;
  int          prefetched_errors;
  int          flushed_errors;
  bit          read_line_given;
  logic [31:0] read_line;
  bit          hole_given;
  int          hole_addr;
  int          hole_lines;
  int          hole_taken;
  int          hole_reads_min;
  int          read_line_min;
  longint      host_irq_cycle;
  longint      reset_cycle;
  longint      mclk_reset_cycle;
  int          percent;
  bit          run_started;
  longint      run_start_cycle;

  task automatic load_dmem(input string path);
    int        file;
    string     line;
    bit [31:0] addr;
    bit [31:0] value;
    int        words;
    file = $fopen(path, "r");
    if (file == 0) begin
      $error("cannot open DMEM image %s", path);
      return;
    end
    addr  = 0;
    words = 0;
    while (!$feof(file)) begin
      if ($fgets(line, file) == 0) break;
      if (line.len() == 0 || line[0] == "\n") continue;
      if (line[0] == "@") begin
        void'($sscanf(line.substr(1, line.len() - 1), "%h", value));
        addr = value << 2;
      end else if ($sscanf(line, "%h", value) == 1) begin
        apb_write(`RDN_APB_DMEM_BASE + addr[17:0], value);
        addr += 4;
        words++;
      end
    end
    $fclose(file);
    $display("tb_top: %0d DMEM words written over APB", words);
  endtask

  task automatic report_mac_rate();
    int unsigned cycles;
    int unsigned macs;
    real         rate;
    cycles = iss_dmem(RESULT_CYCLES);
    macs   = iss_dmem(RESULT_MACS);
    if (cycles == 0) begin
      $error("kernel measurement missing (CYCLE delta is zero)");
      test_failed = 1;
      return;
    end
    rate = 100.0 * macs / (2.0 * cycles);
    $display("MAC issue rate: %0d MAC syllables in %0d cycles, %.1f%% of peak (target %0d%%)", macs, cycles,
             rate, mac_rate_min);
    if (rate < mac_rate_min) begin
      $error("MAC issue rate %.1f%% is below the %0d%% target", rate, mac_rate_min);
      test_failed = 1;
    end
  endtask

  // The data memory takes no access until the walk that rst_n starts is done.
  task automatic wait_dmem_init();
    logic [31:0] value;
    bit          err;
    do apb_access(1'b0, {4'h0, `RDN_WIN_DMEM_CSR, `RDN_DMEM_REG_INIT_CTRL}, 32'h0, value, err);
    while (err || !value[`RDN_DMEM_INIT_CTRL_DONE]);
  endtask

  // The first access follows the release of rst_n at once; an error answer
  // is allowed while the reset synchronizer runs, a wrong ID is not.
  task automatic boot(input bit with_data);
    logic [31:0] id;
    bit          err;
    int          tries;

    rst_n <= 1'b1;
    tries = 0;
    do begin
      apb_access(1'b0, `TB_CTRL_REG(`RDN_CTRL_ID), 32'h0, id, err);
      tries++;
    end while (err && tries < 16);
    if (err || id[`RDN_CTRL_ID_BLOCK_F] !== `RDN_CTRL_ID_BLOCK || id[`RDN_CTRL_ID_INSTANCE_F] !== instance_id) begin
      $error("ID read after reset gave %08h (error %0d after %0d tries)", id, err, tries);
      test_failed = 1;
    end

    wait_dmem_init();
    if (with_data && data_path != "") load_dmem(data_path);
    if (with_data) inject_boot();
    apb_write(`TB_CTRL_REG(`RDN_CTRL_BOOT_ADDR), boot_addr);
    lockstep_on = 1;
    last_commit_cycle = cycle;
    apb_write(`TB_CTRL_REG(`RDN_CTRL_CORE_CTRL), 32'h1 << `RDN_CTRL_CORE_RUN);
    if (!run_started) run_start_cycle = cycle;
    run_started = 1;
  endtask

  // Mid-run events count cycles from the first RUN write, because the boot
  // waits 4,096 cycles for the walk.
  task automatic wait_run_cycles(input longint cycles);
    while (!run_started || cycle - run_start_cycle < cycles) @(posedge clk);
  endtask

  // Everything in flight is dropped and committed state in the ISS is
  // cleared the same way the core's is. A soft reset keeps DMEM on both
  // sides, and after rst_n the walk leaves it zero on both.
  function automatic void restart_model(input bit chip);
    if (chip) begin
      iss_chip_reset(boot_addr);
      inject_chip_reset();
    end else begin
      iss_reset(boot_addr);
    end
    div_expected.delete();
    div_seen.delete();
    resets++;
  endfunction

  task automatic reset_mid_run(input longint at_cycle, input bit core_only);
    wait_run_cycles(at_cycle);
    if (core_only) begin
      apb_write(`TB_CTRL_REG(`RDN_CTRL_CORE_CTRL), 32'h1 << `RDN_CTRL_CORE_SOFT_RESET);
      repeat (8) @(posedge clk);
      apb_write(`TB_CTRL_REG(`RDN_CTRL_CORE_CTRL), 32'h1 << `RDN_CTRL_CORE_RUN);
    end else begin
      lockstep_on = 0;
      rst_n <= 1'b0;
      repeat (10) @(posedge clk);
      restart_model(1'b1);
      boot(1'b0);
    end
  endtask

  task automatic report_timing(input int checks);
    int failures;
    failures = 0;
    for (int i = 0; i < checks; i++) begin
      int seen;
      int expected;
      seen     = iss_dmem(RESULT_TABLE + 8 * i);
      expected = iss_dmem(RESULT_TABLE + 8 * i + 4);
      if (seen == expected) begin
        $display("timing check %0d: %0d cycles, as expected", i, seen);
      end else begin
        $display("timing check %0d: %0d cycles, expected %0d", i, seen, expected);
        failures++;
      end
    end
    if (failures != 0) $display("tb_top: %0d of %0d timing checks differ", failures, checks);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("prog=%s", program_path)) program_path = "";
    if (!$value$plusargs("data=%s", data_path)) data_path = "";
    if (!$value$plusargs("boot=%h", boot_addr)) boot_addr = 0;
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 400000;
    if (!$value$plusargs("hang=%d", hang_cycles)) hang_cycles = 20000;
    if (!$value$plusargs("mac_rate_min=%d", mac_rate_min)) mac_rate_min = 0;
    faults_allowed = $test$plusargs("faults_allowed");
    if (!$value$plusargs("instance_id=%d", strap)) strap = 1;
    instance_id = strap[1:0];

    // pins idle, codecs quiet
    rst_n         = 1'b0;
    mclk_rst_n    = 1'b0;
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b0;
    s_apb_paddr   = '0;
    s_apb_pwdata  = '0;
    s_apb_pstrb   = '0;
    s_apb_pprot   = '0;
    codec_enable  = $test$plusargs("codecs");
    test_done     = 0;
    test_failed   = 0;
    lockstep_on   = 0;

    if (program_path == "") begin
      $error("no program given (+prog=<hex image>)");
      $finish;
    end
    if (u_memory.load_hex(program_path) != 0) begin
      $error("cannot read program image %s", program_path);
      $finish;
    end
    if ($value$plusargs("axi_ready_pct=%d", percent)) u_memory.ready_percent = percent;
    if ($value$plusargs("axi_valid_pct=%d", percent)) begin
      u_memory.rvalid_percent = percent;
      u_memory.bvalid_percent = percent;
    end
    if ($value$plusargs("axi_latency_max=%d", percent)) u_memory.latency_max = percent;
    error_addr_given = $value$plusargs("axi_error=%h", error_addr);
    if (error_addr_given) begin
      u_memory.error_addr = error_addr;
      if (!$value$plusargs("axi_error_count=%d", error_count)) error_count = 1;
      u_memory.error_count = error_count;
    end
    if (iss_init(instance_id) != 0 || iss_load(program_path, 0) != 0 ||
        (data_path != "" && iss_load(data_path, 1) != 0)) begin
      $error("ISS could not load the images");
      $finish;
    end
    iss_reset(boot_addr);

    // The model learns which line answers bus errors, and how often. The
    // program lays out its code so that the first answers go to reads that
    // no bundle takes: prefetches or fetches on a flushed path. Neither is
    // logged, and every answer that a bundle takes is logged once.
    if (error_addr_given) begin
      faults_allowed = 1;
      if (!$value$plusargs("axi_error_prefetched=%d", prefetched_errors)) prefetched_errors = 0;
      if (!$value$plusargs("axi_error_flushed=%d", flushed_errors)) flushed_errors = 0;
      // With +axi_error_either any answer may go to a read that no bundle
      // takes. A bus error taken at a bundle that touches the line is then
      // given to the model, which expects its event.
      if ($test$plusargs("axi_error_either")) begin
        flushed_errors  = error_count;
        either_bus_line = error_addr & ~32'h3F;
        either_bus_left = error_count;
      end
      if (error_count > prefetched_errors + flushed_errors &&
          iss_code_fault(error_addr & ~32'h3F, 64, `RDN_CAUSE_FETCH_BUS,
                         error_count - prefetched_errors - flushed_errors) != 0) begin
        $error("ISS has no room for the bus-error line");
        $finish;
      end
      expect_bus_errors(error_addr, error_count - prefetched_errors - flushed_errors);
    end
    // Lines outside every code aperture answer DECERR to every read. Only
    // the first hole_taken bundles that run into the first line take the bus
    // error, and each is logged once. Reads that no bundle takes must log
    // nothing, so faults stay forbidden unless a bundle takes one.
    hole_given = $value$plusargs("axi_hole=%h", hole_addr);
    if (hole_given) begin
      if (!$value$plusargs("axi_hole_lines=%d", hole_lines)) hole_lines = 1;
      if (!$value$plusargs("axi_hole_taken=%d", hole_taken)) hole_taken = 0;
      if (!$value$plusargs("axi_hole_reads_min=%d", hole_reads_min)) hole_reads_min = 1;
      u_memory.hole_addr  = hole_addr & ~32'h3F;
      u_memory.hole_lines = hole_lines;
      if (hole_taken != 0) begin
        faults_allowed = 1;
        if (iss_code_fault(hole_addr & ~32'h3F, 64, `RDN_CAUSE_FETCH_BUS, hole_taken) != 0) begin
          $error("ISS has no room for the hole line");
          $finish;
        end
        expect_bus_errors(hole_addr, hole_taken);
      end
    end
    read_line_given = $value$plusargs("line_reads=%h", read_line);
    if (!$value$plusargs("line_reads_min=%d", read_line_min)) read_line_min = 2;

    // resets, then boot over APB
    repeat (20) @(posedge clk);
    fork
      begin
        repeat (3) @(posedge mclk);
        mclk_rst_n <= 1'b1;
      end
    join_none
    boot(1'b1);

    // resets while the program runs
    if ($value$plusargs("soft_reset_at=%d", reset_cycle)) begin
      fork
        reset_mid_run(reset_cycle, 1'b1);
      join_none
    end
    if ($value$plusargs("reset_at=%d", reset_cycle)) begin
      fork
        reset_mid_run(reset_cycle, 1'b0);
      join_none
    end

    // the audio clock domain alone; the core must run on undisturbed
    if ($value$plusargs("mclk_reset_at=%d", mclk_reset_cycle)) begin
      fork
        begin
          wait_run_cycles(mclk_reset_cycle);
          @(posedge mclk);
          mclk_rst_n <= 1'b0;
          repeat (8) @(posedge mclk);
          mclk_rst_n <= 1'b1;
        end
      join_none
    end

    // host doorbell during the run, through the APB port the core also uses
    if ($value$plusargs("host_irq_at=%d", host_irq_cycle)) begin
      fork
        begin
          wait_run_cycles(host_irq_cycle);
          apb_write(`TB_CTRL_REG(`RDN_CTRL_HOST_DOORBELL), 32'h1 << `RDN_CTRL_DOORBELL_RING);
        end
      join_none
    end

    // run to the end trap, a failure or the watchdogs
    while (!test_done && !test_failed) begin
      @(posedge clk);
      if (cycle > timeout_cycles) begin
        $error("watchdog: no end of test after %0d cycles (%0d bundles)", timeout_cycles, bundles);
        test_failed = 1;
      end else if (cycle - last_commit_cycle > hang_cycles) begin
        $error("watchdog: no commit for %0d cycles, last PC %08h", hang_cycles, trace_pc);
        test_failed = 1;
      end
    end

    // late divide results
    repeat (64) begin
      if (div_expected.size() == 0 && div_seen.size() == 0) break;
      @(posedge clk);
    end
    if (div_expected.size() != 0 || div_seen.size() != 0) begin
      $error("divide results unmatched: %0d expected, %0d seen", div_expected.size(), div_seen.size());
      test_failed = 1;
    end
    if (mac_rate_min > 0 && !test_failed) report_mac_rate();
    if (error_addr_given && u_memory.error_count != 0) begin
      $error("%0d SLVERR answers for line %08h were never given", u_memory.error_count, error_addr & ~32'h3F);
      test_failed = 1;
    end
    if (hole_given) begin
      $display("tb_top: %0d reads answered DECERR in the %0d lines from %08h", u_memory.hole_answers, hole_lines,
               hole_addr & ~32'h3F);
      if (u_memory.hole_answers < hole_reads_min) begin
        $error("%0d reads of the lines outside the apertures, expected at least %0d", u_memory.hole_answers,
               hole_reads_min);
        test_failed = 1;
      end
    end
    if (read_line_given) begin
      $display("tb_top: line %08h read %0d times from system memory", read_line & ~32'h3F,
               u_memory.reads_of(read_line));
      if (u_memory.reads_of(read_line) < read_line_min) begin
        $error("line %08h read %0d times from system memory, expected at least %0d", read_line & ~32'h3F,
               u_memory.reads_of(read_line), read_line_min);
        test_failed = 1;
      end
    end
    inject_final();
    if ($value$plusargs("timing_checks=%d", percent)) report_timing(percent);

    $display("tb_top: %0d bundles, %0d exceptions, %0d interrupts, %0d divides, %0d resets, %0d cycles",
             bundles, exceptions, interrupts, divides, resets, cycle);
    $display("tb_top: AXI %0d reads (%0d out of order), %0d writes, peak %0d outstanding, %0d error responses",
             u_memory.reads, u_memory.reordered, u_memory.writes, u_memory.outstanding_peak,
             u_memory.errors_sent);
    $display("tb_top: faults %0d correctable, %0d uncorrectable, %0d host interrupts",
             fault_correctable_count, fault_uncorrectable_count, irq_host_count);
    if (program_failed) begin
      $display("tb_top: r1-r8 at the failure: %08h %08h %08h %08h %08h %08h %08h %08h", iss_gpr(1), iss_gpr(2),
               iss_gpr(3), iss_gpr(4), iss_gpr(5), iss_gpr(6), iss_gpr(7), iss_gpr(8));
      $display("tb_top: r20-r24 at the failure: %08h %08h %08h %08h %08h", iss_gpr(20), iss_gpr(21), iss_gpr(22),
               iss_gpr(23), iss_gpr(24));
      $error("program reported failure at PC %08h", fail_pc);
      test_failed = 1;
    end
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end

endmodule
