-- CONSTANTS

const
  REQUESTERS: 2;
  SLOTS: 2;                                 -- outstanding requests per requester
  SOURCES: REQUESTERS * SLOTS + 1;
  MAINTENANCE: SOURCES - 1;
  MAX_VERSION: 5;
  MSHR_ENTRIES: 2;
  WPT_ENTRIES: 2;
  REPLAY_ENTRIES: SOURCES;

-- TYPES

type
  line_t: enum { L, M };
  version_t: 0..MAX_VERSION;
  source_t: 0..SOURCES-1;                   -- requester slots, then maintenance
  mshr_id_t: 0..MSHR_ENTRIES-1;
  wpt_id_t: 0..WPT_ENTRIES-1;
  replay_id_t: 0..REPLAY_ENTRIES-1;
  replay_count_t: 0..REPLAY_ENTRIES;

  op_t: enum { READ, WRITE_PARTIAL, WRITE_FULL, CLEAN };
  source_state_t: enum { IDLE, IN_NETWORK, IN_SLICE, CLEAN_WAIT_B, RETIRED };
  mshr_kind_t: enum { FETCH_ALLOC, FETCH_NO_ALLOC, WRITE_THROUGH };
  wait_t: enum { WAIT_ORDER, WAIT_MSHR, WAIT_B, WAIT_FREE_MSHR, WAIT_FREE_WBB };
  outcome_t: enum { DONE, PENDING, BLOCKED };

  source_rec: record
    state: source_state_t;
    op: op_t;
    line: line_t;
    version: version_t;                     -- write version, or the version a read must see
  end;

  way_rec: record
    valid: boolean;
    tag: line_t;
    dirty: boolean;
    reserved: boolean;                      -- new tag of a pending allocation
    data: version_t;
  end;

  mshr_rec: record
    busy: boolean;
    line: line_t;
    kind: mshr_kind_t;
    waiting_b: boolean;
    targets: array [source_t] of boolean;
    writers: array [source_t] of boolean;
    merged: boolean;
    merge_data: version_t;
  end;

  wbb_rec: record
    busy: boolean;
    line: line_t;
    data: version_t;
  end;

  wpt_rec: record
    busy: boolean;
    line: line_t;
  end;

  replay_rec: record
    source: source_t;
    line: line_t;
    wait: wait_t;
    ready: boolean;
  end;

  mem_read_rec: record
    busy: boolean;
    line: line_t;
  end;

  mem_write_rec: record
    busy: boolean;
    line: line_t;
    data: version_t;
    applied: boolean;
  end;

-- STATE

var
  source: array [source_t] of source_rec;
  latest: array [line_t] of version_t;      -- last version in slice arrival order
  way: way_rec;
  mshr: array [mshr_id_t] of mshr_rec;
  wbb: wbb_rec;
  wpt: array [wpt_id_t] of wpt_rec;
  replay: array [replay_id_t] of replay_rec;
  replay_count: replay_count_t;
  memory: array [line_t] of version_t;
  mem_read: array [mshr_id_t] of mem_read_rec;
  mem_write_mshr: array [mshr_id_t] of mem_write_rec;
  mem_write_wpt: array [wpt_id_t] of mem_write_rec;

-- IDLE ENTRIES

procedure clear_mshr(i: mshr_id_t);
begin
  undefine mshr[i];
  mshr[i].busy := false;
end;

procedure clear_mem_read(i: mshr_id_t);
begin
  undefine mem_read[i];
  mem_read[i].busy := false;
end;

procedure clear_mem_write_mshr(i: mshr_id_t);
begin
  undefine mem_write_mshr[i];
  mem_write_mshr[i].busy := false;
end;

procedure clear_mem_write_wpt(i: wpt_id_t);
begin
  undefine mem_write_wpt[i];
  mem_write_wpt[i].busy := false;
end;

procedure clear_wbb();
begin
  undefine wbb;
  wbb.busy := false;
end;

procedure clear_wpt(i: wpt_id_t);
begin
  undefine wpt[i];
  wpt[i].busy := false;
end;

procedure clear_way();
begin
  undefine way;
  way.valid := false;
  way.reserved := false;
end;

-- LOOKUPS

function mshr_match(l: line_t): mshr_id_t;
begin
  for i: mshr_id_t do
    if mshr[i].busy & mshr[i].line = l then
      return i;
    end;
  end;
  error "no matching MSHR";
end;

function has_mshr(l: line_t): boolean;
begin
  return exists i: mshr_id_t do mshr[i].busy & mshr[i].line = l end;
end;

function has_wpt(l: line_t): boolean;
begin
  return exists i: wpt_id_t do wpt[i].busy & wpt[i].line = l end;
end;

function has_wbb(l: line_t): boolean;
begin
  return wbb.busy & wbb.line = l;
end;

function way_holds(l: line_t): boolean;
begin
  return way.valid & !way.reserved & way.tag = l;
end;

function line_in_replay(l: line_t): boolean;
begin
  return exists i: replay_id_t do i < replay_count & replay[i].line = l end;
end;

-- RESPONSES

procedure read_response(s: source_t; okay: boolean; data: version_t);
begin
  assert source[s].state = IN_SLICE & source[s].op = READ "unexpected read response";
  if okay then
    assert data = source[s].version "read returns a value arrival order forbids";
  end;
  source[s].state := RETIRED;
end;

procedure write_response(s: source_t);
begin
  assert source[s].state = IN_SLICE
       & (source[s].op = WRITE_PARTIAL | source[s].op = WRITE_FULL) "unexpected write response";
  source[s].state := RETIRED;
end;

procedure clean_done(s: source_t);
begin
  assert source[s].op = CLEAN "unexpected clean completion";
  assert memory[source[s].line] >= source[s].version "clean completes before older write reaches memory";
  source[s].state := RETIRED;
end;

-- WAKE EVENTS

procedure wake(w: wait_t; l: line_t);
begin
  for i: replay_id_t do
    if i < replay_count & replay[i].wait = w & (replay[i].line = l | w = WAIT_FREE_MSHR | w = WAIT_FREE_WBB) then
      replay[i].ready := true;
    end;
  end;
end;

procedure replay_push(s: source_t; l: line_t; w: wait_t);
begin
  assert replay_count < REPLAY_ENTRIES "replay queue overflow";
  replay[replay_count].source := s;
  replay[replay_count].line := l;
  replay[replay_count].wait := w;
  replay[replay_count].ready := (w = WAIT_ORDER);
  replay_count := replay_count + 1;
end;

procedure replay_remove(i: replay_id_t);
begin
  for j: replay_id_t do
    if j >= i & j + 1 < replay_count then
      replay[j] := replay[j + 1];
    end;
  end;
  replay_count := replay_count - 1;
  undefine replay[replay_count];
end;

-- VICTIM AND MSHR ALLOCATION

function free_mshr_exists(): boolean;
begin
  return exists i: mshr_id_t do !mshr[i].busy end;
end;

function free_mshr(): mshr_id_t;
begin
  for i: mshr_id_t do
    if !mshr[i].busy then
      return i;
    end;
  end;
  error "no free MSHR";
end;

procedure evict_to_wbb();
begin
  wbb.busy := true;
  wbb.line := way.tag;
  wbb.data := way.data;
end;

procedure open_mshr(i: mshr_id_t; l: line_t; k: mshr_kind_t);
begin
  mshr[i].busy := true;
  mshr[i].line := l;
  mshr[i].kind := k;
  mshr[i].waiting_b := false;
  for s: source_t do
    mshr[i].targets[s] := false;
    mshr[i].writers[s] := false;
  end;
  mshr[i].merged := false;
end;

procedure issue_fetch(i: mshr_id_t; l: line_t);
begin
  assert !mem_read[i].busy "MSHR read tag reused";
  mem_read[i].busy := true;
  mem_read[i].line := l;
end;

procedure issue_write_through(i: mshr_id_t; l: line_t; d: version_t);
begin
  assert !mem_write_mshr[i].busy "MSHR write tag reused";
  mem_write_mshr[i].busy := true;
  mem_write_mshr[i].line := l;
  mem_write_mshr[i].data := d;
  mem_write_mshr[i].applied := false;
  mshr[i].waiting_b := true;
end;

-- SLICE LOOKUP

function lookup(s: source_t; var w: wait_t): outcome_t;
var
  l: line_t;
  m: mshr_id_t;
  victim_ok: boolean;
begin
  l := source[s].line;

  -- MSHR match first
  if has_mshr(l) then
    m := mshr_match(l);
    if source[s].op = READ & mshr[m].kind != WRITE_THROUGH & !mshr[m].merged then
      mshr[m].targets[s] := true;
      return PENDING;
    end;
    if (source[s].op = WRITE_PARTIAL | source[s].op = WRITE_FULL) & mshr[m].kind = FETCH_ALLOC then
      mshr[m].writers[s] := true;
      mshr[m].merged := true;
      mshr[m].merge_data := source[s].version;
      return PENDING;
    end;
    w := WAIT_MSHR;
    return BLOCKED;
  end;

  -- write-back buffer and write-pending table
  if has_wbb(l) then
    if source[s].op = READ then
      read_response(s, true, wbb.data);
      return DONE;
    end;
    w := WAIT_B;
    return BLOCKED;
  end;
  if has_wpt(l) then
    w := WAIT_B;
    return BLOCKED;
  end;

  -- hit
  if way_holds(l) then
    switch source[s].op
    case READ:
      read_response(s, true, way.data);
      return DONE;
    case WRITE_PARTIAL, WRITE_FULL:
      way.data := source[s].version;
      way.dirty := true;
      write_response(s);
      return DONE;
    case CLEAN:
      if !way.dirty then
        clean_done(s);
        return DONE;
      end;
      if wbb.busy then
        w := WAIT_FREE_WBB;
        return BLOCKED;
      end;
      evict_to_wbb();
      way.dirty := false;
      source[s].state := CLEAN_WAIT_B;
      return PENDING;
    end;
  end;

  -- miss
  if source[s].op = CLEAN then
    clean_done(s);
    return DONE;
  end;

  victim_ok := !way.reserved;
  if source[s].op = WRITE_FULL & victim_ok then
    if way.valid & way.dirty then
      if wbb.busy then
        w := WAIT_FREE_WBB;
        return BLOCKED;
      end;
      evict_to_wbb();
    end;
    way.valid := true;
    way.tag := l;
    way.dirty := true;
    way.reserved := false;
    way.data := source[s].version;
    write_response(s);
    return DONE;
  end;

  if !free_mshr_exists() then
    w := WAIT_FREE_MSHR;
    return BLOCKED;
  end;
  m := free_mshr();

  if source[s].op = READ then
    if victim_ok then
      if way.valid & way.dirty then
        if wbb.busy then
          w := WAIT_FREE_WBB;
          return BLOCKED;
        end;
        evict_to_wbb();
      end;
      way.valid := true;
      way.tag := l;
      way.dirty := false;
      way.reserved := true;
      undefine way.data;
      open_mshr(m, l, FETCH_ALLOC);
    else
      open_mshr(m, l, FETCH_NO_ALLOC);
    end;
    mshr[m].targets[s] := true;
    issue_fetch(m, l);
    return PENDING;
  end;

  -- partial write, or full write with no victim, goes to memory
  open_mshr(m, l, WRITE_THROUGH);
  mshr[m].writers[s] := true;
  issue_write_through(m, l, source[s].version);
  return PENDING;
end;

procedure present(s: source_t; from_replay: boolean; slot: replay_id_t);
var
  w: wait_t;
  result: outcome_t;
begin
  w := WAIT_ORDER;
  result := lookup(s, w);
  if from_replay then
    if result = BLOCKED then
      replay[slot].wait := w;
      replay[slot].ready := false;
    else
      replay_remove(slot);
    end;
  elsif result = BLOCKED then
    replay_push(s, source[s].line, w);
  end;
end;

-- START STATES

-- L and M are symmetric, so only L starts cached.
ruleset initial_dirty: boolean do
  startstate "line cached"
  begin
    for s: source_t do
      undefine source[s];
      source[s].state := IDLE;
    end;
    for l: line_t do
      latest[l] := 0;
      memory[l] := 0;
    end;
    way.valid := true;
    way.tag := L;
    way.reserved := false;
    way.dirty := initial_dirty;
    if initial_dirty then
      way.data := 1;
      latest[L] := 1;
    else
      way.data := 0;
    end;
    for i: mshr_id_t do
      clear_mshr(i);
      clear_mem_read(i);
      clear_mem_write_mshr(i);
    end;
    clear_wbb();
    for i: wpt_id_t do
      clear_wpt(i);
      clear_mem_write_wpt(i);
    end;
    undefine replay;
    replay_count := 0;
  end;
end;

startstate "set empty"
begin
  for s: source_t do
    undefine source[s];
    source[s].state := IDLE;
  end;
  for l: line_t do
    latest[l] := 0;
    memory[l] := 0;
  end;
  clear_way();
  for i: mshr_id_t do
    clear_mshr(i);
    clear_mem_read(i);
    clear_mem_write_mshr(i);
  end;
  clear_wbb();
  for i: wpt_id_t do
    clear_wpt(i);
    clear_mem_write_wpt(i);
  end;
  undefine replay;
  replay_count := 0;
end;

-- REQUESTERS

-- A requester issues its slots in order and its requests reach the slice in
-- that order, as through one crossbar FIFO.
function older_slot(s: source_t): boolean;
begin
  return s != MAINTENANCE & s % SLOTS != 0;
end;

ruleset s: source_t; o: op_t; l: line_t do
  rule "issue"
    source[s].state = IDLE
    & (s = MAINTENANCE ? o = CLEAN : o != CLEAN)
    & (older_slot(s) -> source[s - 1].state != IDLE)
  ==>
  begin
    source[s].state := IN_NETWORK;
    source[s].op := o;
    source[s].line := l;
  end;
end;

-- Arrival at the slice input fixes the order of same-line requests, so the
-- expected data is taken here.
ruleset s: source_t do
  rule "arrive at slice"
    source[s].state = IN_NETWORK & replay_count < REPLAY_ENTRIES
    & (older_slot(s) -> source[s - 1].state != IN_NETWORK)
  ==>
  var
    l: line_t;
  begin
    l := source[s].line;
    source[s].state := IN_SLICE;
    if source[s].op = WRITE_PARTIAL | source[s].op = WRITE_FULL then
      latest[l] := latest[l] + 1;
    end;
    source[s].version := latest[l];

    if line_in_replay(l) then
      replay_push(s, l, WAIT_ORDER);
    else
      present(s, false, 0);
    end;
  end;
end;

-- REPLAY QUEUE

ruleset i: replay_id_t do
  rule "replay"
    i < replay_count & replay[i].ready
    & !(exists j: replay_id_t do j < i & replay[j].line = replay[i].line end)
  ==>
  begin
    present(replay[i].source, true, i);
  end;
end;

-- MEMORY

ruleset i: mshr_id_t; okay: boolean do
  rule "fill returns"
    mem_read[i].busy
  ==>
  var
    l: line_t;
    data: version_t;
  begin
    l := mem_read[i].line;
    data := memory[l];
    clear_mem_read(i);

    assert mshr[i].busy & mshr[i].line = l & mshr[i].kind != WRITE_THROUGH & !mshr[i].waiting_b
      "fill for an MSHR that does not expect it";

    for s: source_t do
      if mshr[i].targets[s] then
        read_response(s, okay, data);
      end;
    end;

    if okay then
      if mshr[i].kind = FETCH_ALLOC then
        assert way.reserved & way.tag = l "fill finds its way released";
        way.reserved := false;
        if mshr[i].merged then
          way.data := mshr[i].merge_data;
          way.dirty := true;
        else
          way.data := data;
        end;
        for s: source_t do
          if mshr[i].writers[s] then
            write_response(s);
          end;
        end;
      end;
      clear_mshr(i);
      wake(WAIT_MSHR, l);
      wake(WAIT_FREE_MSHR, l);
    else
      -- SLVERR fill: release the way, send merged writes to memory
      if mshr[i].kind = FETCH_ALLOC then
        clear_way();
      end;
      if mshr[i].merged then
        mshr[i].kind := WRITE_THROUGH;
        for s: source_t do
          mshr[i].targets[s] := false;
        end;
        issue_write_through(i, l, mshr[i].merge_data);
      else
        clear_mshr(i);
        wake(WAIT_MSHR, l);
        wake(WAIT_FREE_MSHR, l);
      end;
    end;
  end;
end;

ruleset i: mshr_id_t do
  rule "write-through reaches memory"
    mem_write_mshr[i].busy & !mem_write_mshr[i].applied
  ==>
  begin
    memory[mem_write_mshr[i].line] := mem_write_mshr[i].data;
    mem_write_mshr[i].applied := true;
  end;

  rule "write-through B"
    mem_write_mshr[i].busy & mem_write_mshr[i].applied
  ==>
  var
    l: line_t;
  begin
    l := mem_write_mshr[i].line;
    clear_mem_write_mshr(i);
    assert mshr[i].busy & mshr[i].waiting_b & mshr[i].line = l "B for an MSHR that does not expect it";
    for s: source_t do
      if mshr[i].writers[s] then
        write_response(s);
      end;
    end;
    clear_mshr(i);
    wake(WAIT_MSHR, l);
    wake(WAIT_FREE_MSHR, l);
  end;
end;

-- The port pulls W only when a write-pending entry is free.
ruleset i: wpt_id_t do
  rule "write-back W accepted"
    wbb.busy & !wpt[i].busy
    & !(exists j: wpt_id_t do j < i & !wpt[j].busy end)
  ==>
  begin
    assert !mem_write_wpt[i].busy "write-back tag reused";
    wpt[i].busy := true;
    wpt[i].line := wbb.line;
    mem_write_wpt[i].busy := true;
    mem_write_wpt[i].line := wbb.line;
    mem_write_wpt[i].data := wbb.data;
    mem_write_wpt[i].applied := false;
    clear_wbb();
    wake(WAIT_FREE_WBB, L);
  end;

  rule "write-back reaches memory"
    mem_write_wpt[i].busy & !mem_write_wpt[i].applied
  ==>
  begin
    memory[mem_write_wpt[i].line] := mem_write_wpt[i].data;
    mem_write_wpt[i].applied := true;
  end;

  rule "write-back B"
    mem_write_wpt[i].busy & mem_write_wpt[i].applied
  ==>
  var
    l: line_t;
  begin
    l := mem_write_wpt[i].line;
    clear_mem_write_wpt(i);
    assert wpt[i].busy & wpt[i].line = l "B for a write-pending entry that does not expect it";
    clear_wpt(i);
    wake(WAIT_B, l);
    if source[MAINTENANCE].state = CLEAN_WAIT_B & source[MAINTENANCE].line = l then
      clean_done(MAINTENANCE);
    end;
  end;
end;

-- QUIESCENCE

function all_done(): boolean;
begin
  return (forall s: source_t do source[s].state = RETIRED end)
       & !wbb.busy
       & (forall i: wpt_id_t do !wpt[i].busy end);
end;

rule "quiescent"
  all_done()
==>
begin
end;

-- PROPERTIES

-- A cleaned line stays valid and clean in its way while its write-back is in
-- the WBB or the write-pending table.
invariant "line owned twice"
  forall l: line_t do
    ((way_holds(l) & way.dirty) ? 1 : 0) + (has_mshr(l) ? 1 : 0) + (has_wbb(l) ? 1 : 0) + (has_wpt(l) ? 1 : 0) <= 1
    & ((way_holds(l) & !way.dirty) -> !has_mshr(l))
  end;

invariant "cleaned line differs from its write-back"
  forall l: line_t do
    (way_holds(l) & has_wbb(l)) -> wbb.data = way.data
  end;

invariant "two MSHRs own a line"
  forall i: mshr_id_t do
    forall j: mshr_id_t do
      i = j | !mshr[i].busy | !mshr[j].busy | mshr[i].line != mshr[j].line
    end
  end;

invariant "reserved way without its MSHR"
  way.reserved -> (has_mshr(way.tag) & mshr[mshr_match(way.tag)].kind = FETCH_ALLOC);

invariant "two memory transactions for a line"
  forall l: line_t do
    (exists i: mshr_id_t do mem_read[i].busy & mem_read[i].line = l end ? 1 : 0)
    + (exists i: mshr_id_t do mem_write_mshr[i].busy & mem_write_mshr[i].line = l end ? 1 : 0)
    + (exists i: wpt_id_t do mem_write_wpt[i].busy & mem_write_wpt[i].line = l end ? 1 : 0) <= 1
  end;

invariant "quiescent cache differs from the model"
  all_done() ->
    forall l: line_t do
      (way_holds(l) & way.dirty) ? way.data = latest[l] : memory[l] = latest[l]
    end;

invariant "cached clean line differs from memory"
  forall l: line_t do
    (way_holds(l) & !way.dirty & !has_wbb(l) & !has_wpt(l)) -> way.data = memory[l]
  end;

liveness "every request completes"
  all_done();
