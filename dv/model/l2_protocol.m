-- =============================================================================
-- l2_protocol.m : L1, L2 and AXI fill and lock protocol
-- =============================================================================

-- Two lines share one set of two ways, so one way is lockable. Each MSHR owns
-- one AXI read ID. Every channel holds one message, and a message that its
-- receiver does not expect is an error.

const
  LINES : 2;
  WAYS  : 2;
  MSHRS : 2;

type
  line_t   : 0 .. LINES - 1;
  way_t    : 0 .. WAYS - 1;
  mshr_t   : 0 .. MSHRS - 1;
  count_t  : 0 .. WAYS;

  data_t   : enum { DATA_GOOD, DATA_BAD };
  status_t : enum { ST_GOOD, ST_POISONED, ST_BUS_ERROR };
  kind_t   : enum { REQ_DEMAND, REQ_REFETCH, REQ_LOCK };
  resp_t   : enum { RESP_OKAY, RESP_SLVERR };
  op_t     : enum { CMD_INV_ALL, CMD_INV_LINE, CMD_LOCK_LINE };

  -- L2 way: FILL is reserved by an MSHR, REFETCH keeps tag, lock and pin
  -- after an uncorrectable data error until the refetch is allocated
  way_state_t : enum { WAY_INVALID, WAY_VALID, WAY_FILL, WAY_REFETCH };

  way_rec_t : record
    state : way_state_t;
    tag   : line_t;
    lock  : boolean;
    pin   : boolean;
    data  : data_t;
  end;

  mshr_rec_t : record
    busy       : boolean;
    line       : line_t;
    way        : way_t;
    ar_sent    : boolean;
    no_install : boolean;
    l1_wait    : boolean;
    l1_kind    : kind_t;
    lock_wait  : boolean;
    pin_wait   : boolean;
  end;

  l1_line_t : enum { L1_INVALID, L1_VALID, L1_LOCKED, L1_LOCKED_REFETCH };

  l1_req_msg_t : record
    valid : boolean;
    line  : line_t;
    kind  : kind_t;
  end;

  l1_rsp_msg_t : record
    valid  : boolean;
    line   : line_t;
    status : status_t;
    data   : data_t;
  end;

  l1_cmd_msg_t : record
    valid : boolean;
    op    : op_t;
    line  : line_t;
    force : boolean;
  end;

  r_msg_t : record
    valid : boolean;
    resp  : resp_t;
  end;

  walker_state_t : enum { WALK_IDLE, WALK_LOOKUP, WALK_FILL, WALK_L1_CMD,
                          WALK_L1_WAIT };

var
  -- L2 array and MSHRs
  way   : array [way_t] of way_rec_t;
  mshr  : array [mshr_t] of mshr_rec_t;

  -- L1 with one request outstanding
  l1_line       : array [line_t] of l1_line_t;
  l1_busy       : boolean;
  l1_busy_line  : line_t;
  l1_busy_kind  : kind_t;
  l1_no_install : boolean;

  -- channels
  l1_req  : l1_req_msg_t;
  l1_rsp  : l1_rsp_msg_t;
  l1_cmd  : l1_cmd_msg_t;
  l1_done : boolean;
  cmd_out : boolean;
  ar      : array [mshr_t] of boolean;
  r       : array [mshr_t] of r_msg_t;

  -- lock walker, one line per command
  walk_state  : walker_state_t;
  walk_line   : line_t;
  walk_for_l1 : boolean;

  -- ghost state for the checks
  l2_locked     : array [line_t] of boolean;
  pin_lost      : array [line_t] of boolean;
  inv_pending   : array [line_t] of boolean;
  errors_left   : 0 .. 2;

-- =============================================================================
-- helpers
-- =============================================================================

function holds_line(l : line_t) : boolean;
begin
  return exists w : way_t do
    way[w].state != WAY_INVALID & way[w].tag = l endexists;
end;

function mshr_for(l : line_t) : boolean;
begin
  return exists m : mshr_t do mshr[m].busy & mshr[m].line = l endexists;
end;

function free_mshr() : boolean;
begin
  return exists m : mshr_t do !mshr[m].busy endexists;
end;

function owned_ways() : count_t;
var n : count_t;
begin
  n := 0;
  for w : way_t do
    if way[w].state != WAY_INVALID & (way[w].lock | way[w].pin) then
      n := n + 1;
    endif;
  endfor;
  for m : mshr_t do
    if mshr[m].busy & (mshr[m].lock_wait | mshr[m].pin_wait) &
       !(way[mshr[m].way].lock | way[mshr[m].way].pin) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- a victim is invalid, or valid or refetch-pending without lock or pin
function victim_ok(w : way_t) : boolean;
begin
  return way[w].state = WAY_INVALID |
         ((way[w].state = WAY_VALID | way[w].state = WAY_REFETCH) &
          !way[w].lock & !way[w].pin);
end;

-- eviction of a held line needs the L1 command channel for its invalidate
function victim_usable(w : way_t) : boolean;
begin
  return victim_ok(w) & (way[w].state = WAY_INVALID | !cmd_out);
end;

procedure clear_way(w : way_t);
begin
  way[w].state := WAY_INVALID;
  way[w].lock  := false;
  way[w].pin   := false;
  undefine way[w].tag;
  undefine way[w].data;
end;

procedure free(m : mshr_t);
begin
  mshr[m].busy := false;
  undefine mshr[m].line;
  undefine mshr[m].way;
  undefine mshr[m].ar_sent;
  undefine mshr[m].no_install;
  undefine mshr[m].l1_wait;
  undefine mshr[m].l1_kind;
  undefine mshr[m].lock_wait;
  undefine mshr[m].pin_wait;
end;

procedure allocate(m : mshr_t; l : line_t; w : way_t);
begin
  assert !mshr[m].busy "allocation of a busy MSHR";
  assert !mshr_for(l) "second MSHR for one line";
  if way[w].state = WAY_VALID | way[w].state = WAY_REFETCH then
    if way[w].tag != l then
      -- inclusion: the evicted line leaves L1 too
      assert !cmd_out "eviction without a command slot";
      cmd_out      := true;
      l1_cmd.valid := true;
      l1_cmd.op    := CMD_INV_LINE;
      l1_cmd.line  := way[w].tag;
      l1_cmd.force := false;
      inv_pending[way[w].tag] := true;
    endif;
  endif;
  if !(way[w].state = WAY_REFETCH & way[w].tag = l) then
    way[w].lock := false;
    way[w].pin  := false;
  endif;
  way[w].state := WAY_FILL;
  way[w].tag   := l;
  undefine way[w].data;
  mshr[m].busy       := true;
  mshr[m].line       := l;
  mshr[m].way        := w;
  mshr[m].ar_sent    := false;
  mshr[m].no_install := false;
  mshr[m].l1_wait    := false;
  mshr[m].lock_wait  := false;
  mshr[m].pin_wait   := false;
end;

procedure send_l1(l : line_t; s : status_t; d : data_t);
begin
  assert l1_busy & l1_busy_line = l "L1 response without a request";
  assert !l1_rsp.valid "second L1 response in flight";
  l1_rsp.valid  := true;
  l1_rsp.line   := l;
  l1_rsp.status := s;
  l1_rsp.data   := d;
end;

-- walker bookkeeping once its line is resident or given up
procedure walker_settle(ok : boolean);
begin
  if ok & walk_for_l1 then
    walk_state := WALK_L1_CMD;
  else
    walk_state := WALK_IDLE;
    undefine walk_line;
    undefine walk_for_l1;
  endif;
end;

procedure grant_lock(w : way_t; for_l1 : boolean);
begin
  if for_l1 then
    way[w].pin := true;
    pin_lost[way[w].tag] := false;
  else
    way[w].lock := true;
    l2_locked[way[w].tag] := true;
  endif;
end;

-- =============================================================================
-- start
-- =============================================================================

startstate
begin
  for w : way_t do
    clear_way(w);
  endfor;
  for m : mshr_t do
    free(m);
    ar[m] := false;
    r[m].valid := false;
    undefine r[m].resp;
  endfor;
  for l : line_t do
    l1_line[l]       := L1_INVALID;
    l2_locked[l]     := false;
    pin_lost[l]      := false;
    inv_pending[l]   := false;
  endfor;
  l1_busy := false;
  undefine l1_busy_line;
  undefine l1_busy_kind;
  undefine l1_no_install;
  l1_req.valid := false;
  undefine l1_req.line;
  undefine l1_req.kind;
  l1_rsp.valid := false;
  undefine l1_rsp.line;
  undefine l1_rsp.status;
  undefine l1_rsp.data;
  l1_cmd.valid := false;
  undefine l1_cmd.op;
  undefine l1_cmd.line;
  undefine l1_cmd.force;
  l1_done     := false;
  cmd_out     := false;
  walk_state  := WALK_IDLE;
  undefine walk_line;
  undefine walk_for_l1;
  errors_left := 2;
end;

-- =============================================================================
-- L1
-- =============================================================================

procedure l1_send(l : line_t; k : kind_t);
begin
  l1_busy       := true;
  l1_busy_line  := l;
  l1_busy_kind  := k;
  l1_no_install := false;
  l1_req.valid  := true;
  l1_req.line   := l;
  l1_req.kind   := k;
end;

ruleset l : line_t do

  rule "L1 demand miss"
    !l1_busy & l1_line[l] = L1_INVALID
  ==>
    l1_send(l, REQ_DEMAND);
  end;

  -- a parity error invalidates the line and fetches it again into its way
  rule "L1 parity error"
    !l1_busy & errors_left > 0 &
    (l1_line[l] = L1_VALID | l1_line[l] = L1_LOCKED)
  ==>
    errors_left := errors_left - 1;
    if l1_line[l] = L1_LOCKED then
      l1_line[l] := L1_LOCKED_REFETCH;
    else
      l1_line[l] := L1_INVALID;
    endif;
    l1_send(l, REQ_REFETCH);
  end;

  rule "L1 fetch of a refetch-pending locked line"
    !l1_busy & l1_line[l] = L1_LOCKED_REFETCH
  ==>
    l1_send(l, REQ_REFETCH);
  end;

end;

rule "L1 takes response"
  l1_rsp.valid
==>
  assert l1_busy & l1_rsp.line = l1_busy_line "response for no request";
  if l1_rsp.status = ST_GOOD then
    assert l1_rsp.data = DATA_GOOD "good status on bad data";
    if !l1_no_install then
      if l1_busy_kind = REQ_LOCK | l1_line[l1_busy_line] = L1_LOCKED_REFETCH then
        l1_line[l1_busy_line] := L1_LOCKED;
      else
        l1_line[l1_busy_line] := L1_VALID;
      endif;
    endif;
  endif;
  if l1_busy_kind = REQ_LOCK then
    l1_done := true;
  endif;
  l1_busy := false;
  undefine l1_busy_line;
  undefine l1_busy_kind;
  undefine l1_no_install;
  l1_rsp.valid := false;
  undefine l1_rsp.line;
  undefine l1_rsp.status;
  undefine l1_rsp.data;
end;

procedure l1_invalidate(l : line_t; force : boolean);
begin
  if l1_line[l] = L1_VALID | force then
    l1_line[l] := L1_INVALID;
  endif;
  -- an invalidate that meets the outstanding fill keeps it out of the array,
  -- except the refetch of a locked way when not forced
  if l1_busy & l1_busy_line = l &
     (force | l1_line[l] != L1_LOCKED_REFETCH) then
    l1_no_install := true;
  endif;
end;

rule "L1 takes invalidate"
  l1_cmd.valid & l1_cmd.op != CMD_LOCK_LINE
==>
  if l1_cmd.op = CMD_INV_ALL then
    for l : line_t do
      l1_invalidate(l, l1_cmd.force);
    endfor;
  else
    l1_invalidate(l1_cmd.line, l1_cmd.force);
    inv_pending[l1_cmd.line] := false;
  endif;
  assert !l1_done "stray command done";
  l1_done := true;
  l1_cmd.valid := false;
  undefine l1_cmd.op;
  undefine l1_cmd.line;
  undefine l1_cmd.force;
end;

rule "L1 takes lock command"
  l1_cmd.valid & l1_cmd.op = CMD_LOCK_LINE & !l1_busy
==>
  l1_send(l1_cmd.line, REQ_LOCK);
  l1_cmd.valid := false;
  undefine l1_cmd.op;
  undefine l1_cmd.line;
  undefine l1_cmd.force;
end;

rule "L2 takes command done"
  l1_done
==>
  assert cmd_out "done without a command";
  l1_done := false;
  cmd_out := false;
  if walk_state = WALK_L1_WAIT then
    walker_settle(false);
  endif;
end;

-- =============================================================================
-- L2 lookup of an L1 request
-- =============================================================================

rule "L2 lookup of L1 request"
  l1_req.valid
==>
  alias l : l1_req.line do
  if exists m : mshr_t do mshr[m].busy & mshr[m].line = l & mshr[m].no_install endexists then
    -- wait until a fill that an invalidate met has gone
  elsif exists m : mshr_t do mshr[m].busy & mshr[m].line = l endexists then
    -- join the fill already in flight
    for m : mshr_t do
      if mshr[m].busy & mshr[m].line = l then
        assert !mshr[m].l1_wait "second L1 join";
        mshr[m].l1_wait := true;
        mshr[m].l1_kind := l1_req.kind;
      endif;
    endfor;
    l1_req.valid := false;
  elsif exists w : way_t do way[w].state = WAY_VALID & way[w].tag = l endexists then
    for w : way_t do
      if way[w].state = WAY_VALID & way[w].tag = l then
        send_l1(l, ST_GOOD, way[w].data);
      endif;
    endfor;
    l1_req.valid := false;
  else
    -- miss or refetch-pending: allocate if an MSHR and a way are free
    if free_mshr() then
      if exists w : way_t do way[w].state = WAY_REFETCH & way[w].tag = l endexists then
        for w : way_t do
          if way[w].state = WAY_REFETCH & way[w].tag = l then
            for m : mshr_t do
              if !mshr[m].busy & l1_req.valid then
                allocate(m, l, w);
                mshr[m].l1_wait := true;
                mshr[m].l1_kind := l1_req.kind;
                l1_req.valid := false;
              endif;
            endfor;
          endif;
        endfor;
      else
        for w : way_t do
          if victim_usable(w) & l1_req.valid then
            for m : mshr_t do
              if !mshr[m].busy & l1_req.valid then
                allocate(m, l, w);
                mshr[m].l1_wait := true;
                mshr[m].l1_kind := l1_req.kind;
                l1_req.valid := false;
              endif;
            endfor;
          endif;
        endfor;
      endif;
    endif;
  endif;
  if !l1_req.valid then
    undefine l1_req.line;
    undefine l1_req.kind;
  endif;
  endalias;
end;

-- an uncorrectable data error on a hit poisons the response and leaves the
-- way refetch-pending with its tag, lock and pin
rule "L2 lookup of L1 request, data error"
  l1_req.valid & errors_left > 0 & !mshr_for(l1_req.line) &
  exists w : way_t do way[w].state = WAY_VALID & way[w].tag = l1_req.line endexists
==>
  errors_left := errors_left - 1;
  for w : way_t do
    if way[w].state = WAY_VALID & way[w].tag = l1_req.line then
      way[w].state := WAY_REFETCH;
      way[w].data  := DATA_BAD;
      send_l1(l1_req.line, ST_POISONED, DATA_BAD);
    endif;
  endfor;
  l1_req.valid := false;
  undefine l1_req.line;
  undefine l1_req.kind;
end;

-- an uncorrectable tag error loses the way, and a lost lock is reported;
-- the line address is gone, so L1 drops its unlocked lines to stay included
ruleset w : way_t do
  rule "L2 tag error"
    errors_left > 0 & !cmd_out &
    (way[w].state = WAY_VALID | way[w].state = WAY_REFETCH)
  ==>
    errors_left := errors_left - 1;
    if way[w].pin then
      pin_lost[way[w].tag] := true;
    endif;
    if way[w].lock then
      l2_locked[way[w].tag] := false;
    endif;
    clear_way(w);
    cmd_out      := true;
    l1_cmd.valid := true;
    l1_cmd.op    := CMD_INV_ALL;
    l1_cmd.force := false;
    undefine l1_cmd.line;
  end;
end;

-- the L2 starts the refetch of a poisoned way by itself
ruleset w : way_t; m : mshr_t do
  rule "L2 refetch of a poisoned way"
    way[w].state = WAY_REFETCH & !mshr[m].busy & !mshr_for(way[w].tag)
  ==>
    allocate(m, way[w].tag, w);
  end;
end;

-- next-line prefetch, dropped unless an MSHR and a way are free
ruleset l : line_t; w : way_t; m : mshr_t do
  rule "L2 prefetch"
    !holds_line(l) & !mshr_for(l) & !mshr[m].busy & victim_usable(w)
  ==>
    allocate(m, l, w);
  end;
end;

-- =============================================================================
-- AXI
-- =============================================================================

ruleset m : mshr_t do

  rule "L2 issues AR"
    mshr[m].busy & !mshr[m].ar_sent
  ==>
    assert !ar[m] & !r[m].valid "ID reused while in flight";
    mshr[m].ar_sent := true;
    ar[m] := true;
  end;

  rule "memory answers OKAY"
    ar[m]
  ==>
    ar[m] := false;
    r[m].valid := true;
    r[m].resp  := RESP_OKAY;
  end;

  rule "memory answers SLVERR"
    ar[m] & errors_left > 0
  ==>
    errors_left := errors_left - 1;
    ar[m] := false;
    r[m].valid := true;
    r[m].resp  := RESP_SLVERR;
  end;

  rule "L2 takes R"
    r[m].valid & (!mshr[m].l1_wait | !l1_rsp.valid)
  ==>
    assert mshr[m].busy & mshr[m].ar_sent "R for an idle ID";
    alias e : mshr[m]; x : way[mshr[m].way] do
    assert x.state = WAY_FILL & x.tag = e.line "reserved way lost";

    -- install, or release the way
    if r[m].resp = RESP_OKAY & !e.no_install then
      x.state := WAY_VALID;
      x.data  := DATA_GOOD;
      if e.lock_wait then
        grant_lock(e.way, false);
      endif;
      if e.pin_wait then
        grant_lock(e.way, true);
      endif;
    elsif r[m].resp = RESP_SLVERR & !e.no_install & (x.lock | x.pin) then
      x.state := WAY_REFETCH;
      x.data  := DATA_BAD;
    else
      if x.lock then
        l2_locked[x.tag] := false;
      endif;
      clear_way(e.way);
    endif;

    -- requesters, each exactly once
    if e.l1_wait then
      if r[m].resp = RESP_OKAY then
        send_l1(e.line, ST_GOOD, DATA_GOOD);
      else
        send_l1(e.line, ST_BUS_ERROR, DATA_BAD);
      endif;
    endif;
    if (e.lock_wait | e.pin_wait) & walk_state = WALK_FILL & walk_line = e.line then
      walker_settle(r[m].resp = RESP_OKAY & !e.no_install);
    endif;
    endalias;

    free(m);
    r[m].valid := false;
    undefine r[m].resp;
  end;

end;

-- =============================================================================
-- cache control
-- =============================================================================

ruleset f : boolean do
  rule "invalidate all"
    !cmd_out & walk_state = WALK_IDLE
  ==>
    for w : way_t do
      if f | !(way[w].lock | way[w].pin) then
        if way[w].state = WAY_VALID | way[w].state = WAY_REFETCH then
          if way[w].lock then
            l2_locked[way[w].tag] := false;
          endif;
          clear_way(w);
        endif;
      endif;
    endfor;
    -- fills in flight complete without installing
    for m : mshr_t do
      if mshr[m].busy then
        if f | !(way[mshr[m].way].lock | way[mshr[m].way].pin) then
          mshr[m].no_install := true;
          mshr[m].lock_wait  := false;
          mshr[m].pin_wait   := false;
        endif;
      endif;
    endfor;
    cmd_out      := true;
    l1_cmd.valid := true;
    l1_cmd.op    := CMD_INV_ALL;
    l1_cmd.force := f;
    undefine l1_cmd.line;
  end;
end;

ruleset l : line_t; t : boolean do
  rule "preload and lock"
    walk_state = WALK_IDLE
  ==>
    walk_state  := WALK_LOOKUP;
    walk_line   := l;
    walk_for_l1 := t;
  end;
end;

rule "walker lookup"
  walk_state = WALK_LOOKUP
==>
var
  ln     : line_t;
  for_l1 : boolean;
  found  : boolean;
  ok     : boolean;
begin
  ln     := walk_line;
  for_l1 := walk_for_l1;
  found  := false;
  ok     := false;
  if mshr_for(ln) then
    for m : mshr_t do
      if mshr[m].busy & mshr[m].line = ln & !mshr[m].no_install then
        found := true;
        if owned_ways() < WAYS - 1 |
           way[mshr[m].way].lock | way[mshr[m].way].pin then
          mshr[m].pin_wait  := mshr[m].pin_wait | for_l1;
          mshr[m].lock_wait := mshr[m].lock_wait | !for_l1;
          ok := true;
        endif;
      endif;
    endfor;
    -- a fill that an invalidate met is waited out
    if found then
      if ok then
        walk_state := WALK_FILL;
      else
        walker_settle(false);
      endif;
    endif;
  elsif exists w : way_t do way[w].state = WAY_VALID & way[w].tag = ln endexists then
    for w : way_t do
      if way[w].state = WAY_VALID & way[w].tag = ln then
        if way[w].lock | way[w].pin | owned_ways() < WAYS - 1 then
          grant_lock(w, for_l1);
          ok := true;
        endif;
      endif;
    endfor;
    walker_settle(ok);
  elsif owned_ways() >= WAYS - 1 &
        !exists w : way_t do way[w].state = WAY_REFETCH & way[w].tag = ln &
                             (way[w].lock | way[w].pin) endexists then
    -- refused: the set has no lockable way left
    walker_settle(false);
  elsif free_mshr() then
    for w : way_t do
      if way[w].state = WAY_REFETCH & way[w].tag = ln & !found then
        for m : mshr_t do
          if !mshr[m].busy & !found then
            allocate(m, ln, w);
            mshr[m].lock_wait := !for_l1;
            mshr[m].pin_wait  := for_l1;
            found := true;
          endif;
        endfor;
      endif;
    endfor;
    for w : way_t do
      if victim_usable(w) & !found then
        for m : mshr_t do
          if !mshr[m].busy & !found then
            allocate(m, ln, w);
            mshr[m].lock_wait := !for_l1;
            mshr[m].pin_wait  := for_l1;
            found := true;
          endif;
        endfor;
      endif;
    endfor;
    if found then
      walk_state := WALK_FILL;
    endif;
  endif;
end;

rule "walker sends L1 lock"
  walk_state = WALK_L1_CMD & !cmd_out
==>
  cmd_out      := true;
  l1_cmd.valid := true;
  l1_cmd.op    := CMD_LOCK_LINE;
  l1_cmd.line  := walk_line;
  l1_cmd.force := false;
  walk_state   := WALK_L1_WAIT;
end;

-- =============================================================================
-- checks
-- =============================================================================

-- a granted lock stays on its line until a forced invalidate or a reported
-- tag error removes it
invariant "locked line kept"
  forall l : line_t do
    l2_locked[l] ->
      exists w : way_t do
        way[w].state != WAY_INVALID & way[w].tag = l & way[w].lock endexists
  endforall;

invariant "lock within the set limit"
  owned_ways() <= WAYS - 1;

-- an L1-locked line is pinned in L2 unless a reported error or a forced
-- invalidate on its way to L1 removed the pin
invariant "L1 lock pinned in L2"
  forall l : line_t do
    (l1_line[l] = L1_LOCKED | l1_line[l] = L1_LOCKED_REFETCH) ->
      (exists w : way_t do
         way[w].state != WAY_INVALID & way[w].tag = l & way[w].pin endexists |
       pin_lost[l] |
       (l1_cmd.valid & l1_cmd.op = CMD_INV_ALL & l1_cmd.force))
  endforall;

-- inclusion: a valid L1 line is held by L2 or its invalidate is on the way
invariant "L1 included in L2"
  forall l : line_t do
    l1_line[l] = L1_VALID ->
      (holds_line(l) | inv_pending[l] |
       (l1_cmd.valid & l1_cmd.op = CMD_INV_ALL))
  endforall;

invariant "one MSHR per line"
  forall m : mshr_t do forall n : mshr_t do
    (m != n & mshr[m].busy & mshr[n].busy) -> mshr[m].line != mshr[n].line
  endforall endforall;

invariant "reserved way held"
  forall m : mshr_t do
    mshr[m].busy ->
      (way[mshr[m].way].state = WAY_FILL & way[mshr[m].way].tag = mshr[m].line)
  endforall;

liveness "L1 request served"
  !l1_busy;

liveness "MSHRs drain"
  forall m : mshr_t do !mshr[m].busy endforall;

liveness "walker finishes"
  walk_state = WALK_IDLE;
