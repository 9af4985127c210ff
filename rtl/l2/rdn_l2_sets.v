// =============================================================================
// rdn_l2_sets.v : L2 line state and replacement of the pipeline stages
// =============================================================================

module rdn_l2_sets #(
    parameter LINE_W = 26,
    parameter SETS   = 512,
    parameter SET_W  = 9,
    parameter WAYS   = 4,
    parameter WAY_W  = 2,
    parameter MSHRS  = 4,
    parameter PLRU_W = 3
) (
    input clk,
    input rst_n,

    // A and B
    input             rd_en,
    input [SET_W-1:0] rd_set,
    input [SET_W-1:0] b_set,
    input             b_load,
    input             b_inv_all,

    // C
    input               c_go,
    input               c_inv_all,
    input  [ SET_W-1:0] c_set,
    input  [  WAYS-1:0] next_valid,
    input  [  WAYS-1:0] next_refetch,
    input  [  WAYS-1:0] next_lock,
    input  [  WAYS-1:0] next_pin,
    input  [PLRU_W-1:0] next_plru,
    output [  WAYS-1:0] set_valid,
    output [  WAYS-1:0] set_refetch,
    output [  WAYS-1:0] set_lock,
    output [  WAYS-1:0] set_pin,
    output [PLRU_W-1:0] set_plru,
    output              state_single,
    output              state_double,
    output [       7:0] state_synd,

    // D and E
    input  [SET_W-1:0] d_set,
    input              d_valid,
    input              e_hold,
    input              e_first,
    input              e_read,
    input              e_double,
    input              e_wb_try,
    input  [SET_W-1:0] e_set,
    input  [WAY_W-1:0] e_way,
    output             e_poison_mark,
    output             e_write_back,

    // MSHRs
    input [       MSHRS-1:0] mshr_busy,
    input [MSHRS*LINE_W-1:0] mshr_line,
    input [ MSHRS*WAY_W-1:0] mshr_way,

    // invalidate walk
    input                  walk_start,
    input                  walk_force,
    input                  walk_ack,
    output                 walk_busy,
    output                 walk_done,
    output                 walk_visit,
    output     [SET_W-1:0] walk_set,
    output                 walk_single,
    output                 walk_double,
    output     [      7:0] walk_synd,
    output reg [MSHRS-1:0] walk_cancel
);

  // ===========================================================================
  // Stage registers
  // ===========================================================================
  reg     [  WAYS-1:0] set_valid_reg;
  reg     [  WAYS-1:0] set_refetch_reg;
  reg     [  WAYS-1:0] set_lock_reg;
  reg     [  WAYS-1:0] set_pin_reg;
  reg     [PLRU_W-1:0] set_plru_reg;
  reg                  state_single_reg;
  reg                  state_double_reg;
  reg     [       7:0] state_synd_reg;
  reg     [PLRU_W-1:0] plru_reg         [0:SETS-1];
  integer              entry;

  assign set_valid    = set_valid_reg;
  assign set_refetch  = set_refetch_reg;
  assign set_lock     = set_lock_reg;
  assign set_pin      = set_pin_reg;
  assign set_plru     = set_plru_reg;
  assign state_single = state_single_reg;
  assign state_double = state_double_reg;
  assign state_synd   = state_synd_reg;

  // ===========================================================================
  // Line state update
  // ===========================================================================
  // C writes the word of its set when the decision changes it or corrected a
  // check bit error. E marks a poisoned way refetch-pending unless C writes
  // or decides on the same set in that cycle, or the walk runs, in which
  // case the next access finds the error again.
  reg  [4*WAYS-1:0] d_word_reg;
  reg  [4*WAYS-1:0] e_word_reg;
  reg  [  WAYS-1:0] e_reserved;
  wire              e_still;
  wire [4*WAYS-1:0] c_word;
  wire [4*WAYS-1:0] c_next_word;
  wire              c_state_write;
  reg  [4*WAYS-1:0] e_poison_word;
  wire              state_wr_en;
  wire [ SET_W-1:0] state_wr_set;
  wire [4*WAYS-1:0] state_wr_word;
  wire              upd_en;
  wire [ SET_W-1:0] upd_set;
  wire [4*WAYS-1:0] upd_word;

  assign c_word = {set_pin_reg, set_lock_reg, set_refetch_reg, set_valid_reg};
  assign c_next_word = {next_pin, next_lock, next_refetch, next_valid};
  assign c_state_write = c_go && !c_inv_all &&
                         ((c_next_word != c_word) || state_single_reg || state_double_reg);


  always @(*) begin
    e_reserved = {WAYS{1'b0}};
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin
      if (mshr_busy[entry] && (mshr_line[entry*LINE_W+:SET_W] == e_set))
        e_reserved[mshr_way[entry*WAY_W+:WAY_W]] = 1'b1;
    end
  end

  wire [WAYS-1:0] e_valid_ways;
  reg  [WAYS-1:0] e_poison_valid;
  reg  [WAYS-1:0] e_poison_refetch;

  assign e_valid_ways = e_word_reg[0+:WAYS];
  assign e_still = e_valid_ways[e_way] && !e_reserved[e_way];
  assign e_poison_mark = e_first && e_read && e_double && e_still && !walk_busy &&
                         !c_state_write && !(c_go && (c_set == e_set));
  assign e_write_back = e_wb_try && e_still;

  always @(*) begin
    e_poison_valid          = e_word_reg[0+:WAYS];
    e_poison_refetch        = e_word_reg[WAYS+:WAYS];
    e_poison_valid[e_way]   = 1'b0;
    e_poison_refetch[e_way] = 1'b1;
    e_poison_word           = {e_word_reg[4*WAYS-1:2*WAYS], e_poison_refetch, e_poison_valid};
  end

  assign state_wr_en   = c_state_write || e_poison_mark;
  assign state_wr_set  = c_state_write ? c_set : e_set;
  assign state_wr_word = c_state_write ? c_next_word : e_poison_word;

  integer set_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
        plru_reg[set_index] <= {PLRU_W{1'b0}};
      end
    end else if (c_go && !c_inv_all) begin
      plru_reg[c_set] <= next_plru;
    end
  end

  // ===========================================================================
  // Line state array
  // ===========================================================================
  wire [4*WAYS-1:0] b_word;
  wire              b_state_single;
  wire              b_state_double;
  wire [       7:0] b_state_synd;
  wire [  WAYS-1:0] walk_keep;

  rdn_l2_state #(
      .SETS (SETS),
      .SET_W(SET_W),
      .WAYS (WAYS)
  ) u_state (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_en      (rd_en),
      .rd_set     (rd_set),
      .b_set      (b_set),
      .b_word     (b_word),
      .b_single   (b_state_single),
      .b_double   (b_state_double),
      .b_synd     (b_state_synd),
      .wr_en      (state_wr_en),
      .wr_set     (state_wr_set),
      .wr_word    (state_wr_word),
      .upd_en     (upd_en),
      .upd_set    (upd_set),
      .upd_word   (upd_word),
      .walk_start (walk_start),
      .walk_force (walk_force),
      .walk_ack   (walk_ack),
      .walk_busy  (walk_busy),
      .walk_done  (walk_done),
      .walk_visit (walk_visit),
      .walk_set   (walk_set),
      .walk_keep  (walk_keep),
      .walk_single(walk_single),
      .walk_double(walk_double),
      .walk_synd  (walk_synd)
  );

  // the walk cancels the fills of its set that it does not keep
  always @(*) begin
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin
      walk_cancel[entry] = walk_visit && mshr_busy[entry] &&
                           (mshr_line[entry*LINE_W+:SET_W] == walk_set) &&
                           !walk_keep[mshr_way[entry*WAY_W+:WAY_W]];
    end
  end

  // ===========================================================================
  // B: set state for C
  // ===========================================================================
  // The replacement flops are read in B, with C's write of this cycle
  // forwarded. The line state word comes forwarded from the array. A
  // request held in C or further down takes every write to its set.
  reg [PLRU_W-1:0] fwd_plru;

  always @(*) begin
    fwd_plru = plru_reg[b_set];
    if (c_go && !c_inv_all && (c_set == b_set)) fwd_plru = next_plru;
  end

  always @(posedge clk) begin
    if (b_load) begin
      set_valid_reg    <= b_word[0+:WAYS];
      set_refetch_reg  <= b_word[WAYS+:WAYS];
      set_lock_reg     <= b_word[2*WAYS+:WAYS];
      set_pin_reg      <= b_word[3*WAYS+:WAYS];
      set_plru_reg     <= fwd_plru;
      state_single_reg <= b_state_single && !b_inv_all;
      state_double_reg <= b_state_double && !b_inv_all;
      state_synd_reg   <= b_state_synd;
    end else if (upd_en && (upd_set == c_set)) begin
      set_valid_reg    <= upd_word[0+:WAYS];
      set_refetch_reg  <= upd_word[WAYS+:WAYS];
      set_lock_reg     <= upd_word[2*WAYS+:WAYS];
      set_pin_reg      <= upd_word[3*WAYS+:WAYS];
      state_single_reg <= 1'b0;
      state_double_reg <= 1'b0;
    end
  end


  always @(posedge clk) begin
    if (!e_hold && c_go) d_word_reg <= c_next_word;
    else if (upd_en && (upd_set == d_set)) d_word_reg <= upd_word;
    if (!e_hold && d_valid) begin
      e_word_reg <= (upd_en && (upd_set == d_set)) ? upd_word : d_word_reg;
    end else if (upd_en && (upd_set == e_set)) begin
      e_word_reg <= upd_word;
    end
  end

endmodule
