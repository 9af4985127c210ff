// =============================================================================
// rdn_l2_state.v : L2 line state array, forwarding and invalidate walk
// =============================================================================

module rdn_l2_state #(
    parameter SETS  = 512,
    parameter SET_W = 9,
    parameter WAYS  = 4
) (
    input clk,
    input rst_n,

    // read for the request entering B
    input             rd_en,
    input [SET_W-1:0] rd_set,

    // set of the request in B and its forwarded word
    input  [ SET_W-1:0] b_set,
    output [4*WAYS-1:0] b_word,
    output              b_single,
    output              b_double,
    output [       7:0] b_synd,

    // write from C or the poison mark of E
    input              wr_en,
    input [ SET_W-1:0] wr_set,
    input [4*WAYS-1:0] wr_word,

    // every write of this cycle, walk included
    output              upd_en,
    output [ SET_W-1:0] upd_set,
    output [4*WAYS-1:0] upd_word,

    // invalidate walk
    input              walk_start,
    input              walk_force,
    input              walk_ack,
    output             walk_busy,
    output             walk_done,
    output             walk_visit,
    output [SET_W-1:0] walk_set,
    output [ WAYS-1:0] walk_keep,
    output             walk_single,
    output             walk_double,
    output [      7:0] walk_synd
);

  localparam WORD_W = 4 * WAYS;
  localparam CHECK_W = 7;
  localparam ENTRY_W = WORD_W + CHECK_W;
  localparam [SET_W-1:0] LAST_SET = {SET_W{1'b1}};

  // ===========================================================================
  // Walk control
  // ===========================================================================
  // After reset the walk writes zero to every set without reading. An
  // invalidate walk reads one set a cycle and writes it in the next.
  reg              run_reg;
  reg              clear_reg;
  reg              force_reg;
  reg  [SET_W-1:0] next_set_reg;
  reg              visit_reg;
  reg  [SET_W-1:0] visit_set_reg;
  reg              done_reg;
  wire             walk_read;

  assign walk_read = run_reg && !clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg      <= 1'b1;
      clear_reg    <= 1'b1;
      force_reg    <= 1'b0;
      next_set_reg <= {SET_W{1'b0}};
      visit_reg    <= 1'b0;
      done_reg     <= 1'b0;
    end else begin
      if (walk_start && !run_reg) begin
        run_reg      <= 1'b1;
        clear_reg    <= 1'b0;
        force_reg    <= walk_force;
        next_set_reg <= {SET_W{1'b0}};
      end else if (run_reg) begin
        next_set_reg <= next_set_reg + 1'b1;
        if (next_set_reg == LAST_SET) run_reg <= 1'b0;
      end
      visit_reg <= walk_read;
      if (visit_reg && (visit_set_reg == LAST_SET)) done_reg <= 1'b1;
      else if (walk_ack) done_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    visit_set_reg <= next_set_reg;
  end

  assign walk_busy = run_reg || visit_reg;
  assign walk_done = done_reg;

  // ===========================================================================
  // Array
  // ===========================================================================
  // Writes are registered and land one cycle after they are made.
  reg                w1_valid_reg;
  reg  [  SET_W-1:0] w1_set_reg;
  reg  [ WORD_W-1:0] w1_word_reg;
  reg                w2_valid_reg;
  reg  [  SET_W-1:0] w2_set_reg;
  reg  [ WORD_W-1:0] w2_word_reg;
  wire [CHECK_W-1:0] w1_check;
  wire [ENTRY_W-1:0] entry;
  wire               ram_rd_en;
  wire [  SET_W-1:0] ram_rd_set;

  assign ram_rd_en  = walk_read || rd_en;
  assign ram_rd_set = walk_read ? next_set_reg : rd_set;

  rdn_secded7_enc #(
      .DATA_W(WORD_W)
  ) u_enc (
      .data (w1_word_reg),
      .check(w1_check)
  );

  rdn_ram_1r1w #(
      .DEPTH (SETS),
      .WIDTH (ENTRY_W),
      .ADDR_W(SET_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_set),
      .rd_data(entry),
      .wr_en  (w1_valid_reg),
      .wr_addr(w1_set_reg),
      .wr_data({w1_check, w1_word_reg})
  );

  // ===========================================================================
  // Read result
  // ===========================================================================
  // The read misses the writes made in its own cycle and the cycle before,
  // which are still in the write registers.
  reg                b_fresh_reg;
  reg  [  SET_W-1:0] read_set_reg;
  wire [ WORD_W-1:0] fixed;
  wire [CHECK_W-1:0] syndrome;
  wire               err_single;
  wire               err_double;
  reg  [ WORD_W-1:0] read_word;
  reg                read_single;
  reg                read_double;

  always @(posedge clk) begin
    if (!rst_n) b_fresh_reg <= 1'b0;
    else b_fresh_reg <= rd_en;
    if (ram_rd_en) read_set_reg <= ram_rd_set;
  end

  rdn_secded7_dec #(
      .DATA_W(WORD_W)
  ) u_dec (
      .data          (entry[WORD_W-1:0]),
      .check         (entry[ENTRY_W-1:WORD_W]),
      .data_corrected(fixed),
      .syndrome      (syndrome),
      .err_single    (err_single),
      .err_double    (err_double)
  );

  always @(*) begin
    read_word   = err_double ? {WORD_W{1'b0}} : fixed;
    read_single = err_single;
    read_double = err_double;
    if (w1_valid_reg && (w1_set_reg == read_set_reg)) begin
      read_word   = w1_word_reg;
      read_single = 1'b0;
      read_double = 1'b0;
    end else if (w2_valid_reg && (w2_set_reg == read_set_reg)) begin
      read_word   = w2_word_reg;
      read_single = 1'b0;
      read_double = 1'b0;
    end
  end

  // ===========================================================================
  // Walk writes
  // ===========================================================================
  reg [  WAYS-1:0] keep;
  reg [WORD_W-1:0] walk_word;

  always @(*) begin
    keep = read_word[2*WAYS+:WAYS] | read_word[3*WAYS+:WAYS];
    if (force_reg || read_double) keep = {WAYS{1'b0}};
    walk_word = read_word;
    walk_word[0+:WAYS] = read_word[0+:WAYS] & keep;
    walk_word[WAYS+:WAYS] = read_word[WAYS+:WAYS] & keep;
    if (force_reg || read_double) walk_word = {WORD_W{1'b0}};
  end

  assign walk_visit  = visit_reg;
  assign walk_set    = visit_set_reg;
  assign walk_keep   = keep;
  assign walk_single = visit_reg && read_single;
  assign walk_double = visit_reg && read_double;
  assign walk_synd   = {1'b0, syndrome};

  // ===========================================================================
  // Write merge
  // ===========================================================================
  // The walk has the array to itself, so it never meets another writer.
  reg              merge_en;
  reg [ SET_W-1:0] merge_set;
  reg [WORD_W-1:0] merge_word;

  always @(*) begin
    merge_en   = wr_en;
    merge_set  = wr_set;
    merge_word = wr_word;
    if (run_reg && clear_reg) begin
      merge_en   = 1'b1;
      merge_set  = next_set_reg;
      merge_word = {WORD_W{1'b0}};
    end else if (visit_reg) begin
      merge_en   = 1'b1;
      merge_set  = visit_set_reg;
      merge_word = walk_word;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w1_valid_reg <= 1'b0;
      w2_valid_reg <= 1'b0;
    end else begin
      w1_valid_reg <= merge_en;
      w2_valid_reg <= w1_valid_reg;
    end
  end

  always @(posedge clk) begin
    w1_set_reg  <= merge_set;
    w1_word_reg <= merge_word;
    w2_set_reg  <= w1_set_reg;
    w2_word_reg <= w1_word_reg;
  end

  assign upd_en   = merge_en;
  assign upd_set  = merge_set;
  assign upd_word = merge_word;

  // ===========================================================================
  // B word
  // ===========================================================================
  // The read result counts in the first cycle of a request in B. A request
  // held in B keeps its word and takes the writes to its set.
  reg [WORD_W-1:0] b_word_reg;
  reg              b_single_reg;
  reg              b_double_reg;
  reg [       7:0] b_synd_reg;
  reg [WORD_W-1:0] b_base;
  reg              b_base_single;
  reg              b_base_double;
  reg [       7:0] b_base_synd;
  reg [WORD_W-1:0] b_next;
  reg              b_next_single;
  reg              b_next_double;

  always @(*) begin
    if (b_fresh_reg) begin
      b_base        = read_word;
      b_base_single = read_single;
      b_base_double = read_double;
      b_base_synd   = {1'b0, syndrome};
    end else begin
      b_base        = b_word_reg;
      b_base_single = b_single_reg;
      b_base_double = b_double_reg;
      b_base_synd   = b_synd_reg;
    end
    b_next        = b_base;
    b_next_single = b_base_single;
    b_next_double = b_base_double;
    if (merge_en && (merge_set == b_set)) begin
      b_next        = merge_word;
      b_next_single = 1'b0;
      b_next_double = 1'b0;
    end
  end

  always @(posedge clk) begin
    b_word_reg   <= b_next;
    b_single_reg <= b_next_single;
    b_double_reg <= b_next_double;
    b_synd_reg   <= b_base_synd;
  end

  assign b_word   = b_next;
  assign b_single = b_next_single;
  assign b_double = b_next_double;
  assign b_synd   = b_base_synd;

endmodule
