// =============================================================================
// tb_gate_fir.sv : FIR program on the netlist, top ports only
// =============================================================================
`timescale 1ps / 1ps
`include "rdn_defs.vh"
`include "rdn_ctrl_regs.vh"
`include "rdn_dmem_regs.vh"

module tb_gate_fir;

  import "DPI-C" function int iss_init(input int instance_id);
  import "DPI-C" function int iss_load(input string path, input int data);
  import "DPI-C" function void iss_reset(input int boot_pc);
  import "DPI-C" function void iss_step();
  import "DPI-C" function int iss_rec(input int field, input int index);
  import "DPI-C" function int iss_dmem(input int addr);

  localparam int REC_PC      = 0;
  localparam int REC_EXC     = 1;
  localparam int REC_CAUSE   = 2;
  localparam int REC_BADADDR = 3;

  localparam logic [31:0] PASS_CODE     = 32'h0000_0FF0;
  localparam logic [31:0] RESULT_CYCLES = 32'h0003_FF00;
  localparam int          CLK_HALF_PS   = 1389;   // 360 MHz
  localparam int          MCLK_HALF_PS  = 10173;  // 49.152 MHz
  localparam logic [1:0]  INSTANCE      = 2'd1;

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

  longint cycle;

  always @(posedge clk) cycle <= (rst_n === 1'b1) ? cycle + 1 : 0;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic [ 19:0] s_apb_paddr;
  logic         s_apb_psel;
  logic         s_apb_penable;
  logic         s_apb_pwrite;
  logic [ 31:0] s_apb_pwdata;
  logic [  3:0] s_apb_pstrb;
  logic [ 31:0] s_apb_prdata;
  logic         s_apb_pready;
  logic         s_apb_pslverr;

  logic [  3:0] m_axi_awid;
  logic [ 31:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  3:0] m_axi_arid;
  logic [ 31:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;

  logic         irq_host;
  logic         fault_correctable;
  logic         fault_uncorrectable;

  rdn_dsp_top dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .mclk               (mclk),
      .mclk_rst_n         (mclk_rst_n),
      .instance_id        (INSTANCE),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (3'b000),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awlock       (),
      .m_axi_awcache      (),
      .m_axi_awprot       (),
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
      .m_axi_arlock       (),
      .m_axi_arcache      (),
      .m_axi_arprot       (),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .tdm_bclk_i         (4'b0000),
      .tdm_bclk_o         (),
      .tdm_bclk_oe        (),
      .tdm_fsync_i        (4'b0000),
      .tdm_fsync_o        (),
      .tdm_fsync_oe       (),
      .tdm_sdin           (4'b0000),
      .tdm_sdout          (),
      .tdm_sdout_oe       (),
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
  // APB driver
  // ===========================================================================
  bit test_failed;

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
      test_failed = 1;
      err = 1;
    end
    s_apb_psel    <= 1'b0;
    s_apb_penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [19:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit          err;
    apb_access(1'b1, addr, data, unused, err);
    if (err) begin
      $error("APB write %05h = %08h answered PSLVERR", addr, data);
      test_failed = 1;
    end
  endtask

  task automatic apb_read(input logic [19:0] addr, output logic [31:0] data);
    bit err;
    apb_access(1'b0, addr, 32'h0, data, err);
    if (err) begin
      $error("APB read %05h answered PSLVERR", addr);
      test_failed = 1;
    end
  endtask

  function automatic logic [19:0] ctrl_reg(input logic [11:0] offset);
    return {4'h0, `RDN_WIN_CTRL, offset};
  endfunction

  // ===========================================================================
  // Expected memory: the ISS runs the program alone to its end trap
  // ===========================================================================
  int unsigned expected_bundles;

  task automatic run_model(input int unsigned limit);
    bit done;
    done = 0;
    expected_bundles = 0;
    while (!done && expected_bundles < limit) begin
      iss_step();
      expected_bundles++;
      if (iss_rec(REC_EXC, 0) != 0 && iss_rec(REC_CAUSE, 0) == `RDN_CAUSE_TRAP) begin
        if (iss_rec(REC_BADADDR, 0) != PASS_CODE) begin
          $error("ISS: program ended with trap %0h at PC %08h", iss_rec(REC_BADADDR, 0), iss_rec(REC_PC, 0));
          test_failed = 1;
        end
        done = 1;
      end
    end
    if (!done) begin
      $error("ISS: no end trap within %0d bundles", limit);
      test_failed = 1;
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  string       program_path;
  int          timeout_cycles;
  int          poll_cycles;
  int          check_first;
  int          check_last;
  logic [31:0] value;
  bit          err;
  int          tries;
  int          mismatches;
  int          words;
  int          nonzero;
  longint      start_cycle;
  longint      end_cycle;

  initial begin
    if (!$value$plusargs("prog=%s", program_path)) program_path = "";
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 200000;
    if (!$value$plusargs("poll=%d", poll_cycles)) poll_cycles = 2000;
    if (!$value$plusargs("check_first=%h", check_first)) check_first = 32'h5FF0;
    if (!$value$plusargs("check_last=%h", check_last)) check_last = 32'h6240;

    rst_n         = 1'b0;
    mclk_rst_n    = 1'b0;
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b0;
    s_apb_paddr   = '0;
    s_apb_pwdata  = '0;
    s_apb_pstrb   = '0;
    test_failed   = 0;

    if (program_path == "" || u_memory.load_hex(program_path) != 0) begin
      $error("cannot read program image '%s' (+prog=<hex image>)", program_path);
      $finish;
    end
    if (iss_init(INSTANCE) != 0 || iss_load(program_path, 0) != 0) begin
      $error("ISS could not load %s", program_path);
      $finish;
    end
    iss_reset(0);
    run_model(2000000);
    $display("tb_gate_fir: ISS ran %0d bundles to the end trap", expected_bundles);

    // resets, then boot over APB
    repeat (20) @(posedge clk);
    fork
      begin
        repeat (3) @(posedge mclk);
        mclk_rst_n <= 1'b1;
      end
    join_none
    rst_n <= 1'b1;
    tries = 0;
    do begin
      apb_access(1'b0, ctrl_reg(`RDN_CTRL_ID), 32'h0, value, err);
      tries++;
    end while (err && tries < 16);
    if (err || value[`RDN_CTRL_ID_BLOCK_F] !== `RDN_CTRL_ID_BLOCK ||
        value[`RDN_CTRL_ID_INSTANCE_F] !== INSTANCE) begin
      $error("ID read after reset gave %08h (error %0d after %0d tries)", value, err, tries);
      test_failed = 1;
    end
    do apb_access(1'b0, {4'h0, `RDN_WIN_DMEM_CSR, `RDN_DMEM_REG_INIT_CTRL}, 32'h0, value, err);
    while ((err || value[`RDN_DMEM_INIT_CTRL_DONE] !== 1'b1) && cycle < timeout_cycles);
    $display("tb_gate_fir: data memory initialized at cycle %0d", cycle);
    apb_write(ctrl_reg(`RDN_CTRL_BOOT_ADDR), 32'h0);
    apb_write(ctrl_reg(`RDN_CTRL_CORE_CTRL), 32'h1 << `RDN_CTRL_CORE_RUN);
    start_cycle = cycle;

    // The program stores the kernel's cycle count just before its end trap,
    // so a nonzero count means the results are in place.
    value = 0;
    while (value === 32'h0 && cycle < timeout_cycles && !test_failed) begin
      repeat (poll_cycles) @(posedge clk);
      apb_read(`RDN_APB_DMEM_BASE + RESULT_CYCLES[17:0], value);
      $display("tb_gate_fir: cycle %0d, result word %08h", cycle, value);
    end
    end_cycle = cycle;
    if (value === 32'h0 || $isunknown(value)) begin
      $error("no end of program within %0d cycles (result word %08h)", timeout_cycles, value);
      test_failed = 1;
    end

    // every word of the checked range against the ISS
    mismatches = 0;
    words      = 0;
    nonzero    = 0;
    for (int addr = check_first; addr < check_last; addr += 4) begin
      apb_read(`RDN_APB_DMEM_BASE + addr[17:0], value);
      words++;
      if (iss_dmem(addr) != 0) nonzero++;
      if (value !== 32'(iss_dmem(addr))) begin
        if (mismatches < 10) $error("DMEM %05h: expected %08h, seen %08h", addr, iss_dmem(addr), value);
        mismatches++;
      end
    end
    if (mismatches != 0) test_failed = 1;
    if (nonzero == 0) begin
      $error("the checked range holds no result of the program");
      test_failed = 1;
    end

    // outputs that must stay quiet in this program
    if (fault_correctable !== 1'b0 || fault_uncorrectable !== 1'b0 || irq_host !== 1'b0) begin
      $error("fault_correctable %b, fault_uncorrectable %b, irq_host %b at the end", fault_correctable,
             fault_uncorrectable, irq_host);
      test_failed = 1;
    end

    $display("tb_gate_fir: program done within %0d cycles of the start, %0d words checked (%0d nonzero), %0d differ",
             end_cycle - start_cycle, words, nonzero, mismatches);
    $display("tb_gate_fir: %0d core cycles after reset in all", cycle);
    if (!test_failed) $display("TEST PASSED");
    $finish;
  end

endmodule
