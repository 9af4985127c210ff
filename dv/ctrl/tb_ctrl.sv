// =============================================================================
// tb_ctrl.sv : control unit against a register-level reference model
// =============================================================================

`include "rdn_defs.vh"
`include "rdn_ctrl_regs.vh"

module tb_ctrl;

  localparam [15:0] WIN_PRESENT = 16'h02FF;
  localparam WIN_UNIT_ERROR = 7;
  localparam WIN_UNIT_HANG = 9;
  localparam WIN_ABSENT = 8;
  localparam WATCHDOG_CYCLES = 200000;
  localparam [19:0] ERR_BASE = 20'h0_1000;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  reg          clk = 1'b0;
  reg          rst_n = 1'b0;
  reg  [  1:0] instance_id = 2'd2;
  reg  [ 19:0] s_apb_paddr = 20'd0;
  reg          s_apb_psel = 1'b0;
  reg          s_apb_penable = 1'b0;
  reg          s_apb_pwrite = 1'b0;
  reg  [ 31:0] s_apb_pwdata = 32'd0;
  reg  [  3:0] s_apb_pstrb = 4'd0;
  reg  [  2:0] s_apb_pprot = 3'd0;
  wire [ 31:0] s_apb_prdata;
  wire         s_apb_pready;
  wire         s_apb_pslverr;
  reg          mmio_req = 1'b0;
  reg          mmio_write = 1'b0;
  reg  [ 19:0] mmio_addr = 20'd0;
  reg  [ 31:0] mmio_wdata = 32'd0;
  reg  [  3:0] mmio_wstrb = 4'd0;
  wire         mmio_ack;
  wire [ 31:0] mmio_rdata;
  wire         mmio_err;
  wire         rb_req;
  wire         rb_write;
  wire [ 19:0] rb_addr;
  wire [ 31:0] rb_wdata;
  wire [  3:0] rb_wstrb;
  reg  [ 15:0] rb_unit_ack = 16'd0;
  reg  [511:0] rb_unit_rdata = 512'd0;
  reg  [ 15:0] rb_unit_err = 16'd0;
  wire         core_run;
  wire         core_soft_reset;
  wire [ 31:0] core_boot_addr;
  wire         core_irq;
  reg  [ 31:0] irq_src = 32'd0;
  wire         irq_host;
  reg  [ 15:0] err_valid = 16'd0;
  reg  [ 15:0] err_uncorr = 16'd0;
  reg  [127:0] err_synd = 128'd0;
  reg  [511:0] err_addr = 512'd0;
  wire         fault_correctable;
  wire         fault_uncorrectable;

  rdn_ctrl #(
      .WIN_PRESENT(WIN_PRESENT)
  ) dut (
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
  // Clock, watchdog, bookkeeping
  // ===========================================================================
  integer seed = 1;
  integer errors = 0;
  integer cycle = 0;
  integer accesses = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog expired");
      $finish;
    end
  end

  task automatic fail;
    input [8*96-1:0] message;
    begin
      $error("%0s", message);
      errors = errors + 1;
    end
  endtask

  task automatic wait_cycles;
    input integer count;
    begin
      repeat (count) @(negedge clk);
    end
  endtask

  // ===========================================================================
  // Units on the register bus
  // ===========================================================================
  // Each present window holds a word store, cleared by reset like the units
  // it stands for. A reply comes 1 to 6 cycles after the request is first
  // seen. One window answers every request with an error, and one can be
  // told to hang.
  reg     [31:0] unit_store                                                   [int];
  reg            unit_pending = 1'b0;
  integer        unit_delay = 0;
  reg            unit_hang = 1'b0;
  wire    [ 3:0] rb_window = (rb_addr[19:16] == 4'h0) ? rb_addr[15:12] : 4'h3;

  function automatic [31:0] strobe_merge;
    input [31:0] current;
    input [31:0] data;
    input [3:0] strobes;
    integer lane;
    begin
      strobe_merge = current;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        if (strobes[lane]) strobe_merge[lane*8+:8] = data[lane*8+:8];
      end
    end
  endfunction

  always @(posedge clk) begin
    rb_unit_ack   <= 16'd0;
    rb_unit_rdata <= 512'd0;
    rb_unit_err   <= 16'd0;
    if (!rst_n) unit_store.delete();
    if (!rst_n || !rb_req) begin
      unit_pending = 1'b0;
    end else if (rb_req && !unit_pending && (rb_unit_ack == 16'd0)) begin
      unit_pending = 1'b1;
      unit_delay   = $urandom % 6;
    end else if (unit_pending && !(unit_hang && (rb_window == WIN_UNIT_HANG))) begin
      if (unit_delay == 0) begin
        unit_pending = 1'b0;
        rb_unit_ack[rb_window] <= 1'b1;
        if (rb_window == WIN_UNIT_ERROR) begin
          rb_unit_err[rb_window] <= 1'b1;
        end else if (rb_write) begin
          unit_store[rb_addr] = strobe_merge(
              unit_store.exists(rb_addr) ? unit_store[rb_addr] : 32'd0, rb_wdata, rb_wstrb);
        end else begin
          rb_unit_rdata[rb_window*32+:32] <= unit_store.exists(rb_addr) ? unit_store[rb_addr] :
              32'd0;
        end
      end else begin
        unit_delay = unit_delay - 1;
      end
    end
  end

  // ===========================================================================
  // Reference model of the registers
  // ===========================================================================
  reg [31:0] ref_boot;
  reg        ref_run;
  reg        ref_soft;
  reg [31:0] ref_pending;
  reg [31:0] ref_enable;
  reg [31:0] ref_core_mask;
  reg [31:0] ref_host_mask;
  reg [63:0] ref_prio;
  reg [31:0] ref_wdt_load;
  reg        ref_wdt_enable;
  reg        ref_wdt_first;
  reg        ref_wdt_second;
  reg        ref_fault_corr;
  reg        ref_fault_uncorr;
  reg [15:0] ref_log_valid;
  reg [15:0] ref_log_uncorr;
  reg [15:0] ref_log_overflow;
  reg [ 7:0] ref_log_synd     [0:15];
  reg [ 7:0] ref_log_count    [0:15];
  reg [31:0] ref_log_addr     [0:15];
  reg [31:0] ref_unit          [int];
  reg        last_owner_mmio;

  task automatic model_reset;
    integer source;
    begin
      ref_boot         = 32'd0;
      ref_run          = 1'b0;
      ref_soft         = 1'b0;
      ref_pending      = 32'd0;
      ref_enable       = 32'd0;
      ref_core_mask    = 32'd0;
      ref_host_mask    = 32'd0;
      ref_prio         = 64'd0;
      ref_wdt_load     = 32'h00FF_FFFF;
      ref_wdt_enable   = 1'b0;
      ref_wdt_first    = 1'b0;
      ref_wdt_second   = 1'b0;
      ref_fault_corr   = 1'b0;
      ref_fault_uncorr = 1'b0;
      ref_log_valid    = 16'd0;
      ref_log_uncorr   = 16'd0;
      ref_log_overflow = 16'd0;
      last_owner_mmio  = 1'b1;
      ref_unit.delete();
      for (source = 0; source < 16; source = source + 1) begin
        ref_log_synd[source]  = 8'd0;
        ref_log_count[source] = 8'd0;
        ref_log_addr[source]  = 32'd0;
      end
    end
  endtask

  function automatic [5:0] model_claim;
    input integer unused;
    integer level;
    integer source;
    reg [31:0] eligible;
    begin
      model_claim = 6'd0;
      eligible = ref_pending & ref_enable & ref_core_mask;
      for (level = 0; level < 4; level = level + 1) begin
        for (source = 31; source >= 0; source = source - 1) begin
          if (eligible[source] && (ref_prio[source*2+:2] == level))
            model_claim = {1'b1, source[4:0]};
        end
      end
    end
  endfunction

  // window decode of the register space
  function integer window_of;
    input [19:0] addr;
    begin
      if (addr[19:16] == 4'h0) window_of = addr[15:12];
      else if (addr[19:18] == 2'b01) window_of = 3;
      else window_of = -1;
    end
  endfunction

  // Expected reply to an access: {error, read data}. Writes update the model.
  function automatic [32:0] model_access;
    input write;
    input [19:0] addr;
    input [31:0] wdata;
    input [3:0] strobes;
    integer window;
    integer source;
    reg [11:0] offset;
    reg [31:0] mask;
    reg [31:0] value;
    reg error;
    reg [5:0] claim;
    begin
      window = window_of(addr);
      offset = addr[11:0];
      mask   = {{8{strobes[3]}}, {8{strobes[2]}}, {8{strobes[1]}}, {8{strobes[0]}}};
      value  = 32'd0;
      error  = 1'b0;
      if ((window < 0) || !WIN_PRESENT[window] || (window == WIN_UNIT_ERROR) ||
          (unit_hang && (window == WIN_UNIT_HANG))) begin
        error = 1'b1;
      end else if (window == 0) begin
        case (offset)
          `RDN_CTRL_ID: value = {16'h5244, 8'h01, 6'd0, instance_id};
          `RDN_CTRL_CORE_CTRL: begin
            value = {30'd0, ref_soft, ref_run};
            if (write) begin
              value = strobe_merge(value, wdata, strobes);
              ref_soft = value[1];
              ref_run = value[0] && !value[1];
            end
          end
          `RDN_CTRL_BOOT_ADDR: begin
            value = ref_boot;
            if (write) ref_boot = strobe_merge(ref_boot, wdata, strobes) & 32'hFFFF_FFFC;
          end
          `RDN_CTRL_IRQ_PENDING: begin
            value = ref_pending;
            if (write) ref_pending = ref_pending & ~(wdata & mask);
          end
          `RDN_CTRL_IRQ_ENABLE: begin
            value = ref_enable;
            if (write) ref_enable = strobe_merge(ref_enable, wdata, strobes);
          end
          `RDN_CTRL_IRQ_CORE_MASK: begin
            value = ref_core_mask;
            if (write) ref_core_mask = strobe_merge(ref_core_mask, wdata, strobes);
          end
          `RDN_CTRL_IRQ_HOST_MASK: begin
            value = ref_host_mask;
            if (write) ref_host_mask = strobe_merge(ref_host_mask, wdata, strobes);
          end
          `RDN_CTRL_IRQ_PRIO_LO: begin
            value = ref_prio[31:0];
            if (write) ref_prio[31:0] = strobe_merge(ref_prio[31:0], wdata, strobes);
          end
          `RDN_CTRL_IRQ_PRIO_HI: begin
            value = ref_prio[63:32];
            if (write) ref_prio[63:32] = strobe_merge(ref_prio[63:32], wdata, strobes);
          end
          `RDN_CTRL_IRQ_CLAIM: begin
            claim = model_claim(0);
            value = {claim[5], 26'd0, claim[4:0]};
          end
          `RDN_CTRL_IRQ_STATUS: begin
            value = {
              30'd0,
              |(ref_pending & ref_enable & ref_host_mask),
              |(ref_pending & ref_enable & ref_core_mask)
            };
          end
          `RDN_CTRL_HOST_DOORBELL: begin
            value = {31'd0, ref_pending[24]};
            if (write && strobes[0] && wdata[0]) ref_pending[24] = 1'b1;
          end
          `RDN_CTRL_CORE_DOORBELL: begin
            value = {31'd0, ref_pending[25]};
            if (write && strobes[0] && wdata[0]) ref_pending[25] = 1'b1;
          end
          `RDN_CTRL_WDT_LOAD: begin
            value = ref_wdt_load;
            if (write) ref_wdt_load = strobe_merge(ref_wdt_load, wdata, strobes);
          end
          `RDN_CTRL_WDT_CTRL: begin
            value = {31'd0, ref_wdt_enable};
            if (write && strobes[0]) ref_wdt_enable = wdata[0];
          end
          `RDN_CTRL_WDT_KICK: value = 32'd0;
          `RDN_CTRL_WDT_COUNT: value = ref_wdt_enable ? 32'hxxxx_xxxx : ref_wdt_load;
          `RDN_CTRL_WDT_STATUS: begin
            value = {30'd0, ref_wdt_second, ref_wdt_first};
            if (write && strobes[0]) begin
              if (wdata[0]) ref_wdt_first = 1'b0;
              if (wdata[1]) ref_wdt_second = 1'b0;
            end
          end
          default: error = 1'b1;
        endcase
      end else if (window == 1) begin
        if ((offset >= 12'h100) && (offset < 12'h180)) begin
          source = offset[6:3];
          if (offset[2]) begin
            value = ref_log_addr[source];
          end else begin
            value = {
              8'd0,
              ref_log_count[source],
              ref_log_synd[source],
              5'd0,
              ref_log_overflow[source],
              ref_log_uncorr[source],
              ref_log_valid[source]
            };
            if (write && strobes[0] && wdata[0]) begin
              ref_log_valid[source]    = 1'b0;
              ref_log_uncorr[source]   = 1'b0;
              ref_log_overflow[source] = 1'b0;
              ref_log_synd[source]     = 8'd0;
              ref_log_count[source]    = 8'd0;
              ref_log_addr[source]     = 32'd0;
            end
          end
        end else if (offset == 12'h000) begin
          value = {30'd0, ref_fault_uncorr, ref_fault_corr};
          if (write && strobes[0]) begin
            if (wdata[0]) ref_fault_corr = 1'b0;
            if (wdata[1]) ref_fault_uncorr = 1'b0;
          end
        end else if (offset == 12'h004) begin
          value = {16'd0, ref_log_valid};
        end else begin
          error = 1'b1;
        end
      end else begin
        // a unit on the register bus
        value = ref_unit.exists(addr) ? ref_unit[addr] : 32'd0;
        if (write) ref_unit[addr] = strobe_merge(value, wdata, strobes);
      end
      if (write || error) value = 32'd0;
      model_access = {error, value};
    end
  endfunction

  task automatic model_irq_events;
    input [31:0] events;
    begin
      ref_pending = ref_pending | events;
    end
  endtask

  task automatic model_error_event;
    input integer source;
    input uncorr;
    input [7:0] synd;
    input [31:0] addr;
    begin
      if (!ref_log_valid[source]) begin
        ref_log_valid[source]  = 1'b1;
        ref_log_uncorr[source] = uncorr;
        ref_log_synd[source]   = synd;
        ref_log_addr[source]   = addr;
        ref_log_count[source]  = 8'd1;
      end else begin
        ref_log_overflow[source] = 1'b1;
        if (ref_log_count[source] != 8'hFF) ref_log_count[source] = ref_log_count[source] + 1'b1;
      end
      if (uncorr) begin
        ref_fault_uncorr = 1'b1;
        ref_pending[`RDN_IRQ_ERR_UNCORR] = 1'b1;
      end else begin
        ref_fault_corr = 1'b1;
        ref_pending[`RDN_IRQ_ERR_CORR] = 1'b1;
      end
    end
  endtask

  // ===========================================================================
  // Bus masters
  // ===========================================================================
  // Each completed access is checked against the model in the order the
  // replies come back, which is the order the accesses took effect.
  reg     [31:0] last_rdata;
  reg            last_err;
  integer        last_latency;
  integer        last_reply_cycle;

  task automatic check_reply;
    input [8*4-1:0] port;
    input write;
    input [19:0] addr;
    input [31:0] wdata;
    input [3:0] strobes;
    input [31:0] rdata;
    input error;
    reg [32:0] expected;
    begin
      expected = model_access(write, addr, wdata, strobes);
      accesses = accesses + 1;
      if ((error !== expected[32]) || ((expected[31:0] !== 32'hxxxx_xxxx) &&
                                       (rdata !== expected[31:0]))) begin
        $error("%0s %s %h: got err %b data %h, expected err %b data %h", port,
               write ? "write" : "read", addr, error, rdata, expected[32], expected[31:0]);
        errors = errors + 1;
      end
    end
  endtask

  task automatic apb_access;
    input write;
    input [19:0] addr;
    input [31:0] wdata;
    input [3:0] strobes;
    integer start;
    begin
      @(negedge clk);
      s_apb_psel    = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_paddr   = addr;
      s_apb_pwrite  = write;
      s_apb_pwdata  = write ? wdata : $urandom;
      s_apb_pstrb   = write ? strobes : 4'd0;
      s_apb_pprot   = $urandom;
      start         = cycle;
      @(negedge clk);
      s_apb_penable = 1'b1;
      @(negedge clk);
      while (!s_apb_pready) @(negedge clk);
      last_rdata       = s_apb_prdata;
      last_err         = s_apb_pslverr;
      last_latency     = cycle - start;
      last_reply_cycle = cycle;
      last_owner_mmio  = 1'b0;
      check_reply("apb", write, addr, wdata, strobes, last_rdata, last_err);
      @(negedge clk);
      s_apb_psel    = 1'b0;
      s_apb_penable = 1'b0;
    end
  endtask

  task automatic mmio_access;
    input write;
    input [19:0] addr;
    input [31:0] wdata;
    input [3:0] strobes;
    begin
      @(negedge clk);
      mmio_req   = 1'b1;
      mmio_addr  = addr;
      mmio_write = write;
      mmio_wdata = write ? wdata : $urandom;
      mmio_wstrb = strobes;
      @(negedge clk);
      while (!mmio_ack) @(negedge clk);
      last_rdata       = mmio_rdata;
      last_err         = mmio_err;
      last_reply_cycle = cycle;
      last_owner_mmio  = 1'b1;
      check_reply("mmio", write, addr, wdata, strobes, last_rdata, last_err);
      @(negedge clk);
      mmio_req = 1'b0;
    end
  endtask

  task automatic bus_access;
    input use_mmio;
    input write;
    input [19:0] addr;
    input [31:0] wdata;
    input [3:0] strobes;
    begin
      if (use_mmio) mmio_access(write, addr, wdata, strobes);
      else apb_access(write, addr, wdata, strobes);
    end
  endtask

  task automatic read_expect;
    input [19:0] addr;
    begin
      bus_access($urandom % 2, 1'b0, addr, 32'd0, 4'hF);
    end
  endtask

  task automatic check_outputs;
    begin
      if (core_irq !== |(ref_pending & ref_enable & ref_core_mask)) begin
        $error("core_irq %b, pending %h enable %h mask %h", core_irq, ref_pending, ref_enable,
               ref_core_mask);
        errors = errors + 1;
      end
      if (irq_host !== |(ref_pending & ref_enable & ref_host_mask)) begin
        $error("irq_host %b, pending %h enable %h mask %h", irq_host, ref_pending, ref_enable,
               ref_host_mask);
        errors = errors + 1;
      end
      if ((fault_correctable !== ref_fault_corr) || (fault_uncorrectable !== ref_fault_uncorr)) begin
        $error("fault outputs %b%b, expected %b%b", fault_uncorrectable, fault_correctable,
               ref_fault_uncorr, ref_fault_corr);
        errors = errors + 1;
      end
      if ((core_run !== ref_run) || (core_soft_reset !== ref_soft) || (core_boot_addr !== ref_boot)) begin
        $error("core control run %b reset %b boot %h, expected %b %b %h", core_run,
               core_soft_reset, core_boot_addr, ref_run, ref_soft, ref_boot);
        errors = errors + 1;
      end
    end
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  task automatic pulse_irq;
    input [31:0] events;
    begin
      @(negedge clk);
      irq_src = events;
      model_irq_events(events);
      @(negedge clk);
      irq_src = 32'd0;
    end
  endtask

  task automatic pulse_errors;
    input [15:0] sources;
    input [15:0] uncorr;
    integer source;
    begin
      @(negedge clk);
      err_valid  = sources;
      err_uncorr = uncorr;
      for (source = 0; source < 16; source = source + 1) begin
        err_synd[source*8+:8]   = $urandom;
        err_addr[source*32+:32] = $urandom;
        if (sources[source]) begin
          model_error_event(source, uncorr[source], err_synd[source*8+:8], err_addr[source*32+:32]);
        end
      end
      @(negedge clk);
      err_valid  = 16'd0;
      err_uncorr = $urandom;
    end
  endtask

  // Every CTRL and ERR register and some unmapped offsets. A negative choice
  // draws one at random.
  localparam LOCAL_CHOICES = 29;

  function automatic [19:0] random_local_addr;
    input integer choice;
    reg [19:0] choices[0:LOCAL_CHOICES-1];
    begin
      choices[0]        = `RDN_CTRL_ID;
      choices[1]        = `RDN_CTRL_CORE_CTRL;
      choices[2]        = `RDN_CTRL_BOOT_ADDR;
      choices[3]        = `RDN_CTRL_IRQ_ENABLE;
      choices[4]        = `RDN_CTRL_IRQ_CORE_MASK;
      choices[5]        = `RDN_CTRL_IRQ_HOST_MASK;
      choices[6]        = `RDN_CTRL_IRQ_PRIO_LO;
      choices[7]        = `RDN_CTRL_IRQ_PRIO_HI;
      choices[8]        = `RDN_CTRL_IRQ_CLAIM;
      choices[9]        = `RDN_CTRL_IRQ_STATUS;
      choices[10]       = `RDN_CTRL_WDT_LOAD;
      choices[11]       = `RDN_CTRL_WDT_KICK;
      choices[12]       = `RDN_CTRL_WDT_COUNT;
      choices[13]       = 20'h0_000C;
      choices[14]       = 20'h0_0038;
      choices[15]       = 20'h0_0054;
      choices[16]       = 20'h0_0FFC;
      choices[17]       = 20'h0_0002;
      choices[18]       = `RDN_CTRL_IRQ_PENDING;
      choices[19]       = ERR_BASE | `RDN_ERR_VALID;
      choices[20]       = ERR_BASE | 20'h0_0008;
      choices[21]       = ERR_BASE | 20'h0_0180;
      choices[22]       = ERR_BASE | 20'h0_0104;
      choices[23]       = `RDN_CTRL_WDT_CTRL;
      choices[24]       = `RDN_CTRL_WDT_STATUS;
      choices[25]       = `RDN_CTRL_HOST_DOORBELL;
      choices[26]       = `RDN_CTRL_CORE_DOORBELL;
      choices[27]       = ERR_BASE | `RDN_ERR_FAULT;
      choices[28]       = ERR_BASE | 20'h0_0178;
      random_local_addr = choices[(choice<0)?($urandom%LOCAL_CHOICES) : choice];
    end
  endfunction

  function automatic [19:0] random_unit_addr;
    input integer unused;
    reg [3:0] window;
    begin
      case ($urandom % 8)
        0: random_unit_addr = 20'h4_0000 | ($urandom % 20'h4_0000);
        1: random_unit_addr = 20'h1_0000 | ($urandom % 20'h3_0000);
        2: random_unit_addr = 20'h8_0000 | ($urandom % 20'h8_0000);
        default: begin
          window = 2 + ($urandom % 14);
          random_unit_addr = {4'd0, window, 12'd0} | ($urandom % 12'h040);
        end
      endcase
      random_unit_addr[1:0] = 2'b00;
    end
  endfunction

  // APB and MMIO run together on disjoint addresses, so the order between
  // them does not matter to the model.
  task automatic random_traffic;
    input use_mmio;
    input integer count;
    integer index;
    reg [19:0] addr;
    reg [3:0] strobes;
    begin
      for (index = 0; index < count; index = index + 1) begin
        if (($urandom % 3) == 0) addr = random_local_addr(-1);
        else addr = random_unit_addr(0);
        // local registers belong to APB, units split by an address bit
        if (use_mmio && (window_of(addr) <= 1)) addr = random_unit_addr(0);
        if ((window_of(addr) > 1) && (addr[2] != use_mmio)) addr[2] = use_mmio;
        if (addr == `RDN_CTRL_CORE_CTRL) addr = `RDN_CTRL_BOOT_ADDR;
        if ((addr == `RDN_CTRL_WDT_KICK) || (addr == `RDN_CTRL_WDT_CTRL)) addr = `RDN_CTRL_WDT_LOAD;
        strobes = $urandom;
        bus_access(use_mmio, $urandom % 2, addr, $urandom, strobes);
        wait_cycles($urandom % 3);
      end
    end
  endtask

  // ===========================================================================
  // Test phases
  // ===========================================================================
  task automatic phase_registers;
    integer index;
    reg [19:0] addr;
    begin
      // every register once
      for (index = 0; index < LOCAL_CHOICES; index = index + 1) begin
        read_expect(random_local_addr(index));
      end

      // random single-master traffic with strobes
      for (index = 0; index < 300; index = index + 1) begin
        if (($urandom % 2) == 0) addr = random_local_addr(-1);
        else addr = random_unit_addr(0);
        if (addr == `RDN_CTRL_CORE_CTRL) addr = `RDN_CTRL_BOOT_ADDR;
        if ((addr == `RDN_CTRL_WDT_KICK) || (addr == `RDN_CTRL_WDT_CTRL)) addr = `RDN_CTRL_WDT_LOAD;
        bus_access($urandom % 2, $urandom % 2, addr, $urandom, $urandom);
      end
      check_outputs;

      // both masters at once
      fork
        random_traffic(1'b0, 200);
        random_traffic(1'b1, 200);
      join
      check_outputs;
    end
  endtask

  task automatic phase_unit_errors;
    begin
      // a unit that never answers is timed out
      unit_hang = 1'b1;
      apb_access(1'b0, {4'd0, 4'd9, 12'h010}, 32'd0, 4'hF);
      if (!last_err || (last_latency < `RDN_RB_TIMEOUT_CYCLES)) begin
        $error("hung unit: error %b after %0d cycles", last_err, last_latency);
        errors = errors + 1;
      end
      unit_hang = 1'b0;
      wait_cycles(10);
      apb_access(1'b1, {4'd0, 4'd9, 12'h010}, 32'h1234_5678, 4'hF);
      apb_access(1'b0, {4'd0, 4'd9, 12'h010}, 32'd0, 4'hF);
    end
  endtask

  // Both masters reach for one register in the same cycle. The master not
  // served last goes first.
  task automatic phase_contention;
    integer round;
    reg apb_first;
    reg [31:0] apb_value;
    reg [31:0] mmio_value;
    reg [31:0] apb_read;
    reg [31:0] mmio_read;
    reg mmio_reads;
    begin
      for (round = 0; round < 40; round = round + 1) begin
        apb_first  = last_owner_mmio;
        apb_value  = $urandom & 32'hFFFF_FFFC;
        mmio_value = $urandom & 32'hFFFF_FFFC;
        mmio_reads = round[0];
        fork
          begin
            @(negedge clk);
            s_apb_psel    = 1'b1;
            s_apb_penable = 1'b0;
            s_apb_paddr   = `RDN_CTRL_BOOT_ADDR;
            s_apb_pwrite  = 1'b1;
            s_apb_pwdata  = apb_value;
            s_apb_pstrb   = 4'hF;
            @(negedge clk);
            s_apb_penable = 1'b1;
            @(negedge clk);
            while (!s_apb_pready) @(negedge clk);
            if (s_apb_pslverr) fail("contention: APB error");
            @(negedge clk);
            s_apb_psel    = 1'b0;
            s_apb_penable = 1'b0;
          end
          begin
            @(negedge clk);
            @(negedge clk);
            mmio_req   = 1'b1;
            mmio_addr  = `RDN_CTRL_BOOT_ADDR;
            mmio_write = !mmio_reads;
            mmio_wdata = mmio_value;
            mmio_wstrb = 4'hF;
            @(negedge clk);
            while (!mmio_ack) @(negedge clk);
            mmio_read = mmio_rdata;
            if (mmio_err) fail("contention: MMIO error");
            @(negedge clk);
            mmio_req = 1'b0;
          end
        join
        // expected outcome from the round-robin rule
        if (mmio_reads) begin
          if (mmio_read !== (apb_first ? apb_value : ref_boot)) begin
            $error("contention: MMIO read %h, APB first %b, APB wrote %h, old %h", mmio_read,
                   apb_first, apb_value, ref_boot);
            errors = errors + 1;
          end
          ref_boot = apb_value;
        end else begin
          ref_boot = apb_first ? mmio_value : apb_value;
        end
        last_owner_mmio = apb_first;
        apb_access(1'b0, `RDN_CTRL_BOOT_ADDR, 32'd0, 4'hF);
        apb_read = last_rdata;
        if (apb_read !== ref_boot) fail("contention: final BOOT_ADDR differs");
        // alternate who was served last
        if (round[1]) mmio_access(1'b0, `RDN_CTRL_ID, 32'd0, 4'hF);
      end
    end
  endtask

  task automatic phase_interrupts;
    integer round;
    reg [31:0] events;
    begin
      for (round = 0; round < 150; round = round + 1) begin
        case ($urandom % 6)
          0: bus_access($urandom % 2, 1'b1, `RDN_CTRL_IRQ_ENABLE, $urandom, $urandom);
          1: bus_access($urandom % 2, 1'b1, `RDN_CTRL_IRQ_CORE_MASK, $urandom, $urandom);
          2: bus_access($urandom % 2, 1'b1, `RDN_CTRL_IRQ_HOST_MASK, $urandom, $urandom);
          3:
          bus_access($urandom % 2, 1'b1,
                     ($urandom % 2) ? `RDN_CTRL_IRQ_PRIO_LO : `RDN_CTRL_IRQ_PRIO_HI, $urandom,
                     $urandom);
          4: bus_access($urandom % 2, 1'b1, `RDN_CTRL_IRQ_PENDING, $urandom, 4'hF);
          default: begin
            events = $urandom & $urandom;
            events[`RDN_IRQ_WDT] = 1'b0;
            pulse_irq(events);
          end
        endcase
        if (($urandom % 8) == 0) begin
          bus_access($urandom % 2, 1'b1,
                     ($urandom % 2) ? `RDN_CTRL_HOST_DOORBELL : `RDN_CTRL_CORE_DOORBELL, 32'd1,
                     4'h1);
        end
        wait_cycles(3);
        check_outputs;
        read_expect(`RDN_CTRL_IRQ_CLAIM);
        if (($urandom % 4) == 0) read_expect(`RDN_CTRL_IRQ_PENDING);
        if (($urandom % 4) == 0) read_expect(`RDN_CTRL_IRQ_STATUS);
      end

      // a source event in the cycle of its clear stays pending
      bus_access(1'b0, 1'b1, `RDN_CTRL_IRQ_PENDING, 32'hFFFF_FFFF, 4'hF);
      fork
        apb_access(1'b1, `RDN_CTRL_IRQ_PENDING, 32'h0000_0001, 4'hF);
        begin
          repeat (3) @(negedge clk);
          irq_src = 32'h0000_0001;
          @(negedge clk);
          irq_src = 32'd0;
        end
      join
      ref_pending[0] = 1'b1;
      read_expect(`RDN_CTRL_IRQ_PENDING);
      bus_access(1'b1, 1'b1, `RDN_CTRL_IRQ_PENDING, 32'hFFFF_FFFF, 4'hF);
      wait_cycles(3);
      check_outputs;
    end
  endtask

  // Cycles from the reply that enables or kicks the watchdog to core_irq
  // and to core_soft_reset, beyond the load value.
  localparam WDT_LOAD = 200;
  localparam WDT_IRQ_DELAY = 3;
  localparam WDT_RESET_DELAY = 1;

  task automatic phase_watchdog;
    integer start;
    integer reset_cycles;
    integer index;
    begin
      // core running
      bus_access(1'b0, 1'b1, `RDN_CTRL_BOOT_ADDR, 32'h0000_1000, 4'hF);
      bus_access(1'b0, 1'b1, `RDN_CTRL_CORE_CTRL, 32'h1, 4'h1);
      wait_cycles(2);
      check_outputs;

      // first timeout raises the interrupt only
      bus_access(1'b0, 1'b1, `RDN_CTRL_IRQ_ENABLE, 32'h0020_0000, 4'h4);
      bus_access(1'b0, 1'b1, `RDN_CTRL_IRQ_CORE_MASK, 32'h0020_0000, 4'h4);
      bus_access(1'b0, 1'b1, `RDN_CTRL_WDT_LOAD, WDT_LOAD, 4'hF);
      bus_access(1'b0, 1'b1, `RDN_CTRL_WDT_CTRL, 32'd1, 4'h1);
      start = last_reply_cycle;
      while (!core_irq && (cycle - start < 2 * WDT_LOAD)) @(negedge clk);
      if ((cycle - start) != WDT_LOAD + WDT_IRQ_DELAY) begin
        $error("watchdog: first timeout interrupt %0d cycles after enable", cycle - start);
        errors = errors + 1;
      end
      ref_pending[`RDN_IRQ_WDT] = 1'b1;
      ref_wdt_first = 1'b1;
      read_expect(`RDN_CTRL_WDT_STATUS);
      read_expect(`RDN_CTRL_IRQ_PENDING);
      check_outputs;

      // kicks hold off the second timeout
      for (index = 0; index < 12; index = index + 1) begin
        wait_cycles(WDT_LOAD - 80 + $urandom % 60);
        bus_access($urandom % 2, 1'b1, `RDN_CTRL_WDT_KICK, $urandom, 4'h1);
        start = last_reply_cycle;
        if (core_soft_reset) fail("watchdog: core reset despite kicks");
      end
      read_expect(`RDN_CTRL_WDT_STATUS);
      check_outputs;

      // the second timeout resets the core and raises the fault
      while (!core_soft_reset && (cycle - start < 2 * WDT_LOAD)) @(negedge clk);
      if ((cycle - start) != WDT_LOAD + WDT_RESET_DELAY) begin
        $error("watchdog: core reset %0d cycles after the last kick", cycle - start);
        errors = errors + 1;
      end
      reset_cycles = 0;
      while (core_soft_reset) begin
        if (core_run) fail("watchdog: core running in reset");
        reset_cycles = reset_cycles + 1;
        @(negedge clk);
      end
      if (reset_cycles != `RDN_CTRL_WDT_RESET_CYCLES) begin
        $error("watchdog: core reset lasted %0d cycles", reset_cycles);
        errors = errors + 1;
      end
      ref_wdt_second   = 1'b1;
      ref_wdt_enable   = 1'b0;
      ref_run          = 1'b0;
      ref_fault_uncorr = 1'b1;
      check_outputs;
      read_expect(`RDN_CTRL_WDT_STATUS);
      read_expect(`RDN_CTRL_WDT_CTRL);
      read_expect(`RDN_CTRL_CORE_CTRL);
      read_expect(ERR_BASE | `RDN_ERR_FAULT);

      // clear and restart
      bus_access(1'b1, 1'b1, `RDN_CTRL_WDT_STATUS, 32'h3, 4'h1);
      bus_access(1'b0, 1'b1, ERR_BASE | `RDN_ERR_FAULT, 32'h3, 4'h1);
      bus_access(1'b0, 1'b1, `RDN_CTRL_IRQ_PENDING, 32'hFFFF_FFFF, 4'hF);
      wait_cycles(3);
      check_outputs;

      // soft reset holds the core stopped
      bus_access(1'b0, 1'b1, `RDN_CTRL_CORE_CTRL, 32'h3, 4'h1);
      wait_cycles(2);
      check_outputs;
      bus_access(1'b1, 1'b1, `RDN_CTRL_CORE_CTRL, 32'h1, 4'h1);
      wait_cycles(2);
      check_outputs;
      bus_access(1'b0, 1'b1, `RDN_CTRL_CORE_CTRL, 32'h0, 4'h1);
      read_expect(`RDN_CTRL_WDT_COUNT);
    end
  endtask

  task automatic phase_errors;
    integer round;
    integer source;
    begin
      for (round = 0; round < 60; round = round + 1) begin
        pulse_errors($urandom & $urandom & $urandom, $urandom);
        if (($urandom % 4) == 0) begin
          source = $urandom % 16;
          bus_access($urandom % 2, 1'b1, ERR_BASE | (12'h100 + source * 8), 32'h1, 4'h1);
        end
        if (($urandom % 6) == 0) begin
          bus_access($urandom % 2, 1'b1, ERR_BASE | `RDN_ERR_FAULT, $urandom, 4'h1);
        end
        wait_cycles(2);
        check_outputs;
      end

      // an event in the cycle of its log's clear starts a new log
      pulse_errors(16'h0100, 16'h0100);
      pulse_errors(16'h0100, 16'h0000);
      fork
        apb_access(1'b1, ERR_BASE | (12'h100 + 8 * 8), 32'h1, 4'h1);
        begin
          repeat (3) @(negedge clk);
          err_valid = 16'h0100;
          err_uncorr = 16'h0000;
          err_synd[8*8+:8] = 8'h5A;
          err_addr[8*32+:32] = 32'h0001_2340;
          @(negedge clk);
          err_valid = 16'd0;
        end
      join
      model_error_event(8, 1'b0, 8'h5A, 32'h0001_2340);
      read_expect(ERR_BASE | (12'h100 + 8 * 8));
      read_expect(ERR_BASE | (12'h104 + 8 * 8));

      // counter saturation
      for (round = 0; round < 300; round = round + 1) begin
        pulse_errors(16'h0020, 16'h0000);
      end
      for (source = 0; source < 16; source = source + 1) begin
        read_expect(ERR_BASE | (12'h100 + source * 8));
        read_expect(ERR_BASE | (12'h104 + source * 8));
      end
      read_expect(ERR_BASE | `RDN_ERR_VALID);
      read_expect(ERR_BASE | `RDN_ERR_FAULT);
      read_expect(`RDN_CTRL_IRQ_PENDING);

      // clear everything
      for (source = 0; source < 16; source = source + 1) begin
        bus_access($urandom % 2, 1'b1, ERR_BASE | (12'h100 + source * 8), 32'h1, 4'h1);
      end
      bus_access(1'b0, 1'b1, ERR_BASE | `RDN_ERR_FAULT, 32'h3, 4'h1);
      read_expect(ERR_BASE | `RDN_ERR_VALID);
      wait_cycles(2);
      check_outputs;
    end
  endtask

  // Reset lands in the middle of traffic on both ports. The first cycle after
  // reset carries a new access on each.
  task automatic phase_reset;
    input integer round;
    integer delay;
    begin
      delay = 20 + $urandom % 200;
      fork : traffic
        random_traffic(1'b0, 1000);
        random_traffic(1'b1, 1000);
        begin
          repeat (delay) @(negedge clk);
          pulse_irq($urandom);
          repeat (5) @(negedge clk);
        end
      join_any
      disable traffic;
      @(negedge clk);
      rst_n         = 1'b0;
      s_apb_psel    = 1'b0;
      s_apb_penable = 1'b0;
      mmio_req      = 1'b0;
      irq_src       = 32'd0;
      model_reset;
      wait_cycles(3 + round % 4);
      rst_n = 1'b1;
      // APB setup and MMIO request in the first cycle out of reset
      fork
        begin
          s_apb_psel    = 1'b1;
          s_apb_penable = 1'b0;
          s_apb_paddr   = `RDN_CTRL_IRQ_ENABLE;
          s_apb_pwrite  = 1'b0;
          s_apb_pstrb   = 4'd0;
          @(negedge clk);
          s_apb_penable = 1'b1;
          @(negedge clk);
          while (!s_apb_pready) @(negedge clk);
          last_owner_mmio = 1'b0;
          check_reply("apb", 1'b0, `RDN_CTRL_IRQ_ENABLE, 32'd0, 4'd0, s_apb_prdata, s_apb_pslverr);
          @(negedge clk);
          s_apb_psel    = 1'b0;
          s_apb_penable = 1'b0;
        end
        begin
          mmio_req   = 1'b1;
          mmio_addr  = {4'd0, 4'd4, 12'h020};
          mmio_write = 1'b1;
          mmio_wdata = 32'hCAFE_0000 | round;
          mmio_wstrb = 4'hF;
          @(negedge clk);
          while (!mmio_ack) @(negedge clk);
          last_owner_mmio = 1'b1;
          check_reply("mmio", 1'b1, {4'd0, 4'd4, 12'h020}, 32'hCAFE_0000 | round, 4'hF, mmio_rdata,
                      mmio_err);
          @(negedge clk);
          mmio_req = 1'b0;
        end
      join
      read_expect(`RDN_CTRL_ID);
      read_expect({4'd0, 4'd4, 12'h020});
      check_outputs;
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  integer round;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model_reset;
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;

    // an access in the first cycle after reset
    apb_access(1'b0, `RDN_CTRL_ID, 32'd0, 4'd0);
    check_outputs;

    phase_registers;
    phase_unit_errors;
    phase_contention;
    phase_interrupts;
    phase_watchdog;
    phase_errors;
    for (round = 0; round < 6; round = round + 1) phase_reset(round);
    phase_registers;

    $display("accesses checked: %0d", accesses);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
