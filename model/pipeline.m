-- CONSTANTS

const
  -- false gives the plan as first written, true the adopted rule
  BOOK_AFTER_SAME_WAY: true;                -- data-store access after older accesses to its way and half
  BOOK_FILL_AFTER_SAME_WAY: true;           -- the same for fill writes
  CLOSE_MERGE_AT_INSTALL: true;             -- no write merge once the merge buffer is read for install
  HOLD_MATCHED_WPT: true;                   -- write-pending entry held while a matching request is in S0..S4

  WAYS: 2;
  REQUESTS: 2;                              -- same-set requests
  OTHER_REQUESTS: 2;                        -- read hits to other sets
  HORIZON: 12;                              -- reservation table depth in cycles
  MAX_VERSION: 4;

-- TYPES

type
  line_t: enum { A, B, C };
  way_t: 0..WAYS-1;
  half_t: 0..1;
  version_t: 0..MAX_VERSION;
  request_id_t: 0..REQUESTS-1;
  request_count_t: 0..REQUESTS;
  other_count_t: 0..OTHER_REQUESTS;
  slot_t: 0..HORIZON-1;
  slot_bound_t: -1..HORIZON+4;
  stage_t: 0..4;

  input_t: enum { IN_NONE, IN_OTHER, IN_READ_A, IN_READ_B,
                  IN_WRITE_A0, IN_WRITE_A1, IN_WRITE_B0, IN_WRITE_B1 };
  event_t: enum { EV_NONE, EV_FILL, EV_W_ACCEPT, EV_B_WPT, EV_B_MSHR };

  op_t: enum { READ, WRITE };
  request_state_t: enum { NOT_SENT, IN_PIPE, IN_REPLAY, WAIT_FILL, WAIT_WBB, WAIT_DATA, WAIT_ACK, DONE };
  stage_kind_t: enum { EMPTY, OTHER, REQUEST, INSTALL };
  wait_t: enum { WAIT_ORDER, WAIT_MSHR, WAIT_B, WAIT_FREE_MSHR, WAIT_FREE_WBB };
  mshr_kind_t: enum { FETCH, WRITE_THROUGH };
  mshr_state_t: enum { M_FETCH, M_FORWARD, M_INSTALL, M_TAG_PASS, M_COMPLETE };
  read_kind_t: enum { RD_NONE, RD_OTHER, RD_HIT, RD_MERGE, RD_VICTIM };
  write_kind_t: enum { WR_NONE, WR_MERGE, WR_FILL };

  request_rec: record
    state: request_state_t;
    op: op_t;
    line: line_t;
    half: half_t;                           -- written half
    expect: array [half_t] of version_t;
    got: array [half_t] of boolean;
  end;

  stage_rec: record
    kind: stage_kind_t;
    id: request_id_t;
    mshr_match: boolean;
    wbb_match: boolean;
    wpt_match: boolean;
  end;

  read_slot_rec: record
    kind: read_kind_t;
    way: way_t;
    half: half_t;
    id: request_id_t;
    expect: version_t;
  end;

  write_slot_rec: record
    kind: write_kind_t;
    way: way_t;
    half: half_t;
    id: request_id_t;
    data: version_t;
  end;

  way_rec: record
    valid: boolean;
    tag: line_t;
    dirty: boolean;
    reserved: boolean;
  end;

  mshr_rec: record
    busy: boolean;
    line: line_t;
    kind: mshr_kind_t;
    state: mshr_state_t;
    way: way_t;
    next_half: half_t;
    closed: boolean;
    mask: array [half_t] of boolean;
    buffer: array [half_t] of version_t;
    installed: array [half_t] of boolean;
    targets: array [request_id_t] of boolean;
    writers: array [request_id_t] of boolean;
  end;

  wbb_rec: record
    busy: boolean;
    line: line_t;
    data: array [half_t] of version_t;
    have: array [half_t] of boolean;
    readers: array [request_id_t] of boolean;
  end;

  wpt_rec: record
    busy: boolean;
    line: line_t;
    data: array [half_t] of version_t;
    b_done: boolean;
  end;

  replay_rec: record
    id: request_id_t;
    wait: wait_t;
    ready: boolean;
    in_flight: boolean;
  end;

-- STATE

var
  request: array [request_id_t] of request_rec;
  sent: request_count_t;
  others_sent: other_count_t;
  stage: array [stage_t] of stage_rec;      -- S0 to S4
  may_write_tag: boolean;                   -- registered in S3 for the request now in S4
  read_slot: array [slot_t] of read_slot_rec;
  write_slot: array [slot_t] of write_slot_rec;
  secded_line: array [1..2] of record valid: boolean; line: line_t; end;  -- read hits in D1, D2
  way: array [way_t] of way_rec;
  data: array [way_t] of array [half_t] of version_t;
  logical: array [line_t] of array [half_t] of version_t;
  memory: array [line_t] of array [half_t] of version_t;
  mshr: mshr_rec;
  wbb: wbb_rec;
  wpt: wpt_rec;
  replay: array [request_id_t] of replay_rec;
  replay_count: request_count_t;

-- IDLE ENTRIES

procedure clear_stage(s: stage_t);
begin
  undefine stage[s];
  stage[s].kind := EMPTY;
end;

procedure clear_read_slot(k: slot_t);
begin
  undefine read_slot[k];
  read_slot[k].kind := RD_NONE;
end;

procedure clear_write_slot(k: slot_t);
begin
  undefine write_slot[k];
  write_slot[k].kind := WR_NONE;
end;

procedure clear_mshr();
begin
  undefine mshr;
  mshr.busy := false;
end;

procedure clear_wbb();
begin
  undefine wbb;
  wbb.busy := false;
end;

procedure clear_wpt();
begin
  undefine wpt;
  wpt.busy := false;
end;

-- QUERIES

function same_set(s: stage_t): boolean;
begin
  return stage[s].kind = REQUEST | stage[s].kind = INSTALL;
end;

function hit_way(l: line_t): way_t;
begin
  for w: way_t do
    if way[w].valid & way[w].tag = l then
      return w;
    end;
  end;
  error "line not in the set";
end;

function holds(l: line_t): boolean;
begin
  return exists w: way_t do way[w].valid & way[w].tag = l end;
end;

function mshr_holds(l: line_t): boolean;
begin
  return mshr.busy & mshr.line = l;
end;

function wbb_holds(l: line_t): boolean;
begin
  return wbb.busy & wbb.line = l;
end;

function wpt_holds(l: line_t): boolean;
begin
  return wpt.busy & wpt.line = l;
end;

function read_pending(l: line_t): boolean;
begin
  return (exists k: slot_t do
            read_slot[k].kind = RD_HIT & request[read_slot[k].id].line = l
          end)
       | (exists d: 1..2 do secded_line[d].valid & secded_line[d].line = l end);
end;

function write_pending(l: line_t): boolean;
begin
  return exists k: slot_t do
           write_slot[k].kind = WR_MERGE & request[write_slot[k].id].line = l
         end;
end;

function replay_has_line(l: line_t; self: request_id_t; skip_self: boolean): boolean;
begin
  return exists i: request_id_t do
           i < replay_count & request[replay[i].id].line = l & !(skip_self & replay[i].id = self)
         end;
end;

function replay_slot(id: request_id_t): request_id_t;
begin
  for i: request_id_t do
    if i < replay_count & replay[i].id = id then
      return i;
    end;
  end;
  error "request not in the replay queue";
end;

function replay_ready(i: request_id_t): boolean;
begin
  return i < replay_count & replay[i].ready & !replay[i].in_flight
       & !(exists j: request_id_t do
             j < i & request[replay[j].id].line = request[replay[i].id].line
           end);
end;

function completion_work(): boolean;
begin
  return mshr.busy & mshr.state = M_TAG_PASS
       & !(exists s: stage_t do stage[s].kind = INSTALL end);
end;

-- RESERVATION TABLE

function last_access(w: way_t; h: half_t): slot_bound_t;
var
  last: slot_bound_t;
begin
  last := -1;
  for k: slot_t do
    if (read_slot[k].kind != RD_NONE & read_slot[k].kind != RD_OTHER
        & read_slot[k].way = w & read_slot[k].half = h)
     | (write_slot[k].kind != WR_NONE & write_slot[k].way = w & write_slot[k].half = h) then
      last := k;
    end;
  end;
  return last;
end;

function read_free(k: slot_t; h: half_t): boolean;
begin
  return read_slot[k].kind = RD_NONE
       & (write_slot[k].kind = WR_NONE | write_slot[k].half != h);
end;

function write_free(k: slot_t; h: half_t): boolean;
begin
  return write_slot[k].kind = WR_NONE
       & (read_slot[k].kind = RD_NONE | read_slot[k].half != h);
end;

function first_read(from: slot_bound_t; w: way_t; h: half_t; ordered: boolean): slot_t;
var
  start: slot_bound_t;
begin
  start := from;
  if ordered & BOOK_AFTER_SAME_WAY & last_access(w, h) + 1 > start then
    start := last_access(w, h) + 1;
  end;
  for k: slot_t do
    if k >= start & read_free(k, h) then
      return k;
    end;
  end;
  error "reservation table too short";
end;

function first_write(from: slot_bound_t; w: way_t; h: half_t; fill: boolean): slot_t;
var
  start: slot_bound_t;
begin
  start := from;
  if (fill ? BOOK_FILL_AFTER_SAME_WAY : BOOK_AFTER_SAME_WAY) & last_access(w, h) + 1 > start then
    start := last_access(w, h) + 1;
  end;
  for k: slot_t do
    if k >= start & write_free(k, h) then
      return k;
    end;
  end;
  error "reservation table too short";
end;

procedure book_read(k: slot_t; kind: read_kind_t; w: way_t; h: half_t; id: request_id_t; expect: version_t);
begin
  read_slot[k].kind := kind;
  read_slot[k].way := w;
  read_slot[k].half := h;
  if kind = RD_HIT then
    read_slot[k].id := id;
  end;
  if kind = RD_HIT | kind = RD_VICTIM then
    read_slot[k].expect := expect;
  end;
end;

procedure book_write(k: slot_t; kind: write_kind_t; w: way_t; h: half_t; id: request_id_t; value: version_t);
begin
  write_slot[k].kind := kind;
  write_slot[k].way := w;
  write_slot[k].half := h;
  if kind = WR_MERGE then
    write_slot[k].id := id;
  end;
  write_slot[k].data := value;
end;

procedure book_line_read(kind: read_kind_t; w: way_t; id: request_id_t; l: line_t);
var
  first: slot_t;
  second: slot_t;
begin
  first := first_read(0, w, 0, kind != RD_OTHER);
  book_read(first, kind, w, 0, id, logical[l][0]);
  second := first_read(first + 1, w, 1, kind != RD_OTHER);
  book_read(second, kind, w, 1, id, logical[l][1]);
end;

-- REPLAY QUEUE

procedure wake(w: wait_t; l: line_t);
begin
  for i: request_id_t do
    if i < replay_count & !replay[i].in_flight & replay[i].wait = w
       & (w = WAIT_FREE_MSHR | w = WAIT_FREE_WBB | request[replay[i].id].line = l) then
      replay[i].ready := true;
    end;
  end;
end;

procedure replay_remove(id: request_id_t);
var
  i: request_id_t;
begin
  i := replay_slot(id);
  for j: request_id_t do
    if j >= i & j + 1 < replay_count then
      replay[j] := replay[j + 1];
    end;
  end;
  replay_count := replay_count - 1;
  undefine replay[replay_count];
end;

-- A replayed request that blocks again keeps its place ahead of younger
-- requests to its line.
procedure block(id: request_id_t; w: wait_t);
var
  i: request_id_t;
begin
  request[id].state := IN_REPLAY;
  if exists j: request_id_t do j < replay_count & replay[j].id = id end then
    i := replay_slot(id);
  else
    assert replay_count < REQUESTS "replay queue overflow";
    i := replay_count;
    replay_count := replay_count + 1;
    replay[i].id := id;
  end;
  replay[i].wait := w;
  replay[i].ready := (w = WAIT_ORDER);
  replay[i].in_flight := false;
end;

procedure leave_replay(id: request_id_t);
begin
  if exists j: request_id_t do j < replay_count & replay[j].id = id end then
    replay_remove(id);
  end;
end;

-- DATA STORE

procedure read_done(id: request_id_t; h: half_t; value: version_t);
begin
  assert value = request[id].expect[h] "read returns stale data";
  request[id].got[h] := true;
  if request[id].got[0] & request[id].got[1] then
    request[id].state := DONE;
  end;
end;

procedure serve_wbb_readers();
begin
  if wbb.have[0] & wbb.have[1] then
    for id: request_id_t do
      if wbb.readers[id] then
        read_done(id, 0, wbb.data[0]);
        read_done(id, 1, wbb.data[1]);
        wbb.readers[id] := false;
      end;
    end;
  end;
end;

procedure data_store_cycle();
var
  w: way_t;
  h: half_t;
begin
  -- SECDED pipe
  secded_line[2] := secded_line[1];
  undefine secded_line[1];
  secded_line[1].valid := false;

  -- read port
  if read_slot[0].kind != RD_NONE & read_slot[0].kind != RD_OTHER then
    w := read_slot[0].way;
    h := read_slot[0].half;
    switch read_slot[0].kind
    case RD_HIT:
      read_done(read_slot[0].id, h, data[w][h]);
      secded_line[1].valid := true;
      secded_line[1].line := request[read_slot[0].id].line;
    case RD_VICTIM:
      assert data[w][h] = read_slot[0].expect "victim read returns stale data";
      wbb.data[h] := data[w][h];
      wbb.have[h] := true;
      serve_wbb_readers();
    case RD_MERGE:
    end;
  end;

  -- write port
  if write_slot[0].kind != WR_NONE then
    w := write_slot[0].way;
    h := write_slot[0].half;
    data[w][h] := write_slot[0].data;
    if write_slot[0].kind = WR_MERGE then
      request[write_slot[0].id].state := DONE;
    else
      mshr.installed[h] := true;
      if mshr.installed[0] & mshr.installed[1] then
        mshr.state := (exists id: request_id_t do mshr.writers[id] end) ? M_TAG_PASS : M_COMPLETE;
      end;
    end;
  end;

  -- shift
  for k: slot_t do
    if k + 1 < HORIZON then
      read_slot[k] := read_slot[k + 1];
      write_slot[k] := write_slot[k + 1];
    end;
  end;
  clear_read_slot(HORIZON - 1);
  clear_write_slot(HORIZON - 1);
end;

-- MEMORY EVENTS

function event_possible(e: event_t): boolean;
begin
  switch e
  case EV_NONE:
    return true;
  case EV_FILL:
    return mshr.busy & mshr.kind = FETCH & (mshr.state = M_FETCH | mshr.state = M_FORWARD);
  case EV_W_ACCEPT:
    return wbb.busy & wbb.have[0] & wbb.have[1] & !wpt.busy
         & !(exists id: request_id_t do wbb.readers[id] end)
         & !(exists s: stage_t do s > 0 & stage[s].kind = REQUEST & stage[s].wbb_match end);
  case EV_B_WPT:
    return wpt.busy & !wpt.b_done;
  case EV_B_MSHR:
    return mshr.busy & mshr.kind = WRITE_THROUGH & mshr.state != M_COMPLETE;
  end;
  return false;
end;

procedure memory_event(e: event_t);
var
  h: half_t;
  value: version_t;
begin
  switch e
  case EV_NONE:

  -- Fill half: forward raw data to the targets, merge, book the install
  case EV_FILL:
    h := mshr.next_half;
    for id: request_id_t do
      if mshr.targets[id] then
        read_done(id, h, memory[mshr.line][h]);
      end;
    end;
    value := mshr.mask[h] ? mshr.buffer[h] : memory[mshr.line][h];
    if CLOSE_MERGE_AT_INSTALL then
      mshr.closed := true;
    end;
    book_write(first_write(0, mshr.way, h, true), WR_FILL, mshr.way, h, 0, value);
    if h = 0 then
      mshr.next_half := 1;
      mshr.state := M_FORWARD;
    else
      mshr.state := M_INSTALL;
    end;

  case EV_W_ACCEPT:
    wpt.busy := true;
    wpt.line := wbb.line;
    wpt.data := wbb.data;
    wpt.b_done := false;
    clear_wbb();
    wake(WAIT_FREE_WBB, A);

  case EV_B_WPT:
    memory[wpt.line] := wpt.data;
    wpt.b_done := true;

  case EV_B_MSHR:
    for h2: half_t do
      if mshr.mask[h2] then
        memory[mshr.line][h2] := mshr.buffer[h2];
      end;
    end;
    mshr.state := M_COMPLETE;
  end;
end;

-- S4 DECISION

function victim_way(choice: way_t): way_t;
begin
  for w: way_t do
    if !way[w].valid & !way[w].reserved then
      return w;
    end;
  end;
  if !way[choice].reserved then
    return choice;
  end;
  for w: way_t do
    if !way[w].reserved then
      return w;
    end;
  end;
  error "no victim way";
end;

procedure decide_request(id: request_id_t; mshr_match: boolean; wbb_match: boolean; wpt_match: boolean; choice: way_t);
var
  l: line_t;
  h: half_t;
  w: way_t;
  first: slot_t;
  victim: way_t;
begin
  l := request[id].line;
  h := request[id].half;

  -- follow an older request of the line into the replay queue
  if replay_has_line(l, id, true)
     & !(exists i: request_id_t do i < replay_count & replay[i].id = id end) then
    block(id, WAIT_ORDER);
    return;
  end;

  -- MSHR
  if mshr_match then
    assert mshr.busy & mshr.line = l "matched MSHR was freed before its request left S4";
    if request[id].op = READ then
      if mshr.kind = FETCH & mshr.state = M_FETCH
         & !(exists j: request_id_t do mshr.writers[j] end) then
        mshr.targets[id] := true;
        request[id].expect := logical[l];
        request[id].state := WAIT_FILL;
        leave_replay(id);
      else
        block(id, WAIT_MSHR);
      end;
    elsif mshr.kind = FETCH & !mshr.closed then
      logical[l][h] := logical[l][h] + 1;
      mshr.mask[h] := true;
      mshr.buffer[h] := logical[l][h];
      mshr.writers[id] := true;
      request[id].state := WAIT_ACK;
      leave_replay(id);
    else
      block(id, WAIT_MSHR);
    end;
    return;
  end;

  -- write-back buffer
  if wbb_match then
    assert wbb.busy & wbb.line = l "matched WBB entry was freed before its request left S4";
    if request[id].op = READ then
      request[id].expect := logical[l];
      request[id].state := WAIT_WBB;
      wbb.readers[id] := true;
      leave_replay(id);
      serve_wbb_readers();
    else
      block(id, WAIT_B);
    end;
    return;
  end;

  -- write-pending table
  if wpt_match then
    block(id, WAIT_B);
    return;
  end;

  -- hit
  if holds(l) then
    w := hit_way(l);
    leave_replay(id);
    request[id].state := WAIT_DATA;
    if request[id].op = READ then
      request[id].expect := logical[l];
      book_line_read(RD_HIT, w, id, l);
    else
      logical[l][h] := logical[l][h] + 1;
      way[w].dirty := true;
      first := first_read(0, w, h, true);
      book_read(first, RD_MERGE, w, h, id, 0);
      book_write(first_write(first + 3, w, h, false), WR_MERGE, w, h, id, logical[l][h]);
    end;
    return;
  end;

  -- miss
  if mshr.busy then
    block(id, WAIT_FREE_MSHR);
    return;
  end;

  if request[id].op = WRITE then
    logical[l][h] := logical[l][h] + 1;
    mshr.busy := true;
    mshr.line := l;
    mshr.kind := WRITE_THROUGH;
    mshr.state := M_FETCH;
    for j: request_id_t do
      mshr.targets[j] := false;
      mshr.writers[j] := (j = id);
    end;
    for h2: half_t do
      mshr.mask[h2] := (h2 = h);
    end;
    mshr.buffer[h] := logical[l][h];
    request[id].state := WAIT_ACK;
    leave_replay(id);
    return;
  end;

  victim := victim_way(choice);
  if way[victim].valid & way[victim].dirty & wbb.busy then
    block(id, WAIT_FREE_WBB);
    return;
  end;
  if way[victim].valid & way[victim].dirty then
    wbb.busy := true;
    wbb.line := way[victim].tag;
    for h2: half_t do
      wbb.have[h2] := false;
    end;
    for j: request_id_t do
      wbb.readers[j] := false;
    end;
    book_line_read(RD_VICTIM, victim, 0, way[victim].tag);
  end;

  way[victim].valid := true;
  way[victim].tag := l;
  way[victim].dirty := false;
  way[victim].reserved := true;

  mshr.busy := true;
  mshr.line := l;
  mshr.kind := FETCH;
  mshr.state := M_FETCH;
  mshr.way := victim;
  mshr.next_half := 0;
  mshr.closed := false;
  for j: request_id_t do
    mshr.targets[j] := (j = id);
    mshr.writers[j] := false;
  end;
  for h2: half_t do
    mshr.mask[h2] := false;
    mshr.installed[h2] := false;
  end;
  request[id].expect := logical[l];
  request[id].state := WAIT_FILL;
  leave_replay(id);
end;

procedure decide_install();
begin
  assert mshr.busy & mshr.state = M_TAG_PASS "install pass without its MSHR";
  way[mshr.way].dirty := true;
  mshr.state := M_COMPLETE;
end;

-- RELEASE

procedure release_entries();
var
  l: line_t;
begin
  -- MSHR
  if mshr.busy & mshr.state = M_COMPLETE
     & !(exists s: stage_t do s > 0 & stage[s].kind = REQUEST & stage[s].mshr_match end) then
    l := mshr.line;
    if mshr.kind = FETCH then
      for h: half_t do
        assert data[mshr.way][h] = logical[l][h] "install lost a merged write";
      end;
      way[mshr.way].reserved := false;
    end;
    for id: request_id_t do
      if mshr.writers[id] then
        request[id].state := DONE;
      end;
    end;
    clear_mshr();
    wake(WAIT_MSHR, l);
    wake(WAIT_FREE_MSHR, l);
  end;

  -- write-pending table
  if wpt.busy & wpt.b_done
     & (!HOLD_MATCHED_WPT
        | !(exists s: stage_t do s > 0 & stage[s].kind = REQUEST & stage[s].wpt_match end)) then
    l := wpt.line;
    clear_wpt();
    wake(WAIT_B, l);
  end;
end;

-- CLOCK

-- S0 issues the request it holds unless a stated interlock holds it.
function s0_issues(): boolean;
var
  l: line_t;
begin
  if stage[0].kind = EMPTY | may_write_tag then
    return false;
  end;
  if stage[0].kind = OTHER then
    return true;
  end;
  if exists s: stage_t do s > 0 & same_set(s) end then
    return false;
  end;
  if stage[0].kind = INSTALL then
    return true;
  end;
  l := request[stage[0].id].line;
  if request[stage[0].id].op = WRITE & read_pending(l) then
    return false;
  end;
  return !write_pending(l);
end;

function s0_takes_new(): boolean;
begin
  return (stage[0].kind = EMPTY | s0_issues())
       & !completion_work()
       & !(exists i: request_id_t do replay_ready(i) end);
end;

function input_allowed(i: input_t): boolean;
begin
  if i = IN_NONE then
    return true;
  end;
  if !s0_takes_new() then
    return false;
  end;
  if i = IN_OTHER then
    return others_sent < OTHER_REQUESTS;
  end;
  return sent < REQUESTS;
end;

procedure send(i: input_t);
var
  id: request_id_t;
begin
  id := sent;
  sent := sent + 1;
  request[id].state := IN_PIPE;
  request[id].op := (i = IN_READ_A | i = IN_READ_B) ? READ : WRITE;
  request[id].line := (i = IN_READ_A | i = IN_WRITE_A0 | i = IN_WRITE_A1) ? A : B;
  request[id].half := (i = IN_WRITE_A1 | i = IN_WRITE_B1) ? 1 : 0;
  for h: half_t do
    request[id].got[h] := false;
  end;
  stage[0].kind := REQUEST;
  stage[0].id := id;
end;

ruleset i: input_t; e: event_t; choice: way_t do
  rule "cycle"
    input_allowed(i) & event_possible(e)
    & (choice = 0 | (stage[4].kind = REQUEST & request[stage[4].id].op = READ))
  ==>
  var
    issue: boolean;
    take_new: boolean;
    ready_slot: request_id_t;
    has_ready: boolean;
    work: boolean;
    leaving: stage_rec;
  begin
    -- S0 arbitration inputs, from the state at the start of the cycle
    issue := s0_issues();
    take_new := i != IN_NONE;
    work := completion_work();
    has_ready := false;
    for j: request_id_t do
      if !has_ready & replay_ready(j) then
        has_ready := true;
        ready_slot := j;
      end;
    end;

    data_store_cycle();
    memory_event(e);

    -- S4
    leaving := stage[4];
    switch leaving.kind
    case REQUEST:
      decide_request(leaving.id, leaving.mshr_match, leaving.wbb_match, leaving.wpt_match, choice);
    case INSTALL:
      decide_install();
    case OTHER:
      book_line_read(RD_OTHER, 0, 0, A);
    else
    end;

    -- advance, with the CAM result of the request leaving S0
    stage[4] := stage[3];
    may_write_tag := same_set(3);
    stage[3] := stage[2];
    stage[2] := stage[1];
    if issue then
      stage[1] := stage[0];
      if stage[1].kind = REQUEST then
        stage[1].mshr_match := mshr_holds(request[stage[1].id].line);
        stage[1].wbb_match := wbb_holds(request[stage[1].id].line);
        stage[1].wpt_match := wpt_holds(request[stage[1].id].line);
      end;
      clear_stage(0);
    else
      clear_stage(1);
    end;

    release_entries();

    -- S0 fill
    if stage[0].kind = EMPTY then
      if work then
        stage[0].kind := INSTALL;
      elsif has_ready then
        replay[ready_slot].in_flight := true;
        request[replay[ready_slot].id].state := IN_PIPE;
        stage[0].kind := REQUEST;
        stage[0].id := replay[ready_slot].id;
      elsif i = IN_OTHER then
        stage[0].kind := OTHER;
        others_sent := others_sent + 1;
      elsif take_new then
        send(i);
      end;
    end;
  end;
end;

-- START STATES

ruleset a_way: way_t; a_dirty: boolean; b_written_back: boolean do
  startstate "set holds A and C"
  begin
    undefine request;
    for id: request_id_t do
      request[id].state := NOT_SENT;
    end;
    sent := 0;
    others_sent := 0;
    for s: stage_t do
      clear_stage(s);
    end;
    may_write_tag := false;
    for k: slot_t do
      clear_read_slot(k);
      clear_write_slot(k);
    end;
    for d: 1..2 do
      undefine secded_line[d];
      secded_line[d].valid := false;
    end;

    for l: line_t do
      for h: half_t do
        logical[l][h] := 0;
        memory[l][h] := 0;
      end;
    end;
    for w: way_t do
      way[w].valid := true;
      way[w].tag := (w = a_way) ? A : C;
      way[w].dirty := (w = a_way) & a_dirty;
      way[w].reserved := false;
      for h: half_t do
        data[w][h] := way[w].dirty ? 1 : 0;
        if way[w].dirty then
          logical[A][h] := 1;
        end;
      end;
    end;

    clear_mshr();
    clear_wbb();
    clear_wpt();
    if b_written_back then
      wpt.busy := true;
      wpt.line := B;
      wpt.b_done := false;
      for h: half_t do
        wpt.data[h] := 1;
        logical[B][h] := 1;
      end;
    end;
    undefine replay;
    replay_count := 0;
  end;
end;

-- PROPERTIES

function settled(): boolean;
begin
  return (forall id: request_id_t do request[id].state = NOT_SENT | request[id].state = DONE end)
       & (forall s: stage_t do stage[s].kind = EMPTY end)
       & !mshr.busy & !wbb.busy & !wpt.busy
       & (forall k: slot_t do read_slot[k].kind = RD_NONE & write_slot[k].kind = WR_NONE end);
end;

invariant "line owned twice"
  forall l: line_t do
    (exists w: way_t do way[w].valid & !way[w].reserved & way[w].tag = l end ? 1 : 0)
    + (mshr_holds(l) ? 1 : 0) + (wbb_holds(l) ? 1 : 0) + (wpt_holds(l) ? 1 : 0) <= 1
  end;

invariant "line valid in two ways"
  forall v: way_t do
    forall w: way_t do
      v = w | !way[v].valid | !way[w].valid | way[v].tag != way[w].tag
    end
  end;

invariant "reserved way without its MSHR"
  forall w: way_t do
    way[w].reserved -> (mshr.busy & mshr.kind = FETCH & mshr.way = w & way[w].tag = mshr.line)
  end;

invariant "settled data differs from the model"
  settled() ->
    forall l: line_t do
      forall h: half_t do
        holds(l) ? data[hit_way(l)][h] = logical[l][h] : memory[l][h] = logical[l][h]
      end
    end;

liveness "every request completes"
  forall id: request_id_t do request[id].state = NOT_SENT | request[id].state = DONE end;
