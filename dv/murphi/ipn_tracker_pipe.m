-- Ipatinga-NTB tracker pipeline as built, one rule firing per clock cycle

-- Rule variants, selected by run_models.sh
const
  NO_QUARANTINE: false;
  RCB_64: false;
  NO_WALK_BUSY: false;

  -- shape of the second request: 0 short, 1 aligned, 2 long, 3 any
  SECOND_SHAPE: 3;
  -- TX is ready whenever the return engine or the builder has work
  TX_ALWAYS_READY: false;

  TAGS: 2;
  SLOTS: 3;
  GRANULES: 4;
  REQUESTS: 2;
  CONTEXTS: 2;

type
  tag_t: 0..TAGS - 1;
  slot_t: 0..SLOTS - 1;
  count_t: 0..SLOTS;
  granule_t: 0..GRANULES - 1;
  request_t: 0..REQUESTS - 1;
  address_t: 0..4;
  units_t: 0..2;
  dwell_t: 0..2;
  context_count_t: 0..CONTEXTS;
  record_count_t: 0..CONTEXTS + 2;
  shape_t: enum { SHORT, ALIGNED, LONG };
  status_t: enum { S_OK, S_UR, S_TIMEOUT };
  rx_t: enum { RX_IDLE, RX_BEAT, RX_ONE, RX_ALL, RX_UR };

  -- one ring entry
  piece_t: record
    request: request_t;
    first: address_t;
    units: units_t;
    received: units_t;
    returned: units_t;
    status: status_t;
    granule: granule_t;
    last: boolean;
    tag: tag_t;
    held: boolean;
    ended: boolean;
    closed: boolean;
    unsent: boolean;
  end;

  -- a beat in stage 1 or 2; a start beat carries its lookup
  beat_t: record
    valid: boolean;
    start: boolean;
    final: boolean;
    tag: tag_t;
    ur: boolean;
    hit: boolean;
    slot: slot_t;
    address: address_t;
    units: units_t;
    data: request_t;
    legal: boolean;
  end;

  -- a completion from stage 2 until its commit
  context_t: record
    slot: slot_t;
    tag: tag_t;
    ur: boolean;
    ok: boolean;
    address: address_t;
    units: units_t;
    closed: boolean;
    legal: boolean;
  end;

  owed_t: record
    valid: boolean;
    started: boolean;
    request: request_t;
    address: address_t;
    units: units_t;
  end;

  tag_event_t: record
    valid: boolean;
    tag: tag_t;
  end;

  mark_t: record
    valid: boolean;
    request: request_t;
  end;

  tracker_t: record
    -- ring of entries: retire .. return .. tail, and the walker, as offsets from retire
    piece: array [slot_t] of piece_t;
    retire: slot_t;
    used_slots: count_t;
    closed_slots: count_t;
    walk: count_t;
    dwell: dwell_t;
    -- granule ring, freed at retire
    granule_data: array [granule_t] of request_t;
    head: granule_t;
    used: 0..GRANULES;
    -- tag map, pool and the frees on their way to it
    map_valid: array [tag_t] of boolean;
    map_slot: array [tag_t] of slot_t;
    free_tags: array [0..TAGS - 1] of tag_t;
    free_count: 0..TAGS;
    quarantine: array [0..TAGS - 1] of tag_t;
    quarantine_count: 0..TAGS;
    free_event: tag_event_t;
    quarantine_event: tag_event_t;
    -- request end marks, a cycle after the failure
    mark: mark_t;
    request_ended: array [request_t] of boolean;
    -- intake
    stage1: beat_t;
    stage2: beat_t;
    contexts: array [0..CONTEXTS - 1] of context_t;
    context_count: context_count_t;
    records: record_count_t;
    -- the completion on the RX stream, for its next beat
    rx_active: boolean;
    rx_beat: beat_t;
  end;

var
  tracker: tracker_t;

  -- splitter
  shape: array [request_t] of shape_t;
  next_piece: array [request_t] of address_t;

  -- completer and requester
  owed: array [tag_t] of array [0..1] of owed_t;
  returned_to: array [request_t] of address_t;
  ended: array [request_t] of boolean;

function request_start(r: request_t): address_t;
begin
  if shape[r] = ALIGNED then return 0; endif;
  return 1;
end;

function request_end(r: request_t): address_t;
begin
  switch shape[r]
  case SHORT: return 2;
  case ALIGNED: return 2;
  else return 4;
  endswitch;
end;

function slot_at(var t: tracker_t; offset: count_t): slot_t;
begin
  return (t.retire + offset) % SLOTS;
end;

procedure push_tag(var list: array [0..TAGS - 1] of tag_t; var count: 0..TAGS; tag: tag_t);
begin
  list[count] := tag;
  count := count + 1;
end;

procedure pop_tag(var list: array [0..TAGS - 1] of tag_t; var count: 0..TAGS);
begin
  for i: 0..TAGS - 2 do
    if i + 1 < count then
      list[i] := list[i + 1];
    endif;
  endfor;
  count := count - 1;
  undefine list[count];
end;

procedure pop_context(var t: tracker_t);
begin
  for i: 0..CONTEXTS - 2 do
    if i + 1 < t.context_count then
      t.contexts[i] := t.contexts[i + 1];
    endif;
  endfor;
  t.context_count := t.context_count - 1;
  undefine t.contexts[t.context_count];
end;

-- completions started and not yet committed, each owning one record in age order
function completions_in_flight(var t: tracker_t): 0..CONTEXTS + 2;
var n: 0..CONTEXTS + 2;
begin
  n := t.context_count;
  if t.stage2.valid & t.stage2.start then n := n + 1; endif;
  if t.stage1.valid & t.stage1.start then n := n + 1; endif;
  return n;
end;

function walker_can_expire(var t: tracker_t): boolean;
begin
  if t.walk >= t.used_slots | t.dwell < 2 then return false; endif;
  return t.piece[slot_at(t, t.walk)].held;
end;

function rows_unsent(var t: tracker_t): boolean;
begin
  for k: 0..SLOTS - 1 do
    if k < t.closed_slots then
      if t.piece[slot_at(t, k)].unsent then return true; endif;
    endif;
  endfor;
  return false;
end;

-- requester checks
procedure requester_receives(r: request_t; start: address_t; units: units_t; final: boolean);
begin
  if ended[r] then
    error "second outcome for one original request";
  endif;
  if start != returned_to[r] then
    error "returned data is not in address order";
  endif;
  returned_to[r] := start + units;
  if !final & returned_to[r] % 2 != 0 then
    error "partial completion ends off a 128-byte boundary";
  endif;
  if final then
    ended[r] := true;
  endif;
end;

procedure requester_gets_status(r: request_t);
begin
  if ended[r] then
    error "second outcome for one original request";
  endif;
  ended[r] := true;
end;

-- a failure ends its request; the mark reaches the pieces in the next cycle
procedure fail_request(var t: tracker_t; r: request_t);
begin
  if !t.request_ended[r] & !(t.mark.valid & t.mark.request = r) then
    t.mark.valid := true;
    t.mark.request := r;
  endif;
end;

-- the oldest entry that still holds a tag
function oldest_held(var t: tracker_t; var found: boolean): slot_t;
begin
  found := false;
  for k: 0..SLOTS - 1 do
    if !found & k < t.used_slots then
      if t.piece[slot_at(t, k)].held then
        found := true;
        return slot_at(t, k);
      endif;
    endif;
  endfor;
  return 0;
end;

-- a completion of the entry is between the start beat and its commit
function intake_busy(var t: tracker_t; s: slot_t; rx: rx_t; rx_tag: tag_t): boolean;
begin
  if NO_WALK_BUSY then return false; endif;
  if (rx = RX_ONE | rx = RX_ALL | rx = RX_UR) & rx_tag = t.piece[s].tag then return true; endif;
  if t.stage1.valid & t.stage1.start & t.stage1.hit & t.stage1.slot = s then return true; endif;
  if t.stage2.valid & t.stage2.start & t.stage2.hit & t.stage2.slot = s then return true; endif;
  for i: 0..CONTEXTS - 1 do
    if i < t.context_count then
      if t.contexts[i].slot = s then return true; endif;
    endif;
  endfor;
  return false;
end;

-- address the stage-2 completion must start at: after the youngest passed context of its
-- entry, else after the bytes the entry has received
function expected_address(var t: tracker_t; s: slot_t): address_t;
var a: address_t;
begin
  a := t.piece[s].first + t.piece[s].received;
  for i: 0..CONTEXTS - 1 do
    if i < t.context_count then
      if t.contexts[i].slot = s & t.contexts[i].ok & !t.contexts[i].ur then
        a := t.contexts[i].address + t.contexts[i].units;
      endif;
    endif;
  endfor;
  return a;
end;

function entry_in_ring(var t: tracker_t; s: slot_t): boolean;
begin
  return (s + SLOTS - t.retire) % SLOTS < t.used_slots;
end;

-- the entry is in the ring, still waits and holds this tag
function entry_live(var t: tracker_t; s: slot_t; tag: tag_t): boolean;
begin
  if !entry_in_ring(t, s) then return false; endif;
  return t.piece[s].held & t.piece[s].tag = tag & t.piece[s].status = S_OK;
end;

-- data rows of one beat go to the buffer as the beat passes stage 2
procedure write_unit(var t: tracker_t; s: slot_t; address: address_t; data: request_t);
var g: granule_t;
begin
  g := (t.piece[s].granule + address - t.piece[s].first) % GRANULES;
  t.granule_data[g] := data;
end;

-- commit of the oldest context, once its record is there and its last beat has passed
procedure commit_step(var t: tracker_t; var old: tracker_t; var failure: boolean);
var c: context_t;
var s: slot_t;
var pass: boolean;
begin
  failure := false;
  if old.context_count = 0 | old.records = 0 then return; endif;
  c := old.contexts[0];
  if !c.closed then return; endif;
  s := c.slot;

  -- live: the entry still waits and holds the context's tag
  pass := false;
  if c.ok & entry_live(old, s, c.tag) then
    pass := c.address = old.piece[s].first + old.piece[s].received;
  endif;

  if pass then
    if c.ur then
      t.piece[s].status := S_UR;
      t.piece[s].held := false;
      t.free_event.valid := true;
      t.free_event.tag := c.tag;
      failure := true;
      fail_request(t, t.piece[s].request);
    else
      t.piece[s].received := t.piece[s].received + c.units;
      if t.piece[s].received = t.piece[s].units then
        t.piece[s].held := false;
        t.free_event.valid := true;
        t.free_event.tag := c.tag;
      endif;
    endif;
  elsif c.legal then
    error "completion for a live piece dropped";
  endif;

  pop_context(t);
  t.records := t.records - 1;
end;

-- stage 2: a start beat is checked and becomes a context, every beat writes its rows
procedure stage2_step(var t: tracker_t; var old: tracker_t);
var b: beat_t;
var s: slot_t;
var ok: boolean;
var k: context_count_t;
begin
  b := old.stage2;
  if !b.valid then return; endif;
  if b.start then
    s := b.slot;
    ok := false;
    if b.hit then
      ok := entry_live(old, s, b.tag);
    endif;
    if ok & !b.ur then
      ok := b.address = expected_address(old, s)
            & b.address + b.units <= old.piece[s].first + old.piece[s].units;
    endif;
    if ok & b.ur then
      ok := expected_address(old, s) = old.piece[s].first + old.piece[s].received;
    endif;
    k := t.context_count;
    t.contexts[k].slot := s;
    t.contexts[k].tag := b.tag;
    t.contexts[k].ur := b.ur;
    t.contexts[k].ok := ok;
    t.contexts[k].address := b.address;
    t.contexts[k].units := b.units;
    t.contexts[k].closed := b.final;
    t.contexts[k].legal := b.legal;
    t.context_count := k + 1;
    if ok & !b.ur then
      write_unit(t, s, b.address, b.data);
    endif;
  else
    -- second beat of the youngest context
    k := t.context_count - 1;
    if t.contexts[k].ok then
      write_unit(t, t.contexts[k].slot, t.contexts[k].address + 1, b.data);
    endif;
    t.contexts[k].closed := true;
  endif;
end;

-- RX stream: a start beat looks its tag up in the map, the next beat follows it
procedure rx_step(var t: tracker_t; var old: tracker_t; kind: rx_t; tag: tag_t);
var o: owed_t;
var b: beat_t;
begin
  undefine b;
  b.valid := false;
  if kind = RX_ONE | kind = RX_ALL | kind = RX_UR then
    o := owed[tag][0];
    b.valid := true;
    b.start := true;
    b.tag := tag;
    b.ur := kind = RX_UR;
    b.hit := old.map_valid[tag];
    b.slot := old.map_slot[tag];
    b.address := o.address;
    b.data := o.request;
    if kind = RX_ONE then
      b.units := 1;
    else
      b.units := o.units;
    endif;
    b.final := kind = RX_UR | b.units = 1;

    -- the current incarnation of a live entry, as the completer sees it
    b.legal := false;
    if old.map_valid[tag] then
      if entry_live(old, old.map_slot[tag], tag) then
        b.legal := o.request = old.piece[old.map_slot[tag]].request
                   & o.address = old.piece[old.map_slot[tag]].first
                                 + old.piece[old.map_slot[tag]].received;
      endif;
    endif;

    -- completer side bookkeeping
    if kind = RX_UR | b.units = o.units then
      owed[tag][0] := owed[tag][1];
      undefine owed[tag][1];
      owed[tag][1].valid := false;
    else
      owed[tag][0].address := o.address + 1;
      owed[tag][0].units := o.units - 1;
      owed[tag][0].started := true;
    endif;

    if !b.final then
      t.rx_active := true;
      t.rx_beat := b;
    endif;
  elsif kind = RX_BEAT then
    b := old.rx_beat;
    b.start := false;
    b.final := true;
    t.rx_active := false;
    undefine t.rx_beat;
  endif;
  if b.valid then
    undefine b.slot;
    if b.start then b.slot := old.map_slot[tag]; endif;
  endif;
  t.stage1 := b;
end;

-- timeout walker over the ring entries
procedure walk_step(var t: tracker_t; var old: tracker_t; expire: boolean; hold: boolean;
                    rx: rx_t; rx_tag: tag_t);
var s: slot_t;
var oldest: slot_t;
var found: boolean;
begin
  if old.walk >= old.used_slots then
    t.dwell := 0;
    return;
  endif;
  s := slot_at(old, old.walk);
  if !old.piece[s].held then
    t.walk := old.walk + 1;
    t.dwell := 0;
    return;
  endif;
  -- the issue time is read, then compared, then acted on
  if old.dwell = 2 & expire & !hold & !intake_busy(old, s, rx, rx_tag) then
    oldest := oldest_held(old, found);
    if oldest != s then
      error "timeout fires on a piece that is not the oldest one holding a tag";
    endif;
    t.piece[s].status := S_TIMEOUT;
    t.piece[s].held := false;
    t.quarantine_event.valid := true;
    t.quarantine_event.tag := old.piece[s].tag;
    fail_request(t, old.piece[s].request);
    t.walk := old.walk + 1;
    t.dwell := 0;
  elsif old.dwell < 2 then
    t.dwell := old.dwell + 1;
  endif;
end;

-- return engine at the return pointer, from the state of the cycle before
procedure return_step(var t: tracker_t; var old: tracker_t; ready: boolean);
var s: slot_t;
var p: piece_t;
var start: address_t;
var stop: address_t;
var final: boolean;
begin
  if old.closed_slots >= old.used_slots | !ready then
    return;
  endif;
  s := slot_at(old, old.closed_slots);
  p := old.piece[s];

  -- after the request's outcome, the rest of it closes quietly once its tag is free
  if ended[p.request] then
    if !p.held then
      t.piece[s].closed := true;
      t.piece[s].unsent := false;
      t.closed_slots := old.closed_slots + 1;
    endif;
    return;
  endif;

  start := p.first + p.returned;
  if RCB_64 then
    stop := start + 1;
  else
    stop := start - start % 2 + 2;
  endif;
  if stop > p.first + p.units then
    stop := p.first + p.units;
  endif;

  if p.status = S_OK & p.received >= stop - p.first & p.returned < p.units then
    for a: 0..3 do
      if a >= start & a < stop then
        if isundefined(old.granule_data[(p.granule + a - p.first) % GRANULES]) then
          error "returned data was never written";
        endif;
        if old.granule_data[(p.granule + a - p.first) % GRANULES] != p.request then
          error "returned data belongs to another request";
        endif;
      endif;
    endfor;
    final := p.last & stop = p.first + p.units;
    requester_receives(p.request, start, stop - start, final);
    t.piece[s].returned := stop - p.first;
    if stop = p.first + p.units then
      t.piece[s].closed := true;
      t.piece[s].unsent := true;
      t.closed_slots := old.closed_slots + 1;
    endif;
  elsif (p.status != S_OK & !p.held) | p.ended then
    -- the status of the request goes out without waiting for data still in flight
    requester_gets_status(p.request);
    t.piece[s].closed := true;
    t.piece[s].unsent := true;
    t.closed_slots := old.closed_slots + 1;
  endif;
end;

-- the builder has read every row of the oldest closed entry
procedure builder_step(var t: tracker_t; var old: tracker_t);
begin
  for k: 0..SLOTS - 1 do
    if k < old.closed_slots then
      if old.piece[slot_at(old, k)].unsent then
        t.piece[slot_at(old, k)].unsent := false;
        return;
      endif;
    endif;
  endfor;
end;

-- retire at the ring head once closed, sent and without a tag
procedure retire_step(var t: tracker_t; var old: tracker_t);
var s: slot_t;
var p: piece_t;
begin
  if old.closed_slots = 0 then return; endif;
  s := old.retire;
  p := old.piece[s];
  if p.unsent | p.held then return; endif;

  for k: 0..1 do
    if k < p.units then
      undefine t.granule_data[(p.granule + k) % GRANULES];
    endif;
  endfor;
  t.head := (t.head + p.units) % GRANULES;
  t.used := t.used - p.units;
  undefine t.piece[s];
  t.retire := (old.retire + 1) % SLOTS;
  t.used_slots := t.used_slots - 1;
  t.closed_slots := t.closed_slots - 1;
  -- a walker on the retired entry moves on to the new head
  if t.walk > 0 then
    t.walk := t.walk - 1;
  else
    t.dwell := 0;
  endif;
end;

-- splitter and allocation at the ring tail
procedure allocate_step(var t: tracker_t; var old: tracker_t; grant: boolean);
var r: request_t;
var found: boolean;
var tag: tag_t;
var s: slot_t;
var units: units_t;
var stop: address_t;
begin
  found := false;
  for k: request_t do
    if !found & next_piece[k] < request_end(k) & !old.request_ended[k] then
      found := true;
      r := k;
    endif;
  endfor;
  if !found | !grant | old.free_count = 0 | old.used_slots = SLOTS then
    return;
  endif;

  stop := next_piece[r] - next_piece[r] % 2 + 2;
  if stop > request_end(r) then
    stop := request_end(r);
  endif;
  units := stop - next_piece[r];
  if GRANULES - old.used < units then
    return;
  endif;

  tag := old.free_tags[0];
  pop_tag(t.free_tags, t.free_count);
  s := slot_at(old, old.used_slots);
  undefine t.piece[s];
  t.piece[s].request := r;
  t.piece[s].first := next_piece[r];
  t.piece[s].units := units;
  t.piece[s].received := 0;
  t.piece[s].returned := 0;
  t.piece[s].status := S_OK;
  t.piece[s].granule := (old.head + old.used) % GRANULES;
  t.piece[s].last := stop = request_end(r);
  t.piece[s].tag := tag;
  t.piece[s].held := true;
  t.piece[s].ended := old.mark.valid & old.mark.request = r;
  t.piece[s].closed := false;
  t.piece[s].unsent := false;
  t.used_slots := t.used_slots + 1;
  t.used := t.used + units;
  t.map_valid[tag] := true;
  t.map_slot[tag] := s;

  -- the completer queues its answer behind any older one on this tag
  if owed[tag][0].valid then
    owed[tag][1].valid := true;
    owed[tag][1].started := false;
    owed[tag][1].request := r;
    owed[tag][1].address := next_piece[r];
    owed[tag][1].units := units;
  else
    owed[tag][0].valid := true;
    owed[tag][0].started := false;
    owed[tag][0].request := r;
    owed[tag][0].address := next_piece[r];
    owed[tag][0].units := units;
  endif;

  next_piece[r] := stop;
end;

ruleset rx: rx_t; rx_tag: tag_t; record_in: boolean; expire: boolean; ready: boolean;
        grant: boolean; release: boolean do
  rule "clock"
    -- legal controller input for this cycle
    ((rx = RX_IDLE | rx = RX_BEAT) -> rx_tag = 0)
    & (rx = RX_BEAT -> tracker.rx_active)
    & ((rx = RX_ONE | rx = RX_ALL | rx = RX_UR)
       -> (!tracker.rx_active & owed[rx_tag][0].valid
           & completions_in_flight(tracker) < CONTEXTS))
    & (rx = RX_IDLE -> !tracker.rx_active)
    & (rx = RX_ONE -> owed[rx_tag][0].units = 2)
    -- a completer answers UR only instead of all of its data
    & (rx = RX_UR -> !owed[rx_tag][0].started)
    -- the parser's record of a completion comes in order, after its start beat
    & (record_in -> tracker.records < completions_in_flight(tracker))
    -- inputs that cannot change this cycle are left low, so no state is reached twice
    & (expire -> walker_can_expire(tracker))
    & (grant -> tracker.free_count > 0 & tracker.used_slots < SLOTS)
    -- TX ready lets the return engine offer and the builder read the rows of an offer
    & (ready -> tracker.closed_slots < tracker.used_slots | rows_unsent(tracker))
    & (TX_ALWAYS_READY -> (ready = (tracker.closed_slots < tracker.used_slots
                                    | rows_unsent(tracker))))
    & (release -> tracker.quarantine_count > 0)
    -- a quarantine period outlasts any one TLP on the link
    & (release -> !(tracker.rx_active & tracker.rx_beat.tag = tracker.quarantine[0]))
    & (release -> !((tracker.stage1.valid & tracker.stage1.tag = tracker.quarantine[0])
                    | (tracker.stage2.valid & tracker.stage2.tag = tracker.quarantine[0])))
  ==>
  var old: tracker_t;
  var tag: tag_t;
  var failure: boolean;
  begin
    old := tracker;

    -- frees of the cycle before reach the pool and clear the map
    if old.free_event.valid then
      push_tag(tracker.free_tags, tracker.free_count, old.free_event.tag);
      tracker.map_valid[old.free_event.tag] := false;
      tracker.map_slot[old.free_event.tag] := 0;
    endif;
    if old.quarantine_event.valid then
      if NO_QUARANTINE then
        push_tag(tracker.free_tags, tracker.free_count, old.quarantine_event.tag);
      else
        push_tag(tracker.quarantine, tracker.quarantine_count, old.quarantine_event.tag);
      endif;
      tracker.map_valid[old.quarantine_event.tag] := false;
      tracker.map_slot[old.quarantine_event.tag] := 0;
    endif;
    undefine tracker.free_event;
    tracker.free_event.valid := false;
    undefine tracker.quarantine_event;
    tracker.quarantine_event.valid := false;

    -- end marks of the cycle before reach every entry of the request
    undefine tracker.mark;
    tracker.mark.valid := false;
    if old.mark.valid then
      tracker.request_ended[old.mark.request] := true;
      for k: 0..SLOTS - 1 do
        if k < old.used_slots then
          if old.piece[slot_at(old, k)].request = old.mark.request then
            tracker.piece[slot_at(old, k)].ended := true;
          endif;
        endif;
      endfor;
    endif;

    -- intake: commit, then the stages
    commit_step(tracker, old, failure);
    stage2_step(tracker, old);
    tracker.stage2 := old.stage1;
    rx_step(tracker, old, rx, rx_tag);
    if record_in then
      tracker.records := tracker.records + 1;
    endif;

    walk_step(tracker, old, expire, failure, rx, rx_tag);
    return_step(tracker, old, ready);
    if ready then
      builder_step(tracker, old);
    endif;
    retire_step(tracker, old);
    allocate_step(tracker, old, grant);

    -- quarantine ends one timeout period later
    if release then
      tag := tracker.quarantine[0];
      pop_tag(tracker.quarantine, tracker.quarantine_count);
      push_tag(tracker.free_tags, tracker.free_count, tag);
      if !NO_QUARANTINE then
        undefine owed[tag];
        owed[tag][0].valid := false;
        owed[tag][1].valid := false;
      endif;
    endif;
  endrule;
endruleset;

ruleset s1: shape_t do
  startstate "reset"
  begin
    undefine tracker;
    for i: tag_t do
      owed[i][0].valid := false;
      owed[i][1].valid := false;
      tracker.free_tags[i] := i;
      tracker.map_valid[i] := false;
      tracker.map_slot[i] := 0;
    endfor;
    tracker.free_count := TAGS;
    tracker.quarantine_count := 0;
    tracker.free_event.valid := false;
    tracker.quarantine_event.valid := false;
    tracker.mark.valid := false;
    tracker.retire := 0;
    tracker.used_slots := 0;
    tracker.closed_slots := 0;
    tracker.walk := 0;
    tracker.dwell := 0;
    tracker.head := 0;
    tracker.used := 0;
    tracker.stage1.valid := false;
    tracker.stage2.valid := false;
    tracker.context_count := 0;
    tracker.records := 0;
    tracker.rx_active := false;
    shape[0] := LONG;
    switch SECOND_SHAPE
    case 0: shape[1] := SHORT;
    case 1: shape[1] := ALIGNED;
    case 2: shape[1] := LONG;
    else shape[1] := s1;
    endswitch;
    for r: request_t do
      next_piece[r] := request_start(r);
      returned_to[r] := request_start(r);
      ended[r] := false;
      tracker.request_ended[r] := false;
    endfor;
  endstartstate;
endruleset;

-- properties

invariant "tag is in exactly one of pool, quarantine, a free on its way and an entry"
  forall i: tag_t do
    (exists k: 0..SLOTS - 1 do k < tracker.used_slots
       & tracker.piece[slot_at(tracker, k)].held & tracker.piece[slot_at(tracker, k)].tag = i
     endexists ? 1 : 0)
    + (exists k: 0..TAGS - 1 do k < tracker.free_count & tracker.free_tags[k] = i endexists ? 1 : 0)
    + (exists k: 0..TAGS - 1 do k < tracker.quarantine_count & tracker.quarantine[k] = i endexists ? 1 : 0)
    + ((tracker.free_event.valid & tracker.free_event.tag = i) ? 1 : 0)
    + ((tracker.quarantine_event.valid & tracker.quarantine_event.tag = i) ? 1 : 0)
    = 1
  endforall;

invariant "ring holds exactly the granules of its entries"
  tracker.used = (0 < tracker.used_slots ? tracker.piece[slot_at(tracker, 0)].units : 0)
                 + (1 < tracker.used_slots ? tracker.piece[slot_at(tracker, 1)].units : 0)
                 + (2 < tracker.used_slots ? tracker.piece[slot_at(tracker, 2)].units : 0);

invariant "a retired entry leaves no data in flight toward its granules"
  forall k: 0..CONTEXTS - 1 do
    k < tracker.context_count -> entry_in_ring(tracker, tracker.contexts[k].slot)
                                 | !tracker.contexts[k].ok
  endforall;

liveness "every original request ends"
  (forall r: request_t do ended[r] endforall) & tracker.used_slots = 0;
