-- I-cache lookup pipeline F0 to F2 with fill writes, cycle by cycle.
--
-- Every rule firing is one clock cycle with its inputs: a block offered to
-- F0, an R beat for one MSHR, and one event (redirect, FENCE.I or a run-ahead
-- request). F0 reads the tag and data RAMs of the block's set. An F0 block
-- that cannot move on is not taken (the FTQ keeps it), so F0 holds no state.
-- Tags and data are one-read, one-write RAMs: a read in cycle t returns the
-- word as it was before the write of cycle t. Valid bits are flops. Data is
-- kept as a ghost, the line whose beat each half holds, and a read keeps
-- only what the compare needs: per way, whether the tag matched, the valid
-- bit, and whether both halves held the block's line.

const
  MSHRS: 2;
  WAYS: 2;
  SETS: 1;
  LINES: 3;               -- three lines compete for two ways
  FLUSHES: 2;             -- redirects and FENCE.I per run (see the README)

  -- Decisions under check; set one false to see its counterexample.
  VALID_WITH_TAGS: true;  -- valid bits are sampled in the cycle the tags are read
  WATCH_INSTALLS: true;   -- a miss whose set took a tag install since its read re-reads

type
  mshr_id: scalarset(MSHRS);
  way_id: scalarset(WAYS);
  set_id: 0..SETS-1;
  line_id: 0..LINES-1;
  line_opt: 0..LINES;     -- LINES: no block offered
  half_id: 0..1;
  beat_count: 0..2;

  event_e: enum {E_NONE, E_REDIRECT, E_FENCE_I, E_RUN_AHEAD};
  mshr_state: enum {M_FREE, M_BEATS, M_DONE};
  f2_state: enum {S_CMP, S_WAIT, S_BLOCKED};

  snap_t: record
    valid: boolean;
    tag_match: boolean;
    data_ok: boolean;
  end;

  block_t: record
    valid: boolean;
    line: line_id;
    snap: array[way_id] of snap_t;  -- tag RAM, data RAM and valid bits as read
    state: f2_state;
    mshr: mshr_id;
    watch: boolean;                 -- a tag of its set was installed since the read
    woken: boolean;                 -- re-read after its fill was installed
  end;

  way_t: record
    valid: boolean;
    tag: line_id;
    data: array[half_id] of line_id;
    early: boolean;                 -- ghost: filled by an MSHR allocated before FENCE.I
  end;

  array_t: array[set_id] of array[way_id] of way_t;

  mshr_t: record
    state: mshr_state;
    line: line_id;
    way: way_id;
    stale: boolean;
    beats: beat_count;
    waited: boolean;
    early: boolean;
  end;

var
  f1: block_t;
  f2: block_t;
  ram: array_t;
  mshr: array[mshr_id] of mshr_t;
  flushes_left: 0..FLUSHES;

-- ---------------------------------------------------------------------------
-- HELPERS
-- ---------------------------------------------------------------------------
function set_of(l: line_id): set_id;
begin
  return l % SETS;
end;

procedure clear_block(var b: block_t);
begin
  undefine b;
  b.valid := false;
end;

procedure free_mshr(m: mshr_id);
begin
  undefine mshr[m];
  mshr[m].state := M_FREE;
end;

-- Read of both ways of the block's set, as at the start of the cycle
function holds(cur: array_t; l: line_id; w: way_id; h: half_id): boolean;
begin
  if isundefined(cur[set_of(l)][w].data[h]) then return false; endif;
  return cur[set_of(l)][w].data[h] = l;
end;

procedure take_snapshot(var b: block_t; cur: array_t);
begin
  for w: way_id do
    b.snap[w].valid := cur[set_of(b.line)][w].valid;
    if isundefined(cur[set_of(b.line)][w].tag) then
      b.snap[w].tag_match := false;
    else
      b.snap[w].tag_match := cur[set_of(b.line)][w].tag = b.line;
    endif;
    b.snap[w].data_ok := holds(cur, b.line, w, 0) & holds(cur, b.line, w, 1);
    -- Only a hitting way's data is used, so the rest is dropped to keep the
    -- state space small.
    if VALID_WITH_TAGS then
      b.snap[w].tag_match := b.snap[w].tag_match & b.snap[w].valid;
      b.snap[w].valid := b.snap[w].tag_match;
    endif;
    if !b.snap[w].tag_match then
      b.snap[w].data_ok := false;
    endif;
  end;
  b.watch := false;
end;

function reserved(s: set_id; w: way_id): boolean;
begin
  return exists m: mshr_id do
    mshr[m].state != M_FREE & set_of(mshr[m].line) = s & mshr[m].way = w
  endexists;
end;

function held(l: line_id): boolean;
begin
  return exists m: mshr_id do mshr[m].state != M_FREE & mshr[m].line = l endexists;
end;

-- Victim: the first way free of reservations. The order is fixed, as a
-- replacement pointer's would be at any one time.
function pick_way(s: set_id; var w_out: way_id): boolean;
begin
  for w: way_id do
    if !reserved(s, w) then
      w_out := w;
      return true;
    endif;
  end;
  return false;
end;

function allocate(l: line_id; waited: boolean; var m_out: mshr_id): boolean;
var w: way_id;
begin
  for m: mshr_id do
    if mshr[m].state = M_FREE then
      if pick_way(set_of(l), w) then
        mshr[m].state := M_BEATS;
        mshr[m].line := l;
        mshr[m].way := w;
        mshr[m].stale := false;
        mshr[m].beats := 0;
        mshr[m].waited := waited;
        mshr[m].early := false;
        m_out := m;
        return true;
      endif;
      return false;
    endif;
  end;
  return false;
end;

-- Tag compare at F2. Without VALID_WITH_TAGS the valid bits are read at F2.
function f2_hit_way(cur: array_t; var w_out: way_id): boolean;
var v: boolean;
begin
  for w: way_id do
    if VALID_WITH_TAGS then
      v := f2.snap[w].valid;
    else
      v := cur[set_of(f2.line)][w].valid;
    endif;
    if v & f2.snap[w].tag_match then
      w_out := w;
      return true;
    endif;
  end;
  return false;
end;

-- F2 miss: wait on a live fill of the line, wait for a stale one to finish,
-- or allocate. A snapshot older than an install in its set is read again
-- first, since the install may be the line itself.
procedure f2_miss(cur: array_t; var reads: boolean);
var m: mshr_id;
begin
  if WATCH_INSTALLS & f2.watch then
    take_snapshot(f2, cur);
    f2.state := S_CMP;
    reads := true;
    return;
  endif;
  for n: mshr_id do
    if mshr[n].state = M_BEATS & mshr[n].line = f2.line & !mshr[n].stale then
      f2.state := S_WAIT;
      f2.mshr := n;
      mshr[n].waited := true;
      return;
    endif;
  end;
  if held(f2.line) then
    f2.state := S_BLOCKED;
    return;
  endif;
  if allocate(f2.line, true, m) then
    f2.state := S_WAIT;
    f2.mshr := m;
  else
    f2.state := S_BLOCKED;
  endif;
end;

-- ---------------------------------------------------------------------------
-- ONE CYCLE
-- ---------------------------------------------------------------------------
procedure cycle(offer: line_opt; beat: boolean; bm: mshr_id; ev: event_e;
                ev_line: line_id);
var
  cur: array_t;
  reads: boolean;
  retire: boolean;
  w: way_id;
  m: mshr_id;
  f1_moves: boolean;
  installed: boolean;
  install_set: set_id;
  s: set_id;
  ok: boolean;
begin
  cur := ram;
  reads := false;
  retire := false;
  installed := false;

  if ev = E_REDIRECT | ev = E_FENCE_I then
    -- Flush every stage. Fills go on.
    flushes_left := flushes_left - 1;
    clear_block(f1);
    clear_block(f2);
    for n: mshr_id do
      if mshr[n].state != M_FREE then
        mshr[n].waited := false;
        if mshr[n].state = M_DONE then free_mshr(n); endif;
      endif;
    end;
    if ev = E_FENCE_I then
      for t: set_id do
        for u: way_id do
          ram[t][u].valid := false;
          undefine ram[t][u].early;
        end;
      end;
      for n: mshr_id do
        if mshr[n].state = M_BEATS then
          mshr[n].stale := true;
          mshr[n].early := true;
        endif;
      end;
    endif;
  else
    -- F2
    if f2.valid then
      switch f2.state
      case S_CMP:
        if f2_hit_way(cur, w) then
          assert f2.snap[w].data_ok "F2 hit delivers data of another line";
          if f2.woken then
            assert mshr[f2.mshr].state = M_DONE "woken block's fill not holding";
            free_mshr(f2.mshr);
          endif;
          retire := true;
        else
          assert !f2.woken "block misses after its own fill was installed";
          f2_miss(cur, reads);
        endif;
      case S_WAIT:
        if mshr[f2.mshr].state = M_DONE then
          -- Woken: read the installed line again
          take_snapshot(f2, cur);
          f2.state := S_CMP;
          f2.woken := true;
          reads := true;
        endif;
      case S_BLOCKED:
        f2_miss(cur, reads);
      endswitch;
    endif;

    -- Stages advance behind a retiring or empty F2. A re-read at F2 takes the
    -- read port, so F0 holds in that cycle.
    f1_moves := f1.valid & (!f2.valid | retire);
    if retire then clear_block(f2); endif;
    if f1_moves then
      f2 := f1;
      f2.state := S_CMP;
      f2.woken := false;
      clear_block(f1);
    endif;
    if offer < LINES & !f1.valid & !reads then
      undefine f1;
      f1.valid := true;
      f1.line := offer;
      take_snapshot(f1, cur);
    endif;

    -- Run-ahead request, after the demand's own allocation of this cycle
    if ev = E_RUN_AHEAD then
      if !(exists u: way_id do cur[set_of(ev_line)][u].valid
                               & cur[set_of(ev_line)][u].tag = ev_line endexists)
         & !held(ev_line) then
        ok := allocate(ev_line, false, m);
      endif;
    endif;
  endif;

  -- R beat, written straight into the reserved way. The first one retires the
  -- victim, the last one writes the tag and sets the valid bit.
  if beat then
    s := set_of(mshr[bm].line);
    ram[s][mshr[bm].way].data[mshr[bm].beats] := mshr[bm].line;
    if mshr[bm].beats = 0 then
      ram[s][mshr[bm].way].valid := false;
    endif;
    mshr[bm].beats := mshr[bm].beats + 1;
    if mshr[bm].beats = 2 then
      if mshr[bm].stale then
        free_mshr(bm);
      else
        ram[s][mshr[bm].way].tag := mshr[bm].line;
        ram[s][mshr[bm].way].valid := true;
        ram[s][mshr[bm].way].early := mshr[bm].early;
        installed := true;
        install_set := s;
        if mshr[bm].waited then
          mshr[bm].state := M_DONE;
        else
          free_mshr(bm);
        endif;
      endif;
    endif;
  endif;

  -- Every block whose tags were read at or before this install learns of it.
  if installed then
    if f1.valid & set_of(f1.line) = install_set then f1.watch := true; endif;
    if f2.valid & set_of(f2.line) = install_set & f2.state != S_WAIT then
      f2.watch := true;
    endif;
  endif;
end;

ruleset offer: line_opt; ev: event_e; ev_line: line_id do
  rule "cycle"
    (ev != E_RUN_AHEAD -> ev_line = 0)
    & ((ev = E_REDIRECT | ev = E_FENCE_I) -> (flushes_left > 0 & offer = LINES))
    & (offer < LINES -> (!f1.valid | !f2.valid | f2.state = S_CMP))
  ==>
  var none: mshr_id;
  begin
    cycle(offer, false, none, ev, ev_line);
  end;

  ruleset bm: mshr_id do
    rule "cycle with an R beat"
      (ev != E_RUN_AHEAD -> ev_line = 0)
      & ((ev = E_REDIRECT | ev = E_FENCE_I) -> (flushes_left > 0 & offer = LINES))
      & (offer < LINES -> (!f1.valid | !f2.valid | f2.state = S_CMP))
      & mshr[bm].state = M_BEATS
    ==>
    begin
      cycle(offer, true, bm, ev, ev_line);
    end;
  end;
end;

-- ---------------------------------------------------------------------------
-- START
-- ---------------------------------------------------------------------------
startstate
begin
  clear_block(f1);
  clear_block(f2);
  for s: set_id do
    for w: way_id do
      undefine ram[s][w];
      ram[s][w].valid := false;
    end;
  end;
  for m: mshr_id do
    free_mshr(m);
  end;
  flushes_left := FLUSHES;
end;

-- ---------------------------------------------------------------------------
-- PROPERTIES
-- ---------------------------------------------------------------------------
invariant "a line is valid in one way at most"
  forall s: set_id do forall a: way_id do forall b: way_id do
    (a != b & ram[s][a].valid & ram[s][b].valid) -> ram[s][a].tag != ram[s][b].tag
  endforall endforall endforall;

invariant "no two live MSHRs hold one line"
  forall a: mshr_id do forall b: mshr_id do
    (a != b & mshr[a].state != M_FREE & mshr[b].state != M_FREE
     & !(mshr[a].state = M_BEATS & mshr[a].stale)
     & !(mshr[b].state = M_BEATS & mshr[b].stale)) -> mshr[a].line != mshr[b].line
  endforall endforall;

invariant "reserved ways are distinct"
  forall a: mshr_id do forall b: mshr_id do
    (a != b & mshr[a].state != M_FREE & mshr[b].state != M_FREE
     & set_of(mshr[a].line) = set_of(mshr[b].line)) -> mshr[a].way != mshr[b].way
  endforall endforall;

invariant "nothing fetched before FENCE.I is valid after it"
  forall s: set_id do forall w: way_id do
    ram[s][w].valid -> !ram[s][w].early
  endforall endforall;

invariant "a valid line holds its own data"
  forall s: set_id do forall w: way_id do
    ram[s][w].valid -> (ram[s][w].data[0] = ram[s][w].tag & ram[s][w].data[1] = ram[s][w].tag)
  endforall endforall;

liveness "the block at F2 leaves"
  !f2.valid;
