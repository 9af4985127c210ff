// =============================================================================
// tb_dmem_init.sv : test of the data memory initialization walk
// =============================================================================

`include "rdn_defs.vh"
`include "rdn_dmem_regs.vh"

module tb_dmem_init;

  localparam int WORDS = 32768;
  localparam int WORD_W = 15;
  localparam int BANKS = 8;
  localparam int ROWS = 4096;
  localparam int IDLE_INIT_CYCLES = ROWS;
  localparam int INIT_ROW_BOUND = 11;
  localparam int RAISED_ROW_CYCLES = 8;
  localparam int WATCHDOG_CYCLES = 300000;
  localparam logic [19:0] CSR_BASE = {4'h0, `RDN_WIN_DMEM_CSR, 12'h000};
  localparam logic [11:0] INIT_CTRL = `RDN_DMEM_REG_INIT_CTRL;
  localparam logic [31:0] START = 32'd1 << `RDN_DMEM_INIT_CTRL_START;
  localparam logic [31:0] BUSY = 32'd1 << `RDN_DMEM_INIT_CTRL_BUSY;
  localparam logic [31:0] DONE = 32'd1 << `RDN_DMEM_INIT_CTRL_DONE;

  // ===========================================================================
  // Clock, reset, seed
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;
  int seed;
  int errors;
  longint cycle;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  logic [63:0] rng_state;

  function automatic logic [31:0] rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic int chance(int percent);
    return (rand32() % 100) < percent;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("%s (cycle %0d)", text, cycle);
  endfunction

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic [         1:0] ld_req_valid;
  logic [2*WORD_W-1:0] ld_req_addr;
  logic [         1:0] ld_gnt;
  logic [         1:0] ld_rsp_valid;
  logic [       127:0] ld_rsp_data;
  logic [         3:0] ld_rsp_err;
  logic                sb_req_valid;
  logic                sb_req_ready;
  logic [  WORD_W-1:0] sb_req_addr;
  logic [        63:0] sb_req_data;
  logic [         7:0] sb_req_mask;
  logic                dma_req_valid;
  logic                dma_req_ready;
  logic                dma_req_write;
  logic [  WORD_W-1:0] dma_req_addr;
  logic [        63:0] dma_req_wdata;
  logic [         7:0] dma_req_mask;
  logic                dma_rsp_valid;
  logic [        63:0] dma_rsp_data;
  logic [         1:0] dma_rsp_err;
  logic                rb_req;
  logic                rb_write;
  logic [        19:0] rb_addr;
  logic [        31:0] rb_wdata;
  logic [         3:0] rb_wstrb;
  logic                rb_ack;
  logic [        31:0] rb_rdata;
  logic                rb_err;
  logic [         2:0] err_valid;
  logic [         2:0] err_uncorr;
  logic [        23:0] err_synd;
  logic [        95:0] err_addr;

  rdn_dmem dut (
      .clk          (clk),
      .rst_n        (rst_n),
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
      .sb_req_urgent(1'b0),
      .dma_req_valid(dma_req_valid),
      .dma_req_ready(dma_req_ready),
      .dma_req_write(dma_req_write),
      .dma_req_addr (dma_req_addr),
      .dma_req_wdata(dma_req_wdata),
      .dma_req_mask (dma_req_mask),
      .dma_rsp_valid(dma_rsp_valid),
      .dma_rsp_data (dma_rsp_data),
      .dma_rsp_err  (dma_rsp_err),
      .rb_req       (rb_req),
      .rb_write     (rb_write),
      .rb_addr      (rb_addr),
      .rb_wdata     (rb_wdata),
      .rb_wstrb     (rb_wstrb),
      .rb_ack       (rb_ack),
      .rb_rdata     (rb_rdata),
      .rb_err       (rb_err),
      .err_valid    (err_valid),
      .err_uncorr   (err_uncorr),
      .err_synd     (err_synd),
      .err_addr     (err_addr)
  );

  // ===========================================================================
  // Random array contents
  // ===========================================================================
  // Every cell of the four 2048x39 macros of each bank gets random data and
  // check bits, as after power-up.
  `define FILL_TILE(BANK, TILE_ROW, TILE_COL) \
    for (int entry = 0; entry < 2048; entry++) \
      dut.g_bank[BANK].u_bank.u_ram.g_macros.g_tile_row[TILE_ROW].g_tile[TILE_COL].g_m.u_macro. \
          u_array.mem[entry] = 39'({rand32(), rand32()});

  `define FILL_BANK(BANK) \
    `FILL_TILE(BANK, 0, 0) \
    `FILL_TILE(BANK, 0, 1) \
    `FILL_TILE(BANK, 1, 0) \
    `FILL_TILE(BANK, 1, 1)

  task automatic fill_random();
    `FILL_BANK(0)
    `FILL_BANK(1)
    `FILL_BANK(2)
    `FILL_BANK(3)
    `FILL_BANK(4)
    `FILL_BANK(5)
    `FILL_BANK(6)
    `FILL_BANK(7)
  endtask

  // ===========================================================================
  // Reference memory
  // ===========================================================================
  // A word is known once it is zeroed by the walk or fully written. Partial
  // writes keep a word unknown until then.
  logic [63:0] ref_data         [WORDS];
  bit          ref_known        [WORDS];
  bit          events_on = 1'b0;

  function automatic logic [63:0] merge(logic [63:0] old, logic [63:0] value, logic [7:0] mask);
    logic [63:0] result = old;
    for (int b = 0; b < 8; b++) if (mask[b]) result[b*8+:8] = value[b*8+:8];
    return result;
  endfunction

  function automatic void ref_write(int word, logic [63:0] value, logic [7:0] mask);
    ref_data[word] = merge(ref_data[word], value, mask);
    if (mask == 8'hFF) ref_known[word] = 1'b1;
  endfunction

  function automatic void check_read(string who, int word, bit known, logic [63:0] expected,
                                     logic [63:0] data, logic [1:0] code);
    if (!known) return;
    if (code != `RDN_DMEM_ERR_NONE)
      fail($sformatf("%s word %0d: initialized word returned code %0d", who, word, code));
    else if (data !== expected)
      fail($sformatf("%s word %0d: read %h, expected %h", who, word, data, expected));
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  bit                  directed = 1'b1;
  bit                  traffic_on = 1'b0;

  logic [         1:0] rnd_ld_valid;
  logic [2*WORD_W-1:0] rnd_ld_addr;
  logic                rnd_sb_valid;
  logic [  WORD_W-1:0] rnd_sb_addr;
  logic [        63:0] rnd_sb_data;
  logic [         7:0] rnd_sb_mask;
  logic                rnd_dma_valid;
  logic                rnd_dma_write;
  logic [  WORD_W-1:0] rnd_dma_addr;
  logic [        63:0] rnd_dma_wdata;
  logic [         7:0] rnd_dma_mask;

  logic [         1:0] dir_ld_valid = '0;
  logic [2*WORD_W-1:0] dir_ld_addr = '0;
  logic                dir_sb_valid = 1'b0;
  logic [  WORD_W-1:0] dir_sb_addr = '0;
  logic [        63:0] dir_sb_data = '0;
  logic [         7:0] dir_sb_mask = '0;
  logic                dir_dma_valid = 1'b0;
  logic                dir_dma_write = 1'b0;
  logic [  WORD_W-1:0] dir_dma_addr = '0;
  logic [        63:0] dir_dma_wdata = '0;
  logic [         7:0] dir_dma_mask = '0;
  logic                dir_rb_req = 1'b0;
  logic                dir_rb_write = 1'b0;
  logic [        19:0] dir_rb_addr = '0;
  logic [        31:0] dir_rb_wdata = '0;

  assign ld_req_valid  = directed ? dir_ld_valid : rnd_ld_valid;
  assign ld_req_addr   = directed ? dir_ld_addr : rnd_ld_addr;
  assign sb_req_valid  = directed ? dir_sb_valid : rnd_sb_valid;
  assign sb_req_addr   = directed ? dir_sb_addr : rnd_sb_addr;
  assign sb_req_data   = directed ? dir_sb_data : rnd_sb_data;
  assign sb_req_mask   = directed ? dir_sb_mask : rnd_sb_mask;
  assign dma_req_valid = directed ? dir_dma_valid : rnd_dma_valid;
  assign dma_req_write = directed ? dir_dma_write : rnd_dma_write;
  assign dma_req_addr  = directed ? dir_dma_addr : rnd_dma_addr;
  assign dma_req_wdata = directed ? dir_dma_wdata : rnd_dma_wdata;
  assign dma_req_mask  = directed ? dir_dma_mask : rnd_dma_mask;
  assign rb_req        = dir_rb_req;
  assign rb_write      = dir_rb_write;
  assign rb_addr       = dir_rb_addr;
  assign rb_wdata      = dir_rb_wdata;
  assign rb_wstrb      = 4'hF;

  // half the words in the low rows, so many requests land behind the walk
  function automatic logic [WORD_W-1:0] pick_word();
    int word;
    if (chance(50)) word = rand32() % 2048;
    else word = rand32() % WORDS;
    return word[WORD_W-1:0];
  endfunction

  function automatic logic [7:0] pick_mask();
    if (chance(30)) return 8'hFF;
    return chance(50) ? 8'h0F : 8'hF0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !traffic_on) begin
      rnd_ld_valid <= 2'b00;
      rnd_ld_addr  <= '0;
    end else if ((rnd_ld_valid & ~ld_gnt) == 2'b00 && chance(50)) begin
      rnd_ld_valid <= chance(50) ? 2'b11 : 2'b01;
      rnd_ld_addr  <= {pick_word(), pick_word()};
    end else begin
      rnd_ld_valid <= rnd_ld_valid & ~ld_gnt;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rnd_sb_valid <= 1'b0;
      rnd_sb_addr  <= '0;
      rnd_sb_data  <= '0;
      rnd_sb_mask  <= '0;
    end else if (!rnd_sb_valid || sb_req_ready) begin
      rnd_sb_valid <= traffic_on && chance(40);
      rnd_sb_addr  <= pick_word();
      rnd_sb_data  <= {rand32(), rand32()};
      rnd_sb_mask  <= pick_mask();
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rnd_dma_valid <= 1'b0;
      rnd_dma_write <= 1'b0;
      rnd_dma_addr  <= '0;
      rnd_dma_wdata <= '0;
      rnd_dma_mask  <= '0;
    end else if (!rnd_dma_valid || dma_req_ready) begin
      rnd_dma_valid <= traffic_on && chance(40);
      rnd_dma_write <= chance(50);
      rnd_dma_addr  <= pick_word();
      rnd_dma_wdata <= {rand32(), rand32()};
      rnd_dma_mask  <= pick_mask();
    end
  end

  // ===========================================================================
  // Monitor
  // ===========================================================================
  // The walk zeroes every word that no request has reached since BUSY rose,
  // and a request waits for the walk, so the reference is cleared when BUSY
  // rises and then follows the grants. A reset stops the walk, which leaves
  // the rows it has not reached unknown.
  logic [ 1:0] ld_expect_valid;
  int          ld_expect_word     [2];
  logic [63:0] ld_expect_data     [2];
  bit          ld_expect_known    [2];
  int          dma_word_queue     [$];
  logic [63:0] dma_data_queue     [$];
  bit          dma_known_queue    [$];
  bit          busy_seen = 1'b0;
  int          stop_row = 0;
  int          load_count = 0;
  int          dma_read_count = 0;
  int          write_count = 0;
  int          waited_count = 0;
  int          busy_cycles = 0;

  always @(posedge clk) begin
    int word;
    if (!rst_n) begin
      if (busy_seen) begin
        stop_row = dut.u_init.row;
        for (word = stop_row * BANKS; word < WORDS; word++) ref_known[word] = 1'b0;
      end
      busy_seen = 1'b0;
      ld_expect_valid <= 2'b00;
      dma_word_queue.delete();
      dma_data_queue.delete();
      dma_known_queue.delete();
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (ld_rsp_valid[k] !== ld_expect_valid[k])
          fail($sformatf("load slot %0d: response valid %b", k, ld_rsp_valid[k]));
        else if (ld_rsp_valid[k]) begin
          load_count++;
          check_read($sformatf("load %0d", k), ld_expect_word[k], ld_expect_known[k],
                     ld_expect_data[k], ld_rsp_data[k*64+:64], ld_rsp_err[k*2+:2]);
        end
      end
      if (dma_rsp_valid) begin
        if (dma_word_queue.size() == 0) fail("DMA response without a read");
        else begin
          dma_read_count++;
          check_read("DMA read", dma_word_queue.pop_front(), dma_known_queue.pop_front(),
                     dma_data_queue.pop_front(), dma_rsp_data, dma_rsp_err);
        end
      end

      // the walk starts
      if (dut.u_init.busy) busy_cycles++;
      if (dut.u_init.busy && !busy_seen) begin
        busy_cycles = 1;
        for (word = 0; word < WORDS; word++) begin
          ref_data[word]  = 64'd0;
          ref_known[word] = 1'b1;
        end
      end
      busy_seen = dut.u_init.busy;

      // grants of this cycle
      for (int k = 0; k < 2; k++) begin
        word = ld_req_addr[k*WORD_W+:WORD_W];
        ld_expect_valid[k] <= ld_gnt[k];
        ld_expect_word[k]  = word;
        ld_expect_data[k]  = ref_data[word];
        ld_expect_known[k] = ref_known[word];
        if (ld_gnt[k] && busy_seen) waited_count++;
      end
      if (dma_req_valid && dma_req_ready && !dma_req_write) begin
        dma_word_queue.push_back(dma_req_addr);
        dma_data_queue.push_back(ref_data[dma_req_addr]);
        dma_known_queue.push_back(ref_known[dma_req_addr]);
      end
      if (sb_req_valid && sb_req_ready) begin
        ref_write(sb_req_addr, sb_req_data, sb_req_mask);
        write_count++;
      end
      if (dma_req_valid && dma_req_ready && dma_req_write) begin
        ref_write(dma_req_addr, dma_req_wdata, dma_req_mask);
        write_count++;
      end

      // window accesses complete at the acknowledge
      if (rb_ack && rb_addr[19:18] == 2'b01 && !rb_err) begin
        word = rb_addr[17:3];
        if (rb_write) ref_write(word, {rb_wdata, rb_wdata}, rb_addr[2] ? 8'hF0 : 8'h0F);
        else if (ref_known[word] &&
                 rb_rdata !== (rb_addr[2] ? ref_data[word][63:32] : ref_data[word][31:0]))
          fail($sformatf("window read of word %0d returned %h", word, rb_rdata));
      end

      if (events_on && err_valid != 3'b000)
        fail($sformatf("error event %b at address %h", err_valid, err_addr));
    end
  end

  // ===========================================================================
  // Directed access tasks
  // ===========================================================================
  localparam int FIRE_SB = 0;
  localparam int FIRE_DMA = 1;
  localparam int FIRE_LD0 = 2;
  localparam int FIRE_LD1 = 3;
  localparam int FIRE_RB = 4;

  function automatic bit ready_of(int which);
    case (which)
      FIRE_SB:  return sb_req_ready;
      FIRE_DMA: return dma_req_ready;
      FIRE_LD0: return ld_gnt[0];
      FIRE_LD1: return ld_gnt[1];
      default:  return rb_ack;
    endcase
  endfunction

  task automatic wait_fire(int which);
    bit fired;
    do begin
      @(negedge clk);
      fired = ready_of(which);
      @(posedge clk);
    end while (!fired);
  endtask

  task automatic sb_write(int word, logic [63:0] data, logic [7:0] mask);
    dir_sb_valid <= 1'b1;
    dir_sb_addr  <= word[WORD_W-1:0];
    dir_sb_data  <= data;
    dir_sb_mask  <= mask;
    wait_fire(FIRE_SB);
    dir_sb_valid <= 1'b0;
  endtask

  task automatic dma_access(bit write, int word, logic [63:0] data, logic [7:0] mask);
    dir_dma_valid <= 1'b1;
    dir_dma_write <= write;
    dir_dma_addr  <= word[WORD_W-1:0];
    dir_dma_wdata <= data;
    dir_dma_mask  <= mask;
    wait_fire(FIRE_DMA);
    dir_dma_valid <= 1'b0;
  endtask

  task automatic load(int slot, int word);
    dir_ld_valid[slot] <= 1'b1;
    dir_ld_addr[slot*WORD_W+:WORD_W] <= word[WORD_W-1:0];
    if (slot == 0) wait_fire(FIRE_LD0);
    else wait_fire(FIRE_LD1);
    dir_ld_valid[slot] <= 1'b0;
  endtask

  task automatic rb_access(bit write, logic [19:0] addr, logic [31:0] wdata,
                           output logic [31:0] rdata, output bit err);
    dir_rb_req   <= 1'b1;
    dir_rb_write <= write;
    dir_rb_addr  <= addr;
    dir_rb_wdata <= wdata;
    wait_fire(FIRE_RB);
    rdata = rb_rdata;
    err   = rb_err;
    dir_rb_req <= 1'b0;
  endtask

  task automatic csr_write(logic [11:0] offset, logic [31:0] value);
    logic [31:0] rdata;
    bit err;
    rb_access(1'b1, CSR_BASE | offset, value, rdata, err);
    if (err) fail($sformatf("register write %h answered with an error", offset));
  endtask

  task automatic csr_read(logic [11:0] offset, output logic [31:0] value);
    bit err;
    rb_access(1'b0, CSR_BASE | offset, 32'd0, value, err);
    if (err) fail($sformatf("register read %h answered with an error", offset));
  endtask

  function automatic logic [19:0] window_addr(int word, bit upper);
    return `RDN_APB_DMEM_BASE + 20'(word * 8 + (upper ? 4 : 0));
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // polls the register until BUSY clears and returns the cycles since the
  // start was written
  task automatic wait_done(longint started, output longint cycles);
    logic [31:0] value;
    csr_read(INIT_CTRL, value);
    while (value & BUSY) begin
      idle(1);
      csr_read(INIT_CTRL, value);
    end
    cycles = cycle - started;
    if (value != DONE) fail($sformatf("INIT_CTRL reads %h after the walk", value));
  endtask

  // every word, two loads a cycle
  task automatic scan_all(string what);
    int first_count = load_count;
    for (int word = 0; word < WORDS; word += 2) begin
      dir_ld_valid <= 2'b11;
      dir_ld_addr  <= {15'(word + 1), 15'(word)};
      @(negedge clk);
      if (ld_gnt != 2'b11) fail($sformatf("%s: load pair at %0d not granted", what, word));
      @(posedge clk);
    end
    dir_ld_valid <= 2'b00;
    idle(2);
    if (load_count - first_count != WORDS)
      fail($sformatf("%s: %0d loads", what, load_count - first_count));
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================
  // Every port is refused while the walk that reset started runs.
  // both are called between edges
  task automatic check_refused(string what);
    if (ld_gnt != 2'b00 || sb_req_ready || dma_req_ready)
      fail($sformatf("%s: grants %b %b %b during the walk", what, ld_gnt, sb_req_ready,
                     dma_req_ready));
    if (rb_ack && !rb_err) fail($sformatf("%s: window access answered during the walk", what));
  endtask

  task automatic check_granted(string what);
    if (ld_gnt != 2'b11 || !sb_req_ready || !dma_req_ready)
      fail($sformatf("%s: grants %b %b %b in the first cycle after the walk", what, ld_gnt,
                     sb_req_ready, dma_req_ready));
    @(posedge clk);
    dir_ld_valid  <= 2'b00;
    dir_sb_valid  <= 1'b0;
    dir_dma_valid <= 1'b0;
  endtask

  // requests on every port, presented from reset on
  task automatic present_all();
    dir_ld_valid  <= 2'b11;
    dir_ld_addr   <= {15'd9, 15'd8};
    dir_sb_valid  <= 1'b1;
    dir_sb_addr   <= 15'd18;
    dir_sb_data   <= 64'h0F0F_0F0F_F0F0_F0F0;
    dir_sb_mask   <= 8'h3C;
    dir_dma_valid <= 1'b1;
    dir_dma_write <= 1'b0;
    dir_dma_addr  <= 15'd27;
    dir_rb_req    <= 1'b1;
    dir_rb_write  <= 1'b0;
    dir_rb_addr   <= window_addr(36, 1'b1);
  endtask

  // Reset starts the walk over random contents. Every port waits for it, the
  // window answers with an error, and nothing then reads an error.
  task automatic reset_walk();
    logic [31:0] value;
    int window_errors = 0;
    bit acked_last;
    events_on = 1'b1;
    @(negedge clk);
    if (!dut.u_init.busy) fail("the walk did not start from reset");
    while (dut.u_init.busy) begin
      bit acked;
      check_refused("walk from reset");
      acked = rb_ack;
      if (acked) window_errors++;
      @(posedge clk);
      dir_rb_req <= !acked;
      @(negedge clk);
    end

    // a window request still open is answered from the memory
    acked_last = rb_ack;
    check_granted("walk from reset");
    if (dir_rb_req && !acked_last) begin
      do @(negedge clk); while (!rb_ack);
      @(posedge clk);
    end
    dir_rb_req <= 1'b0;
    $display("tb_dmem_init: walk from reset done, BUSY set for %0d cycles", busy_cycles);
    if (busy_cycles != IDLE_INIT_CYCLES)
      fail($sformatf("walk from reset took %0d cycles", busy_cycles));
    if (window_errors < 2) fail($sformatf("%0d window answers during the walk", window_errors));
    idle(4);
    csr_read(INIT_CTRL, value);
    if (value != DONE) fail($sformatf("INIT_CTRL reads %h after the walk from reset", value));
    scan_all("after the walk from reset");

    // part of a scrubber pass and DMA reads find no error either
    csr_write(`RDN_DMEM_REG_SCRUB_INTERVAL, 32'd0);
    csr_write(`RDN_DMEM_REG_SCRUB_CTRL, 32'd1);
    for (int i = 0; i < 256; i++) begin
      dma_access(1'b0, rand32() % WORDS, 64'd0, 8'h00);
      idle(1);
    end
    idle(2000);
    csr_write(`RDN_DMEM_REG_SCRUB_CTRL, 32'd0);
    idle(4);
    csr_read(`RDN_DMEM_REG_SCRUB_POS, value);
    if (value < 32'd1000) fail($sformatf("scrubber stopped at word %0d", value));
    csr_read(`RDN_DMEM_REG_ECC_STATUS, value);
    if (value != 32'd0) fail($sformatf("ECC_STATUS %h after the walk from reset", value));
    csr_write(`RDN_DMEM_REG_SCRUB_POS, 32'd0);
    events_on = 1'b0;
  endtask

  // Random contents give errors, so the initialization is needed at all.
  task automatic random_state();
    int uncorr = 0;
    fill_random();
    for (int word = 0; word < WORDS; word++) ref_known[word] = 1'b0;
    for (int i = 0; i < 64; i++) begin
      dma_access(1'b0, rand32() % WORDS, 64'd0, 8'h00);
      @(negedge clk);
      if (dma_rsp_err == `RDN_DMEM_ERR_UNCORR) uncorr++;
      @(posedge clk);
    end
    if (uncorr < 16) fail($sformatf("only %0d of 64 random words are uncorrectable", uncorr));
    $display("tb_dmem_init: %0d of 64 random words read as uncorrectable", uncorr);
  endtask

  // The walk on an idle memory, with the data window refused while it runs.
  task automatic idle_walk();
    logic [31:0] value;
    logic [31:0] rdata;
    longint started;
    longint cycles;
    bit err;
    idle(8);
    csr_read(INIT_CTRL, value);
    if (value != DONE) fail($sformatf("INIT_CTRL reads %h before the second walk", value));
    csr_write(`RDN_DMEM_REG_ECC_STATUS, 32'h1F);
    csr_write(INIT_CTRL, START);
    started   = cycle;
    events_on = 1'b1;
    csr_read(INIT_CTRL, value);
    if (value != BUSY) fail($sformatf("INIT_CTRL reads %h while the walk runs", value));
    rb_access(1'b0, window_addr(WORDS - 1, 1'b0), 32'd0, rdata, err);
    if (!err) fail("window read answered without an error while the walk runs");
    rb_access(1'b1, window_addr(5, 1'b1), 32'h1234_5678, rdata, err);
    if (!err) fail("window write answered without an error while the walk runs");
    csr_write(INIT_CTRL, START);
    wait_done(started, cycles);
    $display("tb_dmem_init: idle walk done, BUSY set for %0d cycles", busy_cycles);
    if (busy_cycles != IDLE_INIT_CYCLES) fail($sformatf("idle walk took %0d cycles", busy_cycles));
    scan_all("after the idle walk");
  endtask

  // 32-bit writes of the DMA and the window find no error after the walk.
  task automatic half_word_writes();
    logic [31:0] value;
    bit err;
    int word;
    for (int i = 0; i < 256; i++) begin
      word = rand32() % WORDS;
      dma_access(1'b1, word, {rand32(), rand32()}, chance(50) ? 8'h0F : 8'hF0);
      load(i % 2, word);
    end
    for (int i = 0; i < 64; i++) begin
      word = rand32() % WORDS;
      rb_access(1'b1, window_addr(word, i % 2), rand32(), value, err);
      if (err) fail($sformatf("window write to word %0d answered with an error", word));
      rb_access(1'b0, window_addr(word, i % 2), 32'd0, value, err);
      if (err) fail($sformatf("window read of word %0d answered with an error", word));
      rb_access(1'b0, window_addr(word, !(i % 2)), 32'd0, value, err);
      if (err) fail($sformatf("window read of word %0d answered with an error", word));
      dma_access(1'b0, word, 64'd0, 8'h00);
    end
    idle(4);
    csr_read(`RDN_DMEM_REG_ECC_STATUS, value);
    if (value != 32'd0) fail($sformatf("ECC_STATUS %h after 32-bit writes", value));
  endtask

  // Requests on rows ahead of the walk wait for it; those behind it are served
  // and kept.
  task automatic races();
    longint started;
    longint cycles;
    int load_word = 3000 * BANKS + 2;
    int read_word = 3900 * BANKS + 5;
    int partial_word = 3500 * BANKS + 3;
    int dma_half_word = 2500 * BANKS + 6;
    int sb_full_word = WORDS - 1;
    int dma_full_word = 1000 * BANKS;
    int behind_full_word = 10 * BANKS + 1;
    int behind_half_word = 20 * BANKS + 4;
    int behind_load_word = 10 * BANKS + 7;
    sb_write(load_word, 64'hDEAD_BEEF_0000_0001, 8'hFF);
    sb_write(read_word, 64'hDEAD_BEEF_0000_0002, 8'hFF);
    sb_write(partial_word, 64'hDEAD_BEEF_0000_0003, 8'hFF);
    sb_write(dma_half_word, 64'hDEAD_BEEF_0000_0004, 8'hFF);
    sb_write(dma_full_word, 64'hDEAD_BEEF_0000_0005, 8'hFF);
    sb_write(behind_load_word, 64'hDEAD_BEEF_0000_0006, 8'hFF);
    csr_write(INIT_CTRL, START);
    started = cycle;
    fork
      load(0, load_word);
      begin
        idle(50);
        load(1, behind_load_word);
      end
      begin
        dma_access(1'b1, dma_full_word, 64'h0102_0304_0506_0708, 8'hFF);
        dma_access(1'b1, dma_half_word, 64'h5555_6666_7777_8888, 8'hF0);
        dma_access(1'b0, read_word, 64'd0, 8'h00);
      end
      begin
        idle(400);
        sb_write(behind_full_word, 64'hAAAA_BBBB_CCCC_DDDD, 8'hFF);
        sb_write(behind_half_word, 64'h9999_0000_9999_0000, 8'h3C);
        sb_write(partial_word, 64'h1111_2222_3333_4444, 8'h0F);
        sb_write(sb_full_word, 64'hFEED_FACE_CAFE_F00D, 8'hFF);
      end
    join
    idle(2);
    if (ref_data[partial_word] != 64'h0000_0000_3333_4444 ||
        ref_data[dma_half_word] != 64'h5555_6666_0000_0000 ||
        ref_data[behind_half_word] != 64'h0000_0000_9999_0000)
      fail("reference does not show the partial writes merged into zero");
    wait_done(started, cycles);
    load(0, sb_full_word);
    load(1, dma_full_word);
    load(0, behind_full_word);
    load(1, behind_half_word);
    load(0, partial_word);
    load(1, dma_half_word);
    load(0, read_word);
    load(1, load_word);
    idle(2);
  endtask

  // Every requester runs while the walk zeroes the memory under it.
  task automatic walk_under_traffic();
    longint started;
    longint cycles;
    csr_write(`RDN_DMEM_REG_SCRUB_INTERVAL, 32'd0);
    csr_write(`RDN_DMEM_REG_SCRUB_CTRL, 32'd1);
    @(negedge clk);
    directed   = 1'b0;
    traffic_on = 1'b1;
    idle(200);
    csr_write(INIT_CTRL, START);
    started = cycle;
    wait_done(started, cycles);
    $display("tb_dmem_init: walk under traffic done, BUSY set for %0d cycles", busy_cycles);
    if (busy_cycles > ROWS * INIT_ROW_BOUND)
      fail($sformatf("walk under traffic took %0d cycles", busy_cycles));
    idle(500);
    @(negedge clk);
    traffic_on = 1'b0;
    do @(posedge clk); while (rnd_sb_valid || rnd_dma_valid || rnd_ld_valid != 2'b00);
    idle(4);
    @(negedge clk);
    directed = 1'b1;
    @(posedge clk);
    csr_write(`RDN_DMEM_REG_SCRUB_CTRL, 32'd0);
    idle(4);
  endtask

  // Slot 0 loads one bank in every cycle, so that bank is never idle and the
  // walk must be raised on it for every row after the first.
  task automatic walk_beside_busy_bank();
    longint started;
    longint cycles;
    int word = 3;
    csr_write(INIT_CTRL, START);
    started = cycle;
    dir_ld_valid[0] <= 1'b1;
    dir_ld_addr[WORD_W-1:0] <= word[WORD_W-1:0];
    wait_done(started, cycles);
    dir_ld_valid[0] <= 1'b0;
    idle(2);
    $display("tb_dmem_init: walk beside a busy bank done, BUSY set for %0d cycles", busy_cycles);
    if (busy_cycles != 1 + (ROWS - 1) * RAISED_ROW_CYCLES)
      fail($sformatf("walk beside a busy bank took %0d cycles", busy_cycles));
  endtask

  // Reset in a walk starts it again from row 0, and every requester waits
  // for the new walk. The walk then runs again over new random contents with
  // the scrubber enabled.
  task automatic reset_in_walk();
    logic [31:0] value;
    longint started;
    longint cycles;
    csr_write(INIT_CTRL, START);
    idle(1000 + rand32() % 500);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    present_all();
    dir_rb_req <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    @(negedge clk);
    if (!dut.u_init.busy || dut.u_init.row > 1) fail("reset did not restart the walk");
    while (dut.u_init.busy) begin
      check_refused("reset in a walk");
      @(negedge clk);
    end
    check_granted("reset in a walk");
    if (busy_cycles != IDLE_INIT_CYCLES)
      fail($sformatf("walk after reset in a walk took %0d cycles", busy_cycles));
    idle(4);
    if (stop_row < 100) fail($sformatf("reset stopped the walk at row %0d", stop_row));
    csr_read(INIT_CTRL, value);
    if (value != DONE) fail($sformatf("INIT_CTRL reads %h after reset in the walk", value));

    // the scrubber waits for the walk too, so it finds no error in the new
    // random contents
    fill_random();
    for (int word = 0; word < WORDS; word++) ref_known[word] = 1'b0;
    csr_write(`RDN_DMEM_REG_SCRUB_INTERVAL, 32'd0);
    csr_write(`RDN_DMEM_REG_SCRUB_POS, 32'd100);
    csr_write(INIT_CTRL, START);
    started = cycle;
    csr_write(`RDN_DMEM_REG_SCRUB_CTRL, 32'd1);
    wait_done(started, cycles);
    csr_write(`RDN_DMEM_REG_SCRUB_CTRL, 32'd0);
    csr_read(`RDN_DMEM_REG_SCRUB_POS, value);
    if (value < 32'd200) fail($sformatf("scrubber stopped at word %0d", value));
    scan_all("after the walk that followed the reset");
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    for (int word = 0; word < WORDS; word++) begin
      ref_data[word]  = 64'd0;
      ref_known[word] = 1'b0;
    end

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    fill_random();
    present_all();
    rst_n <= 1'b1;
    @(posedge clk);

    reset_walk();
    random_state();
    idle_walk();
    half_word_writes();
    races();
    walk_under_traffic();
    walk_beside_busy_bank();
    reset_in_walk();

    idle(10);
    $display("tb_dmem_init: %0d loads (%0d during a walk), %0d DMA reads, %0d writes", load_count,
             waited_count, dma_read_count, write_count);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
