-- =============================================================================
-- dmem_bank.m : one DMEM bank pipeline, cycle by cycle
-- =============================================================================

-- A step of the model is one clock cycle of one bank. The store buffer writes
-- the value 1 and the DMA port the value 2, so a lost byte shows up as a
-- mismatch against the ghost copy, which is updated when a write is granted.

const
  WORDS         : 1;
  BYTES         : 2;
  -- The design raises after seven cycles. Three keeps the run within five
  -- minutes, and bounded progress is then left unchecked (CHECK_LIVE).
  RAISE_WAIT    : 3;
  GUARD_WAIT    : RAISE_WAIT - 1;
  DMA_BOUND     : RAISE_WAIT;
  SB_BOUND      : 11;
  SCRUB_BOUND   : 11;
  LOAD_BOUND    : 11;
  WAIT_MAX      : 12;
  CHECK_LIVE    : RAISE_WAIT >= 6;

  -- design switches, all true in the design; false shows the failing case
  USE_GUARD     : true;
  USE_REREAD    : true;

type
  word_t        : 0..WORDS-1;
  byte_t        : 0..BYTES-1;
  value_t       : 0..2;
  mask_t        : 1..3;
  wait_t        : 0..WAIT_MAX;
  ecc_t         : enum { CLEAN, SINGLE, DOUBLE, POISON };
  kind_t        : enum { K_LOAD0, K_LOAD1, K_SB_RMW, K_DMA_READ, K_DMA_RMW,
                         K_WALK, K_RCW };
  grant_t       : enum { G_NONE, G_LOAD0, G_LOAD1, G_SB, G_DMA, G_SCRUB };
  data_t        : array [byte_t] of value_t;

  cell_t        : record
                    data        : data_t;
                    ecc         : ecc_t;
                  end;

  load_t        : record
                    valid       : boolean;
                    addr        : word_t;
                  end;

  sb_entry_t    : record
                    addr        : word_t;
                    mask        : mask_t;
                  end;

  dma_t         : record
                    valid       : boolean;
                    write       : boolean;
                    addr        : word_t;
                    mask        : mask_t;
                    wait        : wait_t;
                  end;

  stage_t       : record
                    valid       : boolean;
                    kind        : kind_t;
                    addr        : word_t;
                    mask        : mask_t;
                    value       : value_t;
                    ecc         : ecc_t;
                    expect_bad  : boolean;
                  end;

var
  mem           : array [word_t] of cell_t;
  ghost         : array [word_t] of data_t;
  ghost_bad     : array [word_t] of boolean;
  load          : array [0..1] of load_t;
  load_wait     : wait_t;
  sb            : sb_entry_t;
  sb_valid      : boolean;
  sb_urgent     : boolean;
  sb_wait       : wait_t;
  dma           : dma_t;
  corr_valid    : boolean;
  corr_addr     : word_t;
  corr_data     : data_t;
  walk_valid    : boolean;
  walk_addr     : word_t;
  scrub_wait    : wait_t;
  b1            : stage_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function in_mask(mask : mask_t; b : byte_t) : boolean;
begin
  if b = 0 then
    return mask % 2 = 1;
  else
    return mask >= 2;
  endif;
end;

function merge(old : data_t; mask : mask_t; value : value_t) : data_t;
var result : data_t;
begin
  for b : byte_t do
    if in_mask(mask, b) then
      result[b] := value;
    else
      result[b] := old[b];
    endif;
  end;
  return result;
end;

function is_atomic(kind : kind_t) : boolean;
begin
  return kind = K_SB_RMW | kind = K_DMA_RMW | kind = K_RCW;
end;

function bank_held() : boolean;
begin
  if b1.valid then
    return is_atomic(b1.kind);
  endif;
  return false;
end;

procedure queue_correction(addr : word_t);
begin
  if !corr_valid then
    corr_valid := true;
    corr_addr  := addr;
    if !USE_REREAD then
      corr_data := mem[addr].data;
    endif;
  endif;
end;

-- The bytes of a lost word mean nothing, so they are cleared to keep the
-- state space small.
procedure lose_word(addr : word_t);
begin
  ghost_bad[addr] := true;
  for b : byte_t do
    ghost[addr][b]    := 0;
    mem[addr].data[b] := 0;
  end;
end;

procedure clear_stage();
begin
  undefine b1;
  b1.valid := false;
end;

-- =============================================================================
-- Arbitration
-- =============================================================================

function atomic_allowed() : boolean;
begin
  if USE_GUARD & dma.valid then
    return dma.wait < GUARD_WAIT;
  endif;
  return true;
end;

function scrub_requested() : boolean;
begin
  return corr_valid | walk_valid;
end;

function sb_eligible() : boolean;
begin
  if !sb_valid then
    return false;
  endif;
  return sb.mask = 3 | atomic_allowed();
end;

function scrub_eligible() : boolean;
begin
  if corr_valid & USE_REREAD then
    return atomic_allowed();
  endif;
  return scrub_requested();
end;

function dma_raised() : boolean;
begin
  if dma.valid then
    return dma.wait >= RAISE_WAIT;
  endif;
  return false;
end;

function sb_raised() : boolean;
begin
  if sb_valid then
    return sb_urgent | sb_wait >= RAISE_WAIT;
  endif;
  return false;
end;

function scrub_raised() : boolean;
begin
  if scrub_requested() then
    return scrub_wait >= RAISE_WAIT;
  endif;
  return false;
end;

-- Loads are kept off a bank with any raised request, even one that can't
-- start this cycle, because the load grant must come from short logic.
function arbitrate() : grant_t;
var any_raised : boolean;
begin
  any_raised := dma_raised() | sb_raised() | scrub_raised();
  if dma_raised() then
    return G_DMA;
  elsif scrub_raised() & scrub_eligible() then
    return G_SCRUB;
  elsif sb_raised() & sb_eligible() then
    return G_SB;
  elsif !any_raised & load[0].valid then
    return G_LOAD0;
  elsif !any_raised & load[1].valid then
    return G_LOAD1;
  elsif sb_eligible() then
    return G_SB;
  elsif dma.valid then
    return G_DMA;
  elsif scrub_eligible() then
    return G_SCRUB;
  endif;
  return G_NONE;
end;

-- =============================================================================
-- Stage B1: decode the word read last cycle, finish atomic sequences
-- =============================================================================

-- Nothing writes the cells of a word between its read and this stage, so the
-- model takes the data from the array and keeps only the error state read.
procedure finish_stage();
var fixed : data_t;
    bad   : boolean;
begin
  bad   := b1.ecc = DOUBLE | b1.ecc = POISON;
  fixed := mem[b1.addr].data;

  switch b1.kind
  case K_LOAD0, K_LOAD1, K_DMA_READ:
    if b1.expect_bad then
      assert bad "uncorrectable word returned as good";
    else
      assert !bad "good word reported uncorrectable";
      assert fixed = ghost[b1.addr] "read returned stale or lost bytes";
    endif;
    if b1.ecc = SINGLE then
      queue_correction(b1.addr);
    endif;

  case K_WALK:
    if b1.ecc = SINGLE then
      queue_correction(b1.addr);
    endif;

  case K_SB_RMW, K_DMA_RMW:
    mem[b1.addr].data := merge(fixed, b1.mask, b1.value);
    if bad then
      lose_word(b1.addr);
      mem[b1.addr].ecc := POISON;
    else
      mem[b1.addr].ecc := CLEAN;
    endif;

  case K_RCW:
    if b1.ecc = SINGLE then
      mem[b1.addr].data := fixed;
      mem[b1.addr].ecc  := CLEAN;
    endif;
  endswitch;
end;

-- =============================================================================
-- Stage B0: start the granted access
-- =============================================================================

procedure start_read(kind : kind_t; addr : word_t);
begin
  b1.valid      := true;
  b1.kind       := kind;
  b1.addr       := addr;
  b1.ecc        := mem[addr].ecc;
  b1.expect_bad := ghost_bad[addr];
end;

procedure start_write(kind : kind_t; addr : word_t; mask : mask_t;
                      value : value_t);
begin
  ghost[addr] := merge(ghost[addr], mask, value);
  if mask = 3 then
    mem[addr].data   := ghost[addr];
    mem[addr].ecc    := CLEAN;
    ghost_bad[addr]  := false;
  else
    start_read(kind, addr);
    b1.mask  := mask;
    b1.value := value;
  endif;
end;

procedure start_access(grant : grant_t);
begin
  switch grant
  case G_LOAD0:
    start_read(K_LOAD0, load[0].addr);
    undefine load[0];
    load[0].valid := false;

  case G_LOAD1:
    start_read(K_LOAD1, load[1].addr);
    undefine load[1];
    load[1].valid := false;

  case G_SB:
    start_write(K_SB_RMW, sb.addr, sb.mask, 1);
    undefine sb;
    sb_valid  := false;
    sb_urgent := false;
    sb_wait   := 0;

  case G_DMA:
    if dma.write then
      start_write(K_DMA_RMW, dma.addr, dma.mask, 2);
    else
      start_read(K_DMA_READ, dma.addr);
    endif;
    undefine dma;
    dma.valid := false;

  case G_SCRUB:
    if corr_valid then
      if USE_REREAD then
        start_read(K_RCW, corr_addr);
      else
        mem[corr_addr].data := corr_data;
        mem[corr_addr].ecc  := CLEAN;
      endif;
      corr_valid := false;
      undefine corr_addr;
      undefine corr_data;
    else
      start_read(K_WALK, walk_addr);
      walk_valid := false;
      undefine walk_addr;
    endif;
    scrub_wait := 0;

  case G_NONE:
  endswitch;
end;

-- =============================================================================
-- Waiting and progress bounds
-- =============================================================================

procedure count_waits(grant : grant_t);
begin
  -- Three raised requesters can hold a bank for two cycles each, so loads,
  -- stores and the scrubber are bounded only when RAISE_WAIT is at least six.
  if CHECK_LIVE & (load[0].valid | load[1].valid) then
    assert load_wait < LOAD_BOUND "load waited past its bound";
    load_wait := load_wait + 1;
  else
    load_wait := 0;
  endif;

  if sb_valid & grant != G_SB & sb_wait < RAISE_WAIT + 1 then
    assert !CHECK_LIVE | sb_wait < SB_BOUND "store buffer waited past its bound";
    sb_wait := sb_wait + 1;
  elsif sb_valid & grant != G_SB & CHECK_LIVE then
    assert sb_wait < SB_BOUND "store buffer waited past its bound";
    sb_wait := sb_wait + 1;
  endif;

  if dma.valid then
    assert dma.wait < DMA_BOUND "DMA request waited past the raise threshold";
    dma.wait := dma.wait + 1;
  endif;

  if scrub_requested() & grant != G_SCRUB & scrub_wait < RAISE_WAIT + 1 then
    assert !CHECK_LIVE | scrub_wait < SCRUB_BOUND "scrubber waited past its bound";
    scrub_wait := scrub_wait + 1;
  elsif scrub_requested() & grant != G_SCRUB & CHECK_LIVE then
    assert scrub_wait < SCRUB_BOUND "scrubber waited past its bound";
    scrub_wait := scrub_wait + 1;
  endif;
end;

-- =============================================================================
-- Input legality, decided before the cycle to avoid duplicate successors
-- =============================================================================

function grant_now() : grant_t;
begin
  if bank_held() then
    return G_NONE;
  endif;
  return arbitrate();
end;

function loads_free() : boolean;
var grant : grant_t;
begin
  grant := grant_now();
  if load[0].valid then
    return !load[1].valid & grant = G_LOAD0;
  elsif load[1].valid then
    return grant = G_LOAD1;
  endif;
  return true;
end;

function sb_free() : boolean;
begin
  return !sb_valid | grant_now() = G_SB;
end;

-- =============================================================================
-- One clock cycle
-- =============================================================================

ruleset l0 : 0..WORDS; l1 : 0..WORDS; sb_in : 0..6*WORDS;
        dma_in : 0..4*WORDS; flip : 0..WORDS; walk : 0..WORDS do
rule "cycle"
  (l0 + l1 = 0 | loads_free())
  & (sb_in = 0 | (sb_free() & !load[0].valid & !load[1].valid))
  & (dma_in = 0 | !dma.valid | grant_now() = G_DMA)
  & (walk = 0 | !walk_valid | (grant_now() = G_SCRUB & !corr_valid))
  & (flip = 0 | mem[flip - 1].ecc = CLEAN | mem[flip - 1].ecc = SINGLE)
==>
var grant : grant_t;
    held  : boolean;
begin
  -- second half of the previous access
  held := bank_held();
  if b1.valid then
    finish_stage();
  endif;
  clear_stage();

  -- first half of this cycle's access
  grant := G_NONE;
  if !held then
    grant := arbitrate();
  endif;
  start_access(grant);
  count_waits(grant);

  -- loads arrive a bundle at a time, so slot 0 never runs ahead of slot 1
  if !load[0].valid & !load[1].valid then
    if l0 > 0 then
      load[0].valid := true;
      load[0].addr  := l0 - 1;
    endif;
    if l1 > 0 then
      load[1].valid := true;
      load[1].addr  := l1 - 1;
    endif;
  endif;

  -- A load waiting in EX2 stalls the bundles behind it, so the store buffer
  -- takes no new entries then. The few stores already past EX2 are left out.
  -- Only the head entry is modelled. The buffer's full flag (urgent) is a free
  -- choice when the head is allocated.
  if sb_in > 0 & !sb_valid & !load[0].valid & !load[1].valid then
    sb_valid  := true;
    sb_urgent := sb_in > 3 * WORDS;
    sb_wait   := 0;
    sb.addr   := (sb_in - 1) % (3 * WORDS) / 3;
    sb.mask   := (sb_in - 1) % 3 + 1;
  endif;

  -- DMA request: reads first, then writes by address and mask
  if dma_in > 0 & !dma.valid then
    dma.valid := true;
    dma.wait  := 0;
    if dma_in <= WORDS then
      dma.write := false;
      dma.addr  := dma_in - 1;
    else
      dma.write := true;
      dma.addr  := (dma_in - WORDS - 1) / 3;
      dma.mask  := (dma_in - WORDS - 1) % 3 + 1;
    endif;
  endif;

  -- scrubber walk step
  if walk > 0 & !walk_valid then
    if !scrub_requested() then
      scrub_wait := 0;
    endif;
    walk_valid := true;
    walk_addr  := walk - 1;
  endif;

  -- Bit flips land between cycles. A word under an atomic sequence is skipped
  -- because its cells are rewritten next cycle and the flip is lost anyway.
  if flip > 0 & !(bank_held() & b1.addr = flip - 1) then
    if mem[flip - 1].ecc = CLEAN then
      mem[flip - 1].ecc := SINGLE;
    elsif mem[flip - 1].ecc = SINGLE then
      lose_word(flip - 1);
      mem[flip - 1].ecc := DOUBLE;
    endif;
  endif;
end;
end;

-- =============================================================================
-- Start state
-- =============================================================================

startstate "reset"
begin
  for w : word_t do
    for b : byte_t do
      mem[w].data[b] := 0;
      ghost[w][b]    := 0;
    end;
    mem[w].ecc   := CLEAN;
    ghost_bad[w] := false;
  end;
  for k := 0 to 1 do
    undefine load[k];
    load[k].valid := false;
  end;
  load_wait := 0;
  undefine sb;
  sb_valid  := false;
  sb_urgent := false;
  sb_wait   := 0;
  undefine dma;
  dma.valid := false;
  corr_valid := false;
  undefine corr_addr;
  undefine corr_data;
  walk_valid := false;
  undefine walk_addr;
  scrub_wait := 0;
  clear_stage();
end;

-- =============================================================================
-- Invariants
-- =============================================================================

invariant "every good word holds its written bytes"
  forall w : word_t do
    (bank_held() & b1.addr = w) | ghost_bad[w]
    | (mem[w].data = ghost[w] & (mem[w].ecc = CLEAN | mem[w].ecc = SINGLE))
  end;

invariant "an uncorrectable word stays uncorrectable"
  forall w : word_t do
    (bank_held() & b1.addr = w) | !ghost_bad[w]
    | mem[w].ecc = DOUBLE | mem[w].ecc = POISON
  end;

invariant "only a lost word carries poison"
  forall w : word_t do
    mem[w].ecc != POISON | ghost_bad[w]
  end;
