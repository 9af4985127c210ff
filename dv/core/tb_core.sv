// =============================================================================
// tb_core.sv : core programs against memory and register-space models
// =============================================================================
`include "rdn_defs.vh"

module tb_core;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam integer WATCHDOG_CYCLES = 400000;
  localparam integer PROG_CYCLES = 40000;
  localparam integer IMEM_WORDS = 16384;
  localparam integer DMEM_WORDS = 32768;
  localparam integer MMIO_WORDS = 256;
  localparam integer EXC_MAX = 64;
  localparam integer ISS_ERRORS_MAX = 10;
  localparam integer RESET_SWEEP = 120;
  localparam integer INSTANCE_ID = 2;
  localparam [19:0] REG_DONE = 20'h00F00;
  localparam [19:0] REG_IRQ_SET = 20'h00F04;
  localparam [19:0] REG_IRQ_CLR = 20'h00F08;
  localparam [19:0] REG_BELL = 20'h00F0C;
  localparam [19:0] REG_ERR = 20'h00F10;
  localparam [31:0] BELL_PATTERN = 32'h5A5A_0000;

  // ===========================================================================
  // Clock, reset and core control
  // ===========================================================================
  reg            clk = 1'b0;
  reg            rst_n = 1'b0;
  reg            core_run = 1'b0;
  reg            core_soft_reset = 1'b0;
  integer        resets_on_divide = 0;
  reg     [31:0] core_boot_addr = 32'd0;
  reg            core_irq = 1'b0;
  integer        seed = 1;
  integer        cycle = 0;
  integer        errors = 0;
  reg            quiet = 1'b0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  // ===========================================================================
  // Core
  // ===========================================================================
  wire         l1_req_valid;
  wire         l1_req_ready;
  wire [ 25:0] l1_req_addr;
  wire [  1:0] l1_req_kind;
  reg          l1_rsp_valid;
  reg          l1_rsp_beat;
  reg  [255:0] l1_rsp_data;
  reg  [  1:0] l1_rsp_status;
  wire         l1_cmd_ready;
  wire         l1_cmd_done;
  wire         l1_fault_valid;
  wire [ 25:0] l1_fault_line;
  wire [  1:0] ld_req_valid;
  wire [ 29:0] ld_req_addr;
  wire [  1:0] ld_gnt;
  reg  [  1:0] ld_rsp_valid;
  reg  [127:0] ld_rsp_data;
  reg  [  3:0] ld_rsp_err;
  wire         sb_req_valid;
  wire         sb_req_ready;
  wire [ 14:0] sb_req_addr;
  wire [ 63:0] sb_req_data;
  wire [  7:0] sb_req_mask;
  wire         sb_req_urgent;
  wire         mmio_req;
  wire         mmio_write;
  wire [ 19:0] mmio_addr;
  wire [ 31:0] mmio_wdata;
  wire [  3:0] mmio_wstrb;
  reg          mmio_ack;
  reg  [ 31:0] mmio_rdata;
  reg          mmio_err;
  wire [  1:0] err_valid;
  wire [  1:0] err_uncorr;
  wire [ 15:0] err_synd;
  wire [ 63:0] err_addr;
  wire         trace_valid;
  wire [ 31:0] trace_pc;
  wire         trace_exc;
  wire [  4:0] trace_cause;
  wire [  5:0] trace_gpr_we;
  wire [ 29:0] trace_gpr_idx;
  wire [191:0] trace_gpr_data;
  wire [  1:0] trace_acc_we;
  wire [  5:0] trace_acc_idx;
  wire [143:0] trace_acc_data;
  wire [  1:0] trace_areg_we;
  wire [  9:0] trace_areg_idx;
  wire [ 63:0] trace_areg_data;
  wire [  1:0] trace_st_we;
  wire [ 63:0] trace_st_addr;
  wire [127:0] trace_st_data;
  wire [  5:0] trace_st_size;
  wire         trace_sr_we;
  wire [  4:0] trace_sr_idx;
  wire [ 31:0] trace_sr_data;
  wire         trace_div_we;
  wire [  4:0] trace_div_idx;
  wire [ 31:0] trace_div_data;

  rdn_core dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_run       (core_run),
      .core_soft_reset(core_soft_reset),
      .core_boot_addr (core_boot_addr),
      .core_irq       (core_irq),
      .instance_id    (INSTANCE_ID[1:0]),
      .l1_req_valid   (l1_req_valid),
      .l1_req_ready   (l1_req_ready),
      .l1_req_addr    (l1_req_addr),
      .l1_req_kind    (l1_req_kind),
      .l1_rsp_valid   (l1_rsp_valid),
      .l1_rsp_beat    (l1_rsp_beat),
      .l1_rsp_data    (l1_rsp_data),
      .l1_rsp_status  (l1_rsp_status),
      .l1_cmd_valid   (1'b0),
      .l1_cmd_ready   (l1_cmd_ready),
      .l1_cmd_op      (3'd0),
      .l1_cmd_force   (1'b0),
      .l1_cmd_addr    (26'd0),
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
      .err_valid      (err_valid),
      .err_uncorr     (err_uncorr),
      .err_synd       (err_synd),
      .err_addr       (err_addr),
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
  // Random backpressure
  // ===========================================================================
  // Drawn on the falling edge so that grants and readies are stable for the
  // whole rising-edge cycle.
  reg ld_allow0;
  reg ld_allow1;
  reg sb_allow;
  reg l2_allow;

  always @(negedge clk) begin
    ld_allow0 <= quiet || (($urandom % 4) != 0);
    ld_allow1 <= quiet || (($urandom % 3) != 0);
    sb_allow  <= quiet || (($urandom % 3) != 0);
    l2_allow  <= quiet || (($urandom % 2) != 0);
  end

  // ===========================================================================
  // L2 model
  // ===========================================================================
  reg     [31:0] imem        [0:IMEM_WORDS-1];
  reg            l2_busy;
  reg     [25:0] l2_line;
  integer        l2_wait;
  integer        l2_beat;
  reg     [25:0] poison_line;
  reg            poison_on;
  reg     [25:0] buserr_line;
  reg            buserr_on;
  integer        w;

  assign l1_req_ready = !l2_busy && l2_allow;

  function automatic [255:0] l2_beat_data(input [25:0] line, input integer beat);
    integer word;
    begin
      for (word = 0; word < 8; word = word + 1) begin
        if ((line * 16 + beat * 8 + word) < IMEM_WORDS)
          l2_beat_data[word*32+:32] = imem[line*16+beat*8+word];
        else l2_beat_data[word*32+:32] = 32'd0;
      end
    end
  endfunction

  always @(posedge clk) begin
    l1_rsp_valid <= 1'b0;
    if (!rst_n) begin
      l2_busy <= 1'b0;
    end else if (!l2_busy) begin
      if (l1_req_valid && l1_req_ready) begin
        l2_busy <= 1'b1;
        l2_line <= l1_req_addr;
        l2_wait <= quiet ? 4 : 2 + ($urandom % 12);
        l2_beat <= 0;
      end
    end else if (l2_wait > 0) begin
      l2_wait <= l2_wait - 1;
    end else begin
      l1_rsp_valid <= 1'b1;
      l1_rsp_beat <= l2_beat[0];
      l1_rsp_data <= l2_beat_data(l2_line, l2_beat);
      l1_rsp_status <= (poison_on && (l2_line == poison_line)) ? `RDN_FILL_POISONED :
                       (buserr_on && (l2_line == buserr_line)) ? `RDN_FILL_BUS_ERROR :
                       `RDN_FILL_GOOD;
      if (l2_beat == 1) l2_busy <= 1'b0;
      l2_beat <= l2_beat + 1;
    end
  end

  // ===========================================================================
  // DMEM model
  // ===========================================================================
  reg  [63:0] dmem                          [0:DMEM_WORDS-1];
  reg  [14:0] uncorr_word;
  reg         uncorr_on;
  wire [14:0] ld_word0 = ld_req_addr[14:0];
  wire [14:0] ld_word1 = ld_req_addr[29:15];

  // two loads to one bank in a cycle are served one after the other
  assign ld_gnt[0] = ld_req_valid[0] && ld_allow0;
  assign ld_gnt[1] = ld_req_valid[1] && ld_allow1 &&
                     !(ld_gnt[0] && (ld_word0[2:0] == ld_word1[2:0]));
  assign sb_req_ready = sb_allow;

  always @(posedge clk) begin
    ld_rsp_valid <= ld_gnt;
    if (ld_gnt[0]) begin
      ld_rsp_data[63:0] <= dmem[ld_word0];
      ld_rsp_err[1:0]   <= (uncorr_on && (ld_word0 == uncorr_word)) ? `RDN_DMEM_ERR_UNCORR :
                           `RDN_DMEM_ERR_NONE;
    end
    if (ld_gnt[1]) begin
      ld_rsp_data[127:64] <= dmem[ld_word1];
      ld_rsp_err[3:2]     <= (uncorr_on && (ld_word1 == uncorr_word)) ? `RDN_DMEM_ERR_UNCORR :
                             `RDN_DMEM_ERR_NONE;
    end
    if (sb_req_valid && sb_req_ready) begin
      for (w = 0; w < 8; w = w + 1) begin
        if (sb_req_mask[w]) dmem[sb_req_addr][w*8+:8] <= sb_req_data[w*8+:8];
      end
    end
  end

  // ===========================================================================
  // Register-space model
  // ===========================================================================
  reg     [31:0] mmio_ram   [0:MMIO_WORDS-1];
  integer        mmio_wait;
  reg            prog_done;
  integer        irq_delay;
  integer        mmio_count;
  integer        bell_count;
  reg     [31:0] bell_addr;
  reg     [31:0] bell_word;
  integer        b;

  always @(posedge clk) begin
    mmio_ack <= 1'b0;
    mmio_err <= 1'b0;
    if (irq_delay > 0) begin
      irq_delay <= irq_delay - 1;
      if (irq_delay == 1) core_irq <= 1'b1;
    end
    if (!rst_n) begin
      mmio_wait <= -1;
    end else if (!mmio_req) begin
      mmio_wait <= -1;
    end else if (mmio_ack) begin
      mmio_wait <= -1;
    end else if (mmio_wait < 0) begin
      mmio_wait <= quiet ? 1 : 1 + ($urandom % 6);
    end else if (mmio_wait > 0) begin
      mmio_wait <= mmio_wait - 1;
    end else begin
      mmio_ack   <= 1'b1;
      mmio_count <= mmio_count + 1;
      mmio_rdata <= mmio_ram[mmio_addr[9:2]];
      mmio_err   <= (mmio_addr == REG_ERR);
      if (mmio_write) begin
        mmio_ram[mmio_addr[9:2]] <= mmio_wdata;
        case (mmio_addr)
          REG_DONE: prog_done <= 1'b1;
          REG_IRQ_SET: begin
            if (mmio_wdata == 32'd0) core_irq <= 1'b1;
            else irq_delay <= mmio_wdata;
          end
          REG_IRQ_CLR: begin
            core_irq  <= 1'b0;
            irq_delay <= 0;
          end
          REG_BELL: begin
            // a doorbell must find every store it announces in memory
            bell_count <= bell_count + 1;
            bell_addr = mmio_wdata;
            for (b = 0; b < 4; b = b + 1) begin
              bell_word = dmem[(bell_addr>>3)+(b>>1)][(b%2)*32+:32];
              if (bell_word != ((bell_addr + 4 * b) ^ BELL_PATTERN)) begin
                $error("doorbell 0x%08x: word %0d is 0x%08x", bell_addr, b, bell_word);
                errors = errors + 1;
              end
            end
          end
          default:  ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Instruction-set simulator in lockstep
  // ===========================================================================
  import "DPI-C" function void core_iss_start(input int instance_id);
  import "DPI-C" function void core_iss_imem(
    input int addr,
    input int word
  );
  import "DPI-C" function void core_iss_dmem(
    input int addr,
    input int word
  );
  import "DPI-C" function int core_iss_step(
    input int kind,
    input int badaddr
  );
  import "DPI-C" function void core_iss_set_gpr(
    input int index,
    input int value
  );
  import "DPI-C" function int core_iss_pc();
  import "DPI-C" function int core_iss_exc();
  import "DPI-C" function int core_iss_cause();
  import "DPI-C" function int core_iss_gpr_n();
  import "DPI-C" function int core_iss_gpr_idx(input int i);
  import "DPI-C" function int core_iss_gpr_data(input int i);
  import "DPI-C" function int core_iss_gpr_free(input int i);
  import "DPI-C" function int core_iss_acc_n();
  import "DPI-C" function int core_iss_acc_idx(input int i);
  import "DPI-C" function int core_iss_acc_word(
    input int i,
    input int word
  );
  import "DPI-C" function int core_iss_areg_n();
  import "DPI-C" function int core_iss_areg_idx(input int i);
  import "DPI-C" function int core_iss_areg_data(input int i);
  import "DPI-C" function int core_iss_st_n();
  import "DPI-C" function int core_iss_st_addr(input int i);
  import "DPI-C" function int core_iss_st_word(
    input int i,
    input int word
  );
  import "DPI-C" function int core_iss_st_size(input int i);
  import "DPI-C" function int core_iss_sr_we();
  import "DPI-C" function int core_iss_sr_idx();
  import "DPI-C" function int core_iss_sr_data();
  import "DPI-C" function int core_iss_div_we();
  import "DPI-C" function int core_iss_div_idx();
  import "DPI-C" function int core_iss_div_data();

  // divide results come later than their bundle's commit
  reg     [36:0] div_expect      [$];
  reg     [36:0] div_seen;
  reg            iss_on = 1'b0;
  integer        iss_errors = 0;
  integer        iss_checked = 0;

  task automatic iss_mismatch(input string what);
    begin
      $error("simulator mismatch at 0x%08x: %s", trace_pc, what);
      errors = errors + 1;
      iss_errors = iss_errors + 1;
      if (iss_errors >= ISS_ERRORS_MAX) iss_on = 1'b0;
    end
  endtask

  // Fetch and data machine checks come from injected faults, so the
  // simulator is told of them; every other outcome it finds for itself.
  task automatic iss_compare;
    integer kind;
    integer n;
    integer i;
    integer j;
    integer hit;
    reg [71:0] acc;
    reg [63:0] st;
    begin
      iss_checked = iss_checked + 1;
      kind = 0;
      if (trace_exc && (trace_cause == `RDN_CAUSE_IRQ)) kind = 1;
      else if (trace_exc && ((trace_cause == `RDN_CAUSE_FETCH_BUS) ||
                             (trace_cause == `RDN_CAUSE_FETCH_MC) ||
                             (trace_cause == `RDN_CAUSE_DATA_MC)))
        kind = trace_cause;
      if (core_iss_step(kind, dut.u_issue.u_commit.exc_badaddr) != 0)
        iss_mismatch("interrupt taken with IE clear");
      if ((core_iss_pc() != trace_pc) || (core_iss_exc() != trace_exc))
        iss_mismatch($sformatf("simulator at 0x%08x exc %0d", core_iss_pc(), core_iss_exc()));
      else if (trace_exc && (core_iss_cause() != trace_cause))
        iss_mismatch($sformatf("cause %0d, simulator %0d", trace_cause, core_iss_cause()));

      // GPR writes in any port order; CYCLE reads are taken from the core
      n = 0;
      for (j = 0; j < 6; j = j + 1) if (trace_gpr_we[j]) n = n + 1;
      if (n != core_iss_gpr_n())
        iss_mismatch($sformatf("%0d GPR writes, simulator %0d", n, core_iss_gpr_n()));
      for (i = 0; i < core_iss_gpr_n(); i = i + 1) begin
        hit = -1;
        for (j = 0; j < 6; j = j + 1)
        if (trace_gpr_we[j] && (trace_gpr_idx[j*5+:5] == core_iss_gpr_idx(i))) hit = j;
        if (hit < 0) iss_mismatch($sformatf("no write of r%0d", core_iss_gpr_idx(i)));
        else if (core_iss_gpr_free(i) != 0)
          core_iss_set_gpr(core_iss_gpr_idx(i), trace_gpr_data[hit*32+:32]);
        else if (trace_gpr_data[hit*32+:32] != core_iss_gpr_data(i))
          iss_mismatch($sformatf(
                       "r%0d = 0x%08x, simulator 0x%08x",
                       core_iss_gpr_idx(
                           i
                       ),
                       trace_gpr_data[hit*32+:32],
                       core_iss_gpr_data(
                           i
                       )
                       ));
      end

      // accumulators
      n = trace_acc_we[0] + trace_acc_we[1];
      if (n != core_iss_acc_n())
        iss_mismatch($sformatf("%0d accumulator writes, simulator %0d", n, core_iss_acc_n()));
      for (i = 0; i < core_iss_acc_n(); i = i + 1) begin
        acc = {core_iss_acc_word(i, 2), core_iss_acc_word(i, 1), core_iss_acc_word(i, 0)};
        hit = -1;
        for (j = 0; j < 2; j = j + 1)
        if (trace_acc_we[j] && (trace_acc_idx[j*3+:3] == core_iss_acc_idx(i))) hit = j;
        if ((hit < 0) || (trace_acc_data[hit*72+:72] != acc))
          iss_mismatch($sformatf("a%0d, simulator 0x%018x", core_iss_acc_idx(i), acc));
      end

      // address registers
      n = trace_areg_we[0] + trace_areg_we[1];
      if (n != core_iss_areg_n())
        iss_mismatch($sformatf("%0d address-register writes, simulator %0d", n, core_iss_areg_n()));
      for (i = 0; i < core_iss_areg_n(); i = i + 1) begin
        hit = -1;
        for (j = 0; j < 2; j = j + 1)
        if (trace_areg_we[j] && (trace_areg_idx[j*5+:5] == core_iss_areg_idx(i))) hit = j;
        if ((hit < 0) || (trace_areg_data[hit*32+:32] != core_iss_areg_data(i)))
          iss_mismatch(
              $sformatf(
              "address register %0d, simulator 0x%08x", core_iss_areg_idx(i), core_iss_areg_data(i)
              ));
      end

      // stores
      n = trace_st_we[0] + trace_st_we[1];
      if (n != core_iss_st_n())
        iss_mismatch($sformatf("%0d stores, simulator %0d", n, core_iss_st_n()));
      for (i = 0; i < core_iss_st_n(); i = i + 1) begin
        st  = {core_iss_st_word(i, 1), core_iss_st_word(i, 0)};
        hit = -1;
        for (j = 0; j < 2; j = j + 1)
        if (trace_st_we[j] && (trace_st_addr[j*32+:32] == core_iss_st_addr(
                i
            )) && (trace_st_data[j*64+:64] == st) && (trace_st_size[j*3+:3] == core_iss_st_size(
                i
            )))
          hit = j;
        if (hit < 0)
          iss_mismatch(
              $sformatf(
              "store at 0x%08x of 0x%016x, simulator has none like it", core_iss_st_addr(i), st));
      end

      if (core_iss_div_we() != 0) div_expect.push_back({core_iss_div_idx(), core_iss_div_data()});

      // system register writes
      if ((trace_sr_we != core_iss_sr_we()) ||
          (trace_sr_we && ((trace_sr_idx != core_iss_sr_idx()) ||
                           (trace_sr_data != core_iss_sr_data()))))
        iss_mismatch("MTSR");
    end
  endtask

  // ===========================================================================
  // Exception trace
  // ===========================================================================
  reg     [ 4:0] exp_cause         [0:EXC_MAX-1];
  reg     [31:0] exp_pc            [0:EXC_MAX-1];
  integer        exp_n;
  integer        exp_seen;
  integer        irq_seen;
  integer        commits;
  integer        t;

  reg            show_trace = 1'b0;

  always @(posedge clk) begin
    if (show_trace && rst_n && dut.ex_redirect_valid)
      $display(
          "%0d redirect ex1 -> 0x%08x seq %0d", cycle, dut.ex_redirect_pc, dut.ex_redirect_seq
      );
    if (show_trace && rst_n && dut.wb_redirect_valid)
      $display("%0d redirect wb -> 0x%08x", cycle, dut.wb_redirect_pc);
    if (show_trace && rst_n && dut.fd_valid && dut.fd_ready)
      $display(
          "%0d decode 0x%08x count %0d next 0x%08x", cycle, dut.fd_pc, dut.fd_count, dut.fd_next_pc
      );
    if (show_trace && rst_n && trace_valid)
      $display(
          "%0d commit 0x%08x exc %0d cause %0d gpr %b %h %h %h acc %b %h %h %h",
          cycle,
          trace_pc,
          trace_exc,
          trace_cause,
          trace_gpr_we,
          trace_gpr_idx,
          trace_gpr_data[159:128],
          trace_gpr_data[63:32],
          trace_acc_we,
          trace_acc_idx,
          trace_acc_data[71:0],
          trace_acc_data[143:72]
      );
    if (rst_n && !core_soft_reset && trace_valid && iss_on) iss_compare;
    // A core soft reset discards every divide in flight, so a divide write
    // traced in its first cycle has no match in the simulator.
    if (rst_n && core_soft_reset) div_expect.delete();
    if (rst_n && core_soft_reset && dut.rf_div_we) resets_on_divide <= resets_on_divide + 1;
    if (rst_n && trace_div_we && iss_on) begin
      if (div_expect.size() == 0) begin
        iss_mismatch($sformatf("divide write of r%0d not in the simulator", trace_div_idx));
      end else begin
        div_seen = div_expect.pop_front();
        if (div_seen != {trace_div_idx, trace_div_data})
          iss_mismatch($sformatf(
                       "divide r%0d = 0x%08x, simulator r%0d = 0x%08x",
                       trace_div_idx,
                       trace_div_data,
                       div_seen[36:32],
                       div_seen[31:0]
                       ));
      end
    end
    if (rst_n && !core_soft_reset && trace_valid) begin
      commits <= commits + 1;
      for (t = 0; t < 6; t = t + 1) begin
        if (trace_gpr_we[t] && (trace_gpr_idx[t*5+:5] == 5'd0)) begin
          $error("trace: write to r0 at 0x%08x", trace_pc);
          errors = errors + 1;
        end
      end
      if (trace_exc && (trace_cause == `RDN_CAUSE_IRQ)) begin
        irq_seen <= irq_seen + 1;
      end else if (trace_exc) begin
        if (exp_seen >= exp_n) begin
          $error("unexpected exception %0d at 0x%08x", trace_cause, trace_pc);
          errors = errors + 1;
        end else if ((trace_cause != exp_cause[exp_seen]) || (trace_pc != exp_pc[exp_seen])) begin
          $error("exception %0d: cause %0d at 0x%08x, expected cause %0d at 0x%08x", exp_seen,
                 trace_cause, trace_pc, exp_cause[exp_seen], exp_pc[exp_seen]);
          errors = errors + 1;
        end
        exp_seen <= exp_seen + 1;
      end
    end
  end

  // ===========================================================================
  // Program tasks
  // ===========================================================================
  task automatic imem_w(input [31:0] addr, input [31:0] word);
    begin
      imem[addr>>2] = word;
      core_iss_imem(addr, word);
    end
  endtask

  task automatic dmem_w(input [31:0] addr, input [31:0] word);
    begin
      dmem[addr>>3][addr[2]*32+:32] = word;
      core_iss_dmem(addr, word);
    end
  endtask

  task automatic expect_exc(input [4:0] cause, input [31:0] pc);
    begin
      exp_cause[exp_n] = cause;
      exp_pc[exp_n] = pc;
      exp_n = exp_n + 1;
    end
  endtask

  task automatic inject(input integer kind, input [31:0] addr);
    case (kind)
      1: begin
        poison_on   = 1'b1;
        poison_line = addr[31:6];
      end
      2: begin
        buserr_on   = 1'b1;
        buserr_line = addr[31:6];
      end
      3: begin
        uncorr_on   = 1'b1;
        uncorr_word = addr[17:3];
      end
      default: quiet = 1'b1;
    endcase
  endtask

  task automatic check_gpr(input integer index, input [31:0] value);
    if (dut.u_regfile.gpr_reg[index] !== value) begin
      $error("r%0d is 0x%08x, expected 0x%08x", index, dut.u_regfile.gpr_reg[index], value);
      errors = errors + 1;
    end
  endtask

  task automatic check_acc(input integer index, input [71:0] value);
    if (dut.u_regfile.acc_reg[index] !== value) begin
      $error("a%0d is 0x%018x, expected 0x%018x", index, dut.u_regfile.acc_reg[index], value);
      errors = errors + 1;
    end
  endtask

  task automatic check_areg(input integer index, input [31:0] value);
    if (dut.u_regfile.areg_reg[index] !== value) begin
      $error("address register %0d is 0x%08x, expected 0x%08x", index,
             dut.u_regfile.areg_reg[index], value);
      errors = errors + 1;
    end
  endtask

  task automatic check_mem(input [31:0] addr, input [31:0] value);
    reg [31:0] word;
    begin
      word = dmem[addr>>3][addr[2]*32+:32];
      if (word !== value) begin
        $error("mem 0x%08x is 0x%08x, expected 0x%08x", addr, word, value);
        errors = errors + 1;
      end
    end
  endtask

  `include "tb_core_programs.svh"

  task automatic clear_models;
    integer i;
    begin
      for (i = 0; i < IMEM_WORDS; i = i + 1) imem[i] = 32'd0;
      for (i = 0; i < DMEM_WORDS; i = i + 1) dmem[i] = 64'd0;
      for (i = 0; i < MMIO_WORDS; i = i + 1) mmio_ram[i] = 32'd0;
      poison_on  = 1'b0;
      buserr_on  = 1'b0;
      uncorr_on  = 1'b0;
      quiet      = 1'b0;
      exp_n      = 0;
      exp_seen   = 0;
      irq_seen   = 0;
      commits    = 0;
      prog_done  = 1'b0;
      irq_delay  = 0;
      core_irq   = 1'b0;
      mmio_count = 0;
      bell_count = 0;
    end
  endtask

  // every architectural register is zero after a reset
  task automatic check_zero_state;
    integer i;
    begin
      for (i = 0; i < 32; i = i + 1) begin
        check_gpr(i, 32'd0);
        check_areg(i, 32'd0);
      end
      for (i = 0; i < 8; i = i + 1) check_acc(i, 72'd0);
      if ((dut.u_issue.u_commit.loop_reg !== 192'd0) || (dut.u_issue.u_commit.ie_reg !== 1'b0) ||
          (dut.u_issue.u_commit.epc_reg !== 32'd0) || (dut.u_issue.u_commit.evec_reg !== 32'd0) ||
          (dut.u_issue.u_commit.bundles_reg !== 32'd0)) begin
        $error("system registers not cleared by reset");
        errors = errors + 1;
      end
    end
  endtask

  task automatic wait_done(input integer id);
    integer start;
    integer settle;
    begin
      start = cycle;
      while (!prog_done && ((cycle - start) < PROG_CYCLES)) @(posedge clk);
      if (!prog_done) begin
        $error("%s: no completion after %0d cycles (%0d commits)", prog_name(id), PROG_CYCLES,
               commits);
        errors = errors + 1;
      end
      settle = 0;
      while (settle < 16) begin
        @(posedge clk);
        if (dut.u_lsu.sb_empty) settle = settle + 1;
        else settle = 0;
      end
    end
  endtask

  task automatic run_program(input integer id);
    begin
      rst_n    = 1'b0;
      core_run = 1'b0;
      clear_models;
      core_iss_start(INSTANCE_ID);
      iss_on      = 1'b1;
      iss_errors  = 0;
      iss_checked = 0;
      div_expect.delete();
      prog_load(id);
      repeat (5) @(posedge clk);
      #1 rst_n = 1'b1;
      check_zero_state;
      core_run = 1'b1;
      wait_done(id);
      prog_check(id);
      if (exp_seen != exp_n) begin
        $error("%s: %0d of %0d expected exceptions seen", prog_name(id), exp_seen, exp_n);
        errors = errors + 1;
      end
      if (div_expect.size() != 0) begin
        $error("%s: %0d divide results never written", prog_name(id), div_expect.size());
        errors = errors + 1;
      end
      $display("%s: %0d bundles, %0d interrupts, %0d compared with the simulator, cycle %0d",
               prog_name(id), commits, irq_seen, iss_checked, cycle);
    end
  endtask

  // reset in mid-traffic, then a restart in the first cycle after it
  task automatic run_reset_mid(input integer id, input reg hard);
    run_reset_at(id, hard, 40 + ($urandom % 400));
  endtask

  task automatic run_reset_at(input integer id, input reg hard, input integer delay);
    begin
      rst_n    = 1'b0;
      core_run = 1'b0;
      clear_models;
      core_iss_start(INSTANCE_ID);
      iss_on      = 1'b1;
      iss_errors  = 0;
      iss_checked = 0;
      div_expect.delete();
      prog_load(id);
      repeat (5) @(posedge clk);
      #1 rst_n = 1'b1;
      core_run = 1'b1;
      repeat (delay) @(posedge clk);
      if (show_trace) $display("%0d %s reset at cycle %0d", cycle, hard ? "hard" : "soft", delay);
      #1 core_run = 1'b0;
      if (hard) rst_n = 1'b0;
      else core_soft_reset = 1'b1;
      repeat (3) @(posedge clk);
      #1 rst_n = 1'b1;
      core_soft_reset = 1'b0;
      // A register access begun before a soft reset still finishes, and its
      // doorbell check needs the memory of the run that made it.
      while (mmio_req) @(posedge clk);
      #1;
      check_zero_state;
      clear_models;
      core_iss_start(INSTANCE_ID);
      iss_on      = 1'b1;
      iss_errors  = 0;
      iss_checked = 0;
      div_expect.delete();
      prog_load(id);
      core_run = 1'b1;
      wait_done(id);
      prog_check(id);
      if (exp_seen != exp_n) begin
        $error("%s: %0d of %0d expected exceptions seen", prog_name(id), exp_seen, exp_n);
        errors = errors + 1;
      end
      if (div_expect.size() != 0) begin
        $error("%s: %0d divide results never written", prog_name(id), div_expect.size());
        errors = errors + 1;
      end
      $display("%s after %s reset at cycle %0d: %0d bundles", prog_name(id),
               hard ? "hard" : "soft", delay, commits);
    end
  endtask

  function automatic integer prog_id(input string name);
    integer i;
    begin
      prog_id = 0;
      for (i = 0; i < PROG_N; i = i + 1) if (prog_name(i) == name) prog_id = i;
    end
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================
  integer p;

  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    if ($test$plusargs("trace")) show_trace = 1'b1;
    void'($urandom(seed));
    clear_models;
    for (p = 0; p < PROG_N; p = p + 1) run_program(p);
    run_reset_mid(prog_id("irq"), 1'b0);
    run_reset_mid(prog_id("mmio"), 1'b0);
    run_reset_mid(prog_id("mmio"), 1'b1);
    run_reset_mid(prog_id("faults"), 1'b1);

    // soft resets swept over the divide program, so that some land in the
    // cycle of a divide write
    for (p = 0; p < RESET_SWEEP; p = p + 1) run_reset_at(prog_id("div"), 1'b0, 40 + p);
    if (resets_on_divide == 0) begin
      $error("no soft reset landed in the cycle of a divide write");
      errors = errors + 1;
    end
    $display("div: %0d soft resets landed on a divide write", resets_on_divide);

    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
