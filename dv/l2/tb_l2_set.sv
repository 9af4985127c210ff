// =============================================================================
// tb_l2_set.sv : two sources meeting on one L2 set
// =============================================================================

`include "rdn_defs.vh"
`include "rdn_l2_regs.vh"

module tb_l2_set;

  localparam int CYCLE_LIMIT = 3000000;
  localparam int SPREAD = 4;

  `include "tb_l2_bench.svh"

  // ===========================================================================
  // Sources
  // ===========================================================================
  // demand, prefetch, lock walker, invalidate and fill completion
  localparam int SRC_D = 0;
  localparam int SRC_P = 1;
  localparam int SRC_W = 2;
  localparam int SRC_I = 3;
  localparam int SRC_F = 4;

  // priority in stage A when two arrive together, lower first
  function automatic int rank(int source);
    case (source)
      SRC_F:   return 0;
      SRC_D:   return 1;
      SRC_W:   return 2;
      SRC_I:   return 2;
      default: return 3;
    endcase
  endfunction

  function automatic string source_name(int source);
    case (source)
      SRC_D:   return "demand";
      SRC_P:   return "prefetch";
      SRC_W:   return "walker";
      SRC_I:   return "invalidate";
      default: return "completion";
    endcase
  endfunction

  // ===========================================================================
  // One case
  // ===========================================================================
  int        set;
  bit [25:0] fill_line;
  bit [25:0] fill_line2;
  bit [25:0] pf_line;
  int        cmd_mark;
  int        hit_count[5][5][-SPREAD-4:SPREAD+4];
  int        case_count;
  int        case_errors;

  function automatic bit [25:0] target(int source, int variant, int other, bit second);
    bit has_f;
    bit has_p;
    has_f = (source == SRC_F) || (other == SRC_F);
    has_p = (source == SRC_P) || (other == SRC_P);
    if (source == SRC_F) return second ? fill_line2 : fill_line;
    if (source == SRC_P) return pf_line;
    if (variant == 0) return has_f ? fill_line : has_p ? pf_line : line_of(set, 2);
    case (source)
      SRC_D:   return (variant == 1) ? line_of(set, 2) : line_of(set, 10);
      SRC_W:   return (variant == 1) ? line_of(set, 3) : line_of(set, 11);
      default: return line_of(set, 4);
    endcase
  endfunction

  // forced invalidate, then four fills: ways 0 to 3 in order, tree 000
  // whatever it held before
  task automatic setup_set(bit need_f, bit need_f2, bit need_p);
    bit [31:0] status;
    cache_cmd(`RDN_L2_OP_INV_ALL, 1'b1, 0, 0, status);
    set_prefetch(1'b0);
    for (int tag = 1; tag <= 4; tag++) fetch(line_of(set, tag));
    if (need_f) fetch(fill_line - 1);
    if (need_f2) fetch(fill_line2 - 1);
    if (need_p) fetch(pf_line - 1);
    quiesce();
    model_clear(3'b000);
    for (int tag = 1; tag <= 4; tag++) begin
      m_way[tag-1].valid = 1'b1;
      m_way[tag-1].line  = line_of(set, tag);
    end
    line_reads.delete();
    last_order.delete();
    cmd_mark = cmd_log.size();

    // prefetches whose last beats are held
    if (need_f || need_f2 || need_p) set_prefetch(1'b1);
    if (need_f) begin
      line_hold[fill_line] = 1'b1;
      fetch(fill_line - 1);
      model_prefetch(fill_line);
    end
    if (need_f2) begin
      line_hold[fill_line2] = 1'b1;
      fetch(fill_line2 - 1);
      model_prefetch(fill_line2);
    end
    repeat (AXI_LATENCY + 8) @(negedge clk);
  endtask

  // trigger of one source for stage A at cycle `entry`, and the cycle it
  // entered as measured
  task automatic trigger(int source, bit [25:0] line, longint entry, output longint entered);
    longint taken;
    case (source)
      SRC_D: begin
        l1_request_at(line, `RDN_L1_REQ_DEMAND, entry, taken);
        entered = taken;
        wait_response();
      end
      SRC_P: begin
        l1_request_at(line - 1, `RDN_L1_REQ_DEMAND, entry - lead_p, taken);
        entered = taken + lead_p;
        wait_response();
      end
      SRC_W: begin
        cmd_start_at(`RDN_L2_OP_LOCK_L2, 1'b0, line, line, entry - lead_w, taken);
        entered = taken + lead_w;
      end
      SRC_I: begin
        cmd_start_at(`RDN_L2_OP_INV_RANGE, 1'b0, line, line, entry - lead_i, taken);
        entered = taken + lead_i;
      end
      default: begin
        longint release_cycle;
        release_cycle = entry - lead_f;
        line_release[line] = release_cycle;
        while (line_hold.exists(line) && (cycle < release_cycle + 400)) @(negedge clk);
        if (line_hold.exists(line)) begin
          `TB_FAIL(("held fill of %h never ended", line))
          line_hold.delete(line);
        end
        entered = line_last_at[line] + lead_f;
      end
    endcase
  endtask

  function automatic void model_apply(int source, bit [25:0] line);
    case (source)
      SRC_D:   model_demand(line);
      SRC_P:   model_prefetch(line);
      SRC_W:   model_lock(line);
      SRC_I: begin
        model_invalidate(line, 1'b0);
        m_evict.push_back(line);
      end
      default: model_complete(line);
    endcase
  endfunction

  function automatic bit same_lines(bit [25:0] left[$], bit [25:0] right[$]);
    if (left.size() != right.size()) return 1'b0;
    foreach (left[index]) if (left[index] != right[index]) return 1'b0;
    return 1'b1;
  endfunction

  // L1 line invalidates of the set against the model, and reads of its lines
  task automatic check_state(string what);
    bit [25:0] seen[$];
    bit [25:0] want[$];
    bit [25:0] lines[$];
    for (int index = cmd_mark; index < cmd_log.size(); index++) begin
      if ((cmd_log[index].op == `RDN_L1_CMD_INV_LINE) && (cmd_log[index].line[8:0] == 9'(set))) begin
        seen.push_back(cmd_log[index].line);
        if (cmd_log[index].force_bit) `TB_FAIL(("%s: forced line invalidate sent to L1", what))
      end
    end
    want = m_evict;
    seen.sort();
    want.sort();
    if (!same_lines(seen, want)) `TB_FAIL(("%s: L1 told to drop %p, expected %p", what, seen, want))
    foreach (line_reads[line]) if (line[8:0] == 9'(set)) lines.push_back(line);
    foreach (m_reads[line]) if (!line_reads.exists(line)) lines.push_back(line);
    foreach (lines[index]) begin
      int want_reads;
      want_reads = m_reads.exists(lines[index]) ? m_reads[lines[index]] : 0;
      if (reads_of(lines[index]) != want_reads)
        `TB_FAIL(("%s: line %h read %0d times, expected %0d", what, lines[index],
                  reads_of(lines[index]), want_reads))
    end
  endtask

  // completions of the fills that the pair started, in the order their last
  // beats were taken
  int completed_mark;

  task automatic apply_completions();
    for (int index = completed_mark; index < last_order.size(); index++)
    if (last_order[index][8:0] == 9'(set)) model_complete(last_order[index]);
    completed_mark = last_order.size();
  endtask

  task automatic probe(string what);
    bit [31:0] status;
    bit [25:0] held[$];
    bit [25:0] locked[$];
    bit [25:0] fresh;

    set_prefetch(1'b0);
    completed_mark = last_order.size();

    // the victim of a new line
    fresh = line_of(set, 30);
    fetch(fresh);
    quiesce();
    model_demand(fresh);
    apply_completions();
    check_state({what, ", victim"});

    // every line the model holds hits, and the next new line evicts the
    // way the tree then points at
    for (int way = 0; way < 4; way++) if (m_way[way].valid) held.push_back(m_way[way].line);
    foreach (held[index]) begin
      fetch(held[index]);
      model_demand(held[index]);
    end
    fresh = line_of(set, 31);
    fetch(fresh);
    quiesce();
    model_demand(fresh);
    apply_completions();
    check_state({what, ", held lines"});

    // a plain invalidate of everything leaves only the locked lines
    cache_cmd(`RDN_L2_OP_INV_ALL, 1'b0, 0, 0, status);
    model_invalidate_all(1'b0);
    for (int way = 0; way < 4; way++) if (m_way[way].valid) locked.push_back(m_way[way].line);
    foreach (locked[index]) begin
      fetch(locked[index]);
      model_demand(locked[index]);
    end
    fetch(line_of(set, 2));
    quiesce();
    model_demand(line_of(set, 2));
    apply_completions();
    check_state({what, ", locks"});
  endtask

  task automatic run_case(int first, int second, int variant, int spread);
    bit     [25:0] line_first;
    bit     [25:0] line_second;
    longint        entry;
    longint        entered_first;
    longint        entered_second;
    int            spacing;
    int            errors_before;
    string         what;

    errors_before = errors;
    set        = 16 + 3 * (case_count % 160);
    fill_line  = line_of(set, 8);
    fill_line2 = line_of(set, 12);
    pf_line    = line_of(set, 9);
    line_first  = target(first, variant, second, 1'b0);
    line_second = target(second, variant, first, first == SRC_F);
    setup_set((first == SRC_F) || (second == SRC_F), (first == SRC_F) && (second == SRC_F),
              (first == SRC_P) || (second == SRC_P));
    completed_mark = last_order.size();

    entry = cycle + 40;
    fork
      trigger(first, line_first, entry, entered_first);
      trigger(second, line_second, entry + spread, entered_second);
    join
    quiesce();

    // the model takes the two in the order they reached stage A
    spacing = int'(entered_second - entered_first);
    if ((spacing > 0) || ((spacing == 0) && (rank(first) <= rank(second)))) begin
      model_apply(first, line_first);
      model_apply(second, line_second);
    end else begin
      model_apply(second, line_second);
      model_apply(first, line_first);
    end
    apply_completions();
    what = $sformatf("%s %h then %s %h at %0d (variant %0d)", source_name(first), line_first,
                     source_name(second), line_second, spacing, variant);
    check_state(what);
    $display("%s: %s", what, model_text());
    probe(what);
    if ((spacing >= -SPREAD - 4) && (spacing <= SPREAD + 4)) hit_count[first][second][spacing]++;
    case_count++;
    if (errors != errors_before) begin
      case_errors++;
      $display("case failed: %s | model %s", what, model_text());
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  // Pairs that the ports can bring within three cycles of each other. L1
  // has one request outstanding and the prefetcher follows an L1 request,
  // so demand and prefetch never meet that close, and the control window
  // runs one command at a time.
  int pairs[9][2] = '{
      '{SRC_D, SRC_W},
      '{SRC_D, SRC_I},
      '{SRC_D, SRC_F},
      '{SRC_P, SRC_W},
      '{SRC_P, SRC_I},
      '{SRC_P, SRC_F},
      '{SRC_W, SRC_F},
      '{SRC_I, SRC_F},
      '{SRC_F, SRC_F}
  };

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    calibrate();

    foreach (pairs[index]) begin
      for (int variant = 0; variant < 3; variant++) begin
        if ((pairs[index][0] == SRC_F) && (pairs[index][1] == SRC_F) && (variant != 0)) continue;
        for (int spread = -SPREAD; spread <= SPREAD; spread++)
        run_case(pairs[index][0], pairs[index][1], variant, spread);
      end
    end

    // every pair in both orders at one, two and three cycles
    foreach (pairs[index]) begin
      for (int spacing = -3; spacing <= 3; spacing++) begin
        if (spacing == 0) continue;
        if ((pairs[index][0] == SRC_F) && (pairs[index][1] == SRC_F) && (spacing < 0)) continue;
        if (hit_count[pairs[index][0]][pairs[index][1]][spacing] == 0)
          `TB_FAIL(("%s and %s never met %0d cycles apart", source_name(pairs[index][0]),
                    source_name(pairs[index][1]), spacing))
      end
    end
    if (ev_lock_lost != 0) `TB_FAIL(("%0d locks reported lost", ev_lock_lost))
    if (ev_other != 0) `TB_FAIL(("%0d data, tag or bus error events", ev_other))

    $display("%0d cases, %0d failed", case_count, case_errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
