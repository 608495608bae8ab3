-- Lane manager repair engine and commit checker, one rule per clock cycle

const
  NUM_PHYS: 3;
  NUM_LOG: 2;
  INBOX_DEPTH: 1;

  -- commits per run, to keep the state space small
  MAX_COMMITS: 1;

type
  phys_t: 0..NUM_PHYS-1;
  log_t: 0..NUM_LOG-1;
  phys_opt_t: 0..NUM_PHYS;
  log_opt_t: 0..NUM_LOG;
  inbox_index_t: 0..INBOX_DEPTH-1;
  inbox_count_t: 0..INBOX_DEPTH;
  commit_count_t: 0..MAX_COMMITS;

  repair_state_t: enum { IDLE, REQUEST, WAIT_RESPONSE, WAIT_LOCK };

  -- current is a checker-only bit: the message belongs to the outstanding request
  request_t: record
    l: log_t;
    p: phys_t;
    s: phys_t;
    current: boolean;
  end;

  -- status as one lane presents it
  status_t: record
    failed: boolean;
    locked: boolean;
    id: log_t;
  end;

  -- what the environment does in one cycle
  lane_event_t: enum { NO_EVENT, FAIL, RECOVER, LOCK, DROP };
  link_action_t: enum { NO_ACTION, TAKE, ACCEPT_KEEP, ACCEPT_IDLE, REFUSE };

var
  -- lane manager registers
  map: array [log_t] of phys_opt_t;
  repair: repair_state_t;
  outstanding: request_t;
  fresh: boolean;
  held: array [phys_t] of boolean;
  request_valid: boolean;
  hunt_restart: array [phys_t] of boolean;
  hunt_id_valid: array [phys_t] of boolean;
  hunt_id: log_t;
  seen: array [phys_t] of status_t;

  -- commit pipeline: the shadow captured last cycle is checked this cycle
  captured_valid: boolean;
  captured: array [log_t] of phys_opt_t;
  commits: commit_count_t;

  -- lane status as presented this cycle
  lane: array [phys_t] of status_t;

  -- link manager and partner
  inbox_count: inbox_count_t;
  inbox: array [inbox_index_t] of request_t;
  carries: array [phys_t] of log_opt_t;

function is_mapped(p: phys_t): boolean;
begin
  return exists l: log_t do map[l] = p endexists;
end;

-- Presented status, as the crossbar and the health monitor see it
function good_now(p: phys_t): boolean;
begin
  return !lane[p].failed & lane[p].locked;
end;

-- Registered copy, as the lane manager sees it
function good_seen(p: phys_t): boolean;
begin
  return !seen[p].failed & seen[p].locked;
end;

function unflagged(l: log_t): boolean;
begin
  return map[l] != NUM_PHYS & good_now(map[l]) & lane[map[l]].id = l;
end;

procedure clear_current();
begin
  for i: inbox_index_t do
    if i < inbox_count then inbox[i].current := false; endif;
  endfor;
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

startstate "lanes up, spare idle"
  for l: log_t do
    map[l] := l;
  endfor;
  repair := IDLE;
  undefine outstanding;
  fresh := false;
  request_valid := false;
  undefine hunt_id;
  for p: phys_t do
    held[p] := false;
    hunt_restart[p] := false;
    hunt_id_valid[p] := false;
    lane[p].failed := false;
    if p < NUM_LOG then
      lane[p].locked := true;
      lane[p].id := p;
      carries[p] := p;
    else
      lane[p].locked := false;
      undefine lane[p].id;
      carries[p] := NUM_LOG;
    endif;
    seen[p] := lane[p];
  endfor;
  captured_valid := false;
  undefine captured;
  commits := 0;
  inbox_count := 0;
  undefine inbox;
endstartstate;

-- One clock cycle with its inputs: one lane event, one link manager action,
-- a commit request of a map with both lanes mapped, or the timeout counter
-- reaching its limit.
procedure cycle(event: lane_event_t; event_lane: phys_t;
                action: link_action_t; k: inbox_index_t;
                commit: boolean; m0: phys_t; m1: phys_t;
                limit: boolean);
  var
    rsp_valid: boolean;
    rsp: request_t;
    rsp_accept: boolean;
    ready: boolean;
    need: boolean;
    need_l: log_t;
    spare_found: boolean;
    spare: phys_t;
    start: boolean;
    match: boolean;
    take_accept: boolean;
    take_refuse: boolean;
    relocked: boolean;
    duplicate: boolean;
    expired: boolean;
    outstanding_next: boolean;
    held_next: array [phys_t] of boolean;
    hold_failed: array [phys_t] of boolean;
    old_lane_held: boolean;
    reserved_next: array [phys_t] of boolean;
    map_next: array [log_t] of phys_opt_t;
    accept_commit: boolean;
    restart_next: array [phys_t] of boolean;
    id_valid_next: array [phys_t] of boolean;
    lane_next: array [phys_t] of status_t;
  begin
    -- link manager inputs of this cycle; an accept moves the partner now
    ready := action = TAKE;
    rsp_valid := false;
    undefine rsp;
    rsp_accept := false;
    if action = ACCEPT_KEEP | action = ACCEPT_IDLE | action = REFUSE then
      rsp_valid := true;
      rsp := inbox[k];
      rsp_accept := action != REFUSE;
      remove_inbox(k);
      if action = ACCEPT_KEEP | action = ACCEPT_IDLE then
        carries[rsp.s] := rsp.l;
        if action = ACCEPT_IDLE then
          carries[rsp.p] := NUM_LOG;
        endif;
      endif;
    endif;

    -- failed mapped lane, read as presented, lowest logical lane first
    need := false;
    undefine need_l;
    for l: log_t do
      if !need & map[l] != NUM_PHYS then
        if lane[map[l]].failed then
          need := true;
          need_l := l;
        endif;
      endif;
    endfor;

    -- eligible spare from the registered copy, lowest lane first
    spare_found := false;
    undefine spare;
    for p: phys_t do
      if !spare_found & !is_mapped(p) & !seen[p].failed then
        spare_found := true;
        spare := p;
      endif;
    endfor;

    start := repair = IDLE & !request_valid
           & !(exists p: phys_t do held[p] endexists)
           & need & spare_found;

    match := rsp_valid & repair = WAIT_RESPONSE;
    if match then
      match := rsp.l = outstanding.l & rsp.p = outstanding.p
             & rsp.s = outstanding.s;
    endif;
    if match then
      assert rsp.current "response taken for a request it does not answer";
    endif;
    take_accept := match & rsp_accept;
    take_refuse := match & !rsp_accept;

    duplicate := false;
    relocked := false;
    if repair = WAIT_LOCK then
      for q: phys_t do
        if q != outstanding.s & q != outstanding.p & is_mapped(q) & good_seen(q) then
          if seen[q].id = outstanding.l then duplicate := true; endif;
        endif;
      endfor;
      if fresh & good_seen(outstanding.s) & !duplicate then
        relocked := seen[outstanding.s].id = outstanding.l;
      endif;
    endif;

    expired := limit & !match & !relocked;

    outstanding_next := repair != IDLE;
    if start then
      outstanding_next := true;
    elsif take_refuse | expired | relocked then
      outstanding_next := false;
    endif;

    for p: phys_t do
      held_next[p] := held[p];
      reserved_next[p] := false;
    endfor;
    if expired then
      held_next[outstanding.s] := true;
      held_next[outstanding.p] := true;
    endif;

    -- the failed lane of an open repair stays failed, from the decision on
    for p: phys_t do
      hold_failed[p] := held_next[p];
    endfor;
    if start then
      hold_failed[map[need_l]] := true;
      reserved_next[spare] := true;
    elsif outstanding_next then
      hold_failed[outstanding.p] := true;
      reserved_next[outstanding.s] := true;
    endif;

    -- The old lane keeps a stale lock until its hunt restart lands, and a
    -- commit checked in the completion cycle may map it again, so it stays
    -- failed through that cycle.
    old_lane_held := relocked;
    if old_lane_held then
      hold_failed[outstanding.p] := true;
    endif;


    -- completion moves one entry before the commit is checked
    for l: log_t do
      map_next[l] := map[l];
    endfor;
    if relocked then
      map_next[outstanding.l] := outstanding.s;
    endif;

    accept_commit := false;
    if captured_valid then
      accept_commit := true;
      if captured[0] != NUM_PHYS & captured[0] = captured[1] then
        accept_commit := false;
      endif;
      for l: log_t do
        if captured[l] != NUM_PHYS & captured[l] != map_next[l] then
          if reserved_next[captured[l]] | held_next[captured[l]] then
            accept_commit := false;
          endif;
        endif;
      endfor;
      if outstanding_next then
        for l: log_t do
          if captured[l] != map_next[l]
             & ((start & l = need_l) | (!start & l = outstanding.l)) then
            accept_commit := false;
          endif;
        endfor;
      endif;
      if captured[0] != NUM_PHYS & captured[1] != NUM_PHYS & captured[0] != captured[1] then
        if seen[captured[0]].locked & seen[captured[1]].locked
           & seen[captured[0]].id = seen[captured[1]].id then
          accept_commit := false;
        endif;
      endif;
    endif;
    if accept_commit then
      for l: log_t do
        map_next[l] := captured[l];
      endfor;
    endif;

    -- hunt control, registered
    for p: phys_t do
      restart_next[p] := false;
      id_valid_next[p] := false;
    endfor;
    if take_accept then
      restart_next[outstanding.s] := true;
      hunt_id := outstanding.l;
    endif;
    if relocked then
      restart_next[outstanding.p] := true;
    endif;
    if take_accept | (repair = WAIT_LOCK & !relocked & !expired) then
      id_valid_next[outstanding.s] := true;
    endif;

    -- lanes for the next cycle: a restart from the manager, then the event
    for p: phys_t do
      lane_next[p] := lane[p];
      if hunt_restart[p] then
        lane_next[p].locked := false;
        undefine lane_next[p].id;
      endif;
    endfor;
    switch event
    case FAIL:
      if !lane_next[event_lane].failed then
        lane_next[event_lane].failed := true;
      endif;
    case RECOVER:
      -- a mapped lane needs marker lock, as presented this cycle, to recover
      if lane_next[event_lane].failed & !hold_failed[event_lane] then
        if !is_mapped(event_lane) | lane[event_lane].locked then
          lane_next[event_lane].failed := false;
        endif;
      endif;
    case LOCK:
      if !lane_next[event_lane].locked & carries[event_lane] != NUM_LOG then
        if !hunt_id_valid[event_lane] | hunt_id = carries[event_lane] then
          lane_next[event_lane].locked := true;
          lane_next[event_lane].id := carries[event_lane];
        endif;
      endif;
    case DROP:
      if lane_next[event_lane].locked then
        lane_next[event_lane].locked := false;
        undefine lane_next[event_lane].id;
      endif;
    endswitch;

    -- a good-CRC marker with another ID drops lock at once
    for p: phys_t do
      if lane_next[p].locked & carries[p] != NUM_LOG then
        if lane_next[p].id != carries[p] then
          lane_next[p].locked := false;
          undefine lane_next[p].id;
        endif;
      endif;
    endfor;

    -- state of the repair engine
    if repair = WAIT_LOCK & !seen[outstanding.s].locked then
      fresh := true;
    endif;

    -- the request port keeps its request until taken, also after a timeout
    if ready then
      assert inbox_count < INBOX_DEPTH "link manager holds two requests";
      inbox[inbox_count] := outstanding;
      inbox_count := inbox_count + 1;
      request_valid := false;
    endif;

    switch repair
    case IDLE:
      if start then
        clear_current();
        outstanding.l := need_l;
        outstanding.p := map[need_l];
        outstanding.s := spare;
        outstanding.current := true;
        request_valid := true;
        repair := REQUEST;
      endif;
    case REQUEST:
      if expired then
        repair := IDLE;
      elsif ready then
        repair := WAIT_RESPONSE;
      endif;
    case WAIT_RESPONSE:
      if take_accept then
        repair := WAIT_LOCK;
        fresh := false;
      elsif take_refuse | expired then
        repair := IDLE;
      endif;
    case WAIT_LOCK:
      if relocked | expired then
        repair := IDLE;
      endif;
    endswitch;

    if repair = IDLE & !request_valid then
      undefine outstanding;
      fresh := false;
    endif;

    for p: phys_t do
      held[p] := held_next[p];
      hunt_restart[p] := restart_next[p];
      hunt_id_valid[p] := id_valid_next[p];
      seen[p] := lane[p];
      lane[p] := lane_next[p];
    endfor;
    if !(exists p: phys_t do hunt_id_valid[p] endexists) then
      undefine hunt_id;
    endif;
    for l: log_t do
      map[l] := map_next[l];
    endfor;

    captured_valid := commit;
    if commit then
      commits := commits + 1;
      captured[0] := m0;
      captured[1] := m1;
    else
      undefine captured;
    endif;
  end;

-- Inputs of a cycle. Only a response and a new failure are taken together,
-- to keep the model small.

rule "quiet cycle"
  true
==>
begin
  cycle(NO_EVENT, 0, NO_ACTION, 0, false, 0, 0, false);
end;

ruleset event: lane_event_t; event_lane: phys_t do
  rule "lane event"
    event != NO_EVENT
  ==>
  begin
    cycle(event, event_lane, NO_ACTION, 0, false, 0, 0, false);
  end;
endruleset;

rule "link manager takes request"
  request_valid
==>
begin
  cycle(NO_EVENT, 0, TAKE, 0, false, 0, 0, false);
end;

ruleset action: link_action_t; k: inbox_index_t do
  rule "link manager answers"
    (action = ACCEPT_KEEP | action = ACCEPT_IDLE | action = REFUSE) & k < inbox_count
  ==>
  begin
    cycle(NO_EVENT, 0, action, k, false, 0, 0, false);
  end;
endruleset;

ruleset action: link_action_t; k: inbox_index_t; event_lane: phys_t do
  rule "answer and failure in one cycle"
    (action = ACCEPT_KEEP | action = ACCEPT_IDLE | action = REFUSE) & k < inbox_count
  ==>
  begin
    cycle(FAIL, event_lane, action, k, false, 0, 0, false);
  end;
endruleset;

ruleset m0: phys_t; m1: phys_t do
  rule "commit request"
    m0 != m1 & commits < MAX_COMMITS
  ==>
  begin
    cycle(NO_EVENT, 0, NO_ACTION, 0, true, m0, m1, false);
  end;
endruleset;

rule "timeout counter at its limit"
  repair != IDLE
==>
begin
  cycle(NO_EVENT, 0, NO_ACTION, 0, false, 0, 0, true);
end;

-- Software releases the held lanes in a cycle of its own, once nothing names them.
rule "release held lanes"
  (exists p: phys_t do held[p] endexists)
  & !request_valid & inbox_count = 0
==>
begin
  for p: phys_t do
    if held[p] then
      hunt_restart[p] := true;
    endif;
    held[p] := false;
  endfor;
end;

invariant "active map is one-to-one"
  forall a: log_t do forall b: log_t do
    a = b | map[a] = NUM_PHYS | map[a] != map[b]
  endforall endforall;

invariant "reserved lane is unmapped"
  repair = IDLE | !is_mapped(outstanding.s);

invariant "no unflagged word from another lane"
  forall l: log_t do
    !unflagged(l) | carries[map[l]] = l
  endforall;
