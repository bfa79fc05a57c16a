-- I-cache fill protocol: MSHRs, AXI AR and R beats, merging, reservation, FENCE.I.
--
-- One demand block sits at F2 at a time and needs one line or, when it
-- crosses, two lines in consecutive sets. Run-ahead requests (demand class)
-- and call-graph prefetches (prefetch class) allocate MSHRs beside it. The
-- memory returns the two beats of every outstanding ID in order, with the
-- IDs interleaved in any order and any beat answered OKAY or SLVERR.

const
  MSHRS: 2;
  WAYS: 2;
  SETS: 2;
  LINES: 4;               -- lines 0, 1, 2 in set 0, line 3 in set 1
  PF_CAP: 1;              -- prefetch-class MSHRs
  BYPASS_LIMIT: 2;        -- allocations allowed past a waiting demand
  FLUSHES: 2;             -- redirects and FENCE.I per run, so that liveness
                          -- cannot be met by flushing the demand

  -- Decisions under check; set one false to see its counterexample.
  DEMAND_FIRST: true;     -- run-ahead and prefetch wait while a demand misses
  HOLD_FOR_REPLAY: true;  -- a woken demand's way stays reserved until it replays
  SKIP_STALE_WAYS: true;  -- victim choice skips ways of stale MSHRs
  KEEP_STALE_BUSY: true;  -- a stale MSHR stays busy until its last beat

type
  mshr_id: scalarset(MSHRS);
  way_id: scalarset(WAYS);
  set_id: 0..SETS-1;
  line_id: 0..LINES-1;
  slot_id: 0..1;
  beat_count: 0..2;

  mshr_state: enum {M_FREE, M_AR, M_BEATS, M_REPLAY};
  req_class: enum {C_DEMAND, C_PREFETCH};
  line_state: enum {L_LOOKUP, L_WAIT, L_REPLAY, L_HIT, L_FAULT};

  mshr_t: record
    state: mshr_state;
    line: line_id;
    way: way_id;
    class: req_class;
    stale: boolean;
    beats: beat_count;
    err: boolean;
    waited: boolean;      -- the demand at F2 waits on this fill
    early: boolean;       -- ghost: allocated before the last FENCE.I
  end;

  way_t: record
    valid: boolean;
    tag: line_id;
    early: boolean;       -- ghost: filled by an MSHR allocated before the last FENCE.I
    data: array[slot_id] of line_id;  -- ghost: line whose beat each half holds
  end;

  demand_t: record
    active: boolean;
    lines: 1..2;
    line: array[slot_id] of line_id;
    state: array[slot_id] of line_state;
    mshr: array[slot_id] of mshr_id;
    bypassed: 0..BYPASS_LIMIT+1;
  end;

var
  mshr: array[mshr_id] of mshr_t;
  cache: array[set_id] of array[way_id] of way_t;
  outstanding: array[mshr_id] of beat_count;  -- beats the memory still owes per ID
  dem: demand_t;
  flushes_left: 0..FLUSHES;

-- ---------------------------------------------------------------------------
-- HELPERS
-- ---------------------------------------------------------------------------
function set_of(l: line_id): set_id;
begin
  if l = 3 then return 1; else return 0; endif;
end;

function present(l: line_id): boolean;
begin
  return exists w: way_id do cache[set_of(l)][w].valid & cache[set_of(l)][w].tag = l endexists;
end;

function held(l: line_id): boolean;
begin
  return exists m: mshr_id do mshr[m].state != M_FREE & mshr[m].line = l endexists;
end;

function held_live(l: line_id): boolean;
begin
  return exists m: mshr_id do
    mshr[m].state != M_FREE & !mshr[m].stale & mshr[m].line = l
  endexists;
end;

function reserved(s: set_id; w: way_id): boolean;
begin
  return exists m: mshr_id do
    mshr[m].state != M_FREE & set_of(mshr[m].line) = s & mshr[m].way = w
    & (SKIP_STALE_WAYS | !mshr[m].stale)
  endexists;
end;

function prefetch_count(): 0..MSHRS;
var n: 0..MSHRS;
begin
  n := 0;
  for m: mshr_id do
    if mshr[m].state != M_FREE & mshr[m].class = C_PREFETCH then n := n + 1; endif;
  end;
  return n;
end;

-- The demand at F2 has a line that is neither present nor in a live fill,
-- so it needs an MSHR and a way of its own.
function demand_missing(): boolean;
begin
  return dem.active & exists i: slot_id do
    i < dem.lines & dem.state[i] = L_LOOKUP & !present(dem.line[i]) & !held_live(dem.line[i])
  endexists;
end;

procedure free_mshr(m: mshr_id);
begin
  undefine mshr[m];
  mshr[m].state := M_FREE;
end;

procedure allocate(m: mshr_id; l: line_id; w: way_id; c: req_class; waited: boolean);
begin
  mshr[m].state := M_AR;
  mshr[m].line := l;
  mshr[m].way := w;
  mshr[m].class := c;
  mshr[m].stale := false;
  mshr[m].beats := 0;
  mshr[m].err := false;
  mshr[m].waited := waited;
  mshr[m].early := false;
end;

-- An allocation for another line passes a demand that still needs one.
procedure note_bypass(l: line_id);
begin
  if demand_missing()
     & !exists i: slot_id do i < dem.lines & dem.line[i] = l endexists then
    dem.bypassed := dem.bypassed + 1;
    assert dem.bypassed <= BYPASS_LIMIT "demand starved by run-ahead or prefetch allocations";
  endif;
end;

-- Flush of the demand block: every redirect, FENCE.I included.
procedure flush_demand();
begin
  undefine dem;
  dem.active := false;
  for m: mshr_id do
    if mshr[m].state != M_FREE then
      mshr[m].waited := false;
      if mshr[m].state = M_REPLAY then free_mshr(m); endif;
    endif;
  end;
end;

-- ---------------------------------------------------------------------------
-- DEMAND
-- ---------------------------------------------------------------------------
ruleset l: line_id do
  rule "demand block, one line"
    !dem.active
  ==>
  begin
    undefine dem;
    dem.active := true;
    dem.lines := 1;
    dem.line[0] := l;
    dem.state[0] := L_LOOKUP;
    dem.bypassed := 0;
  end;
end;

rule "demand block crossing into the next set"
  !dem.active
==>
begin
  undefine dem;
  dem.active := true;
  dem.lines := 2;
  dem.line[0] := 2;
  dem.line[1] := 3;
  dem.state[0] := L_LOOKUP;
  dem.state[1] := L_LOOKUP;
  dem.bypassed := 0;
end;

ruleset i: slot_id do
  rule "demand lookup hits"
    dem.active & i < dem.lines & dem.state[i] = L_LOOKUP & present(dem.line[i])
  ==>
  begin
    for w: way_id do
      if cache[set_of(dem.line[i])][w].valid & cache[set_of(dem.line[i])][w].tag = dem.line[i] then
        assert cache[set_of(dem.line[i])][w].data[0] = dem.line[i]
               & cache[set_of(dem.line[i])][w].data[1] = dem.line[i] "hit returns foreign data";
      endif;
    end;
    dem.state[i] := L_HIT;
  end;

  ruleset m: mshr_id do
    -- A demand merging into a prefetch turns it into a demand fill.
    rule "demand miss merges into a busy MSHR"
      dem.active & i < dem.lines & dem.state[i] = L_LOOKUP & !present(dem.line[i])
      & mshr[m].state != M_FREE & mshr[m].state != M_REPLAY
      & !mshr[m].stale & mshr[m].line = dem.line[i]
    ==>
    begin
      dem.state[i] := L_WAIT;
      dem.mshr[i] := m;
      mshr[m].waited := true;
      mshr[m].class := C_DEMAND;
    end;

    ruleset w: way_id do
      rule "demand miss allocates"
        dem.active & i < dem.lines & dem.state[i] = L_LOOKUP & !present(dem.line[i])
        & !held(dem.line[i]) & mshr[m].state = M_FREE & !reserved(set_of(dem.line[i]), w)
      ==>
      begin
        allocate(m, dem.line[i], w, C_DEMAND, true);
        dem.state[i] := L_WAIT;
        dem.mshr[i] := m;
      end;
    end;
  end;

  rule "woken demand replays its lookup"
    dem.active & i < dem.lines & dem.state[i] = L_REPLAY
  ==>
  begin
    if present(dem.line[i]) then
      dem.state[i] := L_HIT;
      if HOLD_FOR_REPLAY then
        assert mshr[dem.mshr[i]].state = M_REPLAY "replayed fill not holding its way";
        free_mshr(dem.mshr[i]);
      endif;
    else
      error "woken demand misses again: its line was evicted before the replay";
    endif;
  end;
end;

-- The block leaves F2 with its bytes, or with a fault from the first
-- faulting line on.
rule "demand block completes"
  dem.active
  & forall i: slot_id do i >= dem.lines | dem.state[i] = L_HIT | dem.state[i] = L_FAULT endforall
==>
begin
  undefine dem;
  dem.active := false;
end;

-- ---------------------------------------------------------------------------
-- RUN-AHEAD AND PREFETCH
-- ---------------------------------------------------------------------------
-- Requests to a present or held line are dropped, which changes nothing.
ruleset l: line_id; m: mshr_id; w: way_id do
  rule "run-ahead allocates"
    !present(l) & !held(l) & mshr[m].state = M_FREE & !reserved(set_of(l), w)
    & (!DEMAND_FIRST | !demand_missing())
  ==>
  begin
    note_bypass(l);
    allocate(m, l, w, C_DEMAND, false);
  end;

  rule "prefetch allocates"
    !present(l) & !held(l) & mshr[m].state = M_FREE & !reserved(set_of(l), w)
    & prefetch_count() < PF_CAP & (!DEMAND_FIRST | !demand_missing())
  ==>
  begin
    note_bypass(l);
    allocate(m, l, w, C_PREFETCH, false);
  end;
end;

-- ---------------------------------------------------------------------------
-- AXI
-- ---------------------------------------------------------------------------
ruleset m: mshr_id do
  rule "AR: MSHR n sends its fill with ID n"
    mshr[m].state = M_AR
  ==>
  begin
    assert outstanding[m] = 0 "second AR on an ID with a burst outstanding";
    outstanding[m] := 2;
    mshr[m].state := M_BEATS;
  end;

  ruleset slverr: boolean do
    rule "R: next beat of ID n"
      outstanding[m] > 0
    ==>
    var s: set_id;
    begin
      outstanding[m] := outstanding[m] - 1;
      if mshr[m].state != M_BEATS then
        error "R beat for an MSHR that expects none";
      endif;
      s := set_of(mshr[m].line);
      mshr[m].beats := mshr[m].beats + 1;
      if slverr then mshr[m].err := true; endif;

      -- Every beat, stale or not, goes straight into the reserved way's data
      -- banks. The first one retires the victim.
      for other: mshr_id do
        if other != m & mshr[other].state != M_FREE then
          assert !(set_of(mshr[other].line) = s & mshr[other].way = mshr[m].way)
            "fill writes a way reserved by another MSHR";
        endif;
      end;
      if mshr[m].beats = 1 then
        undefine cache[s][mshr[m].way];
        cache[s][mshr[m].way].valid := false;
      endif;
      cache[s][mshr[m].way].data[mshr[m].beats - 1] := mshr[m].line;

      if mshr[m].beats = 2 then
        if mshr[m].stale then
          -- Collected and discarded
          assert !mshr[m].waited "stale fill wakes a demand";
          if !cache[s][mshr[m].way].valid then
            undefine cache[s][mshr[m].way];
            cache[s][mshr[m].way].valid := false;
          endif;
          free_mshr(m);
        elsif mshr[m].err then
          -- Demand bus error: the line stays invalid and the waiting demand faults.
          -- Prefetch and run-ahead errors are only logged.
          if mshr[m].waited then
            for i: slot_id do
              if i < dem.lines & dem.state[i] = L_WAIT & dem.mshr[i] = m then
                dem.state[i] := L_FAULT;
              endif;
            end;
          endif;
          undefine cache[s][mshr[m].way];
          cache[s][mshr[m].way].valid := false;
          free_mshr(m);
        else
          assert cache[s][mshr[m].way].data[0] = mshr[m].line
                 & cache[s][mshr[m].way].data[1] = mshr[m].line "line installed over foreign data";
          cache[s][mshr[m].way].valid := true;
          cache[s][mshr[m].way].tag := mshr[m].line;
          cache[s][mshr[m].way].early := mshr[m].early;
          if mshr[m].waited then
            for i: slot_id do
              if i < dem.lines & dem.state[i] = L_WAIT & dem.mshr[i] = m then
                dem.state[i] := L_REPLAY;
              endif;
            end;
            if HOLD_FOR_REPLAY then
              mshr[m].state := M_REPLAY;
            else
              free_mshr(m);
            endif;
          else
            free_mshr(m);
          endif;
        endif;
      endif;
    end;
  end;
end;

-- ---------------------------------------------------------------------------
-- REDIRECT AND FENCE.I
-- ---------------------------------------------------------------------------
rule "redirect"
  dem.active & flushes_left > 0
==>
begin
  flushes_left := flushes_left - 1;
  flush_demand();
end;

rule "FENCE.I"
  flushes_left > 0
==>
begin
  flushes_left := flushes_left - 1;
  flush_demand();
  for s: set_id do
    for w: way_id do
      undefine cache[s][w];
      cache[s][w].valid := false;
    end;
  end;
  for m: mshr_id do
    if mshr[m].state != M_FREE then
      mshr[m].early := true;
      if KEEP_STALE_BUSY then
        mshr[m].stale := true;
      else
        free_mshr(m);
      endif;
    endif;
  end;
end;

-- ---------------------------------------------------------------------------
-- START
-- ---------------------------------------------------------------------------
startstate
begin
  for m: mshr_id do
    free_mshr(m);
    outstanding[m] := 0;
  end;
  for s: set_id do
    for w: way_id do
      undefine cache[s][w];
      cache[s][w].valid := false;
    end;
  end;
  undefine dem;
  dem.active := false;
  flushes_left := FLUSHES;
end;

-- ---------------------------------------------------------------------------
-- PROPERTIES
-- ---------------------------------------------------------------------------
invariant "no two live MSHRs hold one line"
  forall a: mshr_id do forall b: mshr_id do
    (a != b & mshr[a].state != M_FREE & mshr[b].state != M_FREE
     & !mshr[a].stale & !mshr[b].stale) -> mshr[a].line != mshr[b].line
  endforall endforall;

invariant "reserved ways are distinct"
  forall a: mshr_id do forall b: mshr_id do
    (a != b & mshr[a].state != M_FREE & mshr[b].state != M_FREE
     & set_of(mshr[a].line) = set_of(mshr[b].line)) -> mshr[a].way != mshr[b].way
  endforall endforall;

invariant "nothing fetched before FENCE.I is valid after it"
  forall s: set_id do forall w: way_id do
    cache[s][w].valid -> !cache[s][w].early
  endforall endforall;

invariant "a line is valid in one way at most"
  forall s: set_id do forall a: way_id do forall b: way_id do
    (a != b & cache[s][a].valid & cache[s][b].valid) -> cache[s][a].tag != cache[s][b].tag
  endforall endforall endforall;

invariant "a line sits in its own set"
  forall s: set_id do forall w: way_id do
    cache[s][w].valid -> set_of(cache[s][w].tag) = s
  endforall endforall;

invariant "stale MSHRs wake no demand"
  forall m: mshr_id do
    (mshr[m].state != M_FREE & mshr[m].stale) -> !mshr[m].waited
  endforall;

invariant "prefetch class within its cap"
  prefetch_count() <= PF_CAP;

invariant "a waiting demand has its live MSHR"
  dem.active -> forall i: slot_id do
    (i < dem.lines & dem.state[i] = L_WAIT) ->
      (mshr[dem.mshr[i]].state != M_FREE & mshr[dem.mshr[i]].line = dem.line[i]
       & mshr[dem.mshr[i]].waited & !mshr[dem.mshr[i]].stale)
  endforall;

invariant "every outstanding ID belongs to a collecting MSHR"
  forall m: mshr_id do
    outstanding[m] > 0 -> mshr[m].state = M_BEATS
  endforall;

liveness "every demand block completes"
  !dem.active;
