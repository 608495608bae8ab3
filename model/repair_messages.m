-- Lane repair protocol between the lane manager, the link manager and the partner, at message level

const
  NUM_PHYS: 3;
  NUM_LOG: 2;
  INBOX_DEPTH: 2;
  RESPONSE_DEPTH: 2;

  -- scope: software commits and planned switches, and a link manager that
  -- times out, answers late and repeats itself
  SOFTWARE: true;
  SLOW_LINK: true;
  MAPPED_AT_START: NUM_LOG;

  -- scope: software clears repair enable during a repair
  CANCEL: false;

  -- scope: every mapped lane dead from reset, so no group has formed
  DEAD_AT_START: false;

  -- the group may go down; the software scope keeps it up to stay small
  GROUP_DOWN: true;

type
  phys_t: 0..NUM_PHYS-1;
  log_t: 0..NUM_LOG-1;

  -- NUM_PHYS is "no lane", NUM_PHYS + 1 a lane that does not exist
  phys_opt_t: 0..NUM_PHYS;
  phys_commit_t: 0..NUM_PHYS+1;

  -- NUM_LOG is "none" (partner content) or "any" (expected ID)
  log_opt_t: 0..NUM_LOG;

  tag_t: 0..1;
  inbox_index_t: 0..INBOX_DEPTH-1;
  inbox_count_t: 0..INBOX_DEPTH;
  response_index_t: 0..RESPONSE_DEPTH-1;
  response_count_t: 0..RESPONSE_DEPTH;


  repair_state_t: enum { IDLE, REQUEST, WAIT_RESPONSE, WAIT_LOCK };

  -- current is a checker-only bit: the message belongs to the outstanding request
  request_t: record
    l: log_t;
    p: phys_t;
    s: phys_t;
    tag: tag_t;
    current: boolean;
  end;

  response_t: record
    req: request_t;
    accepted: boolean;
  end;

  lane_t: record
    failed: boolean;
    locked: boolean;
    lock_id: log_t;
  end;

var
  -- lane manager
  map: array [log_t] of phys_opt_t;
  repair: repair_state_t;
  outstanding: request_t;
  next_tag: tag_t;

  -- request of a repair ended by clearing repair enable, until it is refused
  cancelled: request_t;
  cancel_open: boolean;
  quarantined: array [phys_t] of boolean;

  -- physical lanes as the lane manager sees them
  lane: array [phys_t] of lane_t;

  -- remap request port (valid/ready) and response port
  request_valid: boolean;
  request: request_t;
  response_count: response_count_t;
  responses: array [response_index_t] of response_t;

  -- link manager
  inbox_count: inbox_count_t;
  inbox: array [inbox_index_t] of request_t;

  -- partner: logical lane sent on each physical lane
  carries: array [phys_t] of log_opt_t;


  -- software knows the partner changed this locked lane before its next marker
  moved: array [phys_t] of boolean;

  -- bonding group, and lanes with no signal that cannot lock
  group_up: boolean;
  dead: array [phys_t] of boolean;

-- Lane state

function is_mapped(p: phys_t): boolean;
begin
  return exists l: log_t do map[l] = p endexists;
end;

function is_reserved(p: phys_t): boolean;
begin
  return repair != IDLE & outstanding.s = p;
end;

function is_blocked(p: phys_t): boolean;
begin
  return is_reserved(p) | quarantined[p];
end;

function healthy(p: phys_t): boolean;
begin
  return !lane[p].failed;
end;

-- After an accept the spare hunts for the repaired lane's ID only.
function expect_any(p: phys_t): boolean;
begin
  return !(repair = WAIT_LOCK & outstanding.s = p);
end;

function eligible(p: phys_t): boolean;
begin
  return !is_mapped(p) & !is_blocked(p) & healthy(p);
end;

-- Lanes that may form or keep the bonding group: the mapped lanes and the
-- spare of an accepted repair
function group_lane(p: phys_t): boolean;
begin
  return is_mapped(p) | (repair = WAIT_LOCK & outstanding.s = p);
end;

-- Alignment needs the group, so a good lane is a healthy, locked lane while
-- the group is up
function good(p: phys_t): boolean;
begin
  return healthy(p) & lane[p].locked & group_up;
end;

-- Output erasure as the crossbar forms it
function unflagged(l: log_t): boolean;
begin
  return map[l] != NUM_PHYS
       & good(map[l])
       & lane[map[l]].lock_id = l;
end;

function names(r: request_t; x: phys_t): boolean;
begin
  return r.p = x | r.s = x;
end;

function in_flight(x: phys_t): boolean;
begin
  return (request_valid & names(request, x))
       | (exists i: inbox_index_t do i < inbox_count & names(inbox[i], x) endexists)
       | (exists i: response_index_t do i < response_count & names(responses[i].req, x) endexists);
end;

procedure drop_lock(p: phys_t);
begin
  lane[p].locked := false;
  undefine lane[p].lock_id;
  moved[p] := false;
end;

procedure clear_current();
begin
  if request_valid then request.current := false; endif;
  for i: inbox_index_t do
    if i < inbox_count then inbox[i].current := false; endif;
  endfor;
  for i: response_index_t do
    if i < response_count then responses[i].req.current := false; endif;
  endfor;
end;

procedure push_response(r: response_t);
begin
  responses[response_count] := r;
  response_count := response_count + 1;
end;

procedure pop_response();
begin
  for i: response_index_t do
    if i + 1 < response_count then
      responses[i] := responses[i + 1];
    endif;
  endfor;
  response_count := response_count - 1;
  undefine responses[response_count];
end;

procedure remove_inbox(k: inbox_index_t);
begin
  for i: inbox_index_t do
    if i >= k & i + 1 < inbox_count then
      inbox[i] := inbox[i + 1];
    endif;
  endfor;
  inbox_count := inbox_count - 1;
  undefine inbox[inbox_count];
end;

startstate "lanes up, spares idle"
  for l: log_t do
    if l < MAPPED_AT_START then
      map[l] := l;
    else
      map[l] := NUM_PHYS;
    endif;
  endfor;
  repair := IDLE;
  undefine outstanding;
  undefine cancelled;
  cancel_open := false;
  next_tag := 0;
  group_up := !DEAD_AT_START;
  for p: phys_t do
    quarantined[p] := false;
    lane[p].failed := false;
    dead[p] := false;
    if p < MAPPED_AT_START & DEAD_AT_START then
      lane[p].failed := true;
      lane[p].locked := false;
      undefine lane[p].lock_id;
      carries[p] := p;
      dead[p] := true;
    elsif p < MAPPED_AT_START then
      lane[p].locked := true;
      lane[p].lock_id := p;
      carries[p] := p;
    else
      lane[p].locked := false;
      undefine lane[p].lock_id;
      carries[p] := NUM_LOG;
    endif;
    moved[p] := false;
  endfor;

  request_valid := false;
  undefine request;
  response_count := 0;
  undefine responses;
  inbox_count := 0;
  undefine inbox;
endstartstate;

-- Lane manager

-- A second failure waits, because one repair is outstanding at a time. After a
-- timeout nothing is raised until software has released the held lanes.
ruleset l: log_t; s: phys_t do
  rule "raise repair request"
    repair = IDLE & !request_valid
    & !(exists q: phys_t do quarantined[q] endexists)
    & map[l] != NUM_PHYS & lane[map[l]].failed
    & eligible(s)
  ==>
  begin
    clear_current();
    cancel_open := false;
    undefine cancelled;
    outstanding.l := l;
    outstanding.p := map[l];
    outstanding.s := s;
    outstanding.tag := next_tag;
    outstanding.current := true;
    next_tag := 1 - next_tag;
    request := outstanding;
    request_valid := true;
    repair := REQUEST;
  end;
endruleset;

-- A pending repair is cancelled when the failed lane comes back with its own ID.
ruleset l: log_t do
  rule "failed lane relocked with own ID"
    map[l] != NUM_PHYS & lane[map[l]].failed
    & !(repair != IDLE & outstanding.l = l)
    & !quarantined[map[l]]
    & lane[map[l]].locked
    & lane[map[l]].lock_id = l
  ==>
  begin
    lane[map[l]].failed := false;
  end;
endruleset;

function duplicate_of_mapped(x: phys_t; l: log_t): boolean;
begin
  return exists q: phys_t do
    q != x & q != map[l] & is_mapped(q) & good(q) & lane[q].lock_id = l
  endexists;
end;

-- Completion waits while another healthy mapped lane shows the same ID.
rule "repair complete"
  repair = WAIT_LOCK
  & good(outstanding.s) & lane[outstanding.s].lock_id = outstanding.l
  & !duplicate_of_mapped(outstanding.s, outstanding.l)
==>
var l: log_t; s: phys_t;
begin
  l := outstanding.l;
  s := outstanding.s;
  assert !duplicate_of_mapped(s, l) "repair maps a lane that duplicates a healthy mapped lane";

  -- the partner may stop sending l on the old lane, so its lock ID can go stale
  if map[l] != NUM_PHYS then
    drop_lock(map[l]);
  endif;
  map[l] := s;
  repair := IDLE;
  undefine outstanding;
end;

-- The link manager may still accept after a timeout, so both lanes are held
-- until software releases them.
rule "repair timeout"
  SLOW_LINK & repair != IDLE
==>
begin
  quarantined[outstanding.s] := true;
  quarantined[outstanding.p] := true;
  repair := IDLE;
  undefine outstanding;
end;

-- Software clears repair enable. The repair ends as it does at a timeout,
-- because the link manager may still take and accept the request. Its
-- refusal, which leaves nothing in flight, releases both lanes.
rule "software clears repair enable"
  CANCEL & repair != IDLE
==>
begin
  for q: phys_t do
    if names(outstanding, q) then quarantined[q] := true; endif;
  endfor;
  cancelled := outstanding;
  cancel_open := true;
  repair := IDLE;
  undefine outstanding;
end;

rule "response delivered"
  response_count > 0
==>
var r: response_t;
begin
  r := responses[0];
  pop_response();
  if repair = WAIT_RESPONSE
     & r.req.l = outstanding.l & r.req.p = outstanding.p
     & r.req.s = outstanding.s & r.req.tag = outstanding.tag then
    assert r.req.current "response taken for a request it does not answer";
    if r.accepted then
      drop_lock(r.req.s);
      repair := WAIT_LOCK;
    else
      repair := IDLE;
      undefine outstanding;
    endif;
  elsif cancel_open & r.req.l = cancelled.l & r.req.p = cancelled.p
     & r.req.s = cancelled.s & r.req.tag = cancelled.tag
     & !r.accepted then
    assert r.req.current "response taken for a request it does not answer";
    quarantined[cancelled.p] := false;
    quarantined[cancelled.s] := false;
    cancel_open := false;
    undefine cancelled;
  else
    -- stale: dropped and counted
    assert !(r.req.current & repair = WAIT_RESPONSE) "response for the outstanding request dropped";
  endif;
end;

-- Link manager

rule "link manager takes request"
  request_valid & inbox_count < INBOX_DEPTH
==>
begin
  if repair = REQUEST & request.current then
    repair := WAIT_RESPONSE;
  endif;
  inbox[inbox_count] := request;
  inbox_count := inbox_count + 1;
  request_valid := false;
  undefine request;
end;

-- An accept moves the partner: lane l goes out on s, and p may be kept or idled.
-- A response may be sent twice, both copies ahead of the next request.
ruleset k: inbox_index_t; accepted: boolean; keep_old: boolean; repeat: boolean do
  rule "link manager answers"
    k < inbox_count & (accepted | keep_old) & (SLOW_LINK | !repeat)
    & response_count + (repeat ? 2 : 1) <= RESPONSE_DEPTH
  ==>
  var r: response_t;
  begin
    r.req := inbox[k];
    r.accepted := accepted;
    remove_inbox(k);
    if accepted then
      carries[r.req.s] := r.req.l;
      if !keep_old then
        carries[r.req.p] := NUM_LOG;
      endif;
    endif;
    push_response(r);
    if repeat then
      push_response(r);
    endif;
  end;
endruleset;

-- Partner and software

-- A planned switch: software has the partner send l on an idle lane s as well.
ruleset l: log_t; s: phys_t do
  rule "partner duplicates lane"
    map[l] != NUM_PHYS & map[l] != s
    & !is_mapped(s) & !is_blocked(s) & carries[s] != l
    & SOFTWARE
  ==>
  begin
    carries[s] := l;
    moved[s] := lane[s].locked;
  end;
endruleset;

ruleset p: phys_t do
  rule "partner idles unused lane"
    !is_mapped(p) & !is_blocked(p) & carries[p] != NUM_LOG
    & SOFTWARE
  ==>
  begin
    carries[p] := NUM_LOG;
    moved[p] := lane[p].locked;
  end;
endruleset;

-- Software waits for the next marker before it maps a lane that the partner changed.
ruleset m0: phys_commit_t; m1: phys_commit_t do
  rule "software commit"
    SOFTWARE & !(m0 = map[0] & m1 = map[1])
    & (m0 >= NUM_PHYS | is_mapped(m0) | !moved[m0])
    & (m1 >= NUM_PHYS | is_mapped(m1) | !moved[m1])
  ==>
  var accept: boolean;
  begin
    -- commit checks
    accept := m0 <= NUM_PHYS & m1 <= NUM_PHYS;
    if accept then
      if m0 != NUM_PHYS & m0 = m1 then accept := false; endif;
      if m0 != NUM_PHYS & m0 != map[0] then
        if is_blocked(m0) then accept := false; endif;
      endif;
      if m1 != NUM_PHYS & m1 != map[1] then
        if is_blocked(m1) then accept := false; endif;
      endif;
      if repair != IDLE then
        if (outstanding.l = 0 & m0 != map[0]) | (outstanding.l = 1 & m1 != map[1]) then
          accept := false;
        endif;
      endif;
      if m0 != NUM_PHYS & m1 != NUM_PHYS & m0 != m1 then
        if lane[m0].locked & lane[m1].locked & lane[m0].lock_id = lane[m1].lock_id then
          accept := false;
        endif;
      endif;
    endif;

    if accept then
      map[0] := m0;
      map[1] := m1;
    endif;
  end;
endruleset;

-- Software releases a held lane once the link manager has nothing left for it, and its hunt restarts.
ruleset p: phys_t do
  rule "software releases held lane"
    quarantined[p] & !in_flight(p)
  ==>
  begin
    quarantined[p] := false;
    drop_lock(p);
    if cancel_open then
      if names(cancelled, p) then
        cancel_open := false;
        undefine cancelled;
      endif;
    endif;
  end;
endruleset;

-- Physical lane events. CDR loss and lane reset count as failure for a spare's
-- eligibility and as lock loss for the data path, so they are not separate events.

ruleset p: phys_t do
  rule "health monitor declares failure"
    !lane[p].failed
  ==>
  begin
    lane[p].failed := true;
    drop_lock(p);
  end;

  rule "health monitor clears failure of unmapped lane"
    lane[p].failed & !is_mapped(p)
  ==>
  begin
    lane[p].failed := false;
    dead[p] := false;
  end;

  -- Two good markers with an acceptable ID, taken as one step. The join to
  -- the group follows from the group being up.
  rule "marker lock"
    !lane[p].locked & carries[p] != NUM_LOG & !dead[p]
    & (expect_any(p) | outstanding.l = carries[p])
  ==>
  begin
    lane[p].locked := true;
    lane[p].lock_id := carries[p];
  end;

  -- The first good marker of a healthy, locked group lane forms the group
  rule "group forms"
    !group_up & group_lane(p) & healthy(p) & lane[p].locked
  ==>
  begin
    group_up := true;
  end;

  rule "good-CRC marker with another ID"
    lane[p].locked & carries[p] != NUM_LOG
    & lane[p].lock_id != carries[p]
  ==>
  begin
    drop_lock(p);
  end;

  rule "bad markers, CDR loss, skew error or lane reset drop lock"
    lane[p].locked
  ==>
  begin
    drop_lock(p);
  end;
endruleset;

-- The group goes down once no group lane has been good for a while
rule "group goes down"
  GROUP_DOWN & group_up & !(exists q: phys_t do group_lane(q) & good(q) endexists)
==>
begin
  group_up := false;
end;

-- Properties

invariant "active map is one-to-one"
  forall a: log_t do forall b: log_t do
    a = b | map[a] = NUM_PHYS | map[a] != map[b]
  endforall endforall;

invariant "reserved lane is unmapped"
  forall p: phys_t do
    !is_reserved(p) | !is_mapped(p)
  endforall;

invariant "no unflagged word from another lane"
  forall l: log_t do
    !unflagged(l) | carries[map[l]] = l
  endforall;

liveness "every repair can end"
  repair = IDLE;

liveness "every failed mapped lane can be repaired"
  forall l: log_t do
    map[l] = NUM_PHYS | !lane[map[l]].failed
  endforall;
