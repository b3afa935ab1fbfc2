-- Ipatinga-NTB message model: ordering, tracker and commit

-- Rule variants, selected by run_models.sh
const
  WEAK_DRAIN: false;
  WEAK_OVERFLOW: false;
  HOLD_POSTED: false;
  RETIRE_ORPHANS: false;

  LINK_DEPTH: 3;

type
  port_t: enum { HOST, SECURE };
  piece_t: 0..1;
  count_t: 0..1;
  kind_t: enum { MWR, MRD, BAR_RD, CPL_DATA, CPL_UR };
  data_t: enum { OLD, NEW };

  message_t: record
    kind: kind_t;
    piece: piece_t;
    data: data_t;
  end;

  link_t: record
    count: 0..LINK_DEPTH;
    slot: array [0..LINK_DEPTH - 1] of message_t;
  end;

  response_t: enum { ANSWER_DATA, ANSWER_UR, ANSWER_LATE };
  piece_state_t: enum { P_IDLE, P_LIVE, P_DATA, P_ERROR, P_TIMED_OUT, P_RETIRED };
  tag_state_t: enum { T_FREE, T_BUSY, T_QUARANTINE };
  read_state_t: enum { R_NONE, R_LINK, R_HELD, R_LOCAL, R_FORWARDED, R_DONE };
  write_state_t: enum { W_NONE, W_LINK, W_QUEUED, W_DELIVERED, W_DROPPED };
  bar_state_t: enum { B_NONE, B_LINK, B_HELD, B_PENDING, B_DONE };
  commit_t: enum { C_IDLE, C_DRAIN, C_POSTED_DRAIN, C_DONE };
  commit_kind_t: enum { MAP_CHANGE, ONE_WAY_ENTRY };

  piece_record_t: record
    state: piece_state_t;
    tag: tag_state_t;
    stamp: count_t;
    data: data_t;
    late: boolean;
    after_write: boolean;
  end;

  posted_record_t: record
    valid: boolean;
    skip: boolean;
  end;

var
  -- links from each partner into the bridge, in wire order
  link_in: array [port_t] of link_t;
  late_pending: array [piece_t] of boolean;
  memory: array [port_t] of data_t;

  -- posted stream
  arrivals: array [port_t] of count_t;
  retired: array [port_t] of count_t;
  posted_queue: array [port_t] of posted_record_t;
  write_state: write_state_t;
  write_source: port_t;

  -- the read
  read_state: read_state_t;
  requester: port_t;
  read_stamp: count_t;
  read_after_write: boolean;
  piece: array [piece_t] of piece_record_t;
  next_expected: piece_t;
  timeout_used: boolean;

  -- register read
  bar_state: bar_state_t;
  bar_port: port_t;
  bar_stamp: count_t;
  bar_stamped: boolean;
  bar_after_write: boolean;

  -- commit and mode
  commit: commit_t;
  commit_kind: commit_kind_t;
  sender: port_t;
  one_way: boolean;

function other(p: port_t): port_t;
begin
  if p = HOST then
    return SECURE;
  else
    return HOST;
  endif;
end;

function completer(): port_t;
begin
  return other(requester);
end;

procedure push(var l: link_t; m: message_t);
begin
  assert l.count < LINK_DEPTH "link overflow";
  l.slot[l.count] := m;
  l.count := l.count + 1;
end;

procedure pop(var l: link_t);
begin
  for i: 0..LINK_DEPTH - 2 do
    if i + 1 < l.count then
      l.slot[i] := l.slot[i + 1];
    endif;
  endfor;
  l.count := l.count - 1;
  undefine l.slot[l.count];
end;

function write_dropped(): boolean;
begin
  return write_state = W_DROPPED;
end;

-- posted writes of port p wait at the partner for credit
function posted_held(p: port_t): boolean;
begin
  if HOLD_POSTED & commit = C_DRAIN then
    return true;
  endif;
  return commit = C_POSTED_DRAIN & p != sender;
end;

function read_outstanding(): boolean;
begin
  return read_state = R_FORWARDED;
end;

-- tracker holds nothing for the read
function tracker_empty(): boolean;
begin
  for i: piece_t do
    if piece[i].state != P_IDLE & piece[i].state != P_RETIRED then
      return false;
    endif;
  endfor;
  return true;
end;

-- drained as the plan counts it for a map change
function read_data_arrived(): boolean;
begin
  if read_state != R_FORWARDED then
    return true;
  endif;
  for i: piece_t do
    if piece[i].state != P_DATA & piece[i].state != P_RETIRED then
      return false;
    endif;
  endfor;
  return true;
end;

function read_drained_for_one_way(): boolean;
begin
  if WEAK_DRAIN then
    return read_data_arrived();
  endif;
  return read_state != R_FORWARDED & tracker_empty();
end;

-- translate the read after arrival or hold
procedure translate_read();
begin
  if one_way then
    -- rule 5 on the sender, rule 7 on the receiver, no stamp
    read_state := R_LOCAL;
  else
    read_state := R_FORWARDED;
  endif;
end;

-- end the read early; issued pieces become orphans
procedure end_read();
begin
  read_state := R_DONE;
  if RETIRE_ORPHANS then
    for i: piece_t do
      if piece[i].state = P_LIVE then
        piece[i].state := P_RETIRED;
        piece[i].tag := T_QUARANTINE;
        undefine piece[i].stamp;
        undefine piece[i].data;
      endif;
    endfor;
  endif;
end;

-- requester side checks on every completion for the read
procedure deliver_completion(from_tracker: boolean; final: boolean);
begin
  if read_state = R_DONE | read_state = R_NONE then
    error "completion for a read that has no outcome pending";
  endif;
  if one_way & from_tracker then
    error "forwarded completion crosses the bridge in one-way mode";
  endif;
  if final then
    read_state := R_DONE;
  endif;
end;

procedure retire_piece(i: piece_t);
begin
  piece[i].state := P_RETIRED;
  if piece[i].tag = T_BUSY then
    piece[i].tag := T_FREE;
  endif;
  undefine piece[i].stamp;
  undefine piece[i].data;
end;

-- partners issue their requests

ruleset p: port_t do
  rule "partner issues the posted write"
    write_state = W_NONE & link_in[p].count < LINK_DEPTH
  ==>
  var m: message_t;
  begin
    undefine m;
    m.kind := MWR;
    push(link_in[p], m);
    write_state := W_LINK;
    write_source := p;
  endrule;

  rule "partner issues the read"
    read_state = R_NONE & link_in[p].count < LINK_DEPTH
  ==>
  var m: message_t;
  begin
    undefine m;
    m.kind := MRD;
    push(link_in[p], m);
    read_state := R_LINK;
    requester := p;
    read_after_write := write_state != W_NONE & write_source = p;
  endrule;

  rule "partner issues the register read"
    bar_state = B_NONE & link_in[p].count < LINK_DEPTH
  ==>
  var m: message_t;
  begin
    undefine m;
    m.kind := BAR_RD;
    push(link_in[p], m);
    bar_state := B_LINK;
    bar_port := p;
  endrule;
endruleset;

-- bridge ingress, one TLP per step from the head of the link

ruleset p: port_t do
  rule "bridge receives"
    link_in[p].count > 0 & !(link_in[p].slot[0].kind = MWR & posted_held(p))
  ==>
  var m: message_t;
  var i: piece_t;
  begin
    m := link_in[p].slot[0];
    pop(link_in[p]);

    switch m.kind
    case MWR:
      if one_way & p = sender then
        posted_queue[other(p)].valid := true;
        posted_queue[other(p)].skip := false;
        write_state := W_QUEUED;
      elsif one_way then
        posted_queue[other(p)].valid := true;
        posted_queue[other(p)].skip := true;
        write_state := W_DROPPED;
      else
        posted_queue[other(p)].valid := true;
        posted_queue[other(p)].skip := false;
        write_state := W_QUEUED;
      endif;
      arrivals[p] := arrivals[p] + 1;

    case MRD:
      if read_state != R_LINK | requester != p then
        error "read arrives that no partner issued";
      endif;
      read_stamp := arrivals[p];
      if commit = C_DRAIN | commit = C_POSTED_DRAIN then
        read_state := R_HELD;
      else
        translate_read();
      endif;

    case BAR_RD:
      if bar_state != B_LINK | bar_port != p then
        error "register read arrives that no partner issued";
      endif;
      -- a non-posted request waits behind one of its port that the commit holds
      if read_state = R_HELD & requester = p then
        bar_state := B_HELD;
        bar_stamp := arrivals[other(p)];
      else
        bar_state := B_PENDING;
        bar_stamped := !(one_way & p = sender);
        if bar_stamped then
          bar_stamp := arrivals[other(p)];
        endif;
      endif;
      bar_after_write := (write_state = W_QUEUED | write_state = W_DELIVERED)
                         & write_source = other(p);

    case CPL_DATA, CPL_UR:
      if read_state = R_NONE | p != completer() then
        error "completion from a port that was sent no read";
      endif;
      i := m.piece;
      if piece[i].state = P_LIVE & piece[i].tag = T_BUSY then
        if m.kind = CPL_DATA then
          piece[i].state := P_DATA;
          piece[i].data := m.data;
        else
          piece[i].state := P_ERROR;
        endif;
        piece[i].stamp := arrivals[p];
        if read_state = R_DONE then
          -- orphan, data discarded without a log
          undefine piece[i].data;
        endif;
      elsif piece[i].late then
        -- late completion after the timeout: dropped and logged
      else
        error "completion reported as unexpected although its piece was issued";
      endif;

    else
      error "bridge receives a TLP it does not expect";
    endswitch;
  endrule;

  -- one-way overflow drop on the sender
  rule "bridge drops a posted write on overflow"
    one_way & p = sender & link_in[p].count > 0 & link_in[p].slot[0].kind = MWR
  ==>
  begin
    pop(link_in[p]);
    write_state := W_DROPPED;
    if WEAK_OVERFLOW then
      arrivals[p] := arrivals[p] + 1;
    endif;
  endrule;
endruleset;

-- posted queues toward each port

ruleset d: port_t do
  rule "posted queue retires a skip record"
    posted_queue[d].valid & posted_queue[d].skip
  ==>
  begin
    posted_queue[d].valid := false;
    undefine posted_queue[d].skip;
    retired[other(d)] := retired[other(d)] + 1;
  endrule;

  rule "posted write leaves the bridge"
    posted_queue[d].valid & !posted_queue[d].skip
  ==>
  begin
    if write_state != W_QUEUED then
      error "posted record without a queued write";
    endif;
    if one_way & d = sender then
      error "posted write toward the sender in one-way mode";
    endif;
    posted_queue[d].valid := false;
    undefine posted_queue[d].skip;
    retired[other(d)] := retired[other(d)] + 1;
    write_state := W_DELIVERED;
    memory[d] := NEW;
  endrule;
endruleset;

-- splitter and completer

ruleset i: piece_t; response: response_t do
  rule "bridge issues a piece and the completer answers"
    read_state = R_FORWARDED & piece[i].state = P_IDLE
    & (i = 0 | piece[0].state != P_IDLE)
    & retired[requester] >= read_stamp
    & piece[i].tag = T_FREE
    & (response != ANSWER_LATE | !timeout_used & !late_pending[0] & !late_pending[1])
    & (response = ANSWER_LATE | link_in[completer()].count < LINK_DEPTH)
  ==>
  var m: message_t;
  begin
    if read_after_write & !write_dropped() & write_state != W_DELIVERED then
      error "read passed a posted write";
    endif;
    if one_way then
      error "read forwarded in one-way mode";
    endif;

    piece[i].state := P_LIVE;
    piece[i].tag := T_BUSY;
    piece[i].after_write := write_state != W_NONE & write_source = completer();

    undefine m;
    m.piece := i;
    switch response
    case ANSWER_DATA:
      m.kind := CPL_DATA;
      m.data := memory[completer()];
      push(link_in[completer()], m);
    case ANSWER_UR:
      m.kind := CPL_UR;
      push(link_in[completer()], m);
    case ANSWER_LATE:
      late_pending[i] := true;
      piece[i].late := true;
    endswitch;
  endrule;
endruleset;

ruleset i: piece_t do
  rule "completer sends a late completion"
    late_pending[i] & link_in[completer()].count < LINK_DEPTH
  ==>
  var m: message_t;
  begin
    undefine m;
    m.kind := CPL_DATA;
    m.piece := i;
    m.data := memory[completer()];
    push(link_in[completer()], m);
    late_pending[i] := false;
    piece[i].after_write := write_state != W_NONE & write_source = completer();
  endrule;

  -- only a withheld completion can run out of time
  rule "timeout on the oldest incomplete piece"
    piece[i].state = P_LIVE & piece[i].late & late_pending[i] & !timeout_used
    & (i = 0 | piece[0].state != P_LIVE)
  ==>
  begin
    piece[i].state := P_TIMED_OUT;
    piece[i].tag := T_QUARANTINE;
    timeout_used := true;
  endrule;

  rule "quarantine period ends"
    piece[i].tag = T_QUARANTINE & piece[i].state = P_RETIRED
  ==>
  begin
    piece[i].tag := T_FREE;
  endrule;
endruleset;

-- return engine at the ring head

rule "return engine serves the head piece"
  exists i: piece_t do
    piece[i].state != P_IDLE & piece[i].state != P_RETIRED
    & (i = 0 | piece[0].state = P_RETIRED)
    & (piece[i].state != P_LIVE)
    & (piece[i].state = P_TIMED_OUT | read_state = R_DONE
       | retired[completer()] >= piece[i].stamp)
  endexists
==>
var head: piece_t;
begin
  if piece[0].state != P_RETIRED then
    head := 0;
  else
    head := 1;
  endif;

  if read_state = R_DONE then
    -- orphan retires without output
    retire_piece(head);
  else
    switch piece[head].state
    case P_DATA:
      if piece[head].after_write & !write_dropped() & write_state != W_DELIVERED then
        error "completion passed a posted write";
      endif;
      if next_expected != head then
        error "read data returned out of order";
      endif;
      if read_after_write & !write_dropped() & piece[head].data != NEW then
        error "read returned data older than a write ahead of it";
      endif;
      deliver_completion(true, head = 1);
      if head = 0 then
        next_expected := 1;
      endif;
      retire_piece(head);
    case P_ERROR:
      if piece[head].after_write & !write_dropped() & write_state != W_DELIVERED then
        error "completion passed a posted write";
      endif;
      deliver_completion(true, true);
      retire_piece(head);
      end_read();
    case P_TIMED_OUT:
      deliver_completion(true, true);
      retire_piece(head);
      end_read();
    else
      error "return engine finds a piece in an unexpected state";
    endswitch;
  endif;
endrule;

-- local completer

rule "local completer answers the read"
  read_state = R_LOCAL
==>
begin
  deliver_completion(false, true);
endrule;

rule "local completer answers the register read"
  bar_state = B_PENDING & (!bar_stamped | retired[other(bar_port)] >= bar_stamp)
==>
begin
  if bar_after_write & write_state != W_DELIVERED & !write_dropped() then
    error "register read passed a posted write";
  endif;
  bar_state := B_DONE;
  undefine bar_stamp;
endrule;

-- commit sequencer

ruleset kind: commit_kind_t; x: port_t do
  rule "management requests a commit"
    commit = C_IDLE & (kind = ONE_WAY_ENTRY | x = HOST)
  ==>
  begin
    commit := C_DRAIN;
    commit_kind := kind;
    if kind = ONE_WAY_ENTRY then
      sender := x;
    endif;
  endrule;
endruleset;

procedure flip();
begin
  commit := C_DONE;
  if commit_kind = ONE_WAY_ENTRY then
    one_way := true;
  endif;
  if read_state = R_HELD then
    translate_read();
  endif;
  -- the held register read re-enters behind the read, with the stamp it arrived with
  if bar_state = B_HELD then
    bar_state := B_PENDING;
    bar_stamped := !(one_way & bar_port = sender);
    if !bar_stamped then
      undefine bar_stamp;
    endif;
  endif;
end;

rule "map change drains and flips"
  commit = C_DRAIN & commit_kind = MAP_CHANGE & read_data_arrived()
==>
begin
  flip();
endrule;

rule "one-way entry drains the reads"
  commit = C_DRAIN & commit_kind = ONE_WAY_ENTRY & read_drained_for_one_way()
==>
begin
  commit := C_POSTED_DRAIN;
endrule;

rule "one-way entry drains the posted queue toward the sender"
  commit = C_POSTED_DRAIN & !posted_queue[sender].valid
==>
begin
  flip();
endrule;

-- end state
function quiescent(): boolean;
begin
  return link_in[HOST].count = 0 & link_in[SECURE].count = 0
    & !late_pending[0] & !late_pending[1]
    & (read_state = R_NONE | read_state = R_DONE)
    & tracker_empty()
    & (write_state = W_NONE | write_state = W_DELIVERED | write_state = W_DROPPED)
    & (bar_state = B_NONE | bar_state = B_DONE)
    & (commit = C_IDLE | commit = C_DONE)
    & !posted_queue[HOST].valid & !posted_queue[SECURE].valid;
end;

rule "all traffic finished"
  quiescent()
==>
begin
endrule;

startstate "reset"
begin
  undefine link_in;
  for p: port_t do
    link_in[p].count := 0;
    arrivals[p] := 0;
    retired[p] := 0;
    posted_queue[p].valid := false;
    memory[p] := OLD;
  endfor;
  for i: piece_t do
    late_pending[i] := false;
    piece[i].state := P_IDLE;
    piece[i].tag := T_FREE;
    piece[i].late := false;
    piece[i].after_write := false;
  endfor;
  write_state := W_NONE;
  read_state := R_NONE;
  next_expected := 0;
  read_after_write := false;
  timeout_used := false;
  bar_state := B_NONE;
  bar_stamped := false;
  bar_after_write := false;
  commit := C_IDLE;
  one_way := false;
end;

-- properties

invariant "one-way mode leaves nothing from the receiver toward the sender"
  one_way -> (!(read_state = R_FORWARDED & requester = sender)
              & !(read_state != R_NONE & requester = sender & !tracker_empty())
              & !(posted_queue[sender].valid & !posted_queue[sender].skip));

invariant "a tag is busy exactly while its piece is live"
  forall i: piece_t do
    (piece[i].tag = T_BUSY) = (piece[i].state = P_LIVE | piece[i].state = P_DATA
                               | piece[i].state = P_ERROR)
  endforall;

invariant "stamps never run ahead of arrivals"
  forall p: port_t do
    retired[p] <= arrivals[p]
  endforall;

liveness "traffic can always finish"
  quiescent();
