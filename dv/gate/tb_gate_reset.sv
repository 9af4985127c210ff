// =============================================================================
// tb_gate_reset.sv : control outputs known after reset from X
// =============================================================================
`timescale 1ps / 1ps

module tb_gate_reset;

  localparam int CLK_HALF_PS  = 1389;   // 360 MHz
  localparam int MCLK_HALF_PS = 10173;  // 49.152 MHz
  localparam int RESET_CYCLES = 64;
  localparam int AFTER_CYCLES = 200;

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
  // Design under test, every input idle and known
  // ===========================================================================
  logic [31:0] s_apb_prdata;
  logic        s_apb_pready;
  logic        s_apb_pslverr;
  logic        m_axi_awvalid;
  logic        m_axi_wvalid;
  logic        m_axi_bready;
  logic        m_axi_arvalid;
  logic        m_axi_rready;
  logic [ 3:0] tdm_bclk_oe;
  logic [ 3:0] tdm_fsync_oe;
  logic [ 3:0] tdm_sdout_oe;
  logic        irq_host;
  logic        fault_correctable;
  logic        fault_uncorrectable;

  rdn_dsp_top dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .mclk               (mclk),
      .mclk_rst_n         (mclk_rst_n),
      .instance_id        (2'd0),
      .s_apb_paddr        (20'h0),
      .s_apb_psel         (1'b0),
      .s_apb_penable      (1'b0),
      .s_apb_pwrite       (1'b0),
      .s_apb_pwdata       (32'h0),
      .s_apb_pstrb        (4'h0),
      .s_apb_pprot        (3'b000),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .m_axi_awid         (),
      .m_axi_awaddr       (),
      .m_axi_awlen        (),
      .m_axi_awsize       (),
      .m_axi_awburst      (),
      .m_axi_awlock       (),
      .m_axi_awcache      (),
      .m_axi_awprot       (),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (1'b0),
      .m_axi_wdata        (),
      .m_axi_wstrb        (),
      .m_axi_wlast        (),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (1'b0),
      .m_axi_bid          (4'h0),
      .m_axi_bresp        (2'b00),
      .m_axi_bvalid       (1'b0),
      .m_axi_bready       (m_axi_bready),
      .m_axi_arid         (),
      .m_axi_araddr       (),
      .m_axi_arlen        (),
      .m_axi_arsize       (),
      .m_axi_arburst      (),
      .m_axi_arlock       (),
      .m_axi_arcache      (),
      .m_axi_arprot       (),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (1'b0),
      .m_axi_rid          (4'h0),
      .m_axi_rdata        (128'h0),
      .m_axi_rresp        (2'b00),
      .m_axi_rlast        (1'b0),
      .m_axi_rvalid       (1'b0),
      .m_axi_rready       (m_axi_rready),
      .tdm_bclk_i         (4'b0000),
      .tdm_bclk_o         (),
      .tdm_bclk_oe        (tdm_bclk_oe),
      .tdm_fsync_i        (4'b0000),
      .tdm_fsync_o        (),
      .tdm_fsync_oe       (tdm_fsync_oe),
      .tdm_sdin           (4'b0000),
      .tdm_sdout          (),
      .tdm_sdout_oe       (tdm_sdout_oe),
      .irq_host           (irq_host),
      .fault_correctable  (fault_correctable),
      .fault_uncorrectable(fault_uncorrectable)
  );

  // ===========================================================================
  // Control outputs by name
  // ===========================================================================
  localparam int OUTPUTS = 22;

  string names[OUTPUTS];
  logic  values[OUTPUTS];
  int    unknown_cycles[OUTPUTS];
  int    last_unknown[OUTPUTS];

  initial begin
    names[0]  = "fault_correctable";
    names[1]  = "fault_uncorrectable";
    names[2]  = "irq_host";
    names[3]  = "s_apb_pready";
    names[4]  = "s_apb_pslverr";
    names[5]  = "m_axi_awvalid";
    names[6]  = "m_axi_wvalid";
    names[7]  = "m_axi_bready";
    names[8]  = "m_axi_arvalid";
    names[9]  = "m_axi_rready";
    for (int port = 0; port < 4; port++) begin
      names[10+port] = $sformatf("tdm_bclk_oe[%0d]", port);
      names[14+port] = $sformatf("tdm_fsync_oe[%0d]", port);
      names[18+port] = $sformatf("tdm_sdout_oe[%0d]", port);
    end
  end

  always @(*) begin
    values[0]  = fault_correctable;
    values[1]  = fault_uncorrectable;
    values[2]  = irq_host;
    values[3]  = s_apb_pready;
    values[4]  = s_apb_pslverr;
    values[5]  = m_axi_awvalid;
    values[6]  = m_axi_wvalid;
    values[7]  = m_axi_bready;
    values[8]  = m_axi_arvalid;
    values[9]  = m_axi_rready;
    for (int port = 0; port < 4; port++) begin
      values[10+port] = tdm_bclk_oe[port];
      values[14+port] = tdm_fsync_oe[port];
      values[18+port] = tdm_sdout_oe[port];
    end
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  // Every register starts unknown. Both resets are held for RESET_CYCLES core
  // cycles with the clocks running, then released, and each output is
  // sampled on every falling core clock edge for AFTER_CYCLES cycles.
  int failures;

  initial begin
    rst_n      = 1'b0;
    mclk_rst_n = 1'b0;
    failures   = 0;
    for (int index = 0; index < OUTPUTS; index++) begin
      unknown_cycles[index] = 0;
      last_unknown[index]   = 0;
    end

    repeat (RESET_CYCLES) @(posedge clk);
    @(posedge mclk);
    mclk_rst_n <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 1; cycle <= AFTER_CYCLES; cycle++) begin
      @(negedge clk);
      for (int index = 0; index < OUTPUTS; index++) begin
        if ($isunknown(values[index])) begin
          unknown_cycles[index]++;
          last_unknown[index] = cycle;
        end
      end
    end

    for (int index = 0; index < OUTPUTS; index++) begin
      if (unknown_cycles[index] == 0) begin
        $display("tb_gate_reset: %-24s known, %b at the end", names[index], values[index]);
      end else begin
        $error("%s unknown in %0d of %0d cycles after reset, the last in cycle %0d", names[index],
               unknown_cycles[index], AFTER_CYCLES, last_unknown[index]);
        failures++;
      end
    end

    $display("tb_gate_reset: %0d of %0d control outputs known in every cycle after reset",
             OUTPUTS - failures, OUTPUTS);
    if (failures == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
