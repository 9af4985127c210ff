// =============================================================================
// tb_inject.svh : error injection, expected error events and ISS faults
// =============================================================================
// Included inside tb_top after the APB driver and the ISS imports.

`include "tb_inject_paths.svh"
`include "rdn_dma_regs.vh"

  import "DPI-C" function int iss_code_fault(input int base, input int bytes, input int cause,
                                             input int count);
  import "DPI-C" function int iss_code_faults_left();
  import "DPI-C" function void iss_poison(input int addr, input int poisoned);
  import "DPI-C" function int iss_poisoned(input int addr);
  import "DPI-C" function int iss_imem(input int addr);
  import "DPI-C" function void iss_force(input int cause, input int badaddr);

  // ===========================================================================
  // Mark protocol
  // ===========================================================================
  // A program asks for an injection with one bundle of two word stores to
  // the mailbox: the kind word, then the target address. The kind word
  // holds MARK_MAGIC in bits 31:24, the pass number in 23:16, an option in
  // 15:8 and the kind in 7:0.
  localparam logic [31:0] MAILBOX        = 32'h0003_FF80;
  localparam logic [7:0]  MARK_MAGIC     = 8'hA5;
  localparam logic [31:0] TABLE_ADDR     = 32'h0000_7C00;
  localparam logic [31:0] TABLE_MAGIC    = 32'h5441_424C;

  localparam int KIND_RANDOM       = 0;
  localparam int KIND_L1_DATA      = 1;
  localparam int KIND_L1_PARITY    = 2;
  localparam int KIND_L1_DOUBLE    = 3;
  localparam int KIND_L1_TAG       = 4;
  localparam int KIND_L1_TAG2      = 5;
  localparam int KIND_L2_DATA      = 6;
  localparam int KIND_L2_DATA2     = 7;
  localparam int KIND_L2_TAG       = 8;
  localparam int KIND_L2_TAG2      = 9;
  localparam int KIND_DMEM         = 10;
  localparam int KIND_DMEM2        = 11;
  localparam int KIND_LOCKED_PAIR  = 12;
  localparam int KIND_LOCK_CHECK   = 13;
  localparam int KIND_L1_SYLLABLE2 = 14;
  localparam int KIND_L2_STATE     = 15;
  localparam int KIND_L2_STATE2    = 16;
  localparam int KINDS             = 17;

  // arrays and classes of the report
  localparam int ARRAY_L1_DATA   = 0;
  localparam int ARRAY_L1_PARITY = 1;
  localparam int ARRAY_L1_TAG    = 2;
  localparam int ARRAY_L2_DATA   = 3;
  localparam int ARRAY_L2_TAG    = 4;
  localparam int ARRAY_DMEM      = 5;
  localparam int ARRAY_AXI       = 6;
  localparam int ARRAY_SCRUB     = 7;
  localparam int ARRAY_WRONG     = 8;
  localparam int ARRAY_L2_STATE  = 9;
  localparam int ARRAYS          = 10;
  localparam int CLASS_SINGLE    = 0;
  localparam int CLASS_DOUBLE    = 1;

  // target groups of the table in a campaign program
  localparam int GROUP_L1_PACKET = 0;
  localparam int GROUP_L2_LINE   = 1;
  localparam int GROUP_LOAD_WORD = 2;
  localparam int GROUP_STORE_WORD = 3;
  localparam int GROUPS          = 4;

  typedef struct {
    int          source;
    bit          uncorr;
    logic [7:0]  synd;
    bit          check_synd;
    logic [31:0] addr;
    logic [31:0] addr_mask;
    int          owner;
    bit          seen;
    bit          optional;
    bit          any_request;
  } inj_event_t;

  typedef struct {
    int          kind;
    int          array;
    int          class_index;
    int          bank;
    logic [31:0] addr;
    bit          expect_mc;
    bit          mc_taken;
    int          events_left;
    bit          events_ok;
    longint      cycle;
    int          trigger;
  } inj_record_t;

  typedef struct {
    logic [31:0] kind_word;
    logic [31:0] addr;
  } inj_mark_t;

  inj_mark_t   mark_queue[$];
  inj_record_t inj_records[$];
  inj_event_t  inj_expected[$];
  inj_event_t  inj_done[$];
  logic [31:0] inj_poisoned_words[$];
  logic [31:0] inj_targets[GROUPS][$];
  int          inj_passes;
  int          inj_functions;
  bit          inj_table_read;
  bit          inj_active;
  int          inj_marks;
  int          inj_repeats;
  int          inj_skipped;
  int          inj_tag_others;
  // trigger of the injection being made, -1 for a program mark
  int          inj_trigger;

  // injection at random cycles
  localparam int TRIGGER_TIME    = 0;
  localparam int TRIGGER_FILL    = 1;
  localparam int TRIGGER_REPAIR  = 2;
  localparam int TRIGGER_DRAIN   = 3;
  localparam int TRIGGER_DMA     = 4;
  localparam int TRIGGER_SCRUB   = 5;
  localparam int TRIGGERS        = 6;

  localparam logic [31:0] SCRUB_AREA     = 32'h0003_0000;
  localparam logic [31:0] SCRUB_AREA_END = 32'h0003_6000;
  localparam int          SCRUB_INTERVAL = 200;
  localparam int          COPY_CH        = 4;
  localparam int          COPY_WORDS     = 16;
  localparam int          COPY_JOBS      = 16;
  localparam logic [31:0] COPY_SRC       = 32'h0003_8000;
  localparam logic [31:0] COPY_RING      = 32'h0003_9000;
  localparam logic [31:0] COPY_DST       = 32'h1000_0000;
  localparam logic [31:0] COPY_CTRL      = 32'h1 | (32'(`RDN_DMA_KIND_M2M) << 2) | (32'(COPY_WORDS - 1) << 8);

  bit          random_cycles;
  int          cyc_pass;
  int          cyc_function;
  int          cyc_trigger;
  int          cyc_countdown;
  longint      cyc_wait;
  longint      cyc_store_cycle;
  int          cyc_store_bank;
  int          cyc_skipped[TRIGGERS];
  bit          cyc_repair;
  int          cyc_repairs_missed;
  int          axi_reads_open;
  int          axi_writes_open;
  int          inj_bank_hits[8];
  int          inj_percent;
  int          inj_event_limit;
  // the program rewrites the target with a 64-bit store before it reads it,
  // so its event may or may not come
  bit          inj_optional;
  // the poisoned line is fetched on a flushed path only: no machine check,
  // and system memory must be read again for the refetch
  bit          inj_wrong_path;
  logic [31:0] refetch_lines[$];
  int unsigned refetch_reads[$];
  // A poisoned line of a random injection may be read first by a fetch on a
  // flushed path, which takes no machine check, so either outcome is right.
  bit          inj_mc_either;
  logic [31:0] either_lines[$];
  int          either_owners[$];
  int          either_taken;
  int          either_flushed;
  // a bus-error line whose answers may all go to prefetches and flushed
  // fetches, with the bus errors that bundles may still take
  logic [31:0] either_bus_line;
  int          either_bus_left;
  logic [63:0] inj_rng_state;

  // the locked line of the last locked pair, for the lock check
  int          lock_way;
  int          lock_set;
  logic [31:0] lock_addr;

  // ===========================================================================
  // Random numbers of their own, so both simulators make the same choices
  // ===========================================================================
  function automatic logic [63:0] mix64(input logic [63:0] value);
    value += 64'h9E37_79B9_7F4A_7C15;
    value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
    return value ^ (value >> 31);
  endfunction

  function automatic int unsigned inj_random(input int unsigned range);
    inj_rng_state ^= inj_rng_state << 13;
    inj_rng_state ^= inj_rng_state >> 7;
    inj_rng_state ^= inj_rng_state << 17;
    return range == 0 ? 0 : int'(inj_rng_state[47:16] % range);
  endfunction

  // ===========================================================================
  // Hsiao (72,64) code, from the common cells' code table
  // ===========================================================================
  // These functions are kept out of line in Verilator. It copies a function
  // into every caller and unrolls the 64 columns of a check word, and those
  // copies made most of the build time of the testbench.
  function automatic logic [7:0] hsiao_column(input int index);
    /*verilator no_inline_task*/
    int count;
    if (index >= 64) return 8'(1 << (index - 64));
    if (index >= 56) return 8'((16'h1F1F << (index - 56)) >> 8);
    count = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(value) == 3) begin
        if (count == index) return 8'(value);
        count++;
      end
    end
    return 8'h00;
  endfunction

  function automatic logic [7:0] hsiao_check(input logic [63:0] data);
    /*verilator no_inline_task*/
    logic [7:0] check;
    check = 8'h00;
    for (int i = 0; i < 64; i++) if (data[i]) check ^= hsiao_column(i);
    return check;
  endfunction

  // seven check bits of an L1 syllable, from the weight-3 columns of seven
  // bits in ascending order
  function automatic logic [6:0] syllable_check(input logic [31:0] data);
    /*verilator no_inline_task*/
    logic [6:0] check;
    int         count;
    check = 7'h00;
    count = 0;
    for (int value = 0; value < 128 && count < 32; value++) begin
      if ($countones(value) == 3) begin
        if (data[count]) check ^= 7'(value);
        count++;
      end
    end
    return check;
  endfunction

  // L2 line state word: 16 bits under seven check bits, data bits on the
  // weight-3 columns in ascending order
  function automatic logic [7:0] state_column(input int bit_index);
    /*verilator no_inline_task*/
    int count;
    if (bit_index >= 16) return 8'(1 << (bit_index - 16));
    count = 0;
    for (int value = 0; value < 128; value++) begin
      if ($countones(value) == 3) begin
        if (count == bit_index) return 8'(value);
        count++;
      end
    end
    return 8'h00;
  endfunction

  // a stored entry of width data_bits + 8, data in the low bits
  function automatic logic [7:0] entry_column(input int bit_index, input int data_bits);
    /*verilator no_inline_task*/
    return bit_index < data_bits ? hsiao_column(bit_index) : hsiao_column(64 + bit_index - data_bits);
  endfunction

  // ===========================================================================
  // Expected values
  // ===========================================================================
  function automatic logic [31:0] code_word(input logic [31:0] addr);
    return iss_imem(addr);
  endfunction

  function automatic logic [63:0] dmem_word(input logic [31:0] addr);
    return {32'(iss_dmem(addr + 4)), 32'(iss_dmem(addr))};
  endfunction

  function automatic void expect_event(input int source, input bit uncorr, input logic [7:0] synd,
                                       input bit check_synd, input logic [31:0] addr,
                                       input logic [31:0] addr_mask);
    inj_event_t event_entry;
    event_entry.source     = source;
    event_entry.uncorr     = uncorr;
    event_entry.synd       = synd;
    event_entry.check_synd = check_synd;
    event_entry.addr       = addr & addr_mask;
    event_entry.addr_mask  = addr_mask;
    event_entry.owner      = inj_records.size() - 1;
    event_entry.seen       = 0;
    event_entry.optional   = inj_optional;
    event_entry.any_request = 0;
    inj_expected.push_back(event_entry);
    if (!inj_optional) inj_records[inj_records.size() - 1].events_left++;
  endfunction

  // a line whose L2 way is lost must come from system memory again
  function automatic void expect_refetch(input logic [31:0] line);
    refetch_lines.push_back(line);
    refetch_reads.push_back(u_memory.reads_of(line));
  endfunction

  function automatic void new_record(input int kind, input int array, input int class_index,
                                     input logic [31:0] addr, input bit expect_mc);
    inj_record_t record;
    record.kind        = kind;
    record.array       = array;
    record.class_index = class_index;
    record.bank        = -1;
    record.addr        = addr;
    record.expect_mc   = expect_mc;
    record.mc_taken    = 0;
    record.events_left = 0;
    record.events_ok   = 1;
    record.cycle       = cycle;
    record.trigger     = inj_trigger;
    inj_records.push_back(record);
    faults_allowed = 1;
  endfunction

  function automatic void layout_error(input string what, input logic [31:0] addr);
    $error("inject: %s at %08h does not hold the expected contents (backdoor path or layout)", what, addr);
    test_failed = 1;
  endfunction

  // ===========================================================================
  // Locating a target
  // ===========================================================================
  // L1: set is address bits 12:6, a data row holds one 32-byte packet at
  // {set, packet}, a tag entry holds address bits 31:13 and its check bits.
  function automatic int l1_way_of(input logic [31:0] addr);
    int set;
    int row;
    int found;
    set   = addr[12:6];
    row   = {set, addr[5]};
    found = -1;
    for (int way = 0; way < 2; way++) begin
      logic [26:0]  tag;
      logic [255:0] data;
      bit           same;
      tag  = inj_l1_tag_read(way, set);
      data = inj_l1_data_read(way, row);
      same = inj_l1_valid(way, set) && tag[18:0] === addr[31:13] && tag[26:19] === hsiao_check(64'(tag[18:0]));
      for (int syl = 0; syl < 8; syl++) begin
        if (data[32*syl+:32] !== code_word({addr[31:5], 5'b0} + 4 * syl)) same = 0;
      end
      if (same) found = found < 0 ? way : -2;
    end
    return found;
  endfunction

  // an L2 copy is read on the next fetch only when no valid L1 way holds it
  function automatic bit l1_holds(input logic [31:0] line);
    for (int way = 0; way < 2; way++) begin
      logic [26:0] tag;
      tag = inj_l1_tag_read(way, line[12:6]);
      if (inj_l1_valid(way, line[12:6]) && tag[18:0] === line[31:13]) return 1;
    end
    return 0;
  endfunction

  // L2: set is address bits 14:6, a tag entry holds address bits 31:15, and
  // bank b holds bytes 8b to 8b+7 of the line at row {set, way}.
  function automatic int l2_way_of(input logic [31:0] addr);
    int set;
    int found;
    set   = addr[14:6];
    found = -1;
    for (int way = 0; way < 4; way++) begin
      logic [24:0] tag;
      bit          same;
      tag  = inj_l2_tag_read(way, set);
      same = inj_l2_valid(way, set) && tag[16:0] === addr[31:15] && tag[24:17] === hsiao_check(64'(tag[16:0]));
      if (same) begin
        for (int bank = 0; bank < 8; bank++) begin
          logic [71:0] entry;
          logic [63:0] expected;
          entry    = inj_l2_data_read(bank, {set, 2'(way)});
          expected = {code_word({addr[31:6], 6'b0} + 8 * bank + 4), code_word({addr[31:6], 6'b0} + 8 * bank)};
          if (entry[63:0] !== expected || entry[71:64] !== hsiao_check(expected)) same = 0;
        end
      end
      if (same) found = found < 0 ? way : -2;
    end
    return found;
  endfunction

  // DMEM: bank is address bits 5:3 and row bits 17:6.
  function automatic bit dmem_matches(input logic [31:0] addr);
    logic [71:0] entry;
    entry = inj_dmem_read(addr[5:3], addr[17:6]);
    return entry[63:0] === dmem_word({addr[31:3], 3'b0}) && entry[71:64] === hsiao_check(entry[63:0]);
  endfunction

  // ===========================================================================
  // Injections; each returns 0 when the target is not where it should be
  // ===========================================================================
  task automatic inject_l1_packet(input int kind, input logic [31:0] addr, input int option, output bit ok);
    int          way;
    int          row;
    int          syllable;
    int          first;
    int          second;
    logic [7:0]  synd;
    logic [55:0] stored;
    logic [31:0] packet;
    packet = {addr[31:5], 5'b0};
    way    = l1_way_of(packet);
    ok     = way >= 0;
    if (!ok) return;
    row      = {packet[12:6], packet[5]};
    syllable = option != 0 ? (option - 1) % 8 : inj_random(8);
    synd     = 8'(1 << syllable);
    // the check bits of every syllable of the packet sit where the layout says
    stored   = inj_l1_check_read(way, row);
    for (int syl = 0; syl < 8; syl++) begin
      if (stored[7*syl+:7] !== syllable_check(code_word(packet + 4 * syl))) begin
        layout_error("L1 check bits", packet + 4 * syl);
        ok = 0;
        return;
      end
    end
    case (kind)
      KIND_L1_DATA: begin
        new_record(kind, ARRAY_L1_DATA, CLASS_SINGLE, packet, 0);
        inj_l1_data_flip(way, row, 32 * syllable + inj_random(32));
      end
      KIND_L1_PARITY: begin
        // one of the seven check bits of the syllable
        new_record(kind, ARRAY_L1_PARITY, CLASS_SINGLE, packet, 0);
        inj_l1_check_flip(way, row, 7 * syllable + inj_random(7));
      end
      KIND_L1_SYLLABLE2: begin
        // two data bits, or a data bit and a check bit, of one syllable
        first = inj_random(32);
        new_record(kind, ARRAY_L1_DATA, CLASS_DOUBLE, packet, 0);
        inj_l1_data_flip(way, row, 32 * syllable + first);
        if (inj_random(2) == 0) inj_l1_data_flip(way, row, 32 * syllable + (first + 1 + inj_random(31)) % 32);
        else inj_l1_check_flip(way, row, 7 * syllable + inj_random(7));
      end
      default: begin
        // one flip in each of two syllables, in its data or its check bits
        second = (syllable + 1 + inj_random(7)) % 8;
        synd |= 8'(1 << second);
        new_record(kind, ARRAY_L1_DATA, CLASS_DOUBLE, packet, 0);
        if (inj_random(2) == 0) inj_l1_data_flip(way, row, 32 * syllable + inj_random(32));
        else inj_l1_check_flip(way, row, 7 * syllable + inj_random(7));
        if (inj_random(2) == 0) inj_l1_data_flip(way, row, 32 * second + inj_random(32));
        else inj_l1_check_flip(way, row, 7 * second + inj_random(7));
      end
    endcase
    expect_event(`RDN_ERR_L1I_DATA, 0, synd, 1, packet, 32'hFFFF_FFFF);
  endtask

  task automatic inject_l1_tag(input int kind, input logic [31:0] addr, output bit ok);
    int          way;
    int          set;
    int          first;
    int          second;
    logic [31:0] line;
    line = {addr[31:6], 6'b0};
    way  = l1_way_of(line);
    ok   = way >= 0;
    if (!ok) return;
    set   = line[12:6];
    first = inj_random(27);
    if (kind == KIND_L1_TAG) begin
      new_record(kind, ARRAY_L1_TAG, CLASS_SINGLE, line, 0);
      inj_l1_tag_flip(way, set, first);
      expect_event(`RDN_ERR_L1I_TAG, 0, entry_column(first, 19), 1, line, 32'hFFFF_FFFF);
    end else begin
      second = (first + 1 + inj_random(26)) % 27;
      new_record(kind, ARRAY_L1_TAG, CLASS_DOUBLE, line, 0);
      inj_l1_tag_flip(way, set, first);
      inj_l1_tag_flip(way, set, second);
      expect_event(`RDN_ERR_L1I_TAG, 1, entry_column(first, 19) ^ entry_column(second, 19), 1,
                   {19'b0, 7'(set), 6'b0}, 32'hFFFF_FFFF);
    end
  endtask

  // An L2 copy is read only when L1 misses, so these targets are lines that
  // the program keeps out of L1.
  task automatic inject_l2(input int kind, input logic [31:0] addr, input bit also_l1, output bit ok);
    int          way;
    int          set;
    int          bank;
    int          first;
    int          second;
    logic [31:0] line;
    line = {addr[31:6], 6'b0};
    way  = l2_way_of(line);
    ok   = way >= 0 && (also_l1 || !l1_holds(line));
    if (!ok) return;
    set = line[14:6];
    if (also_l1) begin
      // the locked pair: a parity error in the L1 copy sends the repair to
      // the poisoned L2 copy
      bit l1_ok;
      lock_way = l1_way_of({addr[31:5], 5'b0});
      inject_l1_packet(KIND_L1_PARITY, addr, 0, l1_ok);
      if (!l1_ok) begin
        ok = 0;
        return;
      end
      lock_addr = line;
      lock_set  = line[12:6];
    end
    case (kind)
      KIND_L2_DATA, KIND_L2_DATA2: begin
        bank  = inj_random(8);
        first = inj_random(72);
        if (kind == KIND_L2_DATA) begin
          new_record(kind, ARRAY_L2_DATA, CLASS_SINGLE, line, 0);
          inj_l2_data_flip(bank, {set, 2'(way)}, first);
          expect_event(`RDN_ERR_L2_DATA, 0, entry_column(first, 64), 1, line, 32'hFFFF_FFFF);
        end else if (inj_mc_either) begin
          second = (first + 1 + inj_random(71)) % 72;
          new_record(kind, ARRAY_L2_DATA, CLASS_DOUBLE, line, 0);
          inj_l2_data_flip(bank, {set, 2'(way)}, first);
          inj_l2_data_flip(bank, {set, 2'(way)}, second);
          expect_event(`RDN_ERR_L2_DATA, 1, entry_column(first, 64) ^ entry_column(second, 64), 1, line,
                       32'hFFFF_FFFF);
          either_lines.push_back(line);
          either_owners.push_back(inj_records.size() - 1);
          expect_refetch(line);
        end else if (inj_wrong_path) begin
          second = (first + 1 + inj_random(71)) % 72;
          new_record(kind, ARRAY_WRONG, CLASS_DOUBLE, line, 0);
          inj_l2_data_flip(bank, {set, 2'(way)}, first);
          inj_l2_data_flip(bank, {set, 2'(way)}, second);
          expect_event(`RDN_ERR_L2_DATA, 1, entry_column(first, 64) ^ entry_column(second, 64), 1, line,
                       32'hFFFF_FFFF);
          expect_refetch(line);
        end else begin
          second = (first + 1 + inj_random(71)) % 72;
          new_record(kind, ARRAY_L2_DATA, CLASS_DOUBLE, line, 1);
          inj_l2_data_flip(bank, {set, 2'(way)}, first);
          inj_l2_data_flip(bank, {set, 2'(way)}, second);
          expect_event(`RDN_ERR_L2_DATA, 1, entry_column(first, 64) ^ entry_column(second, 64), 1, line,
                       32'hFFFF_FFFF);
          expect_refetch(line);
          // The model faults the first bundle that uses the line, or with an
          // L1 copy the packet whose parity error sends the repair to L2.
          if (iss_code_fault(also_l1 ? {addr[31:5], 5'b0} : line, also_l1 ? 32 : 64, `RDN_CAUSE_FETCH_MC, 1) != 0) begin
            $error("inject: ISS has no room for another code fault");
            test_failed = 1;
          end
        end
      end
      KIND_L2_STATE, KIND_L2_STATE2: begin
        // a double-bit error loses the set, and with it any lock, so the
        // lock event is reported whether or not the set held one
        first = inj_random(23);
        if (kind == KIND_L2_STATE) begin
          new_record(kind, ARRAY_L2_STATE, CLASS_SINGLE, line, 0);
          inj_l2_state_flip(set, first);
          expect_event(`RDN_ERR_L2_TAG, 0, state_column(first), 1, line, 32'hFFFF_FFFF);
          inj_expected[inj_expected.size() - 1].any_request = 1;
        end else begin
          second = (first + 1 + inj_random(22)) % 23;
          new_record(kind, ARRAY_L2_STATE, CLASS_DOUBLE, line, 0);
          inj_l2_state_flip(set, first);
          inj_l2_state_flip(set, second);
          expect_event(`RDN_ERR_L2_TAG, 1, state_column(first) ^ state_column(second), 1, line,
                       32'hFFFF_FFFF);
          inj_expected[inj_expected.size() - 1].any_request = 1;
          expect_event(`RDN_ERR_LOCK, 1, 8'h01, 1, line, 32'hFFFF_FFFF);
          inj_expected[inj_expected.size() - 1].any_request = 1;
          expect_refetch(line);
        end
      end
      default: begin
        // the event carries the address of the request that read the set
        first = inj_random(25);
        if (kind == KIND_L2_TAG) begin
          new_record(kind, ARRAY_L2_TAG, CLASS_SINGLE, line, 0);
          inj_l2_tag_flip(way, set, first);
          expect_event(`RDN_ERR_L2_TAG, 0, entry_column(first, 17), 1, line, 32'hFFFF_FFFF);
        end else begin
          second = (first + 1 + inj_random(24)) % 25;
          new_record(kind, ARRAY_L2_TAG, CLASS_DOUBLE, line, 0);
          inj_l2_tag_flip(way, set, first);
          inj_l2_tag_flip(way, set, second);
          expect_event(`RDN_ERR_L2_TAG, 1, entry_column(first, 17) ^ entry_column(second, 17), 1, line,
                       32'hFFFF_FFFF);
          expect_refetch(line);
        end
        inj_expected[inj_expected.size() - 1].any_request = 1;
      end
    endcase
  endtask

  task automatic inject_dmem(input int kind, input logic [31:0] addr, output bit ok);
    int          first;
    int          second;
    logic [31:0] word;
    // a word whose store still waits in the store buffer is not taken
    word = {addr[31:3], 3'b0};
    ok   = dmem_matches(word);
    if (!ok) return;
    first = inj_random(72);
    if (kind == KIND_DMEM) begin
      new_record(kind, ARRAY_DMEM, CLASS_SINGLE, word, 0);
      inj_dmem_flip(word[5:3], word[17:6], first);
      expect_event(`RDN_ERR_DMEM_LOAD, 0, entry_column(first, 64), 1, word, 32'hFFFF_FFF8);
    end else begin
      second = (first + 1 + inj_random(71)) % 72;
      new_record(kind, ARRAY_DMEM, CLASS_DOUBLE, word, !inj_optional);
      inj_dmem_flip(word[5:3], word[17:6], first);
      inj_dmem_flip(word[5:3], word[17:6], second);
      expect_event(`RDN_ERR_DMEM_LOAD, 1, entry_column(first, 64) ^ entry_column(second, 64), 1, word,
                   32'hFFFF_FFF8);
      iss_poison(word, 1);
      inj_poisoned_words.push_back(word);
    end
    inj_records[inj_records.size() - 1].bank = word[5:3];
    inj_bank_hits[word[5:3]]++;
  endtask

  task automatic inject_kind(input int kind, input logic [31:0] addr, input int option, output bit ok);
    bit locked_pair;
    locked_pair = kind == KIND_LOCKED_PAIR;
    case (kind)
      KIND_L1_DATA, KIND_L1_PARITY, KIND_L1_DOUBLE, KIND_L1_SYLLABLE2: inject_l1_packet(kind, addr, option, ok);
      KIND_L1_TAG, KIND_L1_TAG2:                    inject_l1_tag(kind, addr, ok);
      KIND_L2_DATA, KIND_L2_DATA2, KIND_L2_TAG, KIND_L2_TAG2, KIND_L2_STATE, KIND_L2_STATE2, KIND_LOCKED_PAIR:
        inject_l2(locked_pair ? KIND_L2_DATA2 : kind, addr, locked_pair, ok);
      KIND_DMEM, KIND_DMEM2:                        inject_dmem(kind, addr, ok);
      default:                                      ok = 0;
    endcase
    if (ok) $display("inject: cycle %0d kind %0d at %08h", cycle, kind, addr);
  endtask

  // An AXI read error on an instruction demand fill is logged once, when a
  // bundle takes it. A prefetch or a fetch on a flushed path logs nothing.
  function automatic void expect_bus_errors(input logic [31:0] addr, input int count);
    for (int i = 0; i < count; i++) begin
      new_record(0, ARRAY_AXI, CLASS_DOUBLE, {addr[31:6], 6'b0}, 1);
      expect_event(`RDN_ERR_L2_BUS, 1, 8'h00, 1, {addr[31:6], 6'b0}, 32'hFFFF_FFFF);
    end
  endfunction

  // ===========================================================================
  // Campaign table: written into the code image, never fetched
  // ===========================================================================
  // Words from TABLE_ADDR: magic, program seed, passes, functions, then per
  // group a count followed by that many entries. An entry is an address
  // with the number of the function that reads it in bits 2:0.
  function automatic void read_table();
    logic [31:0] at;
    inj_table_read = 1;
    if (code_word(TABLE_ADDR) !== TABLE_MAGIC) return;
    inj_rng_state = mix64(inj_rng_state ^ {code_word(TABLE_ADDR + 4), 32'h0});
    inj_passes    = code_word(TABLE_ADDR + 8);
    inj_functions = code_word(TABLE_ADDR + 12);
    at = TABLE_ADDR + 16;
    for (int group = 0; group < GROUPS; group++) begin
      int count;
      count = code_word(at);
      at += 4;
      for (int i = 0; i < count; i++) begin
        inj_targets[group].push_back(code_word(at));
        at += 4;
      end
    end
  endfunction

  function automatic int group_of(input int kind);
    case (kind)
      KIND_L1_DATA, KIND_L1_PARITY, KIND_L1_DOUBLE, KIND_L1_TAG, KIND_L1_TAG2, KIND_L1_SYLLABLE2:
        return GROUP_L1_PACKET;
      KIND_L2_DATA, KIND_L2_DATA2, KIND_L2_TAG, KIND_L2_TAG2, KIND_L2_STATE, KIND_L2_STATE2:
        return GROUP_L2_LINE;
      default: return inj_random(2) == 0 ? GROUP_LOAD_WORD : GROUP_STORE_WORD;
    endcase
  endfunction

  // One of the kinds first to last. A range that holds every L1 packet kind
  // also draws the two-flip syllable case, whose code lies past the range.
  function automatic int random_kind(input int first, input int last);
    int span;
    int kind;
    span = last - first + 1;
    if (first <= KIND_L1_DATA && last >= KIND_L1_DOUBLE) begin
      if (inj_random(span + 1) == span) return KIND_L1_SYLLABLE2;
    end
    kind = first + inj_random(span);
    // half of the L2 tag draws go to the line state word of the same set
    if ((kind == KIND_L2_TAG || kind == KIND_L2_TAG2) && inj_random(2) == 0)
      kind = kind == KIND_L2_TAG ? KIND_L2_STATE : KIND_L2_STATE2;
    return kind;
  endfunction

  // targets of a group whose function is none of count functions from first
  function automatic void eligible_targets(input int group, input int first, input int count,
                                           ref logic [31:0] eligible[$]);
    eligible.delete();
    foreach (inj_targets[group][i]) begin
      int owner;
      bit excluded;
      owner    = inj_targets[group][i][2:0];
      excluded = 0;
      for (int k = 0; k < count; k++) if (first >= 0 && owner == (first + k) % inj_functions) excluded = 1;
      if (!excluded) eligible.push_back({inj_targets[group][i][31:3], 3'b0});
    end
  endfunction

  // A random mark injects when nothing is outstanding, and not in the last
  // two passes, so every target is read again before the program ends. The
  // option names the next function called (plus one); its targets and those
  // of the one after it are left alone, because fetch and the load pipe may
  // already be reading them. Returns 0 when the mark makes no injection.
  function automatic bit random_mark(input int pass, input int option, output int kind,
                                     ref logic [31:0] eligible[$]);
    int group;
    int next;
    kind = KIND_RANDOM;
    if (!inj_table_read) read_table();
    if (inj_passes == 0 || pass < 1 || pass > inj_passes - 3 || !injection_settled()) return 0;
    if (inj_random(100) >= inj_percent) return 0;
    kind  = random_kind(KIND_L1_DATA, KIND_DMEM2);
    group = group_of(kind);
    next  = option - 1;
    eligible_targets(group, next, 2, eligible);
    return 1;
  endfunction

  // A machine check that the design takes at a bundle touching such a line
  // is given to the model before it steps, and the injection then owes it.
  function automatic void inject_pre_commit();
    int          syllables;
    logic [31:0] word;
    if (trace_exc !== 1'b1 || (trace_cause !== `RDN_CAUSE_FETCH_MC && trace_cause !== `RDN_CAUSE_FETCH_BUS)) return;
    syllables = 0;
    do begin
      word = code_word(trace_pc + 4 * syllables);
      syllables++;
    end while (syllables < 4 && !word[31]);
    if (trace_cause === `RDN_CAUSE_FETCH_BUS) begin
      if (either_bus_left > 0 && trace_pc < either_bus_line + 64 && trace_pc + 4 * syllables > either_bus_line) begin
        iss_force(`RDN_CAUSE_FETCH_BUS, trace_pc);
        $display("inject: cycle %0d bus error at %08h for line %08h", cycle, trace_pc, either_bus_line);
        new_record(0, ARRAY_AXI, CLASS_DOUBLE, either_bus_line, 1);
        expect_event(`RDN_ERR_L2_BUS, 1, 8'h00, 1, either_bus_line, 32'hFFFF_FFFF);
        either_bus_left--;
      end
      return;
    end
    foreach (either_lines[i]) begin
      if (trace_pc < either_lines[i] + 64 && trace_pc + 4 * syllables > either_lines[i]) begin
        iss_force(`RDN_CAUSE_FETCH_MC, trace_pc);
        $display("inject: cycle %0d machine check at %08h for poisoned line %08h", cycle, trace_pc, either_lines[i]);
        inj_records[either_owners[i]].expect_mc = 1;
        either_taken++;
        either_lines.delete(i);
        either_owners.delete(i);
        return;
      end
    end
  endfunction

  function automatic int mc_cause(input int array);
    case (array)
      ARRAY_AXI:  return `RDN_CAUSE_FETCH_BUS;
      ARRAY_DMEM: return `RDN_CAUSE_DATA_MC;
      default:    return `RDN_CAUSE_FETCH_MC;
    endcase
  endfunction

  // ===========================================================================
  // Marks, from the commit of the mailbox bundle
  // ===========================================================================
  function automatic void inject_commit_hook();
    inj_mark_t mark;
    if (iss_rec(REC_EXC, 0) != 0) begin
      // a machine check belongs to the outstanding injection
      if (trace_cause == `RDN_CAUSE_FETCH_MC || trace_cause == `RDN_CAUSE_DATA_MC ||
          trace_cause == `RDN_CAUSE_FETCH_BUS) begin
        for (int i = 0; i < inj_records.size(); i++) begin
          if (inj_records[i].expect_mc && !inj_records[i].mc_taken &&
              mc_cause(inj_records[i].array) == trace_cause) begin
            inj_records[i].mc_taken = 1;
            break;
          end
        end
      end
      return;
    end
    if (iss_rec(REC_ST_N, 0) != 0) begin
      cyc_store_cycle = cycle;
      cyc_store_bank  = iss_rec(REC_ST_ADDR, 0) >> 3;
    end
    if (iss_rec(REC_ST_N, 0) != 2 || iss_rec(REC_ST_ADDR, 0) != MAILBOX || iss_rec(REC_ST_ADDR, 1) != MAILBOX + 4) return;
    mark.kind_word = iss_rec(REC_ST_DATA_LO, 0);
    mark.addr      = iss_rec(REC_ST_DATA_LO, 1);
    if (mark.kind_word[31:24] != MARK_MAGIC) return;
    mark_queue.push_back(mark);
    inj_marks++;
  endfunction

  // Random and directed marks share one call of the injection, because
  // the Verilator model holds a copy of it for every call.
  task automatic handle_mark(input inj_mark_t mark);
    int          kind;
    int          option;
    int          tries;
    bit          random;
    bit          ok;
    logic [31:0] target;
    logic [31:0] eligible[$];
    kind   = mark.kind_word[7:0];
    option = mark.kind_word[15:8];
    random = kind == KIND_RANDOM;
    ok     = 0;
    if (random) begin
      cyc_pass     = mark.kind_word[23:16];
      cyc_function = int'(mark.kind_word[15:8]) - 1;
      if (!random_mark(mark.kind_word[23:16], mark.kind_word[15:8], kind, eligible)) return;
      tries         = 4;
      option        = 0;
      inj_mc_either = 1;
    end else if (kind == KIND_LOCK_CHECK) begin
      logic [26:0] tag;
      tag = inj_l1_tag_read(lock_way, lock_set);
      if (lock_addr === 'x || tag[18:0] !== lock_addr[31:13] || !inj_l1_valid(lock_way, lock_set) ||
          !inj_l1_locked(lock_way, lock_set)) begin
        $error("inject: locked line %08h is not valid and locked in its L1 way %0d after the machine check (tag %07h)",
               lock_addr, lock_way, tag);
        test_failed = 1;
      end else begin
        $display("inject: locked line %08h valid and locked in L1 way %0d", lock_addr, lock_way);
      end
      return;
    end else if (kind < KINDS) begin
      eligible.push_back(mark.addr);
      tries          = 1;
      inj_optional   = kind == KIND_DMEM2 && mark.kind_word[15:8] == 8'd1;
      inj_wrong_path = kind == KIND_L2_DATA2 && mark.kind_word[15:8] == 8'd2;
    end else begin
      $error("inject: unknown mark kind %0d", kind);
      test_failed = 1;
      return;
    end

    for (int attempt = 0; attempt < tries && !ok && eligible.size() != 0; attempt++) begin
      if (random) target = eligible[inj_random(eligible.size())];
      else target = eligible[0];
      inject_kind(kind, target, option, ok);
    end

    if (random) begin
      inj_mc_either = 0;
      if (!ok) inj_skipped++;
    end else begin
      inj_optional   = 0;
      inj_wrong_path = 0;
      if (!ok) begin
        $error("inject: kind %0d target %08h is not resident where expected", kind, mark.addr);
        test_failed = 1;
      end
    end
  endtask

  // ===========================================================================
  // Error window checks over APB
  // ===========================================================================
  function automatic logic [19:0] err_reg(input logic [11:0] offset);
    return {4'h0, `RDN_WIN_ERR, offset};
  endfunction

  function automatic logic [11:0] log_status_reg(input int source);
    return `RDN_ERR_LOG_BASE + 12'(source) * `RDN_ERR_LOG_STRIDE + `RDN_ERR_LOG_STATUS;
  endfunction

  // A tag event names the request that read the set: an L1 request for a
  // line of the image, a prefetch of the line after one, or a walker line.
  // Each is a line address in the target's set.
  function automatic bit request_of_set(input logic [31:0] addr, input logic [31:0] target);
    return addr[5:0] == 6'd0 && addr[14:6] == target[14:6] &&
           (u_memory.holds_line(addr) || u_memory.holds_line(addr - 32'd64));
  endfunction

  function automatic bit event_addr_ok(input inj_event_t expected, input logic [31:0] addr);
    if ((addr & expected.addr_mask) == expected.addr) return 1;
    if (expected.any_request && request_of_set(addr, expected.addr)) begin
      inj_tag_others++;
      return 1;
    end
    return 0;
  endfunction

  // an event of an injection already checked, reported again by a later read
  function automatic bit is_repeat(input int source, input logic [31:0] addr);
    // each bus-error event stands for one answer that reached L1
    if (source == `RDN_ERR_L2_BUS) return 0;
    foreach (inj_done[i]) begin
      if (inj_done[i].source == source && (addr & inj_done[i].addr_mask) == inj_done[i].addr) return 1;
    end
    foreach (inj_expected[i]) begin
      if (inj_expected[i].optional && inj_expected[i].source == source &&
          (addr & inj_expected[i].addr_mask) == inj_expected[i].addr) return 1;
    end
    return 0;
  endfunction

  task automatic check_logs();
    bit any_seen;
    any_seen = 0;
    for (int i = 0; i < inj_expected.size(); i++) begin
      logic [31:0] status;
      logic [31:0] addr;
      logic [31:0] fault;
      logic        pin;
      inj_event_t  expected;
      expected = inj_expected[i];
      apb_read(err_reg(log_status_reg(expected.source)), status);
      if (!status[`RDN_ERR_LOG_VALID]) continue;
      any_seen = 1;
      apb_read(err_reg(log_status_reg(expected.source) + `RDN_ERR_LOG_ADDR), addr);
      apb_read(err_reg(`RDN_ERR_FAULT), fault);
      pin = expected.uncorr ? fault_uncorrectable : fault_correctable;
      if (!event_addr_ok(expected, addr) || status[`RDN_ERR_LOG_UNCORR] != expected.uncorr ||
          (expected.check_synd && status[`RDN_ERR_LOG_SYND_F] != expected.synd)) begin
        if (is_repeat(expected.source, addr)) begin
          inj_repeats++;
        end else begin
          $error("inject: source %0d logged syndrome %02h address %08h uncorrectable %0d, expected %02h %08h %0d",
                 expected.source, status[`RDN_ERR_LOG_SYND_F], addr, status[`RDN_ERR_LOG_UNCORR], expected.synd,
                 expected.addr, expected.uncorr);
          test_failed = 1;
          inj_records[expected.owner].events_ok = 0;
        end
        apb_write(err_reg(log_status_reg(expected.source)), 32'h1 << `RDN_ERR_LOG_VALID);
        continue;
      end
      // The fault bits are cleared while optional events may still come,
      // so such an event can find them cleared by the testbench.
      if (!expected.optional && (!fault[expected.uncorr ? `RDN_ERR_FAULT_UNCORR : `RDN_ERR_FAULT_CORR] || pin !== 1'b1)) begin
        $error("inject: source %0d event logged but FAULT is %0h and the %s pin is %b", expected.source, fault,
               expected.uncorr ? "uncorrectable" : "correctable", pin);
        test_failed = 1;
        inj_records[expected.owner].events_ok = 0;
      end
      apb_write(err_reg(log_status_reg(expected.source)), 32'h1 << `RDN_ERR_LOG_VALID);
      if (!expected.optional) inj_records[expected.owner].events_left--;
      inj_done.push_back(expected);
      inj_expected.delete(i);

      // later events of the same kind were counted in this log
      for (int later = 1; later < status[`RDN_ERR_LOG_COUNT_F]; later++) begin
        for (int j = 0; j < inj_expected.size(); j++) begin
          if (inj_expected[j].source == expected.source && inj_expected[j].addr == expected.addr &&
              inj_expected[j].uncorr == expected.uncorr && inj_expected[j].synd == expected.synd) begin
            if (!inj_expected[j].optional) inj_records[inj_expected[j].owner].events_left--;
            inj_expected.delete(j);
            break;
          end
        end
      end
      i = -1;
    end

    // fault bits are cleared once no required event of their class is awaited
    if (!any_seen) return;
    for (int class_bit = 0; class_bit < 2; class_bit++) begin
      bit waiting;
      waiting = 0;
      foreach (inj_expected[i]) if (!inj_expected[i].optional && inj_expected[i].uncorr == class_bit) waiting = 1;
      if (!waiting) apb_write(err_reg(`RDN_ERR_FAULT), 32'h1 << class_bit);
    end
  endtask

  // the outstanding injection is settled once its events are checked and any
  // machine check it owes has been taken
  // A repair trigger leaves two injections outstanding, so the last two are
  // looked at.
  function automatic bit injection_settled();
    for (int i = inj_records.size() - 2; i < inj_records.size(); i++) begin
      if (i < 0) continue;
      if (inj_records[i].events_left != 0 || (inj_records[i].expect_mc && !inj_records[i].mc_taken)) return 0;
    end
    return 1;
  endfunction

  task automatic inject_checker();
    longint waited;
    waited = 0;
    forever begin
      @(negedge clk);
      while (mark_queue.size() != 0) begin
        inj_mark_t mark;
        mark = mark_queue.pop_front();
        handle_mark(mark);
        waited = 0;
      end
      inj_active = !injection_settled();
      if (random_cycles && bundles != 0 && !test_done && !test_failed) random_cycle_step();
      // the APB port is the boot sequence's until the first commit
      if (inj_expected.size() != 0 && bundles != 0 && !test_done && !test_failed) begin
        bit required;
        required = 0;
        foreach (inj_expected[i]) if (!inj_expected[i].optional) required = 1;
        waited++;
        if (waited % 8 == 0) check_logs();
        if (required && waited > inj_event_limit) begin
          $error("inject: no event on source %0d for %0d cycles after the injection at cycle %0d",
                 inj_expected[0].source, inj_event_limit, inj_records[inj_expected[0].owner].cycle);
          test_failed = 1;
        end
      end else begin
        waited = 0;
      end
    end
  endtask

  // rst_n zeroes DMEM and empties both caches, so poisoned words and lines
  // are gone, and the error logs are cleared
  function automatic void inject_chip_reset();
    inj_poisoned_words.delete();
    refetch_lines.delete();
    refetch_reads.delete();
    inj_expected.delete();
    mark_queue.delete();
  endfunction


  // ===========================================================================
  // Injection at random cycles
  // ===========================================================================
  // Between two marks the program runs the function named by the last one.
  // A target of that function or of the two after it may be read at any
  // moment, so those are left out, and every other target is read only after
  // the next marks, which makes the outcome the same as at a mark. The cycle
  // is chosen by one of the triggers below, each seen at the ports, in the
  // commit trace or in the error pins.
  function automatic string trigger_name(input int trigger);
    case (trigger)
      TRIGGER_TIME:   return "time";
      TRIGGER_FILL:   return "fill";
      TRIGGER_REPAIR: return "repair";
      TRIGGER_DRAIN:  return "drain";
      TRIGGER_DMA:    return "dma";
      default:        return "scrub";
    endcase
  endfunction

  // bursts open on the AXI port: reads are fills, writes the DMA copy
  always @(posedge clk) begin
    if (!rst_n) begin
      axi_reads_open  <= 0;
      axi_writes_open <= 0;
    end else begin
      axi_reads_open  <= axi_reads_open + (m_axi_arvalid && m_axi_arready) - (m_axi_rvalid && m_axi_rready && m_axi_rlast);
      axi_writes_open <= axi_writes_open + (m_axi_awvalid && m_axi_awready) - (m_axi_bvalid && m_axi_bready);
    end
  end

  function automatic logic [19:0] dma_reg(input int channel, input logic [4:0] offset);
    return {4'h0, `RDN_WIN_DMA, 12'(`RDN_DMA_CH_BASE + `RDN_DMA_CH_STRIDE * channel + 12'(offset))};
  endfunction

  function automatic logic [19:0] dmem_csr(input logic [11:0] offset);
    return {4'h0, `RDN_WIN_DMEM_CSR, offset};
  endfunction

  // The scrubber walks an area that no program uses, and a copy channel
  // moves an idle area to system memory, so both run beside the program.
  task automatic inject_boot();
    if (!random_cycles) return;
    apb_write(dmem_csr(`RDN_DMEM_REG_SCRUB_INTERVAL), SCRUB_INTERVAL);
    apb_write(dmem_csr(`RDN_DMEM_REG_SCRUB_POS), SCRUB_AREA >> 3);
    apb_write(dmem_csr(`RDN_DMEM_REG_SCRUB_CTRL), 32'h1 << `RDN_DMEM_SCRUB_CTRL_EN);
    for (int d = 0; d < 2; d++) begin
      apb_write(`RDN_APB_DMEM_BASE + 20'(COPY_RING + 16 * d), COPY_SRC);
      apb_write(`RDN_APB_DMEM_BASE + 20'(COPY_RING + 16 * d + 8), COPY_DST + 32'h1000 * d);
      apb_write(`RDN_APB_DMEM_BASE + 20'(COPY_RING + 16 * d + 12), 32'h0);
    end
    apb_write(dma_reg(COPY_CH, `RDN_DMA_CH_RING), COPY_RING);
    rearm_copy();
  endtask

  // A copy channel without an owned descriptor never looks at its ring
  // again, so a finished ring is armed anew and the channel enabled again.
  task automatic rearm_copy();
    logic [31:0] word1;
    apb_read(`RDN_APB_DMEM_BASE + 20'(COPY_RING + 16 + 4), word1);
    if (word1[`RDN_DMA_DESC_OWN]) return;
    apb_write(dma_reg(COPY_CH, `RDN_DMA_CH_CTRL), 32'h0);
    for (int d = 0; d < 2; d++) begin
      apb_write(`RDN_APB_DMEM_BASE + 20'(COPY_RING + 16 * d + 4),
                COPY_JOBS | (32'(COPY_WORDS - 1) << 16) | (32'h1 << `RDN_DMA_DESC_OWN) |
                (d == 1 ? 32'h1 << `RDN_DMA_DESC_WRAP : 32'h0));
    end
    apb_write(dma_reg(COPY_CH, `RDN_DMA_CH_CTRL), COPY_CTRL);
  endtask

  function automatic int source_of(input int kind);
    case (kind)
      KIND_L1_DATA, KIND_L1_PARITY, KIND_L1_DOUBLE, KIND_L1_SYLLABLE2: return `RDN_ERR_L1I_DATA;
      KIND_L1_TAG, KIND_L1_TAG2:                    return `RDN_ERR_L1I_TAG;
      KIND_L2_DATA, KIND_L2_DATA2:                  return `RDN_ERR_L2_DATA;
      KIND_L2_TAG, KIND_L2_TAG2, KIND_L2_STATE, KIND_L2_STATE2: return `RDN_ERR_L2_TAG;
      default:                                      return `RDN_ERR_DMEM_LOAD;
    endcase
  endfunction

  // records whose events or machine check are still awaited
  function automatic int unsettled();
    int count;
    count = 0;
    for (int i = inj_records.size() - 2; i < inj_records.size(); i++) begin
      if (i < 0) continue;
      if (inj_records[i].events_left != 0 || (inj_records[i].expect_mc && !inj_records[i].mc_taken)) count++;
    end
    return count;
  endfunction

  // A second error goes only to a source with no awaited event, so each
  // log holds one. A double-bit L2 tag error invalidates every unlocked L1
  // line once it is read, and a double-bit L1 tag error its own line, either
  // of which would take away an L1 error not yet read, so neither is ever
  // outstanding together with one.
  function automatic bit kind_allowed(input int kind);
    bit l1_kind;
    l1_kind = kind <= KIND_L1_TAG2 || kind == KIND_L1_SYLLABLE2;
    foreach (inj_expected[i]) begin
      if (inj_expected[i].source == source_of(kind)) return 0;
      if (kind == KIND_L2_STATE2 && inj_expected[i].source == `RDN_ERR_LOCK) return 0;
    end
    for (int i = inj_records.size() - 2; i < inj_records.size(); i++) begin
      if (i < 0 || inj_records[i].events_left == 0) continue;
      if ((kind == KIND_L2_TAG2 || kind == KIND_L2_STATE2) &&
          inj_records[i].array inside {ARRAY_L1_DATA, ARRAY_L1_PARITY, ARRAY_L1_TAG})
        return 0;
      if (l1_kind && (inj_records[i].kind == KIND_L2_TAG2 || inj_records[i].kind == KIND_L2_STATE2)) return 0;
      if (kind == KIND_L1_TAG2 && inj_records[i].array inside {ARRAY_L1_DATA, ARRAY_L1_PARITY}) return 0;
      if (l1_kind && kind != KIND_L1_TAG && kind != KIND_L1_TAG2 && inj_records[i].kind == KIND_L1_TAG2) return 0;
    end
    return 1;
  endfunction

  // one of kinds first to last into a target left alone by the program
  task automatic inject_program_target(input int first, input int last, input int bank, output bit ok);
    int          kind;
    int          group;
    logic [31:0] eligible[$];
    logic [31:0] same_bank[$];
    ok   = 0;
    kind = random_kind(first, last);
    if (!kind_allowed(kind)) return;
    group = group_of(kind);
    eligible_targets(group, cyc_function, 3, eligible);
    if (bank >= 0) begin
      foreach (eligible[i]) if (eligible[i][5:3] == bank[2:0]) same_bank.push_back(eligible[i]);
      if (same_bank.size() != 0) eligible = same_bank;
    end
    inj_mc_either = 1;
    for (int tries = 0; tries < 4 && !ok && eligible.size() != 0; tries++) begin
      inject_kind(kind, eligible[inj_random(eligible.size())], 0, ok);
    end
    inj_mc_either = 0;
  endtask

  // a word a few places ahead of the scrubber walk
  task automatic inject_scrub_target(output bit ok);
    logic [31:0] position;
    logic [31:0] word;
    int          first;
    int          second;
    ok = 0;
    foreach (inj_expected[i]) if (inj_expected[i].source == `RDN_ERR_DMEM_SCRUB) return;
    apb_read(dmem_csr(`RDN_DMEM_REG_SCRUB_POS), position);
    word = {12'h0, position[14:0] + 15'(2 + inj_random(4)), 3'b0};
    ok   = word >= SCRUB_AREA && word < SCRUB_AREA_END && dmem_matches(word);
    if (!ok) return;
    first = inj_random(72);
    if (inj_random(2) == 0) begin
      new_record(KIND_DMEM, ARRAY_SCRUB, CLASS_SINGLE, word, 0);
      inj_dmem_flip(word[5:3], word[17:6], first);
      expect_event(`RDN_ERR_DMEM_SCRUB, 0, entry_column(first, 64), 1, word, 32'hFFFF_FFF8);
    end else begin
      second = (first + 1 + inj_random(71)) % 72;
      new_record(KIND_DMEM2, ARRAY_SCRUB, CLASS_DOUBLE, word, 0);
      inj_dmem_flip(word[5:3], word[17:6], first);
      inj_dmem_flip(word[5:3], word[17:6], second);
      expect_event(`RDN_ERR_DMEM_SCRUB, 1, entry_column(first, 64) ^ entry_column(second, 64), 1, word,
                   32'hFFFF_FFF8);
    end
    $display("inject: cycle %0d scrubber word %08h, walk at %08h", cycle, word, {position[14:0], 3'b0});
  endtask

  // A trigger is drawn after a random wait and fires at its next sighting.
  // The fill, drain, DMA and scrubber triggers may fire beside one
  // outstanding injection, the time and repair triggers only when none is.
  task automatic random_cycle_step();
    bit ok;
    bit alone;
    int first;
    int last;
    int bank;
    if (!inj_table_read || inj_passes == 0 || cyc_pass < 1 || cyc_pass > inj_passes - 3) return;
    if (cyc_repair || unsettled() >= 2) return;
    if (cyc_trigger < 0) begin
      if (cyc_countdown > 0) begin
        cyc_countdown--;
        return;
      end
      cyc_trigger = inj_random(TRIGGERS);
      cyc_wait    = 0;
    end
    cyc_wait++;
    if (cyc_wait > 4000) begin
      cyc_skipped[cyc_trigger]++;
      cyc_trigger   = -1;
      cyc_countdown = 20 + inj_random(200);
      return;
    end
    alone = unsettled() == 0;
    case (cyc_trigger)
      TRIGGER_TIME:   if (!alone) return;
      TRIGGER_REPAIR: if (!alone || fault_correctable === 1'b1) return;
      TRIGGER_FILL:   if (axi_reads_open == 0) return;
      TRIGGER_DRAIN:  if (cycle - cyc_store_cycle > 1) return;
      TRIGGER_DMA: begin
        if (axi_writes_open == 0) begin
          if (cyc_wait % 512 == 2) rearm_copy();
          return;
        end
      end
      default: ;
    endcase
    // one call of each injection, for the same reason as in handle_mark
    case (cyc_trigger)
      TRIGGER_REPAIR: begin
        first = KIND_L1_PARITY;
        last  = KIND_L1_PARITY;
        bank  = -1;
      end
      TRIGGER_DRAIN: begin
        first = KIND_DMEM;
        last  = KIND_DMEM2;
        bank  = cyc_store_bank % 8;
      end
      default: begin
        first = KIND_L1_DATA;
        last  = KIND_DMEM2;
        bank  = -1;
      end
    endcase
    inj_trigger = cyc_trigger;
    if (cyc_trigger == TRIGGER_SCRUB) inject_scrub_target(ok);
    else inject_program_target(first, last, bank, ok);
    if (cyc_trigger == TRIGGER_REPAIR) cyc_repair = ok;
    inj_trigger = -1;
    if (!ok) cyc_skipped[cyc_trigger]++;
    cyc_trigger   = -1;
    cyc_countdown = 20 + inj_random(200);
  endtask

  // The parity error found sets fault_correctable, and the repair is then
  // in flight for some 13 to 24 cycles: a second error of another source goes
  // in within three cycles.
  initial begin
    forever begin
      @(posedge clk);
      if (!cyc_repair) continue;
      if (fault_correctable === 1'b1) begin
        bit ok;
        repeat (1 + inj_random(3)) @(negedge clk);
        inj_trigger = TRIGGER_REPAIR;
        inject_program_target(KIND_L1_TAG, KIND_DMEM2, -1, ok);
        inj_trigger = -1;
        if (!ok) cyc_skipped[TRIGGER_REPAIR]++;
        cyc_repair = 0;
      end else if (test_done || test_failed) begin
        cyc_repairs_missed++;
        cyc_repair = 0;
      end
    end
  end

  // ===========================================================================
  // End of run
  // ===========================================================================
  task automatic inject_final();
    logic [31:0] valid;
    int          counts[ARRAYS][2];
    int          events_ok[ARRAYS][2];
    int          recovered[ARRAYS][2];
    string       names[ARRAYS];
    // a run with a bus-error line checks the window even when no bundle
    // may see the error
    if (inj_records.size() == 0 && inj_marks == 0 && !$test$plusargs("axi_error=") && !$test$plusargs("axi_hole="))
      return;
    names = '{"l1_data", "l1_parity", "l1_tag", "l2_data", "l2_tag", "dmem", "axi_read", "dmem_scrub", "l2_wrong",
              "l2_state"};

    // events still awaited get one more look
    if (inj_expected.size() != 0) begin
      repeat (200) @(negedge clk);
      check_logs();
    end
    // the scrubber walk reaches its word within a few intervals
    for (int wait_cycles = 0; wait_cycles < 16 * (SCRUB_INTERVAL + 11); wait_cycles += 64) begin
      bit scrub_awaited;
      scrub_awaited = 0;
      foreach (inj_expected[i]) if (inj_expected[i].source == `RDN_ERR_DMEM_SCRUB) scrub_awaited = 1;
      if (!scrub_awaited) break;
      repeat (64) @(negedge clk);
      check_logs();
    end
    foreach (inj_expected[i]) begin
      if (inj_expected[i].optional) continue;
      $error("inject: expected event on source %0d (address %08h) never came", inj_expected[i].source,
             inj_expected[i].addr);
      test_failed = 1;
    end
    if (iss_code_faults_left() != 0) begin
      $error("inject: %0d poisoned code fetches expected by the model never happened", iss_code_faults_left());
      test_failed = 1;
    end
    foreach (inj_poisoned_words[i]) begin
      if (iss_poisoned(inj_poisoned_words[i]) != 0) begin
        $error("inject: poisoned DMEM word %08h was never read by the program", inj_poisoned_words[i]);
        test_failed = 1;
      end
    end

    foreach (refetch_lines[i]) begin
      if (u_memory.reads_of(refetch_lines[i]) <= refetch_reads[i]) begin
        $error("inject: line %08h was not read again from system memory after its double-bit error",
               refetch_lines[i]);
        test_failed = 1;
      end
    end

    // any other event left in the error window
    apb_read(err_reg(`RDN_ERR_VALID), valid);
    for (int source = 0; source < `RDN_ERR_SRC_N; source++) begin
      logic [31:0] addr;
      if (!valid[source]) continue;
      apb_read(err_reg(log_status_reg(source) + `RDN_ERR_LOG_ADDR), addr);
      if (is_repeat(source, addr)) begin
        inj_repeats++;
      end else begin
        $error("inject: unexpected event on source %0d, address %08h", source, addr);
        test_failed = 1;
      end
    end

    for (int array = 0; array < ARRAYS; array++) begin
      for (int class_index = 0; class_index < 2; class_index++) begin
        counts[array][class_index]    = 0;
        events_ok[array][class_index] = 0;
        recovered[array][class_index] = 0;
      end
    end
    foreach (inj_records[i]) begin
      inj_record_t record;
      bit          checked;
      record  = inj_records[i];
      checked = record.events_ok && record.events_left == 0;
      counts[record.array][record.class_index]++;
      if (checked) events_ok[record.array][record.class_index]++;
      if (checked && (!record.expect_mc || record.mc_taken) && !test_failed)
        recovered[record.array][record.class_index]++;
      if (record.expect_mc && !record.mc_taken) begin
        $error("inject: no machine check for the injection at cycle %0d (%08h)", record.cycle, record.addr);
        test_failed = 1;
      end
    end
    for (int array = 0; array < ARRAYS; array++) begin
      for (int class_index = 0; class_index < 2; class_index++) begin
        if (counts[array][class_index] != 0)
          $display("inject: %-10s %-6s injected %0d, events checked %0d, recovered %0d", names[array],
                   array == ARRAY_AXI ? "slverr" : class_index == CLASS_SINGLE ? "single" : "double",
                   counts[array][class_index],
                   events_ok[array][class_index], recovered[array][class_index]);
      end
    end
    $display("inject: %0d marks, %0d injections, %0d skipped, %0d repeated events, DMEM banks %0d %0d %0d %0d %0d %0d %0d %0d",
             inj_marks, inj_records.size(), inj_skipped, inj_repeats, inj_bank_hits[0], inj_bank_hits[1],
             inj_bank_hits[2], inj_bank_hits[3], inj_bank_hits[4], inj_bank_hits[5], inj_bank_hits[6],
             inj_bank_hits[7]);
    either_flushed = either_lines.size();
    if (either_taken + either_flushed != 0)
      $display("inject: poisoned lines of random injections: %0d machine checks, %0d read first by a flushed fetch",
               either_taken, either_flushed);
    if (inj_tag_others != 0) $display("inject: %0d L2 tag events named another request of the set", inj_tag_others);
    if (random_cycles) begin
      int per_trigger[TRIGGERS];
      foreach (per_trigger[t]) per_trigger[t] = 0;
      foreach (inj_records[i]) if (inj_records[i].trigger >= 0) per_trigger[inj_records[i].trigger]++;
      for (int t = 0; t < TRIGGERS; t++)
        $display("inject: trigger %-6s injected %0d, skipped %0d", trigger_name(t), per_trigger[t], cyc_skipped[t]);
      if (cyc_repairs_missed != 0)
        $display("inject: %0d repair triggers armed and not seen", cyc_repairs_missed);
    end
    if (inj_marks != 0 && inj_records.size() == 0) begin
      $error("inject: the program asked for injections and none was made");
      test_failed = 1;
    end
  endtask

  initial begin
    int seed_value;
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1;
    inj_rng_state   = mix64(64'(seed_value));
    random_cycles   = $test$plusargs("random_cycles");
    // marks leave room for the injections at random cycles
    if (!$value$plusargs("inject_percent=%d", inj_percent)) inj_percent = random_cycles ? 25 : 60;
    if (!$value$plusargs("event_limit=%d", inj_event_limit)) inj_event_limit = 40000;
    inj_passes      = 0;
    inj_functions   = 1;
    inj_table_read  = 0;
    inj_active      = 0;
    inj_marks       = 0;
    inj_repeats     = 0;
    inj_skipped     = 0;
    inj_tag_others  = 0;
    inj_trigger     = -1;
    cyc_pass        = 0;
    cyc_function    = -1;
    cyc_trigger     = -1;
    cyc_countdown   = 0;
    cyc_store_cycle = -100;
    cyc_repair      = 0;
    cyc_repairs_missed = 0;
    foreach (cyc_skipped[i]) cyc_skipped[i] = 0;
    inj_optional    = 0;
    inj_wrong_path  = 0;
    inj_mc_either   = 0;
    either_bus_left = 0;
    either_taken    = 0;
    either_flushed  = 0;
    lock_way        = 0;
    lock_set        = 0;
    lock_addr       = 'x;
    foreach (inj_bank_hits[i]) inj_bank_hits[i] = 0;
    inject_checker();
  end
