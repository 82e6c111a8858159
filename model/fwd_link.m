-- CONSTANTS
const
  THREAD_COUNT: 3;            -- requester threads, peer nodes at the home
  FWD_DEPTH: 2;               -- forward-table entries
  FIFO_DEPTH: 2;              -- answer FIFO, as deep as the forward table
  WIRE_DEPTH: 16;             -- items in flight one way, a bound of the model only
  RESET_LIMIT: 3;             -- resets of either side in one run
  NODE_COUNT: 4;              -- peer nodes and the home's own thread

  -- false clears peer-busy on every answer, whatever the thread's state
  STATE_IN_ANSWER: true;
  -- false forgets a peer wake that arrives before its WAITING answer
  KEEP_EARLY_WAKE: true;

  -- false lets alive rise as soon as a reset of that side ends, however short
  REQUESTER_HOLDS_ALIVE: true;
  HOME_HOLDS_ALIVE: true;
  -- true takes the link rules of the specification: ready is low while the peer's
  -- alive is seen low, the link is up while both readies are high and the peer's
  -- ready has been seen low since the own reset, and a side drops every message
  -- that arrives while its link is down. false takes the rules of the plan: ready
  -- pulses low once at a fall of the peer's alive, a requester forwards after its own
  -- reset once it has seen the peer's ready low and then high, and the home stalls
  -- forwarded commands during its clean-up.
  SPEC_LINK_RULES: true;
  -- false leaves the peer nodes eligible for a grant until the clean-up drops them
  EXPIRE_AT_FLAG: true;
  -- false starts the home's clean-up at once, without flag, flush or wait for S1
  HOME_FLUSHES: true;
  -- false gives each side one link level, which falls during its clean-up
  TWO_LEVELS: true;
  -- false forwards no command, so only the levels and resets are left
  TRAFFIC: true;

-- TYPES
type
  thread_t: scalarset(THREAD_COUNT);
  entry_t: scalarset(FWD_DEPTH);
  wire_count_t: 0..WIRE_DEPTH;
  wire_index_t: 0..WIRE_DEPTH - 1;
  fifo_count_t: 0..FIFO_DEPTH;
  fifo_index_t: 0..FIFO_DEPTH - 1;
  node_count_t: 0..NODE_COUNT;
  node_index_t: 0..NODE_COUNT - 1;
  reset_count_t: 0..RESET_LIMIT;

  -- MARK is a checker item. It stands for the link latency: the side that takes a
  -- fall of the peer's alive sends one, and the peer's alive stays low until it has
  -- arrived.
  item_kind_t: enum { FWD_REQ, FWD_RSP, FWD_WAKE, ALIVE, READY, MARK };
  command_t: enum { CMD_ACQUIRE, CMD_RELEASE };
  answer_t: enum { ST_GRANTED, ST_WAITING, ST_RELEASED, ST_ERROR };

  -- A stale item belongs to a forwarded command or wait that its requester has
  -- already ended (by its own reset or by the clean-up after the home's reset).
  -- It is a checker field, not state of the design.
  item_t: record
    kind: item_kind_t;
    level: boolean;           -- ALIVE and READY
    tag: entry_t;             -- FWD_REQ and FWD_RSP
    thread: thread_t;         -- FWD_REQ and FWD_WAKE
    command: command_t;       -- FWD_REQ
    answer: answer_t;         -- FWD_RSP
    stale: boolean;           -- FWD_REQ, FWD_RSP and FWD_WAKE
  end;

  wire_t: record
    count: wire_count_t;
    items: array [wire_index_t] of item_t;
  end;

  entry_rec_t: record
    valid: boolean;
    thread: thread_t;
    command: command_t;
  end;

  requester_t: record
    alive: boolean;
    ready: boolean;
    peer_alive: boolean;      -- levels as they arrive from the link
    peer_ready: boolean;
    seen_low: boolean;        -- peer ready seen low since the own reset
    synced: boolean;          -- and high after that
    table: array [entry_t] of entry_rec_t;
    pending: array [thread_t] of boolean;      -- entry open for the thread
    peer_busy: array [thread_t] of boolean;
    early_wake: array [thread_t] of boolean;   -- peer wake before the answer
    local_wait: array [thread_t] of boolean;   -- asleep on a lock of its own die
  end;

  slot_t: record
    valid: boolean;
    item: item_t;
  end;

  node_t: record
    peer: boolean;
    thread: thread_t;         -- peer only
    stale: boolean;           -- peer only
  end;

  holder_kind_t: enum { HOLD_NONE, HOLD_OWN, HOLD_PEER };

  home_t: record
    alive: boolean;
    ready: boolean;
    peer_alive: boolean;
    peer_ready: boolean;
    seen_low: boolean;
    synced: boolean;
    peer_down: boolean;
    intake: slot_t;           -- forwarded command not yet accepted by S0
    stage: slot_t;            -- accepted by S0, leaves S1 in one step
    fifo_count: fifo_count_t;
    fifo: array [fifo_index_t] of item_t;
    holder: holder_kind_t;
    holder_thread: thread_t;  -- peer holder only
    holder_stale: boolean;    -- peer holder only
    node_count: node_count_t;
    nodes: array [node_index_t] of node_t;     -- queue order, head first
  end;

-- STATE
var
  req: requester_t;
  home: home_t;
  up: wire_t;                 -- requester to home
  down: wire_t;               -- home to requester
  resets_left: reset_count_t;
  resets_done: reset_count_t;       -- checker count
  cleanups: reset_count_t;          -- checker count, either side

-- WIRES
procedure push(var w: wire_t; it: item_t);
begin
  assert w.count < WIRE_DEPTH "model wire bound too small";
  w.items[w.count] := it;
  w.count := w.count + 1;
end;

procedure remove(var w: wire_t; i: wire_index_t);
begin
  for j: wire_index_t do
    if j >= i & j + 1 < w.count then w.items[j] := w.items[j + 1]; endif;
  endfor;
  w.count := w.count - 1;
  undefine w.items[w.count];
end;

procedure send_level(var w: wire_t; k: item_kind_t; v: boolean);
var it: item_t;
begin
  undefine it;
  it.kind := k;
  it.level := v;
  push(w, it);
end;

function is_level(k: item_kind_t): boolean;
begin
  return k = ALIVE | k = READY | k = MARK;
end;

function mark_in_flight(w: wire_t): boolean;
begin
  return exists i: wire_index_t do i < w.count & w.items[i].kind = MARK endexists;
end;

-- The adapter drops what is in flight while either alive is low.
procedure drop_in_flight(var w: wire_t);
var i: wire_count_t;
begin
  i := 0;
  while i < w.count do
    if is_level(w.items[i].kind) then
      i := i + 1;
    else
      remove(w, i);
    endif;
  endwhile;
end;

function fall_in_flight(w: wire_t): boolean;
begin
  return exists i: wire_index_t do i < w.count & w.items[i].kind = ALIVE & !w.items[i].level endexists;
end;

-- CHECKER MARKING
procedure mark_home_stale();
begin
  if home.intake.valid then home.intake.item.stale := true; endif;
  if home.stage.valid then home.stage.item.stale := true; endif;
  for i: fifo_index_t do
    if i < home.fifo_count then home.fifo[i].stale := true; endif;
  endfor;
  for i: node_index_t do
    if i < home.node_count & home.nodes[i].peer then home.nodes[i].stale := true; endif;
  endfor;
  if home.holder = HOLD_PEER then home.holder_stale := true; endif;
  for i: wire_index_t do
    if i < up.count & !is_level(up.items[i].kind) then up.items[i].stale := true; endif;
    if i < down.count & !is_level(down.items[i].kind) then down.items[i].stale := true; endif;
  endfor;
end;

-- The home will still clean up after a dead life of the requester.
function home_will_clean(): boolean;
begin
  return home.peer_down | fall_in_flight(up);
end;

-- HOME LOCK
function node_eligible(n: node_t): boolean;
begin
  return !n.peer | !(EXPIRE_AT_FLAG & home.peer_down);
end;

function live_node_linked(): boolean;
begin
  return exists i: node_index_t do i < home.node_count & node_eligible(home.nodes[i]) endexists;
end;

function peer_linked(t: thread_t): boolean;
begin
  return exists i: node_index_t do
    i < home.node_count & home.nodes[i].peer & home.nodes[i].thread = t
  endexists;
end;

function own_linked(): boolean;
begin
  return exists i: node_index_t do i < home.node_count & !home.nodes[i].peer endexists;
end;

procedure unlink(i: node_index_t);
begin
  for j: node_index_t do
    if j >= i & j + 1 < home.node_count then home.nodes[j] := home.nodes[j + 1]; endif;
  endfor;
  home.node_count := home.node_count - 1;
  undefine home.nodes[home.node_count];
end;

procedure link(n: node_t);
begin
  assert home.node_count < NODE_COUNT "waiter queue overflow";
  home.nodes[home.node_count] := n;
  home.node_count := home.node_count + 1;
end;

procedure send_wake(t: thread_t; stale: boolean);
var it: item_t;
begin
  undefine it;
  it.kind := FWD_WAKE;
  it.thread := t;
  it.stale := stale;
  push(down, it);
end;

-- Hand the lock to the first eligible node, or leave it free.
procedure hand_off();
var found: boolean; pick: node_index_t; n: node_t;
begin
  found := false;
  for i: node_index_t do
    if !found & i < home.node_count & node_eligible(home.nodes[i]) then
      found := true;
      pick := i;
    endif;
  endfor;
  undefine home.holder_thread;
  undefine home.holder_stale;
  if found then
    n := home.nodes[pick];
    unlink(pick);
    if n.peer then
      assert !(n.stale & home.peer_down) "peer node of a dead life granted after peer-down";
      home.holder := HOLD_PEER;
      home.holder_thread := n.thread;
      home.holder_stale := n.stale;
      send_wake(n.thread, n.stale);
    else
      home.holder := HOLD_OWN;
    endif;
  else
    home.holder := HOLD_NONE;
  endif;
end;

-- READY LEVELS
procedure requester_ready_update();
var target: boolean;
begin
  target := req.alive & (!SPEC_LINK_RULES | req.peer_alive);
  if target != req.ready then
    req.ready := target;
    send_level(up, READY, target);
  endif;
end;

procedure home_ready_update();
var target: boolean;
begin
  target := home.alive & !home.peer_down & (!SPEC_LINK_RULES | home.peer_alive);
  if target != home.ready then
    home.ready := target;
    send_level(down, READY, target);
  endif;
end;

-- Every clean-up answers one reset of the other side, so the link settles.
procedure count_cleanup();
begin
  assert cleanups < resets_done "more clean-ups than resets";
  cleanups := cleanups + 1;
end;

-- HOME CLEAN-UP
procedure drop_peer_nodes();
var i: node_count_t;
begin
  i := 0;
  while i < home.node_count do
    if home.nodes[i].peer then
      unlink(i);
    else
      i := i + 1;
    endif;
  endwhile;
end;

procedure home_sees_fall();
begin
  count_cleanup();
  if HOME_FLUSHES then
    home.peer_down := true;
    if home.intake.valid then cover "flush of a forwarded command in the intake" true; endif;
    undefine home.intake;
    home.intake.valid := false;
    if home.fifo_count > 0 then cover "flush of the answer FIFO" true; endif;
    undefine home.fifo;
    home.fifo_count := 0;
  else
    -- drop and revoke at once, then carry on
    drop_peer_nodes();
    if home.holder = HOLD_PEER then hand_off(); endif;
  endif;
  home_ready_update();
end;

-- REQUESTER CLEAN-UP
procedure requester_sees_fall();
begin
  count_cleanup();
  for e: entry_t do
    if req.table[e].valid then cover "open entry answered at the home's reset" true; endif;
    undefine req.table[e];
    req.table[e].valid := false;
  endfor;
  for t: thread_t do
    if req.peer_busy[t] then
      assert !req.local_wait[t] "thread waits at two places";
      cover "peer-busy thread woken at the home's reset" true;
    endif;
    req.pending[t] := false;
    req.peer_busy[t] := false;
    req.early_wake[t] := false;
  endfor;
  mark_home_stale();
  -- ready falls for at least a cycle
  if req.ready & !SPEC_LINK_RULES then
    send_level(up, READY, false);
    send_level(up, READY, true);
  endif;
end;

procedure clear_requester();
begin
  for e: entry_t do
    undefine req.table[e];
    req.table[e].valid := false;
  endfor;
  for t: thread_t do
    req.pending[t] := false;
    req.peer_busy[t] := false;
    req.early_wake[t] := false;
    req.local_wait[t] := false;
  endfor;
  req.seen_low := false;
  req.synced := false;
end;

procedure clear_home();
begin
  undefine home.intake;
  home.intake.valid := false;
  undefine home.stage;
  home.stage.valid := false;
  undefine home.fifo;
  home.fifo_count := 0;
  home.holder := HOLD_NONE;
  undefine home.holder_thread;
  undefine home.holder_stale;
  undefine home.nodes;
  home.node_count := 0;
  home.peer_down := false;
  home.seen_low := false;
  home.synced := false;
end;

startstate
begin
  undefine req;
  req.alive := true;
  req.ready := true;
  req.peer_alive := true;
  req.peer_ready := true;
  clear_requester();
  req.seen_low := true;
  req.synced := true;
  undefine home;
  home.alive := true;
  home.ready := true;
  home.peer_alive := true;
  home.peer_ready := true;
  clear_home();
  home.seen_low := true;
  home.synced := true;
  undefine up;
  up.count := 0;
  undefine down;
  down.count := 0;
  resets_left := RESET_LIMIT;
  resets_done := 0;
  cleanups := 0;
end;

-- REQUESTER: THREADS
function link_usable(): boolean;
begin
  return req.alive & req.ready & req.peer_ready & req.synced;
end;

function home_link_up(): boolean;
begin
  return home.alive & (!SPEC_LINK_RULES | (home.ready & home.peer_ready & home.synced));
end;

ruleset t: thread_t; c: command_t; e: entry_t do
  rule "forward a command"
    TRAFFIC & link_usable() & !req.table[e].valid & !req.pending[t] & !req.peer_busy[t] & !req.local_wait[t]
  ==>
  var it: item_t;
  begin
    req.table[e].valid := true;
    req.table[e].thread := t;
    req.table[e].command := c;
    req.pending[t] := true;
    if c = CMD_ACQUIRE then req.peer_busy[t] := true; endif;
    undefine it;
    it.kind := FWD_REQ;
    it.tag := e;
    it.thread := t;
    it.command := c;
    it.stale := false;
    push(up, it);
  end;
endruleset;

ruleset t: thread_t do
  rule "thread sleeps on a lock of its own die"
    req.alive & !req.peer_busy[t] & !req.local_wait[t]
  ==>
  begin
    req.local_wait[t] := true;
  end;

  rule "own die wakes the thread"
    req.local_wait[t]
  ==>
  begin
    req.local_wait[t] := false;
  end;
endruleset;

-- REQUESTER: LINK INPUTS
procedure requester_takes_answer(it: item_t);
var e: entry_t; t: thread_t;
begin
  e := it.tag;
  assert req.table[e].valid "answer to a free forward-table entry";
  assert !it.stale "answer of an ended command taken by a forward-table entry";
  t := req.table[e].thread;
  if req.table[e].command = CMD_ACQUIRE then
    assert req.peer_busy[t] "forwarded acquire answered for a thread that is not peer-busy";
    if !STATE_IN_ANSWER then
      req.peer_busy[t] := false;
      req.early_wake[t] := false;
    elsif it.answer = ST_WAITING then
      if req.early_wake[t] then
        cover "peer wake before its WAITING answer" true;
        req.peer_busy[t] := false;
        req.early_wake[t] := false;
      endif;
    else
      assert !req.early_wake[t] "peer wake before an answer that is not WAITING";
      req.peer_busy[t] := false;
    endif;
  endif;
  undefine req.table[e];
  req.table[e].valid := false;
  req.pending[t] := false;
end;

procedure requester_takes_wake(it: item_t);
var t: thread_t;
begin
  t := it.thread;
  assert !req.local_wait[t] "peer wake to a thread asleep on its own die";
  assert req.peer_busy[t] "peer wake to a thread that is not peer-busy";
  assert !it.stale "peer wake of an ended wait";
  if exists e: entry_t do
       req.table[e].valid & req.table[e].thread = t & req.table[e].command = CMD_ACQUIRE
     endexists then
    assert !req.early_wake[t] "second peer wake before an answer";
    req.early_wake[t] := KEEP_EARLY_WAKE;
  else
    req.peer_busy[t] := false;
  endif;
end;

rule "requester takes from the link"
  down.count > 0
==>
var it: item_t;
begin
  it := down.items[0];
  remove(down, 0);
  switch it.kind
  case MARK:
  case ALIVE:
    if TWO_LEVELS & req.peer_alive & !it.level & req.alive then
      requester_sees_fall();
    endif;
    if HOME_HOLDS_ALIVE & !it.level then send_level(up, MARK, false); endif;
    req.peer_alive := it.level;
    requester_ready_update();
  case READY:
    if !TWO_LEVELS & req.peer_ready & !it.level & req.alive then
      requester_sees_fall();
    endif;
    req.peer_ready := it.level;
    if req.alive then
      if !it.level then
        req.seen_low := true;
      elsif req.seen_low then
        req.synced := true;
      endif;
    endif;
  else
    if !req.alive then
      cover "requester in reset drops an item" true;
    elsif SPEC_LINK_RULES & !link_usable() then
      -- dropped
    elsif it.kind = FWD_RSP then
      requester_takes_answer(it);
    else
      requester_takes_wake(it);
    endif;
  endswitch;
end;

-- HOME: LINK INPUTS
function home_stalls(): boolean;
begin
  return home.alive & (home.intake.valid | (home.peer_down & !SPEC_LINK_RULES));
end;

ruleset i: wire_index_t do
  rule "home takes from the link"
    i < up.count &
    (i = 0 | (is_level(up.items[i].kind) & home_stalls() &
              forall j: wire_index_t do j >= i | up.items[j].kind = FWD_REQ endforall)) &
    (is_level(up.items[i].kind) | !home_stalls())
  ==>
  var it: item_t;
  begin
    it := up.items[i];
    remove(up, i);
    switch it.kind
    case MARK:
    case ALIVE:
      if TWO_LEVELS & home.peer_alive & !it.level & home.alive then
        home_sees_fall();
      endif;
      if REQUESTER_HOLDS_ALIVE & !it.level then send_level(down, MARK, false); endif;
      home.peer_alive := it.level;
      home_ready_update();
    case READY:
      if !TWO_LEVELS & home.peer_ready & !it.level & home.alive then
        home_sees_fall();
      endif;
      home.peer_ready := it.level;
      if home.alive & SPEC_LINK_RULES then
        if !it.level then
          home.seen_low := true;
        elsif home.seen_low then
          home.synced := true;
        endif;
      endif;
    case FWD_REQ:
      if !home.alive then
        cover "home in reset drops an item" true;
      elsif !home_link_up() then
        -- dropped
      else
        home.intake.valid := true;
        home.intake.item := it;
      endif;
    else
      error "unexpected item on fwd req";
    endswitch;
  end;
endruleset;

-- HOME: S0 AND S1
rule "S0 accepts the forwarded command"
  home.alive & home.intake.valid & !home.stage.valid
==>
begin
  assert !home.peer_down "forwarded command accepted during the clean-up";
  home.stage := home.intake;
  undefine home.intake;
  home.intake.valid := false;
end;

rule "S1 executes the forwarded command"
  home.alive & home.stage.valid
==>
var it: item_t; t: thread_t; a: answer_t; n: node_t; r: item_t;
begin
  it := home.stage.item;
  undefine home.stage;
  home.stage.valid := false;
  assert !it.stale | home_will_clean() "home executes a command that its requester has ended";
  t := it.thread;
  if it.command = CMD_ACQUIRE then
    if (home.holder = HOLD_PEER & home.holder_thread = t) | peer_linked(t) then
      a := ST_ERROR;
    elsif home.holder = HOLD_NONE & !live_node_linked() then
      home.holder := HOLD_PEER;
      home.holder_thread := t;
      home.holder_stale := it.stale;
      a := ST_GRANTED;
    else
      undefine n;
      n.peer := true;
      n.thread := t;
      n.stale := it.stale;
      link(n);
      a := ST_WAITING;
    endif;
  else
    if home.holder = HOLD_PEER & home.holder_thread = t then
      hand_off();
      a := ST_RELEASED;
    else
      a := ST_ERROR;
    endif;
  endif;
  if home.peer_down then
    cover "answer of a command that left S1 after peer-down discarded" true;
  else
    undefine r;
    r.kind := FWD_RSP;
    r.tag := it.tag;
    r.answer := a;
    r.stale := it.stale;
    assert home.fifo_count < FIFO_DEPTH "answer FIFO overflow";
    home.fifo[home.fifo_count] := r;
    home.fifo_count := home.fifo_count + 1;
  endif;
end;

rule "home sends an answer"
  home_link_up() & home.fifo_count > 0
==>
begin
  push(down, home.fifo[0]);
  for i: fifo_index_t do
    if i + 1 < home.fifo_count then home.fifo[i] := home.fifo[i + 1]; endif;
  endfor;
  home.fifo_count := home.fifo_count - 1;
  undefine home.fifo[home.fifo_count];
end;

-- HOME: OWN THREAD AND DEADLINES
rule "own thread acquires"
  home.alive & home.holder != HOLD_OWN & !own_linked()
==>
var n: node_t;
begin
  if home.holder = HOLD_NONE & !live_node_linked() then
    home.holder := HOLD_OWN;
  else
    undefine n;
    n.peer := false;
    link(n);
  endif;
end;

rule "own thread releases"
  home.alive & home.holder = HOLD_OWN
==>
begin
  hand_off();
end;

ruleset i: node_index_t do
  rule "peer node times out"
    home.alive & i < home.node_count & home.nodes[i].peer & node_eligible(home.nodes[i])
  ==>
  var n: node_t;
  begin
    n := home.nodes[i];
    unlink(i);
    send_wake(n.thread, n.stale);
  end;
endruleset;

-- HOME: CLEAN-UP STEPS
rule "clean-up drops the peer nodes"
  home.alive & home.peer_down & !home.stage.valid & exists i: node_index_t do
    i < home.node_count & home.nodes[i].peer
  endexists
==>
begin
  drop_peer_nodes();
end;

rule "clean-up revokes the peer holder"
  home.alive & home.peer_down & !home.stage.valid & home.holder = HOLD_PEER
==>
begin
  cover "peer holder revoked" true;
  hand_off();
end;

rule "clean-up done"
  home.alive & home.peer_down & !home.stage.valid & home.holder != HOLD_PEER &
  !exists i: node_index_t do i < home.node_count & home.nodes[i].peer endexists
==>
begin
  home.peer_down := false;
  home_ready_update();
end;

-- RESETS
rule "requester enters reset"
  req.alive & resets_left > 0
==>
begin
  resets_left := resets_left - 1;
  resets_done := resets_done + 1;
  clear_requester();
  mark_home_stale();
  drop_in_flight(up);
  drop_in_flight(down);
  req.alive := false;
  requester_ready_update();
  send_level(up, ALIVE, false);
end;

rule "requester leaves reset"
  !req.alive & (!REQUESTER_HOLDS_ALIVE | (!fall_in_flight(up) & !mark_in_flight(down)))
==>
begin
  drop_in_flight(up);
  drop_in_flight(down);
  req.alive := true;
  send_level(up, ALIVE, true);
  requester_ready_update();
  req.seen_low := !req.peer_ready;
end;

rule "home enters reset"
  home.alive & resets_left > 0
==>
begin
  resets_left := resets_left - 1;
  resets_done := resets_done + 1;
  clear_home();
  drop_in_flight(up);
  drop_in_flight(down);
  home.alive := false;
  home_ready_update();
  send_level(down, ALIVE, false);
end;

rule "home leaves reset"
  !home.alive & (!HOME_HOLDS_ALIVE | (!fall_in_flight(down) & !mark_in_flight(up)))
==>
begin
  drop_in_flight(up);
  drop_in_flight(down);
  home.alive := true;
  send_level(down, ALIVE, true);
  home_ready_update();
  home.seen_low := !home.peer_ready;
end;

rule "resets stop"
  resets_left > 0
==>
begin
  resets_left := 0;
end;

-- PROPERTIES
invariant "one wait per thread"
  forall t: thread_t do
    req.local_wait[t] -> (!req.peer_busy[t] &
      !exists i: node_index_t do
        i < home.node_count & home.nodes[i].peer & home.nodes[i].thread = t & !home.nodes[i].stale
      endexists)
  endforall;

invariant "no lock or node of a dead life after the home's clean-up"
  home_will_clean() |
  ((home.holder = HOLD_PEER -> !home.holder_stale) &
   (forall i: node_index_t do (i < home.node_count & home.nodes[i].peer) -> !home.nodes[i].stale endforall) &
   (home.intake.valid -> !home.intake.item.stale) &
   (home.stage.valid -> !home.stage.item.stale));

invariant "peer-busy matches an open acquire or a wait at the home"
  forall t: thread_t do
    (req.alive & req.peer_busy[t] & !req.pending[t]) ->
    (exists i: node_index_t do
       i < home.node_count & home.nodes[i].peer & home.nodes[i].thread = t & !home.nodes[i].stale
     endexists |
     exists i: wire_index_t do
       i < down.count & down.items[i].kind = FWD_WAKE & down.items[i].thread = t
     endexists |
     !home.alive | !home.peer_alive | fall_in_flight(down))
  endforall;

function quiescent(): boolean;
begin
  return up.count = 0 & down.count = 0 &
    link_usable() & req.ready &
    home.alive & home.ready & !home.peer_down &
    !home.intake.valid & !home.stage.valid & home.fifo_count = 0 &
    home.holder = HOLD_NONE & home.node_count = 0 &
    (forall e: entry_t do !req.table[e].valid endforall) &
    (forall t: thread_t do !req.peer_busy[t] & !req.local_wait[t] endforall);
end;

liveness "link settles and drains" quiescent();

cover "forward table full"
  forall e: entry_t do req.table[e].valid endforall;
cover "answer FIFO full"
  home.fifo_count = FIFO_DEPTH;
cover "requester reset during the home's clean-up"
  !req.alive & home.peer_down;
cover "home reset while its answers wait in the FIFO"
  !home.alive & fall_in_flight(down) & req.alive &
  exists e: entry_t do req.table[e].valid endexists;
cover "second reset of one side before the link is up"
  resets_done = RESET_LIMIT & cleanups = 1 & (!link_usable() | home.peer_down);
