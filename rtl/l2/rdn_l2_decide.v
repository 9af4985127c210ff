// =============================================================================
// rdn_l2_decide.v : L2 lookup decision and next line state
// =============================================================================

module rdn_l2_decide #(
    parameter LINE_W = 26,
    parameter SET_W  = 9,
    parameter WAYS   = 4,
    parameter WAY_W  = 2,
    parameter MSHRS  = 4,
    parameter ID_W   = 2,
    parameter PLRU_W = 3
) (
    // request in C
    input [                    4:0] src,
    input [             LINE_W-1:0] line,
    input [               ID_W-1:0] mshr_index,
    input                           inv_all,
    input                           inv_line,
    input                           walk,
    input                           forced,
    input                           pin,
    input                           demand,
    input [WAYS*(LINE_W-SET_W)-1:0] tag,
    input [               WAYS-1:0] tag_single,
    input [               WAYS-1:0] tag_double,

    // line state of its set
    input [  WAYS-1:0] set_valid,
    input [  WAYS-1:0] set_refetch,
    input [  WAYS-1:0] set_lock,
    input [  WAYS-1:0] set_pin,
    input [PLRU_W-1:0] set_plru,

    // MSHRs
    input [       MSHRS-1:0] mshr_busy,
    input [MSHRS*LINE_W-1:0] mshr_line,
    input [ MSHRS*WAY_W-1:0] mshr_way,
    input [       MSHRS-1:0] mshr_no_install,
    input [       MSHRS-1:0] mshr_bus_error,
    input [       MSHRS-1:0] mshr_l1_wait,
    input [       MSHRS-1:0] mshr_lock_wait,
    input [       MSHRS-1:0] mshr_pin_wait,
    input [       MSHRS-1:0] mshr_walk_wait,
    input [       MSHRS-1:0] mshr_prefetch,
    input                    cmdq_full,

    // decision
    output reg [               WAYS-1:0] reserved,
    output     [               WAYS-1:0] tag_bad,
    output reg                           do_alloc,
    output reg [              WAY_W-1:0] alloc_way,
    output     [               ID_W-1:0] free_index,
    output                               evict,
    output     [             LINE_W-1:0] evict_line,
    output reg                           do_join,
    output     [               ID_W-1:0] match_index,
    output reg                           set_l1,
    output reg                           set_lock_wait,
    output reg                           set_pin_wait,
    output reg                           set_walk,
    output reg                           do_read,
    output reg [              WAY_W-1:0] read_way,
    output reg                           do_rsp,
    output reg                           rsp_bus,
    output reg                           verdict_retry,
    output reg                           verdict_locked,
    output reg                           verdict_fill,
    output reg                           verdict_refused,
    output reg                           do_prefetch,
    output reg                           inv_push,
    output reg                           inv_bulk,
    output reg [              MSHRS-1:0] cancel,
    output reg                           do_install,
    output reg                           do_again,
    output     [               WAYS-1:0] tag_write,
    output     [WAYS*(LINE_W-SET_W)-1:0] tag_write_tag,
    output                               tag_error,
    output     [              WAY_W-1:0] tag_event_way,
    output                               lock_lost,

    // next state of the set
    output reg [  WAYS-1:0] next_valid,
    output reg [  WAYS-1:0] next_refetch,
    output reg [  WAYS-1:0] next_lock,
    output reg [  WAYS-1:0] next_pin,
    output reg [PLRU_W-1:0] next_plru
);

  localparam TAG_W = LINE_W - SET_W;
  localparam SRC_CPL = 0;
  localparam SRC_L1 = 1;
  localparam SRC_FIX = 2;
  localparam SRC_PF = 4;
  localparam [2:0] MAX_OWNED = 3'd3;

  wire [SET_W-1:0] set;
  wire [TAG_W-1:0] tag_want;
  wire [TAG_W-1:0] tag_way[0:WAYS-1];
  integer way_index;

  assign set      = line[SET_W-1:0];
  assign tag_want = line[LINE_W-1:SET_W];

  genvar g_way;
  generate
    for (g_way = 0; g_way < WAYS; g_way = g_way + 1) begin : g_tag
      assign tag_way[g_way] = tag[g_way*TAG_W+:TAG_W];
    end
  endgenerate

  // ===========================================================================
  // Set state and MSHR match
  // ===========================================================================
  reg     [MSHRS-1:0] line_match;
  reg     [MSHRS-1:0] set_match;
  reg     [ WAYS-1:0] tag_match;
  integer             entry;

  always @(*) begin
    reserved   = {WAYS{1'b0}};
    line_match = {MSHRS{1'b0}};
    set_match  = {MSHRS{1'b0}};
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin
      set_match[entry]  = mshr_busy[entry] && (mshr_line[entry*LINE_W+:SET_W] == set);
      line_match[entry] = mshr_busy[entry] && (mshr_line[entry*LINE_W+:LINE_W] == line);
      if (set_match[entry]) reserved[mshr_way[entry*WAY_W+:WAY_W]] = 1'b1;
    end
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
      tag_match[way_index] = (tag_way[way_index] == tag_want);
    end
  end

  wire [WAYS-1:0] tag_fix;
  wire [WAYS-1:0] live_valid;
  wire [WAYS-1:0] live_refetch;
  wire [WAYS-1:0] owned;
  wire [WAYS-1:0] hit_vec;
  wire [WAYS-1:0] rp_vec;
  wire [WAYS-1:0] candidate;
  wire [WAYS-1:0] empty_candidate;

  assign tag_bad         = tag_double & (set_valid | set_refetch) & ~reserved;
  assign tag_fix         = tag_single & ~tag_double & (set_valid | set_refetch) & ~reserved;
  assign live_valid      = set_valid & ~tag_bad;
  assign live_refetch    = set_refetch & ~tag_bad;
  assign owned           = (set_lock | set_pin) & ~tag_bad;
  assign hit_vec         = live_valid & tag_match;
  assign rp_vec          = live_refetch & tag_match & ~reserved;
  assign candidate       = ~reserved & ~owned;
  assign empty_candidate = candidate & ~live_valid & ~live_refetch;

  function [WAY_W-1:0] first_way;
    input [WAYS-1:0] vector;
    integer bit_index;
    begin
      first_way = {WAY_W{1'b0}};
      for (bit_index = WAYS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (vector[bit_index]) first_way = bit_index[WAY_W-1:0];
      end
    end
  endfunction

  function [ID_W-1:0] first_mshr;
    input [MSHRS-1:0] vector;
    integer bit_index;
    begin
      first_mshr = {ID_W{1'b0}};
      for (bit_index = MSHRS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (vector[bit_index]) first_mshr = bit_index[ID_W-1:0];
      end
    end
  endfunction

  // tree pseudo-LRU that skips ways it may not replace
  function [WAY_W-1:0] plru_victim;
    input [WAYS-1:0] allowed;
    input [PLRU_W-1:0] tree;
    reg go_right;
    reg pick;
    begin
      go_right = (allowed[3] || allowed[2]) && (tree[0] || !(allowed[1] || allowed[0]));
      if (go_right) begin
        pick        = allowed[3] && (tree[2] || !allowed[2]);
        plru_victim = {1'b1, pick};
      end else begin
        pick        = allowed[1] && (tree[1] || !allowed[0]);
        plru_victim = {1'b0, pick};
      end
    end
  endfunction

  function [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] tree;
    input [WAY_W-1:0] way;
    begin
      plru_touch    = tree;
      plru_touch[0] = !way[1];
      if (way[1]) plru_touch[2] = !way[0];
      else plru_touch[1] = !way[0];
    end
  endfunction

  function [2:0] count_ways;
    input [WAYS-1:0] vector;
    begin
      count_ways = {2'd0, vector[0]} + {2'd0, vector[1]} + {2'd0, vector[2]} + {2'd0, vector[3]};
    end
  endfunction

  wire             hit;
  wire [WAY_W-1:0] hit_way;
  wire             rp;
  wire [WAY_W-1:0] rp_way;
  wire             in_mshr;
  wire [WAY_W-1:0] match_way;
  wire             match_cancelled;
  wire             any_free;
  wire             any_victim;
  wire [WAY_W-1:0] victim;
  wire             victim_evicts;
  wire [MSHRS-1:0] intent;
  wire [      2:0] owned_count;
  wire             can_own;

  assign hit = |hit_vec;
  assign hit_way = first_way(hit_vec);
  assign rp = |rp_vec;
  assign rp_way = first_way(rp_vec);
  assign in_mshr = |line_match;
  assign match_index = first_mshr(line_match);
  assign match_way = mshr_way[match_index*WAY_W+:WAY_W];
  assign match_cancelled = mshr_no_install[match_index];
  assign any_free = ~&mshr_busy;
  assign free_index = first_mshr(~mshr_busy);
  assign any_victim = |candidate;
  assign victim = (|empty_candidate) ? first_way(
      empty_candidate
  ) : plru_victim(
      candidate, set_plru
  );
  assign victim_evicts = live_valid[victim] || live_refetch[victim];

  genvar g_entry;
  generate
    for (g_entry = 0; g_entry < MSHRS; g_entry = g_entry + 1) begin : g_intent
      assign intent[g_entry] = set_match[g_entry] &&
          (mshr_lock_wait[g_entry] || mshr_pin_wait[g_entry]) &&
          !owned[mshr_way[g_entry*WAY_W+:WAY_W]];
    end
  endgenerate

  assign owned_count = count_ways(owned) + count_ways(intent);
  assign can_own     = owned_count < MAX_OWNED;

  // ===========================================================================
  // Decision
  // ===========================================================================
  reg              do_touch;
  reg  [WAY_W-1:0] touch_way;
  reg              grant_own;
  reg  [WAY_W-1:0] own_way;
  reg  [ WAYS-1:0] inv_ways;
  reg              do_keep;
  reg              do_release;
  reg              alloc_keep;

  wire [WAY_W-1:0] cpl_way;
  wire             cpl_owned;
  wire             cpl_ok;
  wire             cpl_l1_wait;

  assign cpl_way     = mshr_way[mshr_index*WAY_W+:WAY_W];
  assign cpl_owned   = set_lock[cpl_way] || set_pin[cpl_way];
  assign cpl_ok      = !mshr_bus_error[mshr_index] && !mshr_no_install[mshr_index];
  assign cpl_l1_wait = mshr_l1_wait[mshr_index];

  // a prefetch fill that failed is read again for the requesters that joined it
  wire cpl_again = mshr_prefetch[mshr_index] && mshr_bus_error[mshr_index] &&
      (mshr_l1_wait[mshr_index] || mshr_walk_wait[mshr_index]);

  always @(*) begin
    do_alloc        = 1'b0;
    alloc_way       = victim;
    alloc_keep      = 1'b0;
    do_join         = 1'b0;
    set_l1          = 1'b0;
    set_lock_wait   = 1'b0;
    set_pin_wait    = 1'b0;
    set_walk        = 1'b0;
    do_read         = 1'b0;
    read_way        = hit_way;
    do_rsp          = 1'b0;
    rsp_bus         = 1'b0;
    do_touch        = 1'b0;
    touch_way       = hit_way;
    grant_own       = 1'b0;
    own_way         = hit_way;
    verdict_retry   = 1'b0;
    verdict_locked  = 1'b0;
    verdict_fill    = 1'b0;
    verdict_refused = 1'b0;
    do_prefetch     = 1'b0;
    inv_push        = 1'b0;
    inv_bulk        = 1'b0;
    inv_ways        = {WAYS{1'b0}};
    cancel          = {MSHRS{1'b0}};
    do_install      = 1'b0;
    do_again        = 1'b0;
    do_keep         = 1'b0;
    do_release      = 1'b0;

    if (src[SRC_CPL] && cpl_again) begin
      do_again = 1'b1;
    end else if (src[SRC_CPL]) begin
      // install the fill, keep a locked way refetch-pending, or release it
      do_install = cpl_ok;
      do_keep    = !cpl_ok && !mshr_no_install[mshr_index] && cpl_owned;
      do_release = !cpl_ok && !do_keep;
      do_touch   = cpl_ok;
      touch_way  = cpl_way;
      do_rsp     = cpl_l1_wait;
      rsp_bus    = mshr_bus_error[mshr_index];
      do_read    = cpl_l1_wait && !mshr_bus_error[mshr_index];
      read_way   = cpl_way;
    end else if (src[SRC_L1]) begin
      if (in_mshr) begin
        if (match_cancelled) begin
          verdict_retry = 1'b1;
        end else begin
          do_join = 1'b1;
          set_l1  = 1'b1;
        end
      end else if (hit) begin
        do_read     = 1'b1;
        do_rsp      = 1'b1;
        do_touch    = 1'b1;
        do_prefetch = demand;
      end else if (rp) begin
        if (any_free) begin
          do_alloc   = 1'b1;
          alloc_way  = rp_way;
          alloc_keep = 1'b1;
          set_l1     = 1'b1;
        end else begin
          verdict_retry = 1'b1;
        end
      end else if (any_free && any_victim) begin
        do_alloc    = 1'b1;
        set_l1      = 1'b1;
        do_prefetch = demand;
      end else begin
        verdict_retry = 1'b1;
      end
    end else if (src[SRC_FIX]) begin
      if (!in_mshr && rp) begin
        if (any_free) begin
          do_alloc   = 1'b1;
          alloc_way  = rp_way;
          alloc_keep = 1'b1;
        end else begin
          verdict_retry = 1'b1;
        end
      end
    end else if (src[SRC_PF]) begin
      if (!in_mshr && !hit && !rp && any_free && any_victim) do_alloc = 1'b1;
    end else if (walk) begin
      // lock walker, by hit or by fill
      if (in_mshr) begin
        if (match_cancelled) begin
          verdict_retry = 1'b1;
        end else if (owned[match_way] || intent[match_index] || can_own) begin
          do_join       = 1'b1;
          set_lock_wait = !pin;
          set_pin_wait  = pin;
          set_walk      = 1'b1;
          verdict_fill  = 1'b1;
        end else begin
          verdict_refused = 1'b1;
        end
      end else if (hit) begin
        if (owned[hit_way] || can_own) begin
          grant_own      = 1'b1;
          do_read        = 1'b1;
          verdict_locked = 1'b1;
        end else begin
          verdict_refused = 1'b1;
        end
      end else if (rp) begin
        if (!(owned[rp_way] || can_own)) begin
          verdict_refused = 1'b1;
        end else if (any_free) begin
          do_alloc      = 1'b1;
          alloc_way     = rp_way;
          alloc_keep    = 1'b1;
          set_lock_wait = !pin;
          set_pin_wait  = pin;
          set_walk      = 1'b1;
          verdict_fill  = 1'b1;
        end else begin
          verdict_retry = 1'b1;
        end
      end else if (!can_own) begin
        verdict_refused = 1'b1;
      end else if (any_free && any_victim) begin
        do_alloc      = 1'b1;
        set_lock_wait = !pin;
        set_pin_wait  = pin;
        set_walk      = 1'b1;
        verdict_fill  = 1'b1;
      end else begin
        verdict_retry = 1'b1;
      end
    end else if (inv_line) begin
      if (cmdq_full) begin
        verdict_retry = 1'b1;
      end else begin
        inv_push = 1'b1;
        inv_ways = (hit_vec | rp_vec) & (forced ? {WAYS{1'b1}} : ~owned);
        if (in_mshr && (forced || !owned[match_way])) cancel = line_match;
      end
    end else if (inv_all) begin
      if (cmdq_full) begin
        verdict_retry = 1'b1;
      end else begin
        inv_push = 1'b1;
        inv_bulk = 1'b1;
      end
    end

    if (do_alloc) begin
      do_touch  = 1'b1;
      touch_way = alloc_way;
    end
  end


  always @(*) begin
    next_valid   = set_valid & ~tag_bad;
    next_refetch = set_refetch & ~tag_bad;
    next_lock    = set_lock & ~tag_bad;
    next_pin     = set_pin & ~tag_bad;
    next_plru    = do_touch ? plru_touch(set_plru, touch_way) : set_plru;

    if (do_alloc) begin
      next_valid[alloc_way]   = 1'b0;
      next_refetch[alloc_way] = 1'b0;
      if (!alloc_keep) begin
        next_lock[alloc_way] = 1'b0;
        next_pin[alloc_way]  = 1'b0;
      end
    end

    if (grant_own) begin
      if (pin) next_pin[own_way] = 1'b1;
      else next_lock[own_way] = 1'b1;
    end

    if (do_install) begin
      next_valid[cpl_way]   = 1'b1;
      next_refetch[cpl_way] = 1'b0;
      if (mshr_lock_wait[mshr_index]) next_lock[cpl_way] = 1'b1;
      if (mshr_pin_wait[mshr_index]) next_pin[cpl_way] = 1'b1;
    end
    if (do_keep) begin
      next_valid[cpl_way]   = 1'b0;
      next_refetch[cpl_way] = 1'b1;
    end
    if (do_release) begin
      next_valid[cpl_way]   = 1'b0;
      next_refetch[cpl_way] = 1'b0;
      next_lock[cpl_way]    = 1'b0;
      next_pin[cpl_way]     = 1'b0;
    end

    // invalidate of one line; a forced one also unlocks a way being refetched
    next_valid   = next_valid & ~inv_ways;
    next_refetch = next_refetch & ~inv_ways;
    next_lock    = next_lock & ~inv_ways;
    next_pin     = next_pin & ~inv_ways;
    if (inv_line && inv_push && forced && in_mshr) begin
      next_lock[match_way] = 1'b0;
      next_pin[match_way]  = 1'b0;
    end
  end


  // ===========================================================================
  // Side effects
  // ===========================================================================
  assign evict      = do_alloc && !alloc_keep && victim_evicts;
  assign evict_line = {tag_way[victim], set};

  // tag corrections and the tag of a completed fill
  generate
    for (g_way = 0; g_way < WAYS; g_way = g_way + 1) begin : g_tag_write
      assign tag_write[g_way] = tag_fix[g_way] || (src[SRC_CPL] && do_install && (cpl_way == g_way));
      assign tag_write_tag[g_way*TAG_W+:TAG_W] = src[SRC_CPL] ? line[LINE_W-1:SET_W] : tag_way[g_way];
    end
  endgenerate

  assign tag_error     = (tag_bad | tag_fix) != {WAYS{1'b0}};
  assign tag_event_way = first_way((tag_bad != {WAYS{1'b0}}) ? tag_bad : tag_fix);
  assign lock_lost     = ((set_lock | set_pin) & tag_bad) != {WAYS{1'b0}};

endmodule
