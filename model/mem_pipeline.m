-- CONSTANTS
const
  LINE_COUNT: 2;
  WORD_COUNT: 2;
  SLOT_COUNT: 2;
  TRACKER_COUNT: 2;
  ENTRY_COUNT: 2;
  OP_LIMIT: 3;                -- operations in the unit at once, D queue to W and op table
  D_EXTRA: 0;                 -- 1 lets a fourth wait in the second D queue entry
  REQ_DEPTH: 2;
  WRITE_CLEAN_CREDITS: 1;

  -- design-review fixes and the two fill rules, each switched off in a copy by the fault runs
  FIX_DR04: true;
  FIX_DR05: true;
  FIX_DR07: true;
  FILL_HOLDS_LINE: true;
  FILL_AFTER_HIT: true;

  -- rules of the issue pick and the D queue, each switched off in a copy by the fault runs
  RECHECK_AT_I: true;         -- the pick made a cycle ahead is checked again at I
  HEAD_AT_I: true;            -- the operation issued is the head read at I, not at the pick
  D_READY_REGISTERED: true;   -- D accepts only while the queue held fewer than two
  REPLAY_TURN: true;          -- a replay passed over by a victim read or fill goes next

  -- 4, 5 or 7 turns that case's cover into a failing assertion to print a trace
  WITNESS: 0;

-- TYPES
type
  line_t: scalarset(LINE_COUNT);
  word_t: scalarset(WORD_COUNT);
  slot_t: scalarset(SLOT_COUNT);
  tracker_t: scalarset(TRACKER_COUNT);
  entry_t: scalarset(ENTRY_COUNT);
  older_t: 0..OP_LIMIT + 1;   -- room for the copy without the D queue limit
  op_count_t: 0..OP_LIMIT + 3;
  entry_count_t: 0..ENTRY_COUNT;
  req_index_t: 0..REQ_DEPTH - 1;
  req_count_t: 0..REQ_DEPTH;
  credit_t: 0..WRITE_CLEAN_CREDITS;
  line_data_t: array [word_t] of boolean;   -- each word is current or stale

  line_state_t: enum { INVALID, SHARED_CLEAN, UNIQUE_CLEAN, UNIQUE_DIRTY };
  snoop_kind_t: enum { SNP_SHARED, SNP_INVALIDATE };
  op_kind_t: enum { OP_READ, OP_WRITE, OP_WRITE_THROUGH };
  phase_t: enum { TRK_WAIT, TRK_ACQUIRE, TRK_OWNED };
  victim_t: enum { VICTIM_NONE, VICTIM_CLEAN, VICTIM_DIRTY, VICTIM_READING, VICTIM_READ };
  work_t: enum { WORK_OP, WORK_FILL, WORK_SNOOP_READ, WORK_VICTIM_READ };
  req_kind_t: enum { ACQUIRE_UNIQUE, WRITE_CLEAN };
  issue_kind_t: enum { ISSUE_NONE, ISSUE_SNOOP_READ, ISSUE_PARKED_READ, ISSUE_VICTIM_READ,
                       ISSUE_FILL, ISSUE_REPLAY, ISSUE_HIT };

  op_t: record
    line: line_t;
    word: word_t;
    kind: op_kind_t;
    older: older_t;           -- older operations of its line not yet executed
  end;

  -- T, K and I registers
  front_t: record
    valid: boolean;
    op: op_t;
    tracker_match: boolean;   -- registered at T
    tracker: tracker_t;
    slot_match: boolean;      -- registered at T
    slot: slot_t;
    hit: boolean;             -- registered at T
  end;

  -- R, A, X1, X2 and W registers
  work_rec_t: record
    valid: boolean;
    kind: work_t;
    op: op_t;                 -- the operation, or the first operation of a fill
    line: line_t;
    slot: slot_t;
    tracker: tracker_t;       -- fill, parked snoop read, victim read
    parked: boolean;          -- snoop read of a parked snoop
    value: boolean;           -- operand after A, result after X1, current or stale
    data: line_data_t;        -- fill data
  end;

  slot_rec_t: record
    state: line_state_t;
    tag: line_t;
    data: line_data_t;
    snoop: boolean;           -- snoop pending on an untracked unique line
    snoop_kind: snoop_kind_t;
    snoop_issued: boolean;
  end;

  tracker_rec_t: record
    valid: boolean;
    line: line_t;
    slot: slot_t;
    phase: phase_t;
    count: entry_count_t;
    head: entry_t;
    tail: entry_t;
    victim: victim_t;
    victim_line: line_t;
    sent: boolean;            -- acquire has left on req
    fill: boolean;            -- DATA_UNIQUE waiting in the fill buffer
    parked: boolean;
    parked_kind: snoop_kind_t;
    parked_issued: boolean;
  end;

  entry_rec_t: record
    valid: boolean;
    op: op_t;
    tracker: tracker_t;
    next: entry_t;
  end;

  req_rec_t: record
    kind: req_kind_t;
    tracker: tracker_t;       -- acquire only
  end;

  issue_t: record
    kind: issue_kind_t;
    tracker: tracker_t;
    slot: slot_t;
    head: entry_t;            -- operation of a fill or replay
  end;

  -- fill or replay picked a cycle ahead
  pick_t: record
    valid: boolean;
    tracker: tracker_t;
    fill: boolean;            -- kind at the pick, kept only when RECHECK_AT_I is off
    head: entry_t;            -- head at the pick, kept only when HEAD_AT_I is off
  end;

-- STATE
var
  t_reg: front_t;             -- head of the D queue, which T compares
  d_next: front_t;            -- second entry of the D queue
  pick_reg: pick_t;
  replay_turn: boolean;       -- a replay was passed over in the previous cycle
  k_reg: front_t;
  i_reg: front_t;
  r_reg: work_rec_t;
  a_reg: work_rec_t;
  x1_reg: work_rec_t;
  x2_reg: work_rec_t;
  w_reg: work_rec_t;
  slot: array [slot_t] of slot_rec_t;
  trk: array [tracker_t] of tracker_rec_t;
  entry: array [entry_t] of entry_rec_t;
  req: array [req_index_t] of req_rec_t;
  req_count: req_count_t;
  credits_taken: credit_t;
  granted: array [line_t] of boolean;        -- DATA_UNIQUE received, COMP_ACK not yet sent

-- HELPERS
procedure clear_front(var f: front_t);
begin
  undefine f;
  f.valid := false;
end;

procedure clear_work(var w: work_rec_t);
begin
  undefine w;
  w.valid := false;
end;

procedure clear_slot(s: slot_t);
begin
  undefine slot[s];
  slot[s].state := INVALID;
  slot[s].snoop := false;
end;

procedure clear_tracker(t: tracker_t);
begin
  undefine trk[t];
  trk[t].valid := false;
end;

procedure clear_entry(e: entry_t);
begin
  undefine entry[e];
  entry[e].valid := false;
end;

function is_unique(st: line_state_t): boolean;
begin
  return st = UNIQUE_CLEAN | st = UNIQUE_DIRTY;
end;

function is_write(k: op_kind_t): boolean;
begin
  return k != OP_READ;
end;

function work_has_op(w: work_rec_t): boolean;
begin
  return w.valid & (w.kind = WORK_OP | w.kind = WORK_FILL);
end;

function ops_in_unit(): op_count_t;
var n: op_count_t;
begin
  n := 0;
  if d_next.valid then n := n + 1; endif;
  if t_reg.valid then n := n + 1; endif;
  if k_reg.valid then n := n + 1; endif;
  if i_reg.valid then n := n + 1; endif;
  if work_has_op(r_reg) then n := n + 1; endif;
  if work_has_op(a_reg) then n := n + 1; endif;
  if work_has_op(x1_reg) then n := n + 1; endif;
  if work_has_op(x2_reg) then n := n + 1; endif;
  if work_has_op(w_reg) then n := n + 1; endif;
  for e: entry_t do
    if entry[e].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function free_entries(): entry_count_t;
var n: entry_count_t;
begin
  n := 0;
  for e: entry_t do
    if !entry[e].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function free_tracker_exists(): boolean;
begin
  return exists t: tracker_t do !trk[t].valid endexists;
end;

function tracker_of_slot(s: slot_t): boolean;
begin
  return exists t: tracker_t do trk[t].valid & trk[t].slot = s endexists;
end;

-- operation or pseudo-operation of line l from I to W
function line_busy(l: line_t): boolean;
begin
  return (i_reg.valid & i_reg.op.line = l) |
         (r_reg.valid & r_reg.line = l) |
         (a_reg.valid & a_reg.line = l) |
         (x1_reg.valid & x1_reg.line = l) |
         (x2_reg.valid & x2_reg.line = l) |
         (w_reg.valid & w_reg.line = l);
end;

-- anything that will still read or write slot s, from K to W
function slot_busy(s: slot_t): boolean;
begin
  return (k_reg.valid & !k_reg.tracker_match & k_reg.hit & k_reg.slot = s) |
         (i_reg.valid & i_reg.slot = s) |
         (r_reg.valid & r_reg.slot = s) |
         (a_reg.valid & a_reg.slot = s) |
         (x1_reg.valid & x1_reg.slot = s) |
         (x2_reg.valid & x2_reg.slot = s) |
         (w_reg.valid & w_reg.slot = s);
end;

function victim_unread(s: slot_t): boolean;
begin
  return exists t: tracker_t do
    trk[t].valid & trk[t].slot = s & (trk[t].victim = VICTIM_DIRTY | trk[t].victim = VICTIM_READING)
  endexists;
end;

function victim_ok(s: slot_t): boolean;
begin
  return !tracker_of_slot(s) & !slot[s].snoop & !slot_busy(s);
end;

function snoop_open(l: line_t): boolean;
begin
  return (exists s: slot_t do slot[s].state != INVALID & slot[s].tag = l & slot[s].snoop endexists) |
         (exists t: tracker_t do trk[t].valid & trk[t].line = l & trk[t].parked endexists);
end;

-- a snoop read or victim read of line l may issue
function read_clear(l: line_t): boolean;
begin
  if line_busy(l) then return false; endif;
  if k_reg.valid & k_reg.op.line = l then
    -- The hit is registered at T here. The RTL decides it again from the live slot
    -- state, so it has no hit on a snoop-pending or evicting slot and needs no wait.
    if !k_reg.tracker_match & k_reg.hit then return false; endif;
    if !FIX_DR07 then return false; endif;
  endif;
  return true;
end;

-- interlock against R
function op_clear_of_r(o: op_t): boolean;
begin
  if work_has_op(r_reg) & r_reg.line = o.line then
    if r_reg.op.word = o.word then return false; endif;
    if FILL_HOLDS_LINE & r_reg.kind = WORK_FILL then return false; endif;
  endif;
  return true;
end;

-- interlock against R, and the write-clean credit
function op_may_issue(o: op_t): boolean;
begin
  if !op_clear_of_r(o) then return false; endif;
  if o.kind = OP_WRITE_THROUGH & credits_taken = WRITE_CLEAN_CREDITS then return false; endif;
  return true;
end;

-- FILL AND REPLAY PICK
-- A fill or replay is picked a cycle ahead from the tracker state and checked again at I.
function fill_ready(t: tracker_t): boolean;
begin
  return trk[t].valid & trk[t].fill & trk[t].count > 0 &
         (trk[t].victim = VICTIM_NONE | trk[t].victim = VICTIM_READ);
end;

function replay_ready(t: tracker_t): boolean;
begin
  return trk[t].valid & trk[t].phase = TRK_OWNED & !trk[t].parked & trk[t].count > 0;
end;

-- fills first, then replays, and replays first while a replay holds the turn
function early_pick(turn: boolean): pick_t;
var p: pick_t;
begin
  undefine p;
  p.valid := false;
  if REPLAY_TURN & turn then
    for t: tracker_t do
      if !p.valid & replay_ready(t) then
        p.valid := true;
        p.tracker := t;
        if !RECHECK_AT_I then p.fill := false; endif;
      endif;
    endfor;
  endif;
  for t: tracker_t do
    if !p.valid & fill_ready(t) then
      p.valid := true;
      p.tracker := t;
      if !RECHECK_AT_I then p.fill := true; endif;
    endif;
  endfor;
  for t: tracker_t do
    if !p.valid & replay_ready(t) then
      p.valid := true;
      p.tracker := t;
      if !RECHECK_AT_I then p.fill := false; endif;
    endif;
  endfor;
  if p.valid & !HEAD_AT_I then p.head := trk[p.tracker].head; endif;
  return p;
end;

-- A pick that I will refuse whatever the home does before the next edge. Snoops, req and
-- DATA_UNIQUE change no tracker's validity, list or parked bit, and R is already set.
function pick_refused(p: pick_t): boolean;
var t: tracker_t; o: op_t;
begin
  if !p.valid | !RECHECK_AT_I | !HEAD_AT_I then return false; endif;
  t := p.tracker;
  if !trk[t].valid | trk[t].count = 0 | trk[t].parked then return true; endif;
  o := entry[trk[t].head].op;
  if work_has_op(r_reg) & r_reg.line = o.line then
    if r_reg.op.word = o.word then return true; endif;
    if FILL_HOLDS_LINE & r_reg.kind = WORK_FILL then return true; endif;
  endif;
  return false;
end;

-- A replay of entry t could issue at I in this cycle but for the items ranked above it and
-- a write-clean credit, which it waits for with the turn
function replay_could_issue(t: tracker_t): boolean;
begin
  return replay_ready(t) & op_clear_of_r(entry[trk[t].head].op);
end;

-- The issue passes over a replay that could go: a victim read while the pick names the
-- replay, or a fill while another entry could replay, which the separate replay pick of
-- the specification would have named.
function replay_passed(c: issue_t): boolean;
var passed: boolean;
begin
  passed := false;
  if c.kind = ISSUE_VICTIM_READ & pick_reg.valid then
    passed := replay_could_issue(pick_reg.tracker);
  endif;
  if c.kind = ISSUE_FILL then
    for u: tracker_t do
      if u != c.tracker & replay_could_issue(u) then passed := true; endif;
    endfor;
  endif;
  return passed;
end;

-- ISSUE CHOICE, OLDEST KIND FIRST
function issue_choice(): issue_t;
var c: issue_t; t: tracker_t;
begin
  undefine c;
  c.kind := ISSUE_NONE;

  for s: slot_t do
    if c.kind = ISSUE_NONE & slot[s].snoop & !slot[s].snoop_issued & read_clear(slot[s].tag) then
      c.kind := ISSUE_SNOOP_READ;
      c.slot := s;
    endif;
  endfor;
  for t: tracker_t do
    if c.kind = ISSUE_NONE & trk[t].valid & trk[t].parked & !trk[t].parked_issued &
       read_clear(trk[t].line) then
      c.kind := ISSUE_PARKED_READ;
      c.tracker := t;
    endif;
  endfor;
  if c.kind != ISSUE_NONE then return c; endif;

  for t: tracker_t do
    if c.kind = ISSUE_NONE & !(REPLAY_TURN & replay_turn) & trk[t].valid &
       trk[t].victim = VICTIM_DIRTY & read_clear(trk[t].victim_line) then
      c.kind := ISSUE_VICTIM_READ;
      c.tracker := t;
    endif;
  endfor;
  if c.kind != ISSUE_NONE then return c; endif;

  -- the pick of the previous cycle on the current state
  if pick_reg.valid then
    t := pick_reg.tracker;
    if RECHECK_AT_I then
      if fill_ready(t) then
        c.kind := ISSUE_FILL;
      elsif replay_ready(t) then
        c.kind := ISSUE_REPLAY;
      endif;
    elsif trk[t].valid then
      -- the pick is trusted, and an empty list still names the entry it popped last
      if pick_reg.fill then c.kind := ISSUE_FILL; else c.kind := ISSUE_REPLAY; endif;
    endif;
    if c.kind != ISSUE_NONE then
      c.tracker := t;
      if HEAD_AT_I then c.head := trk[t].head; else c.head := pick_reg.head; endif;
      assert entry[c.head].valid & entry[c.head].tracker = t "replay of a freed op-table entry";
      if (c.kind = ISSUE_FILL & FILL_AFTER_HIT & i_reg.valid & i_reg.op.line = trk[t].line) |
         !op_may_issue(entry[c.head].op) then
        undefine c;
        c.kind := ISSUE_NONE;
      else
        return c;
      endif;
    endif;
  endif;

  if i_reg.valid & op_may_issue(i_reg.op) then
    c.kind := ISSUE_HIT;
  endif;
  return c;
end;

-- K: which way the operation in K goes this cycle
function k_is_join(): boolean;
begin
  return k_reg.valid & k_reg.tracker_match;
end;

function k_is_hit(): boolean;
begin
  return k_reg.valid & !k_reg.tracker_match & k_reg.hit;
end;

function k_is_miss(): boolean;
begin
  return k_reg.valid & !k_reg.tracker_match & !k_reg.hit;
end;

function k_picks_victim(): boolean;
begin
  return k_is_miss() & !k_reg.slot_match & free_tracker_exists() & free_entries() > 0 &
         exists s: slot_t do victim_ok(s) endexists;
end;

function k_advances(c: issue_t): boolean;
begin
  if !k_reg.valid then return true; endif;
  if k_is_join() then return free_entries() > 0; endif;
  if k_is_hit() then return !i_reg.valid | c.kind = ISSUE_HIT; endif;
  if !free_tracker_exists() | free_entries() = 0 then return false; endif;
  if k_reg.slot_match then return true; endif;
  return exists s: slot_t do victim_ok(s) endexists;
end;

-- ORDER BOOKKEEPING
procedure older_done(var o: op_t; l: line_t);
begin
  if o.line = l then
    assert o.older > 0 "older count underflow";
    o.older := o.older - 1;
  endif;
end;

-- the operation leaving X1 has executed
procedure executed(l: line_t);
begin
  if d_next.valid then older_done(d_next.op, l); endif;
  if t_reg.valid then older_done(t_reg.op, l); endif;
  if k_reg.valid then older_done(k_reg.op, l); endif;
  if i_reg.valid then older_done(i_reg.op, l); endif;
  if work_has_op(r_reg) then older_done(r_reg.op, l); endif;
  if work_has_op(a_reg) then older_done(a_reg.op, l); endif;
  for e: entry_t do
    if entry[e].valid then older_done(entry[e].op, l); endif;
  endfor;
end;

function unexecuted(l: line_t): op_count_t;
var n: op_count_t;
begin
  n := 0;
  if d_next.valid & d_next.op.line = l then n := n + 1; endif;
  if t_reg.valid & t_reg.op.line = l then n := n + 1; endif;
  if k_reg.valid & k_reg.op.line = l then n := n + 1; endif;
  if i_reg.valid & i_reg.op.line = l then n := n + 1; endif;
  if work_has_op(r_reg) & r_reg.line = l then n := n + 1; endif;
  if work_has_op(a_reg) & a_reg.line = l then n := n + 1; endif;
  if work_has_op(x1_reg) & x1_reg.line = l then n := n + 1; endif;
  for e: entry_t do
    if entry[e].valid & entry[e].op.line = l then n := n + 1; endif;
  endfor;
  return n;
end;

-- LIST AND REQ HELPERS
procedure append(t: tracker_t; o: op_t);
var e: entry_t; found: boolean;
begin
  found := false;
  for f: entry_t do
    if !found & !entry[f].valid then e := f; found := true; endif;
  endfor;
  assert found "no free op-table entry";
  entry[e].valid := true;
  entry[e].op := o;
  entry[e].tracker := t;
  if trk[t].valid then
    if trk[t].count = 0 then
      trk[t].head := e;
    else
      entry[trk[t].tail].next := e;
    endif;
    trk[t].tail := e;
    trk[t].count := trk[t].count + 1;
  endif;
end;

function pop_head(t: tracker_t; e: entry_t): op_t;
var o: op_t;
begin
  assert entry[e].valid & entry[e].tracker = t "replay of a freed op-table entry";
  assert e = trk[t].head "operation issued is not its entry's head";
  o := entry[e].op;
  if trk[t].count > 1 then
    trk[t].head := entry[e].next;
  else
    if RECHECK_AT_I then undefine trk[t].head; endif;
    undefine trk[t].tail;
  endif;
  trk[t].count := trk[t].count - 1;
  clear_entry(e);
  return o;
end;

function acquires_queued(): req_count_t;
var n: req_count_t;
begin
  n := 0;
  for i: req_index_t do
    if i < req_count & req[i].kind = ACQUIRE_UNIQUE then n := n + 1; endif;
  endfor;
  return n;
end;

procedure push_req(k: req_kind_t; t: tracker_t);
begin
  assert req_count < REQ_DEPTH "req queue overflow";
  undefine req[req_count];
  req[req_count].kind := k;
  if k = ACQUIRE_UNIQUE then req[req_count].tracker := t; endif;
  req_count := req_count + 1;
end;

procedure push_write_clean();
var none: tracker_t;
begin
  undefine none;
  push_req(WRITE_CLEAN, none);
end;

-- eviction of line l not yet queued on req
function eviction_waiting(l: line_t): boolean;
begin
  return exists t: tracker_t do
    trk[t].valid & trk[t].phase = TRK_WAIT & trk[t].victim != VICTIM_NONE & trk[t].victim_line = l
  endexists;
end;

function may_send(t: tracker_t): boolean;
begin
  return trk[t].valid & trk[t].phase = TRK_WAIT &
         (trk[t].victim = VICTIM_NONE | trk[t].victim = VICTIM_CLEAN | trk[t].victim = VICTIM_READ) &
         !slot[trk[t].slot].snoop & !eviction_waiting(trk[t].line) &
         acquires_queued() < REQ_DEPTH - WRITE_CLEAN_CREDITS;
end;

-- A write executing at X1 leaves every other copy of its word stale until W writes it.
procedure make_stale(l: line_t; w: word_t);
begin
  for s: slot_t do
    if slot[s].state != INVALID & slot[s].tag = l & !isundefined(slot[s].data[w]) then
      slot[s].data[w] := false;
    endif;
    if slot[s].state = INVALID & !isundefined(slot[s].tag) & slot[s].tag = l &
       !isundefined(slot[s].data[w]) then
      slot[s].data[w] := false;
    endif;
  endfor;
  if x2_reg.valid & x2_reg.line = l then
    if x2_reg.kind = WORK_FILL then x2_reg.data[w] := false; endif;
    if x2_reg.op.word = w then x2_reg.value := false; endif;
  endif;
end;

procedure witness(n: 0..9);
begin
  assert WITNESS != n "witness case reached";
end;

startstate
begin
  clear_front(t_reg);
  clear_front(d_next);
  undefine pick_reg;
  pick_reg.valid := false;
  replay_turn := false;
  clear_front(k_reg);
  clear_front(i_reg);
  clear_work(r_reg);
  clear_work(a_reg);
  clear_work(x1_reg);
  clear_work(x2_reg);
  clear_work(w_reg);
  for s: slot_t do clear_slot(s); endfor;
  for t: tracker_t do clear_tracker(t); endfor;
  for e: entry_t do clear_entry(e); endfor;
  undefine req;
  req_count := 0;
  credits_taken := 0;
  for l: line_t do
    granted[l] := false;
  endfor;
end;

-- ONE CLOCK CYCLE
procedure cycle(victim_picks: boolean; var victim_slot: slot_t; var arrival: front_t);
var
  pick: issue_t;
  k_moves: boolean;
  seen_tracker_match: boolean;
  seen_tracker: tracker_t;
  seen_slot_match: boolean;
  seen_slot: slot_t;
  seen_hit: boolean;
  old_t: front_t;
  old_k: front_t;
  old_w: work_rec_t;
  old_x2: work_rec_t;
  new_r: work_rec_t;
  new_a: work_rec_t;
  new_x1: work_rec_t;
  new_x2: work_rec_t;
  new_k: front_t;
  alloc_valid: boolean;
  alloc_tracker: tracker_t;
  victim_picked: boolean;
  o: op_t;
  s: slot_t;
  t: tracker_t;
  l: line_t;
  found: boolean;
  operand: boolean;
  next_pick: pick_t;
  passed: boolean;
  next_turn: boolean;
begin
  pick := issue_choice();

  -- A replay is passed over by at most one victim read or fill in a row. Passed over, it
  -- keeps the turn while only snoop reads go ahead of it.
  passed := replay_passed(pick);
  assert !(replay_turn & passed) "replay passed over twice in a row";
  if passed then
    cover "replay passed over once" true;
  endif;
  next_turn := passed;
  if replay_turn & (pick.kind = ISSUE_SNOOP_READ | pick.kind = ISSUE_PARKED_READ) &
     pick_reg.valid then
    next_turn := replay_could_issue(pick_reg.tracker);
  endif;
  next_pick := early_pick(next_turn);
  k_moves := k_advances(pick);
  -- Without D_EXTRA the second entry is never used, and these covers hold trivially.
  cover "D queue full" D_EXTRA = 0 | (t_reg.valid & d_next.valid);
  old_t := t_reg;
  old_k := k_reg;
  old_w := w_reg;
  old_x2 := x2_reg;

  -- T compare against trackers and tags
  seen_tracker_match := false;
  seen_slot_match := false;
  seen_hit := false;
  undefine seen_tracker;
  undefine seen_slot;
  if t_reg.valid then
    for u: tracker_t do
      if trk[u].valid & trk[u].line = t_reg.op.line then
        seen_tracker_match := true;
        seen_tracker := u;
      endif;
    endfor;
    for r: slot_t do
      if slot[r].state != INVALID & slot[r].tag = t_reg.op.line then
        seen_slot_match := true;
        seen_slot := r;
        seen_hit := !seen_tracker_match & !slot[r].snoop &
                    (t_reg.op.kind = OP_READ | is_unique(slot[r].state));
      endif;
    endfor;
  endif;

  -- W: line-store write
  if w_reg.valid then
    s := w_reg.slot;
    l := w_reg.line;
    if w_reg.kind = WORK_FILL then
      assert slot[s].tag = l & is_unique(slot[s].state) "fill writes a slot it does not own";
      slot[s].data := w_reg.data;
      slot[s].data[w_reg.op.word] := w_reg.value;
      granted[l] := false;
    else
      assert slot[s].tag = l "operation completes on a slot without its line";
      if is_write(w_reg.op.kind) then
        assert is_unique(slot[s].state) "write completes without unique ownership";
        slot[s].data[w_reg.op.word] := w_reg.value;
      endif;
    endif;
    if w_reg.op.kind = OP_WRITE then
      slot[s].state := UNIQUE_DIRTY;
    endif;
    if w_reg.op.kind = OP_WRITE_THROUGH then
      push_write_clean();
    endif;
  endif;

  -- X1: execute, with results forwarded from W
  clear_work(new_x2);
  if x1_reg.valid then
    new_x2 := x1_reg;
    undefine operand;
    if !isundefined(x1_reg.value) then operand := x1_reg.value; endif;
    if old_w.valid & old_w.slot = x1_reg.slot & old_w.line = x1_reg.line &
       (old_w.kind = WORK_FILL | old_w.op.word = x1_reg.op.word) then
      if old_w.op.word = x1_reg.op.word then
        operand := old_w.value;
      else
        operand := old_w.data[x1_reg.op.word];
      endif;
      if old_w.kind = WORK_FILL then
        cover "fill forwarded from W into X1" true;
      elsif is_write(old_w.op.kind) then
        cover "result forwarded from W into X1" true;
      endif;
    endif;
    assert !isundefined(operand) "operation reads a line before its fill";
    assert x1_reg.op.older = 0 "operation executes ahead of an older one of its line";
    assert operand "operation sees a stale value";
    if is_write(x1_reg.op.kind) then
      make_stale(x1_reg.line, x1_reg.op.word);
    endif;
    new_x2.value := true;
    executed(x1_reg.line);
  endif;

  -- A: line-store data, with what W writes in this cycle (the RAM bypass of R and the
  -- forward from W into A together)
  clear_work(new_x1);
  if a_reg.valid then
    s := a_reg.slot;
    l := a_reg.line;
    switch a_reg.kind
    case WORK_OP:
      new_x1 := a_reg;
      -- a slot still waiting for its fill has no data; X1 must then forward it from W
      if isundefined(slot[s].data[a_reg.op.word]) then
        undefine new_x1.value;
      else
        new_x1.value := slot[s].data[a_reg.op.word];
      endif;
      if old_w.valid & old_w.slot = s & old_w.line = l & old_w.kind = WORK_OP &
         is_write(old_w.op.kind) then
        cover "line store returns data written in the same cycle" true;
      endif;
    case WORK_FILL:
      new_x1 := a_reg;
      new_x1.value := a_reg.data[a_reg.op.word];
    case WORK_SNOOP_READ:
      for w: word_t do
        assert !isundefined(slot[s].data[w]) & slot[s].data[w] "snoop response carries a stale value";
      endfor;
    case WORK_VICTIM_READ:
      for w: word_t do
        assert !isundefined(slot[s].data[w]) & slot[s].data[w] "eviction carries a stale value";
      endfor;
      trk[a_reg.tracker].victim := VICTIM_READ;
      cover "dirty victim read" true;
    endswitch;
  endif;

  -- R: the RAM address
  new_a := r_reg;

  -- I: issue one operation or pseudo-operation
  clear_work(new_r);
  if pick_reg.valid & pick.kind != ISSUE_FILL & pick.kind != ISSUE_REPLAY then
    cover "pick refused at I" true;
    if pick.kind = ISSUE_HIT then
      cover "hit issues in place of a refused pick" true;
    endif;
  endif;
  if next_pick.valid & (pick.kind = ISSUE_FILL | pick.kind = ISSUE_REPLAY) &
     pick.tracker = next_pick.tracker then
    if trk[pick.tracker].count > 1 then
      cover "pick names the entry issuing, which has more" true;
    else
      cover "pick names the entry issuing its last operation" true;
    endif;
  endif;
  if pick.kind != ISSUE_HIT & i_reg.valid then
    cover "hit waits at I" true;
  endif;
  switch pick.kind
  case ISSUE_SNOOP_READ:
    slot[pick.slot].snoop_issued := true;
    new_r.valid := true;
    new_r.kind := WORK_SNOOP_READ;
    new_r.line := slot[pick.slot].tag;
    new_r.slot := pick.slot;
    new_r.parked := false;
  case ISSUE_PARKED_READ:
    t := pick.tracker;
    trk[t].parked_issued := true;
    new_r.valid := true;
    new_r.kind := WORK_SNOOP_READ;
    new_r.line := trk[t].line;
    new_r.slot := trk[t].slot;
    new_r.tracker := t;
    new_r.parked := true;
    if k_reg.valid & k_reg.op.line = trk[t].line & free_entries() = 0 then
      cover "parked snoop read passes a join stalled on a full op table" true;
      witness(7);
    endif;
  case ISSUE_VICTIM_READ:
    t := pick.tracker;
    trk[t].victim := VICTIM_READING;
    new_r.valid := true;
    new_r.kind := WORK_VICTIM_READ;
    new_r.line := trk[t].victim_line;
    new_r.slot := trk[t].slot;
    new_r.tracker := t;
  case ISSUE_FILL:
    t := pick.tracker;
    o := pop_head(t, pick.head);
    if o.kind = OP_WRITE_THROUGH then credits_taken := credits_taken + 1; endif;
    new_r.valid := true;
    new_r.kind := WORK_FILL;
    new_r.op := o;
    new_r.line := trk[t].line;
    new_r.slot := trk[t].slot;
    for w: word_t do new_r.data[w] := true; endfor;
    trk[t].fill := false;
    trk[t].phase := TRK_OWNED;
    slot[trk[t].slot].state := UNIQUE_CLEAN;
  case ISSUE_REPLAY:
    t := pick.tracker;
    o := pop_head(t, pick.head);
    if o.kind = OP_WRITE_THROUGH then credits_taken := credits_taken + 1; endif;
    new_r.valid := true;
    new_r.kind := WORK_OP;
    new_r.op := o;
    new_r.line := trk[t].line;
    new_r.slot := trk[t].slot;
  case ISSUE_HIT:
    o := i_reg.op;
    if o.kind = OP_WRITE_THROUGH then credits_taken := credits_taken + 1; endif;
    new_r.valid := true;
    new_r.kind := WORK_OP;
    new_r.op := o;
    new_r.line := o.line;
    new_r.slot := i_reg.slot;
    clear_front(i_reg);
  endswitch;

  -- snoop reads answer at A, once the line has been read
  if a_reg.valid & a_reg.kind = WORK_SNOOP_READ then
    s := a_reg.slot;
    if !a_reg.parked then
      assert slot[s].snoop & slot[s].snoop_issued "snoop read without a snoop";
      if slot[s].snoop_kind = SNP_SHARED then
        slot[s].state := SHARED_CLEAN;
        slot[s].snoop := false;
        undefine slot[s].snoop_kind;
        undefine slot[s].snoop_issued;
      elsif tracker_of_slot(s) then
        slot[s].state := INVALID;
        undefine slot[s].data;
        slot[s].snoop := false;
        undefine slot[s].snoop_kind;
        undefine slot[s].snoop_issued;
        cover "miss queued behind a snoop on its line" true;
      else
        clear_slot(s);
      endif;
    else
      t := a_reg.tracker;
      assert trk[t].valid & trk[t].parked & trk[t].parked_issued "snoop read without a snoop";
      if trk[t].parked_kind = SNP_SHARED then
        slot[s].state := SHARED_CLEAN;
      else
        slot[s].state := INVALID;
        undefine slot[s].data;
      endif;
      trk[t].phase := TRK_WAIT;
      trk[t].sent := false;
      trk[t].parked := false;
      undefine trk[t].parked_kind;
      undefine trk[t].parked_issued;
      cover "parked snoop answered and the line re-acquired" true;
    endif;
  endif;

  -- K: join, hit or primary miss
  alloc_valid := false;
  victim_picked := false;
  undefine alloc_tracker;
  if k_reg.valid & k_moves then
    if k_reg.tracker_match then
      append(k_reg.tracker, k_reg.op);
    elsif k_reg.hit then
      i_reg := k_reg;
      undefine i_reg.tracker_match;
      undefine i_reg.slot_match;
      undefine i_reg.hit;
    else
      found := false;
      for u: tracker_t do
        if !found & !trk[u].valid then alloc_tracker := u; found := true; endif;
      endfor;
      t := alloc_tracker;
      alloc_valid := true;
      if k_reg.slot_match then
        assert (isundefined(slot[k_reg.slot].tag) | slot[k_reg.slot].tag = k_reg.op.line) &
               !tracker_of_slot(k_reg.slot)
          "primary miss keeps a slot that is no longer its line's";
      endif;
      trk[t].valid := true;
      trk[t].line := k_reg.op.line;
      trk[t].phase := TRK_WAIT;
      trk[t].count := 0;
      trk[t].victim := VICTIM_NONE;
      trk[t].sent := false;
      trk[t].fill := false;
      trk[t].parked := false;
      if k_reg.slot_match then
        -- Shared, or unique with a snoop pending: the line keeps its slot. A snoop read
        -- may have freed the slot since T, and the miss claims it back.
        trk[t].slot := k_reg.slot;
        if isundefined(slot[k_reg.slot].tag) then
          slot[k_reg.slot].tag := k_reg.op.line;
          cover "primary miss claims a slot its snoop freed after T" true;
        endif;
      else
        assert victim_picks "primary miss without a victim";
        s := victim_slot;
        victim_picked := true;
        trk[t].slot := s;
        if is_unique(slot[s].state) then
          trk[t].victim_line := slot[s].tag;
          if slot[s].state = UNIQUE_DIRTY then
            trk[t].victim := VICTIM_DIRTY;
          else
            trk[t].victim := VICTIM_CLEAN;
          endif;
        endif;
        if slot[s].state != UNIQUE_DIRTY then
          undefine slot[s].data;
        endif;
        slot[s].state := INVALID;
        slot[s].tag := k_reg.op.line;
        slot[s].snoop := false;
        if t_reg.valid & seen_slot_match & seen_slot = s then
          cover "victim picked under a T match on its slot" true;
          witness(4);
        endif;
      endif;
      append(t, k_reg.op);
    endif;
  endif;

  -- T to K, seeing this cycle's allocation and victim
  if k_reg.valid & !k_moves then
    if k_reg.tracker_match then
      cover "join stalls on a full op table" true;
    elsif !k_reg.hit & !k_reg.slot_match & free_tracker_exists() & free_entries() > 0 then
      cover "primary miss waits for a victim" true;
    endif;
  else
    clear_front(new_k);
    if t_reg.valid then
      new_k.valid := true;
      new_k.op := t_reg.op;
      new_k.tracker_match := seen_tracker_match;
      if seen_tracker_match then new_k.tracker := seen_tracker; endif;
      new_k.slot_match := seen_slot_match;
      if seen_slot_match then new_k.slot := seen_slot; endif;
      new_k.hit := seen_hit;
      if alloc_valid & trk[alloc_tracker].line = t_reg.op.line then
        new_k.tracker_match := true;
        new_k.tracker := alloc_tracker;
        new_k.hit := false;
        cover "allocation in K seen by the next operation" true;
      endif;
      if FIX_DR04 & victim_picked & new_k.slot_match & new_k.slot = victim_slot then
        new_k.slot_match := false;
        undefine new_k.slot;
        new_k.hit := false;
      endif;
      if new_k.tracker_match then
        -- a join does not look at the slot
        undefine new_k.slot_match;
        undefine new_k.slot;
        undefine new_k.hit;
      endif;
      clear_front(t_reg);
    endif;
    k_reg := new_k;
  endif;

  -- D queue moves up behind T
  cover "operation waits in the second D queue entry" D_EXTRA = 0 | d_next.valid;
  if !t_reg.valid & d_next.valid then
    t_reg := d_next;
    clear_front(d_next);
  endif;

  -- tracker release once its list is empty
  for u: tracker_t do
    if trk[u].valid & trk[u].phase = TRK_OWNED & trk[u].count = 0 & !trk[u].parked then
      if (old_t.valid & old_t.op.line = trk[u].line) | (old_k.valid & old_k.op.line = trk[u].line) then
        cover "release held for an operation of its line in T or K" true;
        witness(5);
        if !FIX_DR05 then clear_tracker(u); endif;
      else
        clear_tracker(u);
      endif;
    endif;
  endfor;

  -- acquires enter req
  for u: tracker_t do
    if may_send(u) then
      push_req(ACQUIRE_UNIQUE, u);
      trk[u].phase := TRK_ACQUIRE;
      trk[u].victim := VICTIM_NONE;
      undefine trk[u].victim_line;
    endif;
  endfor;

  -- execute stages move on
  r_reg := new_r;
  a_reg := new_a;
  x1_reg := new_x1;
  x2_reg := new_x2;
  w_reg := old_x2;

  -- D accepts the operation offered in this cycle. Its older operations are counted after
  -- the stages have moved, because the one leaving X1 has executed. An operation offered
  -- beyond OP_LIMIT is taken only into the second entry, and is otherwise dropped, which
  -- repeats the edge without it.
  if arrival.valid then
    arrival.op.older := unexecuted(arrival.op.line);
    if t_reg.valid then
      assert !d_next.valid "D queue overflow";
      d_next := arrival;
    elsif ops_in_unit() < OP_LIMIT then
      t_reg := arrival;
    endif;
  endif;

  -- A pick that the next cycle must refuse whatever arrives before it is dropped here, so
  -- that it does not make states of its own.
  if pick_refused(next_pick) then
    cover "pick cleared at the edge" true;
    undefine next_pick;
    next_pick.valid := false;
  endif;
  pick_reg := next_pick;
  replay_turn := next_turn;

  -- IDLE SLOTS
  -- An invalid slot keeps its data only for a read still in flight or a dirty victim
  -- not yet read, and its tag only for its tracker entry. Anything else is undefined,
  -- so a read of it is caught and stale copies do not multiply the states.
  for u: slot_t do
    if slot[u].state = INVALID & !slot[u].snoop & !slot_busy(u) then
      if !tracker_of_slot(u) then
        clear_slot(u);
      elsif !victim_unread(u) then
        undefine slot[u].data;
      endif;
    endif;
  endfor;
end;

-- D takes an operation while the D queue held fewer than two at the start of the cycle.
-- With D_EXTRA the second entry may hold one operation beyond OP_LIMIT, so that the queue
-- fills while K stalls.
function may_accept(): boolean;
begin
  if !D_READY_REGISTERED then return true; endif;
  if t_reg.valid & d_next.valid then return false; endif;
  return ops_in_unit() < OP_LIMIT | (D_EXTRA > 0 & ops_in_unit() = OP_LIMIT & t_reg.valid);
end;

-- victim_slot stands for wherever the rotating order points
rule "clock"
  !k_picks_victim()
==>
var none: slot_t; idle: front_t;
begin
  undefine none;
  clear_front(idle);
  cycle(false, none, idle);
end;

ruleset victim_slot: slot_t do
  rule "clock with a victim"
    k_picks_victim() & victim_ok(victim_slot)
  ==>
  var v: slot_t; idle: front_t;
  begin
    v := victim_slot;
    clear_front(idle);
    cycle(true, v, idle);
  end;
endruleset;

-- DISPATCH INTO THE D QUEUE
ruleset l: line_t; w: word_t; k: op_kind_t do
  rule "clock with an arrival"
    !k_picks_victim() & may_accept()
  ==>
  var none: slot_t; arrival: front_t;
  begin
    undefine none;
    clear_front(arrival);
    arrival.valid := true;
    arrival.op.line := l;
    arrival.op.word := w;
    arrival.op.kind := k;
    cycle(false, none, arrival);
  end;

  ruleset victim_slot: slot_t do
    rule "clock with a victim and an arrival"
      k_picks_victim() & victim_ok(victim_slot) & may_accept()
    ==>
    var v: slot_t; arrival: front_t;
    begin
      v := victim_slot;
      clear_front(arrival);
      arrival.valid := true;
      arrival.op.line := l;
      arrival.op.word := w;
      arrival.op.kind := k;
      cycle(true, v, arrival);
    end;
  endruleset;
endruleset;

-- REQ HANDSHAKE
rule "req leaves"
  req_count > 0
==>
var head: req_rec_t;
begin
  head := req[0];
  for i: req_index_t do
    if i + 1 < req_count then req[i] := req[i + 1]; endif;
  endfor;
  req_count := req_count - 1;
  undefine req[req_count];
  if head.kind = ACQUIRE_UNIQUE then
    trk[head.tracker].sent := true;
  else
    credits_taken := credits_taken - 1;
  endif;
end;

-- DATA_UNIQUE INTO THE FILL BUFFER
ruleset t: tracker_t do
  rule "DATA_UNIQUE arrives"
    trk[t].valid & trk[t].phase = TRK_ACQUIRE & trk[t].sent & !trk[t].fill
  ==>
  begin
    trk[t].fill := true;
    granted[trk[t].line] := true;
  end;
endruleset;

-- SNOOP FROM THE HOME
-- Snoops to a line the unit neither holds, tracks nor is about to evict answer RSP_I and
-- change nothing, so they are left out.
function snoop_target(l: line_t): boolean;
begin
  return (exists s: slot_t do slot[s].state != INVALID & slot[s].tag = l endexists) |
         (exists t: tracker_t do trk[t].valid & trk[t].line = l endexists) |
         eviction_waiting(l);
end;

-- The home opens no snoop between DATA_UNIQUE and COMP_ACK, nor a second one on a line.
ruleset l: line_t; snoop_kind: snoop_kind_t do
  rule "snoop arrives"
    !granted[l] & !snoop_open(l) & snoop_target(l)
  ==>
  var found: boolean;
  begin
    found := false;
    for u: tracker_t do
      if trk[u].valid & trk[u].line = l then
        found := true;
        if trk[u].phase = TRK_OWNED then
          trk[u].parked := true;
          trk[u].parked_kind := snoop_kind;
          trk[u].parked_issued := false;
          if trk[u].count > 0 then
            cover "snoop parked on a draining entry" true;
          endif;
        else
          if trk[u].phase = TRK_ACQUIRE then
            cover "snoop meets an outstanding acquire" true;
          endif;
          if snoop_kind = SNP_INVALIDATE & slot[trk[u].slot].state = SHARED_CLEAN then
            slot[trk[u].slot].state := INVALID;
            if !slot_busy(trk[u].slot) then undefine slot[trk[u].slot].data; endif;
          endif;
        endif;
      endif;
    endfor;
    for r: slot_t do
      if !found & slot[r].state != INVALID & slot[r].tag = l then
        found := true;
        if slot[r].state = SHARED_CLEAN then
          if snoop_kind = SNP_INVALIDATE then
            if slot_busy(r) then
              -- a read that hit is still in flight and reads the old data
              slot[r].state := INVALID;
              cover "shared line invalidated under a read in flight" true;
            else
              clear_slot(r);
            endif;
          endif;
        else
          slot[r].snoop := true;
          slot[r].snoop_kind := snoop_kind;
          slot[r].snoop_issued := false;
        endif;
      endif;
    endfor;
    if !found & eviction_waiting(l) then
      cover "snoop meets an eviction not yet on req" true;
    endif;
  end;
endruleset;

-- PROPERTIES
function list_holds(t: tracker_t; e: entry_t): boolean;
var p: entry_t; n: entry_count_t;
begin
  if !trk[t].valid | trk[t].count = 0 then return false; endif;
  p := trk[t].head;
  n := trk[t].count;
  while n > 0 do
    if p = e then return true; endif;
    n := n - 1;
    if n > 0 then p := entry[p].next; endif;
  endwhile;
  return false;
end;

invariant "one valid slot per line"
  forall s: slot_t do forall r: slot_t do
    (s != r & slot[s].state != INVALID & slot[r].state != INVALID) -> slot[s].tag != slot[r].tag
  endforall endforall;

invariant "one tracker per line and per slot"
  forall t: tracker_t do forall u: tracker_t do
    (t != u & trk[t].valid & trk[u].valid) -> (trk[t].line != trk[u].line & trk[t].slot != trk[u].slot)
  endforall endforall;

invariant "tracker slot is tagged with its line"
  forall t: tracker_t do trk[t].valid -> slot[trk[t].slot].tag = trk[t].line endforall;

invariant "every op-table entry is on its tracker's list"
  forall e: entry_t do
    entry[e].valid ->
      (trk[entry[e].tracker].valid & trk[entry[e].tracker].line = entry[e].op.line &
       list_holds(entry[e].tracker, e))
  endforall;

function entries_of(t: tracker_t): entry_count_t;
var n: entry_count_t;
begin
  n := 0;
  for e: entry_t do
    if entry[e].valid & entry[e].tracker = t then n := n + 1; endif;
  endfor;
  return n;
end;

invariant "tracker count matches its entries"
  forall t: tracker_t do trk[t].valid -> trk[t].count = entries_of(t) endforall;
