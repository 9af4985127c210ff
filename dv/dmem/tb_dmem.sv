// =============================================================================
// tb_dmem.sv : random and directed test of the data memory
// =============================================================================

`include "rdn_defs.vh"
`include "rdn_dmem_regs.vh"

module tb_dmem;

  localparam int WORDS = 32768;
  localparam int WORD_W = 15;
  localparam int BANKS = 8;
  localparam int HOT_WORDS = 64;
  localparam int APB_BASE_WORD = 32000;
  localparam int APB_WORDS = 64;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RANDOM_CYCLES = 30000;
  localparam logic [7:0] POISON = `RDN_POISON_MASK;
  localparam logic [19:0] CSR_BASE = {4'h0, `RDN_WIN_DMEM_CSR, 12'h000};

  // word states of the reference model
  localparam logic [1:0] ST_CLEAN = 2'd0;
  localparam logic [1:0] ST_SINGLE = 2'd1;
  localparam logic [1:0] ST_DOUBLE = 2'd2;
  localparam logic [1:0] ST_POISON = 2'd3;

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

  // xorshift generator, one stream for the whole bench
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
  logic                sb_req_urgent;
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
      .sb_req_urgent(sb_req_urgent),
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
  // Reference memory
  // ===========================================================================
  // Writes take effect when accepted. A word with one flipped bit may be
  // repaired by the scrubber at any time, so it reads back with or without
  // a correctable error.
  logic [63:0] ref_data   [WORDS];
  logic [ 1:0] ref_state  [WORDS];
  bit          ever_flip  [WORDS];
  bit          ever_bad   [WORDS];
  bit          ever_poison[WORDS];

  function automatic logic [63:0] merge(logic [63:0] old, logic [63:0] value, logic [7:0] mask);
    logic [63:0] result = old;
    for (int b = 0; b < 8; b++) if (mask[b]) result[b*8+:8] = value[b*8+:8];
    return result;
  endfunction

  function automatic void ref_write(int word, logic [63:0] value, logic [7:0] mask);
    ref_data[word] = merge(ref_data[word], value, mask);
    if (mask == 8'hFF) ref_state[word] = ST_CLEAN;
    else if (ref_state[word] == ST_SINGLE) ref_state[word] = ST_CLEAN;
    else if (ref_state[word] == ST_DOUBLE || ref_state[word] == ST_POISON) begin
      ref_state[word]   = ST_POISON;
      ever_poison[word] = 1'b1;
    end
  endfunction

  function automatic void check_read(string who, int word, logic [1:0] state, logic [63:0] expected,
                                     logic [63:0] data, logic [1:0] code);
    if (state == ST_DOUBLE || state == ST_POISON) begin
      if (code != `RDN_DMEM_ERR_UNCORR)
        fail($sformatf("%s word %0d: uncorrectable word returned code %0d", who, word, code));
    end else begin
      if (code == `RDN_DMEM_ERR_UNCORR)
        fail($sformatf("%s word %0d: good word reported uncorrectable", who, word));
      else if (state == ST_CLEAN && code != `RDN_DMEM_ERR_NONE)
        fail($sformatf("%s word %0d: clean word reported code %0d", who, word, code));
      else if (data !== expected)
        fail($sformatf("%s word %0d: read %h, expected %h", who, word, data, expected));
    end
  endfunction

  // ===========================================================================
  // Stimulus sources
  // ===========================================================================
  // Each DUT input is driven by the random generators or, in directed phases,
  // by the tasks of the main sequence.
  bit                  directed = 1'b1;
  bit                  traffic_on = 1'b0;
  bit                  flips_on = 1'b0;
  int                  hot_words = HOT_WORDS;
  int                  load_pct = 60;
  int                  sb_pct = 40;
  int                  dma_pct = 40;
  int                  apb_pct = 2;
  int                  pressure_bank = -1;

  logic [         1:0] rnd_ld_valid;
  logic [2*WORD_W-1:0] rnd_ld_addr;
  logic                rnd_sb_valid;
  logic [  WORD_W-1:0] rnd_sb_addr;
  logic [        63:0] rnd_sb_data;
  logic [         7:0] rnd_sb_mask;
  logic                rnd_sb_urgent;
  logic                rnd_dma_valid;
  logic                rnd_dma_write;
  logic [  WORD_W-1:0] rnd_dma_addr;
  logic [        63:0] rnd_dma_wdata;
  logic [         7:0] rnd_dma_mask;
  logic                rnd_rb_req;
  logic                rnd_rb_write;
  logic [        19:0] rnd_rb_addr;
  logic [        31:0] rnd_rb_wdata;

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
  logic [         3:0] dir_rb_wstrb = '0;

  assign ld_req_valid  = directed ? dir_ld_valid : rnd_ld_valid;
  assign ld_req_addr   = directed ? dir_ld_addr : rnd_ld_addr;
  assign sb_req_valid  = directed ? dir_sb_valid : rnd_sb_valid;
  assign sb_req_addr   = directed ? dir_sb_addr : rnd_sb_addr;
  assign sb_req_data   = directed ? dir_sb_data : rnd_sb_data;
  assign sb_req_mask   = directed ? dir_sb_mask : rnd_sb_mask;
  assign sb_req_urgent = directed ? 1'b0 : rnd_sb_urgent;
  assign dma_req_valid = directed ? dir_dma_valid : rnd_dma_valid;
  assign dma_req_write = directed ? dir_dma_write : rnd_dma_write;
  assign dma_req_addr  = directed ? dir_dma_addr : rnd_dma_addr;
  assign dma_req_wdata = directed ? dir_dma_wdata : rnd_dma_wdata;
  assign dma_req_mask  = directed ? dir_dma_mask : rnd_dma_mask;
  assign rb_req        = directed ? dir_rb_req : rnd_rb_req;
  assign rb_write      = directed ? dir_rb_write : rnd_rb_write;
  assign rb_addr       = directed ? dir_rb_addr : rnd_rb_addr;
  assign rb_wdata      = directed ? dir_rb_wdata : rnd_rb_wdata;
  assign rb_wstrb      = directed ? dir_rb_wstrb : 4'hF;

  function automatic logic [WORD_W-1:0] pick_word();
    int word;
    if (pressure_bank >= 0) word = ((rand32() % 16) << 3) | pressure_bank;
    else if (chance(85)) word = rand32() % hot_words;
    else word = rand32() % APB_BASE_WORD;
    return word[WORD_W-1:0];
  endfunction

  function automatic logic [7:0] pick_mask();
    logic [7:0] mask;
    if (chance(40)) return 8'hFF;
    mask = rand32();
    return mask;
  endfunction

  // ===========================================================================
  // Random requesters
  // ===========================================================================
  // Loads come a bundle at a time and may be withdrawn, as on a flush.
  always @(posedge clk) begin
    logic [1:0] pending;
    if (!rst_n || !traffic_on) begin
      rnd_ld_valid <= 2'b00;
      rnd_ld_addr  <= '0;
    end else begin
      pending = rnd_ld_valid & ~ld_gnt;
      if (pending != 2'b00 && chance(2)) pending = 2'b00;
      if (pending == 2'b00) begin
        if (chance(load_pct)) begin
          pending = chance(50) ? 2'b11 : (chance(50) ? 2'b01 : 2'b10);
          rnd_ld_addr <= {pick_word(), pick_word()};
        end
      end
      rnd_ld_valid <= pending;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rnd_sb_valid  <= 1'b0;
      rnd_sb_urgent <= 1'b0;
      rnd_sb_addr   <= '0;
      rnd_sb_data   <= '0;
      rnd_sb_mask   <= '0;
    end else if (!rnd_sb_valid || sb_req_ready) begin
      rnd_sb_valid  <= traffic_on && chance(sb_pct);
      rnd_sb_addr   <= pick_word();
      rnd_sb_data   <= {rand32(), rand32()};
      rnd_sb_mask   <= pick_mask();
      // a waiting load stalls the pipeline, so the buffer does not fill then
      rnd_sb_urgent <= chance(20) && (rnd_ld_valid == 2'b00);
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
      rnd_dma_valid <= traffic_on && chance(dma_pct);
      rnd_dma_write <= chance(50);
      rnd_dma_addr  <= pick_word();
      rnd_dma_wdata <= {rand32(), rand32()};
      rnd_dma_mask  <= pick_mask();
    end
  end

  // The data window uses its own words, so its results never race.
  always @(posedge clk) begin
    int word;
    if (!rst_n) begin
      rnd_rb_req   <= 1'b0;
      rnd_rb_write <= 1'b0;
      rnd_rb_addr  <= '0;
      rnd_rb_wdata <= '0;
    end else if (!rnd_rb_req || rb_ack) begin
      word = APB_BASE_WORD + (rand32() % APB_WORDS);
      rnd_rb_req   <= traffic_on && !rnd_rb_req && chance(apb_pct);
      rnd_rb_wdata <= rand32();
      // registers are only read here, so the directed checks keep their counts
      if (chance(20)) begin
        rnd_rb_write <= 1'b0;
        rnd_rb_addr  <= CSR_BASE | `RDN_DMEM_REG_CORR_COUNT;
      end else begin
        rnd_rb_write <= chance(50);
        rnd_rb_addr  <= `RDN_APB_DMEM_BASE + {word[14:0], chance(50) ? 3'b100 : 3'b000};
      end
    end
  end

  // ===========================================================================
  // Bit flips
  // ===========================================================================
  // Flips land between clock edges on words whose state is known: a clean
  // word not under a read-modify-write that started at the last edge.
  int          flip_singles = 0;
  int          flip_doubles = 0;
  logic [31:0] last_rmw_word    [2];

  task automatic flip_word(int word, int bits);
    int first;
    int second;
    first  = rand32() % 72;
    second = (first + 1 + (rand32() % 71)) % 72;
    flip_cell(word, first);
    if (bits == 2) flip_cell(word, second);
    ever_flip[word] = 1'b1;
    if (bits == 2) begin
      ref_state[word] = ST_DOUBLE;
      ever_bad[word]  = 1'b1;
      flip_doubles++;
    end else begin
      ref_state[word] = ST_SINGLE;
      flip_singles++;
    end
  endtask

  task automatic flip_cell(int word, int bit_index);
    int row;
    row = word >> 3;
    case (word & 7)
      0: dut.g_bank[0].u_bank.u_ram.flip_bit(row, bit_index);
      1: dut.g_bank[1].u_bank.u_ram.flip_bit(row, bit_index);
      2: dut.g_bank[2].u_bank.u_ram.flip_bit(row, bit_index);
      3: dut.g_bank[3].u_bank.u_ram.flip_bit(row, bit_index);
      4: dut.g_bank[4].u_bank.u_ram.flip_bit(row, bit_index);
      5: dut.g_bank[5].u_bank.u_ram.flip_bit(row, bit_index);
      6: dut.g_bank[6].u_bank.u_ram.flip_bit(row, bit_index);
      default: dut.g_bank[7].u_bank.u_ram.flip_bit(row, bit_index);
    endcase
  endtask

  always @(negedge clk) begin
    int word;
    if (rst_n && flips_on && chance(3)) begin
      word = pick_word();
      if (ref_state[word] == ST_CLEAN && word != last_rmw_word[0] && word != last_rmw_word[1] &&
          word < APB_BASE_WORD)
        flip_word(word, chance(25) ? 2 : 1);
    end
  end

  // ===========================================================================
  // Expected error events
  // ===========================================================================
  // While events_exact is set, every read of a bad word must be reported once
  // on its source. Events of reads granted in one cycle may leave in any
  // order, but never ahead of those of an earlier cycle.
  typedef struct {
    longint at;
    int     word;
    bit     uncorr;
    bit     poison;
  } due_event_t;

  bit         events_exact = 1'b0;
  due_event_t events_due        [3] [$];
  int         events_matched = 0;
  int         same_cycle_events = 0;

  function automatic void expect_report(int source, int word);
    due_event_t due;
    if (!events_exact || ref_state[word] == ST_CLEAN) return;
    if (events_due[source].size() != 0 && events_due[source][$].at == cycle) same_cycle_events++;
    due.at     = cycle;
    due.word   = word;
    due.uncorr = (ref_state[word] != ST_SINGLE);
    due.poison = (ref_state[word] == ST_POISON);
    events_due[source].push_back(due);
  endfunction

  function automatic void match_report(int source, int word, bit uncorr, logic [7:0] syndrome);
    int found = -1;
    due_event_t due;
    if (events_due[source].size() == 0) begin
      fail($sformatf("source %0d reported word %0d with no bad read due", source, word));
      return;
    end
    for (int i = 0; i < events_due[source].size(); i++)
      if (found < 0 && events_due[source][i].at == events_due[source][0].at &&
          events_due[source][i].word == word)
        found = i;
    if (found < 0) begin
      fail($sformatf("source %0d reported word %0d, but word %0d is due first", source, word,
                     events_due[source][0].word));
      return;
    end
    due = events_due[source][found];
    events_due[source].delete(found);
    events_matched++;
    if (due.uncorr != uncorr)
      fail($sformatf("source %0d word %0d: uncorrectable flag %b, expected %b", source, word,
                     uncorr, due.uncorr));
    else if (due.poison && syndrome != POISON)
      fail($sformatf("source %0d word %0d: syndrome %h is not the poison mask", source, word,
                     syndrome));
    else if (syndrome == 8'h00)
      fail($sformatf("source %0d word %0d: zero syndrome", source, word));
  endfunction

  // ===========================================================================
  // Monitor: writes, reads and responses
  // ===========================================================================
  logic [ 1:0] ld_expect_valid;
  int          ld_expect_word     [2];
  logic [63:0] ld_expect_data     [2];
  logic [ 1:0] ld_expect_state    [2];
  int          dma_rsp_queue      [$];
  logic [63:0] dma_data_queue     [$];
  logic [ 1:0] dma_state_queue    [$];
  int          load_count = 0;
  int          dma_read_count = 0;
  int          write_count = 0;
  int          race_count = 0;
  int          dma_wait = 0;
  int          dma_wait_max = 0;
  int          ld_err_count       [3] = '{0, 0, 0};

  always @(posedge clk) begin
    int word;
    int sb_word;
    if (!rst_n) begin
      ld_expect_valid <= 2'b00;
      last_rmw_word[0] = 32'hFFFFFFFF;
      last_rmw_word[1] = 32'hFFFFFFFF;
      dma_rsp_queue.delete();
      dma_data_queue.delete();
      dma_state_queue.delete();
      dma_wait = 0;
    end else begin
      // responses to last cycle's grants
      for (int k = 0; k < 2; k++) begin
        if (ld_rsp_valid[k] !== ld_expect_valid[k])
          fail($sformatf(
               "load slot %0d: response valid %b, expected %b",
               k,
               ld_rsp_valid[k],
               ld_expect_valid[k]
               ));
        else if (ld_rsp_valid[k]) begin
          load_count++;
          if (ld_rsp_err[k*2+:2] != 2'd3) ld_err_count[ld_rsp_err[k*2+:2]]++;
          check_read($sformatf("load %0d", k), ld_expect_word[k], ld_expect_state[k],
                     ld_expect_data[k], ld_rsp_data[k*64+:64], ld_rsp_err[k*2+:2]);
        end
      end

      if (dma_rsp_valid) begin
        if (dma_rsp_queue.size() == 0) fail("DMA response without a read");
        else begin
          dma_read_count++;
          check_read("DMA read", dma_rsp_queue.pop_front(), dma_state_queue.pop_front(),
                     dma_data_queue.pop_front(), dma_rsp_data, dma_rsp_err);
        end
      end
      if (dma_rsp_queue.size() != 0 && !dma_rsp_valid) fail("DMA read response missing");

      // grants of this edge, loads first because they see memory count_before writes
      for (int k = 0; k < 2; k++) begin
        if (ld_gnt[k] && !ld_req_valid[k])
          fail($sformatf("load slot %0d granted without request", k));
        word = ld_req_addr[k*WORD_W+:WORD_W];
        if (ld_gnt[k]) expect_report(0, word);
        ld_expect_valid[k] <= ld_gnt[k];
        ld_expect_word[k]  = word;
        ld_expect_data[k]  = ref_data[word];
        ld_expect_state[k] = ref_state[word];
      end

      if (dma_req_valid && dma_req_ready && !dma_req_write) begin
        expect_report(1, dma_req_addr);
        dma_rsp_queue.push_back(dma_req_addr);
        dma_data_queue.push_back(ref_data[dma_req_addr]);
        dma_state_queue.push_back(ref_state[dma_req_addr]);
      end

      last_rmw_word[0] = 32'hFFFFFFFF;
      last_rmw_word[1] = 32'hFFFFFFFF;
      sb_word = -1;
      if (sb_req_valid && sb_req_ready) begin
        sb_word = sb_req_addr;
        if (sb_req_mask != 8'hFF) expect_report(0, sb_req_addr);
        ref_write(sb_req_addr, sb_req_data, sb_req_mask);
        if (sb_req_mask != 8'hFF) last_rmw_word[0] = sb_req_addr;
        write_count++;
      end
      if (dma_req_valid && dma_req_ready && dma_req_write) begin
        if (dma_req_addr == sb_word) fail("store and DMA write granted together on one word");
        if (dma_req_mask != 8'hFF) expect_report(1, dma_req_addr);
        ref_write(dma_req_addr, dma_req_wdata, dma_req_mask);
        if (dma_req_mask != 8'hFF) last_rmw_word[1] = dma_req_addr;
        write_count++;
      end
      if (dma_req_valid && sb_req_valid && dma_req_write && dma_req_addr == sb_req_addr &&
          (dma_req_mask & sb_req_mask) == 8'h00)
        race_count++;

      // DMA service bound, while the data window leaves the port alone
      if (dma_req_valid && !dma_req_ready && !rb_req && !dut.u_init.busy) begin
        dma_wait++;
        if (dma_wait > dma_wait_max) dma_wait_max = dma_wait;
        if (dma_wait >= 8)
          fail($sformatf("DMA request on word %0d waited %0d cycles", dma_req_addr, dma_wait));
      end else dma_wait = 0;
    end
  end

  // random data-window accesses complete at the acknowledge
  always @(posedge clk) begin
    int word;
    if (rst_n && !directed && rb_ack && rb_addr[19:18] == 2'b01) begin
      word = rb_addr[17:3];
      if (rb_err) fail($sformatf("window access to word %0d answered with an error", word));
      else if (rb_write)
        ref_write(word, {rb_wdata, rb_wdata}, rb_addr[2] ? {rb_wstrb, 4'h0} : {4'h0, rb_wstrb});
      else if (rb_rdata !== (rb_addr[2] ? ref_data[word][63:32] : ref_data[word][31:0]))
        fail($sformatf("window read of word %0d returned %h, error %b", word, rb_rdata, rb_err));
    end
  end

  // ===========================================================================
  // Monitor: error events
  // ===========================================================================
  int         event_count       [3];
  int         poison_event_count[3];
  int         event_word_log    [3] [$];
  logic [7:0] event_synd_log    [3] [$];
  bit         event_uncorr_log  [3] [$];

  always @(posedge clk) begin
    int word;
    if (rst_n) begin
      for (int s = 0; s < 3; s++) begin
        if (err_valid[s]) begin
          word = err_addr[s*32+3+:WORD_W];
          if (err_addr[s*32+:32] >= `RDN_DMEM_BYTES || err_addr[s*32+:3] != 3'b000)
            fail($sformatf("event source %0d: bad address %h", s, err_addr[s*32+:32]));
          else if (!ever_flip[word])
            fail($sformatf("event source %0d on word %0d that was never flipped", s, word));
          else if (err_uncorr[s] && !ever_bad[word])
            fail($sformatf("uncorrectable event source %0d on word %0d with one flip", s, word));
          else if (err_synd[s*8+:8] == POISON && err_uncorr[s] && !ever_poison[word] &&
                   !ever_bad[word])
            fail($sformatf("poison syndrome on word %0d that was never merged", word));
          event_count[s]++;
          if (err_uncorr[s] && err_synd[s*8+:8] == POISON) poison_event_count[s]++;
          event_word_log[s].push_back(word);
          event_synd_log[s].push_back(err_synd[s*8+:8]);
          event_uncorr_log[s].push_back(err_uncorr[s]);
          if (events_exact) match_report(s, word, err_uncorr[s], err_synd[s*8+:8]);
        end
      end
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

  // the handshake is sampled between edges, where the inputs are settled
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
    dir_rb_wstrb <= 4'hF;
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

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic int event_mark(int source);
    return event_word_log[source].size();
  endfunction

  // looks for the word among the events logged since the mark
  task automatic expect_event(int source, int mark, int word, bit uncorr, bit poison, string what);
    int found = -1;
    for (int i = mark; i < event_word_log[source].size(); i++)
      if (event_word_log[source][i] == word && found < 0) found = i;
    if (found < 0) fail($sformatf("%s: no event from source %0d for word %0d", what, source, word));
    else if (event_uncorr_log[source][found] != uncorr)
      fail($sformatf("%s: event uncorrectable flag %b", what, event_uncorr_log[source][found]));
    else if (poison && event_synd_log[source][found] != POISON)
      fail($sformatf("%s: syndrome %h is not the poison mask", what, event_synd_log[source][found]
           ));
  endtask

  // ===========================================================================
  // Directed phases
  // ===========================================================================
  task automatic init_memory();
    for (int word = 0; word < WORDS; word++) begin
      dir_dma_valid <= 1'b1;
      dir_dma_write <= 1'b1;
      dir_dma_addr  <= word[WORD_W-1:0];
      dir_dma_wdata <= 64'd0;
      dir_dma_mask  <= 8'hFF;
      wait_fire(FIRE_DMA);
    end
    dir_dma_valid <= 1'b0;
  endtask

  // Byte-disjoint store and DMA writes to one word, presented together.
  task automatic disjoint_races();
    logic [7:0] mask;
    for (int trial = 0; trial < 32; trial++) begin
      mask = rand32();
      if (trial == 0) mask = 8'h0F;
      dir_sb_valid  <= 1'b1;
      dir_sb_addr   <= 15'd3;
      dir_sb_data   <= {rand32(), rand32()};
      dir_sb_mask   <= mask;
      dir_dma_valid <= 1'b1;
      dir_dma_write <= 1'b1;
      dir_dma_addr  <= 15'd3;
      dir_dma_wdata <= {rand32(), rand32()};
      dir_dma_mask  <= ~mask;
      fork
        begin
          wait_fire(FIRE_SB);
          dir_sb_valid <= 1'b0;
        end
        begin
          wait_fire(FIRE_DMA);
          dir_dma_valid <= 1'b0;
        end
      join
      load(0, 3);
      idle(2);
    end
  endtask

  // A load queues a correction, and a DMA write reaches the word count_before or
  // count_after the scrubber's read-correct-write.
  task automatic correction_races();
    for (int trial = 0; trial < 24; trial++) begin
      flip_word(5, 1);
      dir_ld_valid[0] <= 1'b1;
      dir_ld_addr[WORD_W-1:0] <= 15'd5;
      wait_fire(FIRE_LD0);
      dir_ld_valid[0] <= 1'b0;
      idle(trial % 4);
      dma_access(1'b1, 5, {rand32(), rand32()}, (trial % 2) ? 8'hFF : 8'h3C);
      idle(4);
      load(1, 5);
      idle(2);
      if (ref_state[5] != ST_CLEAN) fail("correction race left the word marked");
    end
    // a second flip lands after the fix is queued, so the re-read finds a
    // double-bit error and must leave the word alone
    flip_cell(29, 10);
    ref_state[29] = ST_SINGLE;
    ever_flip[29] = 1'b1;
    load(0, 29);
    @(posedge clk);
    @(negedge clk);
    flip_cell(29, 20);
    ref_state[29] = ST_DOUBLE;
    ever_bad[29]  = 1'b1;
    idle(6);
    load(1, 29);
    idle(2);
    dma_access(1'b1, 29, 64'd0, 8'hFF);
    idle(2);

    // the same with a write to another word of the bank under the queued fix
    flip_word(13, 1);
    load(0, 13);
    dma_access(1'b1, 21, 64'h1122_3344_5566_7788, 8'hFF);
    idle(6);
    load(0, 13);
    load(1, 21);
    idle(2);
  endtask

  // Double-bit error under a partial store: the merge writes it back poisoned.
  task automatic poison_sequence();
    logic [31:0] value;
    int word = 9;
    int mark;
    flip_word(word, 2);
    mark = event_mark(0);
    sb_write(word, 64'hAAAA_BBBB_CCCC_DDDD, 8'h0F);
    idle(6);
    expect_event(0, mark, word, 1'b1, 1'b0, "merge into a double-bit error");
    if (ref_state[word] != ST_POISON) fail("reference did not mark the merged word poisoned");

    mark = event_mark(0);
    load(0, word);
    idle(6);
    expect_event(0, mark, word, 1'b1, 1'b1, "load of a poisoned word");

    mark = event_mark(1);
    dma_access(1'b0, word, 64'd0, 8'h00);
    idle(6);
    expect_event(1, mark, word, 1'b1, 1'b1, "DMA read of a poisoned word");

    mark = event_mark(1);
    dma_access(1'b1, word, 64'h0102_0304_0506_0708, 8'hF0);
    idle(4);
    expect_event(1, mark, word, 1'b1, 1'b1, "DMA merge into a poisoned word");

    for (int pass = 0; pass < 2; pass++) begin
      mark = event_mark(2);
      csr_write(`RDN_DMEM_REG_SCRUB_INTERVAL, 32'd0);
      csr_write(`RDN_DMEM_REG_SCRUB_POS, word - 2);
      csr_write(`RDN_DMEM_REG_SCRUB_CTRL, 32'd1);
      idle(20);
      csr_write(`RDN_DMEM_REG_SCRUB_CTRL, 32'd0);
      idle(4);
      expect_event(2, mark, word, 1'b1, 1'b1, "scrubber pass over a poisoned word");
    end

    mark = event_mark(0);
    load(1, word);
    idle(6);
    expect_event(0, mark, word, 1'b1, 1'b1, "load count_after scrubber passes");

    csr_read(`RDN_DMEM_REG_ECC_STATUS, value);
    if (!value[`RDN_DMEM_STATUS_POISON]) fail("status does not show poison");
    csr_read(`RDN_DMEM_REG_LAST_INFO, value);
    if (!value[`RDN_DMEM_INFO_POISON] || !value[`RDN_DMEM_INFO_UNCORR])
      fail($sformatf("last error information %h does not show poison", value));

    sb_write(word, 64'h5555_6666_7777_8888, 8'hFF);
    load(0, word);
    idle(2);
  endtask

  // A word with a single flip is found by the scrubber and written back.
  task automatic scrub_repair();
    logic [31:0] count_before;
    logic [31:0] count_after;
    int word = 42;
    int mark;
    csr_read(`RDN_DMEM_REG_FIXED_COUNT, count_before);
    flip_word(word, 1);
    mark = event_mark(2);
    csr_write(`RDN_DMEM_REG_SCRUB_INTERVAL, 32'd0);
    csr_write(`RDN_DMEM_REG_SCRUB_POS, word - 1);
    csr_write(`RDN_DMEM_REG_SCRUB_CTRL, 32'd1);
    idle(12);
    csr_write(`RDN_DMEM_REG_SCRUB_CTRL, 32'd0);
    idle(12);
    expect_event(2, mark, word, 1'b0, 1'b0, "scrubber finding a single flip");
    csr_read(`RDN_DMEM_REG_FIXED_COUNT, count_after);
    if (count_after != count_before + 1)
      fail($sformatf("fixed count went from %0d to %0d", count_before, count_after));
    ref_state[word] = ST_CLEAN;
    load(0, word);
    idle(2);
  endtask

  // Loads on one bank in back-to-back cycles hold off the corrections, so the
  // bank's queue overflows; load pairs on many banks overflow the event queue.
  task automatic queue_overflows();
    logic [31:0] value;
    int word;
    csr_write(`RDN_DMEM_REG_ECC_STATUS, 32'h1F);
    for (int i = 0; i < 6; i++) flip_word(200 + 8 * i, 1);
    for (int i = 0; i < 6; i++) begin
      dir_ld_valid[0] <= 1'b1;
      dir_ld_addr[WORD_W-1:0] <= 15'(200 + 8 * i);
      wait_fire(FIRE_LD0);
    end
    dir_ld_valid[0] <= 1'b0;
    idle(20);
    csr_read(`RDN_DMEM_REG_ECC_STATUS, value);
    if (!value[`RDN_DMEM_STATUS_FIX_DROP]) fail("full correction queue did not set FIX_DROP");

    for (int i = 0; i < 32; i++) flip_word(400 + i, 1);
    for (int i = 0; i < 16; i++) begin
      dir_ld_valid <= 2'b11;
      dir_ld_addr  <= {15'(400 + 2 * i + 1), 15'(400 + 2 * i)};
      @(negedge clk);
      if (ld_gnt != 2'b11) fail("load pair on two idle banks not granted together");
      @(posedge clk);
    end
    dir_ld_valid <= 2'b00;
    idle(20);
    csr_read(`RDN_DMEM_REG_ECC_STATUS, value);
    if (!value[`RDN_DMEM_STATUS_EVENT_LOST]) fail("event queue overflow did not set EVENT_LOST");
    csr_write(`RDN_DMEM_REG_ECC_STATUS, 32'h1F);
  endtask

  // Both load slots, a partial store and the DMA port read bad words, often
  // in one cycle. A round starts only when the queues have room for all of
  // its events, because a dropped event is allowed when a queue is full.
  task automatic event_order();
    logic [31:0] value;
    int          word        [4];
    bit          used        [4];
    int          load_events;
    int          port_events;
    int          poisoned    [$];
    csr_write(`RDN_DMEM_REG_ECC_STATUS, 32'h1F);
    idle(8);
    events_exact = 1'b1;
    for (int round = 0; round < 64; round++) begin
      // requester r reads bank (round + 2r) of a fresh row
      @(negedge clk);
      load_events = 0;
      port_events = 0;
      for (int r = 0; r < 4; r++) begin
        word[r] = 1024 + 8 * round + ((round + 2 * r) % BANKS);
        used[r] = chance(75);
        if (r == 1 && poisoned.size() != 0 && chance(40)) word[r] = poisoned.pop_front();
        else if (chance(80)) flip_word(word[r], chance(45) ? 2 : 1);
        if (used[r] && ref_state[word[r]] != ST_CLEAN) begin
          if (r == 3) port_events++;
          else load_events++;
        end
      end
      while (events_due[0].size() + load_events > 4 || events_due[1].size() + port_events > 2)
        @(negedge clk);

      if (used[0]) begin
        dir_ld_valid[0] <= 1'b1;
        dir_ld_addr[0+:WORD_W] <= word[0][WORD_W-1:0];
      end
      if (used[1]) begin
        dir_ld_valid[1] <= 1'b1;
        dir_ld_addr[WORD_W+:WORD_W] <= word[1][WORD_W-1:0];
      end
      if (used[2]) begin
        dir_sb_valid <= 1'b1;
        dir_sb_addr  <= word[2][WORD_W-1:0];
        dir_sb_data  <= {rand32(), rand32()};
        dir_sb_mask  <= 8'h01 << (rand32() % 8);
      end
      if (used[3]) begin
        dir_dma_valid <= 1'b1;
        dir_dma_write <= chance(50);
        dir_dma_addr  <= word[3][WORD_W-1:0];
        dir_dma_wdata <= {rand32(), rand32()};
        dir_dma_mask  <= 8'hF0;
      end
      fork
        if (used[0]) begin
          wait_fire(FIRE_LD0);
          dir_ld_valid[0] <= 1'b0;
        end
        if (used[1]) begin
          wait_fire(FIRE_LD1);
          dir_ld_valid[1] <= 1'b0;
        end
        if (used[2]) begin
          wait_fire(FIRE_SB);
          dir_sb_valid <= 1'b0;
        end
        if (used[3]) begin
          wait_fire(FIRE_DMA);
          dir_dma_valid <= 1'b0;
        end
      join
      if (used[2] && ref_state[word[2]] == ST_POISON) poisoned.push_back(word[2]);
      idle(rand32() % 3);
    end

    idle(20);
    for (int s = 0; s < 3; s++)
      if (events_due[s].size() != 0)
        fail($sformatf("source %0d: %0d bad reads never reported, first word %0d", s,
                       events_due[s].size(), events_due[s][0].word));
    events_exact = 1'b0;
    csr_read(`RDN_DMEM_REG_ECC_STATUS, value);
    if (value[`RDN_DMEM_STATUS_EVENT_LOST]) fail("event lost while the queues had room");
    if (same_cycle_events < 16)
      fail($sformatf("only %0d events shared a grant cycle", same_cycle_events));
    $display("tb_dmem: %0d events matched in order, %0d of them in a shared cycle",
             events_matched, same_cycle_events);
  endtask

  // The walk wraps after the last word and counts the pass.
  task automatic scrub_wrap();
    logic [31:0] passes;
    logic [31:0] value;
    csr_read(`RDN_DMEM_REG_SCRUB_PASSES, passes);
    csr_write(`RDN_DMEM_REG_SCRUB_INTERVAL, 32'd0);
    csr_write(`RDN_DMEM_REG_SCRUB_POS, WORDS - 3);
    csr_write(`RDN_DMEM_REG_SCRUB_CTRL, 32'd1);
    idle(12);
    csr_write(`RDN_DMEM_REG_SCRUB_CTRL, 32'd0);
    idle(4);
    csr_read(`RDN_DMEM_REG_SCRUB_PASSES, value);
    if (value != passes + 1) fail($sformatf("passes went from %0d to %0d", passes, value));
    csr_read(`RDN_DMEM_REG_SCRUB_POS, value);
    if (value >= 32'd16) fail($sformatf("walk position %0d did not wrap", value));
  endtask

  task automatic register_checks();
    logic [31:0] value;
    bit err;
    rb_access(1'b0, CSR_BASE | 12'h0FC, 32'd0, value, err);
    if (!err) fail("unmapped register offset answered without an error");
    csr_read(`RDN_DMEM_REG_ECC_STATUS, value);
    if (!value[`RDN_DMEM_STATUS_CORR] || !value[`RDN_DMEM_STATUS_UNCORR])
      fail($sformatf("status %h misses the error bits", value));
    csr_write(`RDN_DMEM_REG_ECC_STATUS, 32'h1F);
    csr_read(`RDN_DMEM_REG_ECC_STATUS, value);
    if (value[3:0] != 4'h0) fail($sformatf("status %h not cleared by writing ones", value));
    csr_read(`RDN_DMEM_REG_CORR_COUNT, value);
    if (value == 0) fail("corrected count is zero");
    csr_write(`RDN_DMEM_REG_CORR_COUNT, 32'd0);
    csr_read(`RDN_DMEM_REG_CORR_COUNT, value);
    if (value != 0) fail("corrected count not cleared");
    csr_read(`RDN_DMEM_REG_UNCORR_COUNT, value);
    if (value == 0) fail("uncorrectable count is zero");
    csr_write(`RDN_DMEM_REG_UNCORR_COUNT, 32'd0);
    csr_write(`RDN_DMEM_REG_FIXED_COUNT, 32'd0);
    csr_read(`RDN_DMEM_REG_UNCORR_COUNT, value);
    if (value != 0) fail("uncorrectable count not cleared");
    csr_read(`RDN_DMEM_REG_FIXED_COUNT, value);
    if (value != 0) fail("fixed count not cleared");
    csr_read(`RDN_DMEM_REG_LAST_ADDR, value);
    if (value[2:0] != 3'b000 || value >= `RDN_DMEM_BYTES)
      fail($sformatf("last error address %h", value));
  endtask

  // The data window reads and writes 32-bit halves of a word.
  task automatic window_checks();
    logic [31:0] value;
    bit err;
    int word = APB_BASE_WORD + 3;
    rb_access(1'b1, `RDN_APB_DMEM_BASE + (word << 3) + 4, 32'hCAFE_F00D, value, err);
    if (err) fail("window write answered with an error");
    ref_write(word, {32'hCAFE_F00D, 32'h0}, 8'hF0);
    rb_access(1'b0, `RDN_APB_DMEM_BASE + (word << 3) + 4, 32'd0, value, err);
    if (err || value != 32'hCAFE_F00D) fail($sformatf("window read %h", value));
    dma_access(1'b0, word, 64'd0, 8'h00);
    idle(2);
  endtask

  // Every bank under full load, store and scrub pressure; the monitor and the
  // bound checker hold the DMA port to eight cycles.
  task automatic pressure();
    csr_write(`RDN_DMEM_REG_SCRUB_INTERVAL, 32'd0);
    csr_write(`RDN_DMEM_REG_SCRUB_CTRL, 32'd1);
    load_pct = 100;
    sb_pct   = 100;
    dma_pct  = 100;
    apb_pct  = 0;
    for (int bank = 0; bank < BANKS; bank++) begin
      pressure_bank = bank;
      csr_write(`RDN_DMEM_REG_SCRUB_POS, bank);
      start_traffic(1'b1);
      idle(600);
      stop_traffic();
    end
    pressure_bank = -1;
    csr_write(`RDN_DMEM_REG_SCRUB_CTRL, 32'd0);
  endtask

  // Modes change between edges, so no monitor sees half of a switch.
  task automatic start_traffic(bit flips);
    @(negedge clk);
    directed   = 1'b0;
    traffic_on = 1'b1;
    flips_on   = flips;
  endtask

  // requests already presented are kept until accepted
  task automatic stop_traffic();
    @(negedge clk);
    traffic_on = 1'b0;
    flips_on   = 1'b0;
    do @(posedge clk); while (rnd_sb_valid || rnd_dma_valid || rnd_rb_req);
    idle(4);
    @(negedge clk);
    directed = 1'b1;
    @(posedge clk);
  endtask

  // waits for the walk that reset starts, which zeroes every word
  task automatic wait_init_walk();
    do @(negedge clk); while (dut.u_init.busy);
    for (int word = 0; word < WORDS; word++) begin
      ref_data[word]  = 64'd0;
      ref_state[word] = ST_CLEAN;
    end
  endtask

  // Reset lands in mid-traffic, and every requester asks in its first cycle
  // after the walk that reset starts.
  task automatic reset_under_traffic();
    start_traffic(1'b1);
    idle(300 + rand32() % 50);
    @(negedge clk);
    flips_on = 1'b0;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    traffic_on = 1'b0;
    directed   = 1'b1;
    dir_ld_valid  <= 2'b11;
    dir_ld_addr   <= {15'd17, 15'd16};
    dir_sb_valid  <= 1'b1;
    dir_sb_addr   <= 15'd18;
    dir_sb_data   <= 64'h0F0F_0F0F_F0F0_F0F0;
    dir_sb_mask   <= 8'h3C;
    dir_dma_valid <= 1'b1;
    dir_dma_write <= 1'b0;
    dir_dma_addr  <= 15'd19;
    @(posedge clk);
    rst_n <= 1'b1;
    wait_init_walk();
    if (ld_gnt != 2'b11 || !sb_req_ready || !dma_req_ready)
      fail($sformatf("first cycle after the walk: grants %b %b %b", ld_gnt, sb_req_ready,
                     dma_req_ready));
    @(posedge clk);
    dir_ld_valid  <= 2'b00;
    dir_sb_valid  <= 1'b0;
    dir_dma_valid <= 1'b0;
    idle(4);
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    logic [31:0] value;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    for (int word = 0; word < WORDS; word++) begin
      ref_data[word]    = 64'd0;
      ref_state[word]   = ST_CLEAN;
      ever_flip[word]   = 1'b0;
      ever_bad[word]    = 1'b0;
      ever_poison[word] = 1'b0;
    end

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait_init_walk();

    init_memory();
    idle(4);

    disjoint_races();
    correction_races();
    poison_sequence();
    scrub_repair();
    queue_overflows();
    event_order();
    scrub_wrap();
    window_checks();

    // random traffic on every requester with flips and the scrubber running
    csr_write(`RDN_DMEM_REG_SCRUB_INTERVAL, 32'd3);
    csr_write(`RDN_DMEM_REG_SCRUB_POS, 32'd0);
    csr_write(`RDN_DMEM_REG_SCRUB_CTRL, 32'd1);
    start_traffic(1'b1);
    for (int chunk = 0; chunk < RANDOM_CYCLES / 1000; chunk++) begin
      idle(1000);
      hot_words = (chunk % 3 == 0) ? 8 : HOT_WORDS;
    end
    hot_words = HOT_WORDS;
    stop_traffic();
    register_checks();

    reset_under_traffic();
    reset_under_traffic();
    pressure();

    idle(10);
    $display("tb_dmem: %0d loads, %0d DMA reads, %0d writes, %0d disjoint races, %0d+%0d flips",
             load_count, dma_read_count, write_count, race_count, flip_singles, flip_doubles);
    $display("tb_dmem: load codes none %0d corrected %0d uncorrectable %0d, events %0d %0d %0d",
             ld_err_count[0], ld_err_count[1], ld_err_count[2], event_count[0], event_count[1],
             event_count[2]);
    $display("tb_dmem: longest DMA wait %0d cycles, poison events %0d %0d %0d", dma_wait_max,
             poison_event_count[0], poison_event_count[1], poison_event_count[2]);
    if (poison_event_count[0] == 0 || poison_event_count[1] == 0 || poison_event_count[2] == 0)
      fail("poison was not reported by every reader");
    if (race_count == 0) fail("no byte-disjoint race was presented");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
