// =============================================================================
// m20_miter.sv : control unit against its fault m20, from reset
// =============================================================================

module m20_miter (
    input wire          clk,
    input wire          rst_n,
    input wire [   1:0] instance_id,
    input wire [  19:0] s_apb_paddr,
    input wire          s_apb_psel,
    input wire          s_apb_penable,
    input wire          s_apb_pwrite,
    input wire [  31:0] s_apb_pwdata,
    input wire [   3:0] s_apb_pstrb,
    input wire [   2:0] s_apb_pprot,
    input wire          mmio_req,
    input wire          mmio_write,
    input wire [  19:0] mmio_addr,
    input wire [  31:0] mmio_wdata,
    input wire [   3:0] mmio_wstrb,
    input wire [  15:0] rb_unit_ack,
    input wire [ 511:0] rb_unit_rdata,
    input wire [  15:0] rb_unit_err,
    input wire [  31:0] irq_src,
    input wire [  15:0] err_valid,
    input wire [  15:0] err_uncorr,
    input wire [ 127:0] err_synd,
    input wire [ 511:0] err_addr
);

  // every output but rb_addr, which a unit reads only with rb_req
  localparam integer OUT_W = 144;
  localparam integer RB_REQ = 68;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] gate_out;
  wire [     19:0] gold_rb_addr;
  wire [     19:0] gate_rb_addr;

  // the first cycle is a reset
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  always @* begin
    if (started) begin
      assert (gold_out == gate_out);
      assert (!gold_out[RB_REQ] || (gold_rb_addr == gate_rb_addr));
    end
  end

  // ===========================================================================
  // Both versions
  // ===========================================================================
  rdn_ctrl_gold gold (
      .clk                (clk),
      .rst_n              (rst_n),
      .instance_id        (instance_id),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (gold_out[31:0]),
      .s_apb_pready       (gold_out[32]),
      .s_apb_pslverr      (gold_out[33]),
      .mmio_req           (mmio_req),
      .mmio_write         (mmio_write),
      .mmio_addr          (mmio_addr),
      .mmio_wdata         (mmio_wdata),
      .mmio_wstrb         (mmio_wstrb),
      .mmio_ack           (gold_out[34]),
      .mmio_rdata         (gold_out[66:35]),
      .mmio_err           (gold_out[67]),
      .rb_req             (gold_out[68]),
      .rb_write           (gold_out[69]),
      .rb_addr            (gold_rb_addr),
      .rb_wdata           (gold_out[101:70]),
      .rb_wstrb           (gold_out[105:102]),
      .rb_unit_ack        (rb_unit_ack),
      .rb_unit_rdata      (rb_unit_rdata),
      .rb_unit_err        (rb_unit_err),
      .core_run           (gold_out[106]),
      .core_soft_reset    (gold_out[107]),
      .core_boot_addr     (gold_out[139:108]),
      .core_irq           (gold_out[140]),
      .irq_src            (irq_src),
      .irq_host           (gold_out[141]),
      .err_valid          (err_valid),
      .err_uncorr         (err_uncorr),
      .err_synd           (err_synd),
      .err_addr           (err_addr),
      .fault_correctable  (gold_out[142]),
      .fault_uncorrectable(gold_out[143])
  );

  rdn_ctrl gate (
      .clk                (clk),
      .rst_n              (rst_n),
      .instance_id        (instance_id),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (gate_out[31:0]),
      .s_apb_pready       (gate_out[32]),
      .s_apb_pslverr      (gate_out[33]),
      .mmio_req           (mmio_req),
      .mmio_write         (mmio_write),
      .mmio_addr          (mmio_addr),
      .mmio_wdata         (mmio_wdata),
      .mmio_wstrb         (mmio_wstrb),
      .mmio_ack           (gate_out[34]),
      .mmio_rdata         (gate_out[66:35]),
      .mmio_err           (gate_out[67]),
      .rb_req             (gate_out[68]),
      .rb_write           (gate_out[69]),
      .rb_addr            (gate_rb_addr),
      .rb_wdata           (gate_out[101:70]),
      .rb_wstrb           (gate_out[105:102]),
      .rb_unit_ack        (rb_unit_ack),
      .rb_unit_rdata      (rb_unit_rdata),
      .rb_unit_err        (rb_unit_err),
      .core_run           (gate_out[106]),
      .core_soft_reset    (gate_out[107]),
      .core_boot_addr     (gate_out[139:108]),
      .core_irq           (gate_out[140]),
      .irq_src            (irq_src),
      .irq_host           (gate_out[141]),
      .err_valid          (err_valid),
      .err_uncorr         (err_uncorr),
      .err_synd           (err_synd),
      .err_addr           (err_addr),
      .fault_correctable  (gate_out[142]),
      .fault_uncorrectable(gate_out[143])
  );

endmodule
