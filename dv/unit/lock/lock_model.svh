typedef enum int {
  VisitIdle,
  VisitEnd,
  VisitContinue
} visit_e;

typedef struct {
  bit valid;
  int lock;
  int node;
  bit resume_valid;
  int resume;
  int start;  // acceptance cycle of the release, -1 for a hand-off started by an unlink
  int visits;  // visits already made
  bit counting;
  bit move;
  bit broadcast;
  int last;
  int mutex;
} walk_t;

class lock_model;

  // DESCRIPTORS
  bit held[NumLocks];
  int holder[NumLocks];
  bit readers[NumLocks][NumNodes];
  int queue[NumLocks][$];
  int unit_count[NumLocks];

  // NODES
  bit linked[NumNodes];
  int node_lock[NumNodes];
  int level[NumNodes];
  bit reader[NumNodes];
  int run[NumNodes];
  longint unsigned deadline[NumNodes];
  bit expired[NumNodes];
  bit transit[NumNodes];  // moved, not yet queued on the mutex

  // PIPELINE
  bit s1_valid;
  bfa_sync_cmd_t s1_cmd;
  int s1_accepted;
  walk_t visitor[NumVisitors];  // S2 first, then the walkers
  bit grant_next[NumNodes];
  int grant_start_next[NumNodes];
  int grant_visits_next[NumNodes];
  bit timeout_next[NumNodes];
  int run_counter;
  bit s1_second;  // second S1 cycle of a WAIT, whatever the first decided
  bit s1_step;  // second S1 cycle of a WAIT that queues its node
  bit s1_requeue;
  int s1_node;  // node of the requeue in S1
  int s1_start;  // grant timing of the requeue in S1, as for a visit
  int s1_visits;
  bit wait_ready;  // the presented WAIT was held in the last cycle
  bit requeue_valid;
  int requeue_node;
  int requeue_source;  // condition variable of the moved node
  int s1_source;
  int requeue_start;
  int requeue_visits;
  int moved_now;  // node cut by a move in this cycle
  int moved_start;
  int moved_visits;
  int moved_source;
  bit s1_revoke;  // S1 holds a revocation of a home clean-up
  int s1_revoke_node;
  bit started;  // the home clean-up has started and not yet ended
  bit down;  // the peer-down flag of this cycle
  int revoke_wait;  // cycles of a clean-up with a peer hold and no revocation offered

  // EXPECTED OUTPUTS OF THE CURRENT CYCLE
  bit ready;
  bit done_valid;
  bfa_sync_done_t done;
  bit status_valid;
  int status_thread;
  bfa_status_t status;
  bit error_valid;
  bfa_err_event_t error;
  bit [NumNodes-1:0] grant_wake;
  bit [NumNodes-1:0] timeout_wake;
  int wake_lock[NumNodes];
  bit wake_shared[NumNodes];
  longint unsigned wake_deadline[NumNodes];
  int grant_start[NumNodes];
  int grant_visits[NumNodes];
  bit [NumLocks-1:0] busy;
  int count_out[NumLocks];  // counts as the engine shows them, before this cycle's changes
  bit requeue_take;  // S0 takes a moved node in this cycle
  int unlinked;
  bit fwd_send_valid;
  bfa_sync_cmd_t fwd_send;
  bit fwd_drop;
  bit dropping;  // S0 removes a forwarded command while the peer is down
  bit revoke_ready;
  bit revoke_take;
  bit cleanup_start;
  bit cleanup_done;
  string problem;  // a revocation the rules do not allow, reported by the bench

  int stat[string];

  function new();
    clear();
  endfunction

  function void bump(string name, int amount = 1);
    if (!stat.exists(name)) stat[name] = 0;
    stat[name] += amount;
  endfunction

  function int count(string name);
    return stat.exists(name) ? stat[name] : 0;
  endfunction

  function void clear();
    for (int lock = 0; lock < NumLocks; lock++) begin
      held[lock] = 1'b0;
      holder[lock] = 0;
      unit_count[lock] = 0;
      queue[lock].delete();
      for (int n = 0; n < NumNodes; n++) readers[lock][n] = 1'b0;
    end
    for (int n = 0; n < NumNodes; n++) begin
      linked[n] = 1'b0;
      node_lock[n] = 0;
      level[n] = 0;
      reader[n] = 1'b0;
      run[n] = 0;
      deadline[n] = 0;
      expired[n] = 1'b0;
      transit[n] = 1'b0;
      grant_next[n] = 1'b0;
      grant_start_next[n] = -1;
      grant_visits_next[n] = 0;
      timeout_next[n] = 1'b0;
    end
    s1_valid = 1'b0;
    s1_cmd = '0;
    s1_accepted = 0;
    for (int v = 0; v < NumVisitors; v++) visitor[v] = '{default: 0};
    run_counter = 0;
    s1_second = 1'b0;
    s1_step = 1'b0;
    s1_requeue = 1'b0;
    s1_node = 0;
    s1_start = -1;
    s1_visits = 0;
    wait_ready = 1'b0;
    requeue_valid = 1'b0;
    requeue_node = 0;
    requeue_source = 0;
    s1_source = 0;
    requeue_start = -1;
    requeue_visits = 0;
    s1_revoke = 1'b0;
    s1_revoke_node = 0;
    started = 1'b0;
    revoke_wait = 0;
    down = 1'b0;
  endfunction

  // QUEUE HELPERS
  function int position(int lock, int node);
    for (int i = 0; i < queue[lock].size(); i++) if (queue[lock][i] == node) return i;
    return -1;
  endfunction

  function int successor(int lock, int node);
    int i = position(lock, node);
    if (i < 0 || i + 1 >= queue[lock].size()) return -1;
    return queue[lock][i+1];
  endfunction

  function void take(int lock, int node);
    int i = position(lock, node);
    if (i < 0) $error("model: node %0d is not queued on lock %0d", node, lock);
    else queue[lock].delete(i);
    linked[node] = 1'b0;
  endfunction

  // Own thread n is node n and peer thread t is node OwnThreads + t. A thread out of range has
  // no node (-1), and the error capture names it by the same numbering.
  function int node_of(bfa_sync_cmd_t command);
    int thread = int'(command.thread);
    if (PeerThreads != 0 && command.peer) return thread < PeerThreads ? OwnThreads + thread : -1;
    return thread < OwnThreads ? thread : -1;
  endfunction

  function int source_of(bfa_sync_cmd_t command);
    return PeerThreads != 0 && command.peer ? OwnThreads + int'(command.thread) :
        int'(command.thread);
  endfunction

  function bit any_readers(int lock);
    for (int n = 0; n < NumNodes; n++) if (readers[lock][n]) return 1'b1;
    return 1'b0;
  endfunction

  function bit live_queued(int lock);
    for (int i = 0; i < queue[lock].size(); i++) if (!expired[queue[lock][i]]) return 1'b1;
    return 1'b0;
  endfunction

  function bit visited(int lock);
    for (int v = 0; v < NumVisitors; v++)
    if (visitor[v].valid && visitor[v].lock == lock) return 1'b1;
    return 1'b0;
  endfunction

  function int walkers_busy();
    int busy_count = 0;
    for (int v = 0; v < NumVisitors; v++) if (visitor[v].valid) busy_count++;
    return busy_count;
  endfunction

  function bit is_walk_start(bfa_sync_kind_e kind);
    return kind == SyncRelease || kind == SyncWait || kind == SyncSignal || kind == SyncBroadcast;
  endfunction

  function bit is_signal(bfa_sync_kind_e kind);
    return kind == SyncSignal || kind == SyncBroadcast;
  endfunction

  // S1 holds a bit-15 command, which names no lock of this instance
  function bit s1_forward();
    return s1_valid && PeerThreads != 0 && s1_cmd.forward;
  endfunction

  // A move runs, or the command in S1 may start one
  function bit moving();
    for (int v = 0; v < NumVisitors; v++) if (visitor[v].valid && visitor[v].move) return 1'b1;
    return s1_valid && !s1_forward() && is_signal(s1_cmd.kind);
  endfunction

  // The lock whose descriptor S1 works on, -1 when S1 is empty
  function int s1_target(bfa_lock_cfg_t [NumLocks-1:0] cfg);
    if (s1_requeue) return node_lock[s1_node];
    if (s1_second) return int'(s1_cmd.index);
    if (!s1_valid || s1_forward()) return -1;
    if (s1_cmd.kind == SyncWait) begin
      return int'(s1_cmd.index) < NumLocks ? int'(cfg[int'(s1_cmd.index)].mutex) : 0;
    end
    return int'(s1_cmd.index);
  endfunction

  function bit walking_on(int lock, visit_e result[NumVisitors]);
    for (int v = 0; v < NumVisitors; v++) begin
      if (visitor[v].valid && visitor[v].lock == lock && result[v] == VisitContinue) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Expected outputs while reset is asserted
  function void reset_cycle(bit cmd_valid, bfa_sync_cmd_t cmd);
    clear();
    ready = 1'b0;
    done_valid = 1'b0;
    status_valid = 1'b0;
    error_valid = 1'b0;
    grant_wake = '0;
    timeout_wake = '0;
    busy = '0;
    requeue_take = 1'b0;
    fwd_send_valid = 1'b0;
    fwd_drop = 1'b0;
    dropping = 1'b0;
    revoke_ready = 1'b0;
    revoke_take = 1'b0;
    cleanup_start = 1'b0;
    cleanup_done = 1'b0;
    problem = "";
    for (int lock = 0; lock < NumLocks; lock++) count_out[lock] = 0;
    unlinked = -1;
    if (cmd_valid && int'(cmd.index) < NumLocks) busy[int'(cmd.index)] = 1'b1;
  endfunction

  // ONE CYCLE
  function void step(bit cmd_valid, bfa_sync_cmd_t cmd, bit [NumNodes-1:0] waiting,
                     bfa_lock_cfg_t [NumLocks-1:0] cfg, longint unsigned now, int cycle,
                     bit [OwnThreads-1:0] peer_busy = '0, bit link_up = 1'b0, bit peer_down = 1'b0,
                     bit revoke_valid = 1'b0, int revoke_lock = 0, int revoke_node = 0);
    bit linked_start[NumNodes];
    bit expired_start[NumNodes];
    visit_e result[NumVisitors];
    int continue_node[NumVisitors];
    walk_t next_visitor[NumVisitors];
    int committed;
    bit acquire_in;
    bit wait_in;
    int arriving;
    bit stale;
    bit post_blocked;
    bit hold_all;
    int target;
    int unlink;
    bit unlink_start;
    int walk_lock;
    bit start_move;
    bit step_next;
    int inserted;
    bit forward_in;
    bit wait_second;
    bit lane_accept;

    // Registered outputs
    grant_wake   = '0;
    timeout_wake = '0;
    for (int n = 0; n < NumNodes; n++) begin
      grant_wake[n] = grant_next[n];
      timeout_wake[n] = timeout_next[n];
      grant_start[n] = grant_start_next[n];
      grant_visits[n] = grant_visits_next[n];
      wake_lock[n] = node_lock[n];
      wake_shared[n] = reader[n];
      wake_deadline[n] = deadline[n];
      grant_next[n] = 1'b0;
      timeout_next[n] = 1'b0;
      grant_start_next[n] = -1;
    end
    done_valid = 1'b0;
    status_valid = 1'b0;
    error_valid = 1'b0;
    done = '0;
    status = '0;
    error = '0;
    status_thread = 0;
    unlinked = -1;
    moved_now = -1;
    fwd_send_valid = 1'b0;
    fwd_send = '0;
    fwd_drop = 1'b0;
    problem = "";
    for (int lock = 0; lock < NumLocks; lock++) count_out[lock] = unit_count[lock];

    // Peer down: every peer node counts as expired and sends no timeout wake
    down = peer_down;
    if (peer_down) begin
      for (int n = OwnThreads; n < NumNodes; n++) begin
        expired[n] = 1'b1;
        timeout_wake[n] = 1'b0;
      end
    end

    // Expiry: a node is expired from the cycle in which the timebase equals its deadline, also
    // while a move carries it to the mutex
    for (int n = 0; n < NumNodes; n++) begin
      if ((linked[n] || transit[n]) && !expired[n] && deadline[n] != NoDeadline) begin
        if (deadline[n] == now) begin
          expired[n] = 1'b1;
          timeout_next[n] = 1'b1;
          if (transit[n]) bump("moved node expired in the requeue slot");
        end else if (deadline[n] < now) begin
          $error("model: node %0d passed its deadline unexpired", n);
        end
      end
      linked_start[n]  = linked[n];
      expired_start[n] = expired[n];
    end

    // Busy locks, from the state at the start of the cycle. A bit-15 command names none.
    target = s1_target(cfg);
    forward_in = PeerThreads != 0 && cmd.forward;
    dropping = PeerThreads != 0 && cmd_valid && cmd.peer && peer_down;
    wait_second = s1_valid && !s1_forward() && s1_cmd.kind == SyncWait;
    for (int lock = 0; lock < NumLocks; lock++) begin
      busy[lock] = held[lock] || any_readers(lock) || queue[lock].size() != 0 || visited(lock) ||
          (cmd_valid && !forward_in && !dropping && int'(cmd.index) == lock) ||
          (target == lock && !wait_second) || (s1_valid && !s1_forward() && int'(s1_cmd.index) ==
                                               lock) || (s1_requeue && s1_source == lock) ||
          (requeue_valid && (node_lock[requeue_node] == lock || requeue_source == lock));
    end

    // Home clean-up: start, end and the revocation offered by the slot
    cleanup_outputs(peer_down, revoke_valid, revoke_lock, revoke_node);

    // S0
    requeue_take = requeue_valid;
    committed = walkers_busy() +
        ((s1_valid && !s1_forward() && is_walk_start(s1_cmd.kind)) ? 1 : 0);
    revoke_ready = PeerThreads != 0 && !requeue_valid && !wait_second && committed < NumWalkers - 1;
    revoke_take = revoke_valid && revoke_ready;
    if (revoke_take) bump("revocation accepted");
    if (revoke_valid && committed >= NumWalkers - 1)
      bump("revocation held by the walker guarantee");
    acquire_in = cmd.kind == SyncAcquire || cmd.kind == SyncAcquireShared;
    wait_in = cmd.kind == SyncWait;
    arriving = node_of(cmd);
    stale = arriving >= 0 && linked[arriving] && expired[arriving];
    post_blocked = cmd.kind == SyncRelease && int'(cmd.index) < NumLocks &&
        cfg[int'(cmd.index)].mode == LockSemaphore && (visited(int'(cmd.index)) ||
        (s1_valid && !s1_forward() && s1_cmd.kind == SyncRelease && s1_cmd.index == cmd.index));
    hold_all = requeue_valid || wait_second || revoke_take;
    ready = dropping || !hold_all &&
        !(cmd_valid && !forward_in &&
          (((acquire_in || wait_in) && stale) ||
           (is_walk_start(cmd.kind) && committed >= NumWalkers - 1) || (wait_in && !wait_ready) ||
        ((wait_in || is_signal(cmd.kind)) && moving()) || post_blocked));
    if (dropping) bump("forwarded command dropped at S0");
    if (cmd_valid && forward_in && !ready) bump("bit-15 command held");
    if (cmd_valid && forward_in && ready && (committed >= NumWalkers - 1 || moving() || post_blocked ||
                                             stale)) begin
      bump("bit-15 command passing a hold");
    end
    if (cmd_valid && !ready) begin
      if (revoke_take) bump("command held for a revocation");
      else if (hold_all)
        bump(requeue_valid ? "command held for a requeue" : "command held behind a WAIT");
      else if (acquire_in) bump("acquire held in S0");
      else if (cmd.kind == SyncRelease)
        bump(post_blocked ? "post held in S0" : "release held in S0");
      else if (wait_in) bump(wait_ready ? "WAIT held in S0" : "WAIT held in its first cycle");
      else bump("signal held in S0");
    end

    // Unlinker choice, peer nodes first while the peer is down
    unlink = -1;
    if (committed < NumWalkers) begin
      for (int n = OwnThreads; n < NumNodes && peer_down && unlink < 0; n++) begin
        if (unlinkable(n, target)) unlink = n;
      end
      if (unlink >= 0) begin
        bump("peer node unlinked during a clean-up");
        for (int n = 0; n < OwnThreads; n++) begin
          if (unlinkable(n, target)) begin
            bump("peer node unlinked ahead of a local one");
            break;
          end
        end
      end else if (cmd_valid && !forward_in && !revoke_take && (acquire_in || wait_in) && stale &&
                   unlinkable(
              arriving, target
          )) begin
        unlink = arriving;
        bump("unlink for a held acquire");
      end else begin
        for (int n = 0; n < NumNodes; n++) begin
          if (unlinkable(n, target)) begin
            unlink = n;
            break;
          end
        end
      end
    end else if (expired_linked_count() != 0) begin
      bump("unlinker paused");
    end
    unlink_start = 1'b0;
    if (unlink >= 0) begin
      int lock = node_lock[unlink];
      if (queue[lock][0] == unlink && queue[lock].size() > 1 && reader[queue[lock][1]] &&
          any_readers(
              lock
          )) begin
        unlink_start = 1'b1;
      end
    end

    // Visits of S2 and the walkers, each on its own lock
    for (int v = 0; v < NumVisitors; v++) begin
      result[v] = VisitIdle;
      continue_node[v] = -1;
      if (visitor[v].valid) visit(v, result[v], continue_node[v]);
    end

    // S1
    walk_lock  = -1;
    start_move = 1'b0;
    step_next  = 1'b0;
    inserted   = -1;
    if (s1_requeue) begin
      requeue(cfg, result, inserted);
    end else if (s1_step) begin
      queue_wait(now, inserted);
    end else if (s1_valid && s1_revoke) begin
      revoke(result, walk_lock);
    end else if (s1_forward()) begin
      forward(waiting, peer_busy, link_up, linked_start, expired_start);
    end else if (s1_valid) begin
      execute(waiting, peer_busy, cfg, now, linked_start, expired_start, result, walk_lock,
              start_move, step_next, inserted);
    end

    // Next visits, with a node linked ahead of the walk visited first
    for (int v = 0; v < NumVisitors; v++) begin
      next_visitor[v] = '{default: 0};
      if (result[v] == VisitContinue) begin
        next_visitor[v] = visitor[v];
        next_visitor[v].visits = visitor[v].visits + 1;
        next_visitor[v].node = continue_node[v];
        next_visitor[v].resume_valid = 1'b0;
        if (inserted >= 0 && node_lock[inserted] == visitor[v].lock && position(
                visitor[v].lock, inserted
            ) < position(
                visitor[v].lock, continue_node[v]
            )) begin
          next_visitor[v].node = inserted;
          next_visitor[v].resume_valid = 1'b1;
          next_visitor[v].resume = continue_node[v];
          bump("visit of a node linked ahead");
        end
      end
    end

    // Unlinker
    if (unlink >= 0) apply_unlink(unlink);

    // Visitor registers: S2 is reloaded by S1, its walk passes to the lowest free walker
    visitor[0] = '{default: 0};
    if (walk_lock >= 0) begin
      visitor[0].valid = 1'b1;
      visitor[0].lock = walk_lock;
      visitor[0].node = queue[walk_lock][0];
      visitor[0].start = s1_accepted;
      visitor[0].counting = cfg[walk_lock].mode == LockSemaphore;
    end else if (start_move) begin
      int lock = int'(s1_cmd.index);
      visitor[0].valid = 1'b1;
      visitor[0].lock = lock;
      visitor[0].node = queue[lock][0];
      visitor[0].start = s1_accepted;
      visitor[0].move = 1'b1;
      visitor[0].broadcast = s1_cmd.kind == SyncBroadcast;
      visitor[0].last = queue[lock][$];
      visitor[0].mutex = int'(cfg[lock].mutex);
    end
    begin
      bit free[NumVisitors];
      for (int v = 1; v < NumVisitors; v++) begin
        free[v] = !visitor[v].valid;
        visitor[v] = next_visitor[v];
      end
      if (result[0] == VisitContinue) begin
        for (int v = 1; v < NumVisitors; v++) begin
          if (free[v]) begin
            visitor[v] = next_visitor[0];
            free[v] = 1'b0;
            break;
          end
        end
      end
      if (unlink_start) begin
        for (int v = NumVisitors - 1; v >= 1; v--) begin
          if (free[v]) begin
            visitor[v] = '{default: 0};
            visitor[v].valid = 1'b1;
            visitor[v].lock = node_lock[unlink];
            visitor[v].node = queue[node_lock[unlink]][0];
            visitor[v].start = -1;
            free[v] = 1'b0;
            bump("hand-off started by an unlink");
            break;
          end
        end
      end
    end

    // Requeue slot: S0 takes the node that the last cycle's move cut, ahead of the lane
    s1_requeue = requeue_valid;
    s1_node = requeue_node;
    s1_start = requeue_start;
    s1_visits = requeue_visits;
    s1_source = requeue_source;
    requeue_valid = moved_now >= 0;
    if (moved_now >= 0) begin
      requeue_source = moved_source;
      requeue_node   = moved_now;
      requeue_start  = moved_start;
      requeue_visits = moved_visits;
    end

    // S0 to S1
    lane_accept = cmd_valid && ready && !dropping;
    wait_ready = cmd_valid && wait_in && !forward_in && !lane_accept && !dropping;
    s1_second = wait_second;
    s1_step = step_next;
    s1_valid = lane_accept || revoke_take;
    s1_revoke = revoke_take;
    if (revoke_take) begin
      s1_cmd = '0;
      s1_cmd.kind = SyncRelease;
      s1_cmd.index = LockIdWidth'(revoke_lock);
      s1_cmd.peer = 1'b1;
      s1_cmd.thread = ThreadIdWidth'(revoke_node - OwnThreads);
      s1_revoke_node = revoke_node;
      s1_accepted = cycle;
    end else if (lane_accept) begin
      s1_cmd = cmd;
      s1_accepted = cycle;
    end
  endfunction

  // HOME CLEAN-UP
  function bit peer_holds(int lock);
    if (held[lock] && holder[lock] >= OwnThreads) return 1'b1;
    for (int n = OwnThreads; n < NumNodes; n++) if (readers[lock][n]) return 1'b1;
    return 1'b0;
  endfunction

  // The start and end of the clean-up in this cycle, from the state at its start, and the check
  // of the revocation that the slot offers: the lowest lock with a peer hold, and on it the peer
  // holder or the lowest peer reader
  function void cleanup_outputs(bit peer_down, bit revoke_valid, int revoke_lock, int revoke_node);
    bit s1_peer;
    bit running;
    bit peer_left;
    int want_lock;
    int want_node;
    s1_peer = (s1_valid && !s1_revoke || s1_second) && PeerThreads != 0 && s1_cmd.peer;
    cleanup_start = PeerThreads != 0 && peer_down && !started && !s1_peer;
    running = cleanup_start || started;
    peer_left = 1'b0;
    want_lock = -1;
    want_node = -1;
    for (int n = OwnThreads; n < NumNodes; n++) if (linked[n] || transit[n]) peer_left = 1'b1;
    for (int lock = 0; lock < NumLocks; lock++) begin
      if (peer_holds(lock)) begin
        peer_left = 1'b1;
        if (want_lock < 0) want_lock = lock;
      end
    end
    if (want_lock >= 0) begin
      if (held[want_lock] && holder[want_lock] >= OwnThreads) begin
        want_node = holder[want_lock];
      end else begin
        for (int n = NumNodes - 1; n >= OwnThreads; n--) if (readers[want_lock][n]) want_node = n;
      end
    end
    cleanup_done = running && !peer_left && !s1_revoke && !revoke_valid;
    if (cleanup_start) bump("clean-up started");
    if (cleanup_done) bump("clean-up ended");
    if (revoke_valid) begin
      if (!running) problem = "revocation offered outside a clean-up";
      else if (revoke_lock != want_lock || revoke_node != want_node) begin
        problem = $sformatf(
            "revocation of lock %0d by node %0d, expected lock %0d node %0d",
            revoke_lock,
            revoke_node,
            want_lock,
            want_node
        );
      end
    end
    revoke_wait = running && want_lock >= 0 && !revoke_valid && !s1_revoke ? revoke_wait + 1 : 0;
    if (revoke_wait > NumLocks) problem = "no revocation offered within num_locks cycles";
    started = running && !cleanup_done;
  endfunction

  // A revocation in S1: a RELEASE of its lock by the peer node, without checks or results
  function void revoke(visit_e result[NumVisitors], output int walk_lock);
    int lock = int'(s1_cmd.index);
    int node = s1_revoke_node;
    bit walking = walking_on(lock, result);
    walk_lock = -1;
    if (held[lock] && holder[lock] == node) begin
      held[lock] = 1'b0;
      if (queue[lock].size() != 0 && !walking) walk_lock = lock;
      bump("holder revoked");
    end else if (readers[lock][node]) begin
      readers[lock][node] = 1'b0;
      if (!any_readers(lock) && queue[lock].size() != 0 && !walking) walk_lock = lock;
      bump("reader revoked");
    end else begin
      problem = $sformatf("revocation of lock %0d by node %0d, which holds nothing", lock, node);
    end
    if (walk_lock >= 0) bump("hand-off started by a revocation");
  endfunction

  // A bit-15 command at S1: the requester's checks, then the link
  function void forward(bit [NumNodes-1:0] waiting, bit [OwnThreads-1:0] peer_busy, bit link_up,
                        bit linked_start[NumNodes], bit expired_start[NumNodes]);
    bfa_sync_cmd_t command = s1_cmd;
    int thread = node_of(command);
    bfa_sync_error_e code;
    if (thread < 0) begin
      code = SyncErrBadThread;
    end else if (waiting[thread] || grant_wake[thread] || timeout_wake[thread] ||
                 (linked_start[thread] && !expired_start[thread]) ||
                 (thread < OwnThreads && peer_busy[thread])) begin
      code = SyncErrThreadWaiting;
    end else if (!link_up) begin
      code = SyncErrPeerDown;
    end else begin
      code = SyncErrNone;
    end
    if (code == SyncErrNone) begin
      fwd_send_valid = 1'b1;
      fwd_send = command;
      bump($sformatf("bit-15 %s passed", command.kind.name()));
      return;
    end
    fwd_drop = 1'b1;
    done_valid = 1'b1;
    done.tag = command.tag;
    done.error = 1'b1;
    done.peer = 1'b0;
    status_valid = thread >= 0;
    status_thread = thread;
    status = '0;
    status.state = StatusError;
    status.error = code;
    status.index = command.index;
    status.shared = command.kind == SyncAcquireShared;
    error_valid = 1'b1;
    error = '0;
    error.err_class = ErrClassSync;
    error.code = code;
    error.source = 8'(source_of(command));
    error.addr = AddrWidth'(command.index);
    bump($sformatf("bit-15 rejected %s", code.name()));
  endfunction

  function int expired_linked_count();
    int total = 0;
    for (int n = 0; n < NumNodes; n++) if (linked[n] && expired[n]) total++;
    return total;
  endfunction

  // A lock is left alone while S1, S2 or a walker works on it
  function bit unlinkable(int n, int target);
    if (!linked[n] || !expired[n]) return 1'b0;
    if (node_lock[n] == target) return 1'b0;
    return !visited(node_lock[n]);
  endfunction

  // VISIT
  function void visit(int v, output visit_e outcome, output int next_node);
    int lock = visitor[v].lock;
    int node = visitor[v].node;
    next_node = -1;
    if (!linked[node] || node_lock[node] != lock) begin
      $error("model: visit of node %0d, which is not queued on lock %0d", node, lock);
      outcome = VisitEnd;
      return;
    end

    // A move takes live nodes to the requeue slot: SIGNAL the first, BROADCAST each up to the
    // tail it saw
    if (visitor[v].move) begin
      int after = successor(lock, node);
      bit ends = after < 0 || (visitor[v].broadcast && node == visitor[v].last);
      if (!expired[node]) begin
        take(lock, node);
        node_lock[node] = visitor[v].mutex;
        transit[node] = 1'b1;
        moved_now = node;
        moved_source = lock;
        moved_start = visitor[v].start;
        moved_visits = visitor[v].visits;
        bump("node moved");
        if (!visitor[v].broadcast) ends = 1'b1;
      end else begin
        bump("expired node skipped by a move");
      end
      outcome   = ends ? VisitEnd : VisitContinue;
      next_node = ends ? -1 : after;
      return;
    end

    if (!expired[node]) begin
      outcome = VisitEnd;
      if (reader[node]) begin
        int members[$];
        int live_count = 0;
        for (int i = 0; i < queue[lock].size(); i++) begin
          if (reader[queue[lock][i]] && run[queue[lock][i]] == run[node]) begin
            members.push_back(queue[lock][i]);
          end
        end
        foreach (members[i]) begin
          take(lock, members[i]);
          if (!expired[members[i]]) begin
            readers[lock][members[i]] = 1'b1;
            grant(members[i], v);
            live_count++;
          end
        end
        bump("run granted");
        if (live_count > 1) bump("run of several readers granted");
        if (live_count != members.size()) bump("run granted with expired members");
      end else if (any_readers(lock)) begin
        bump("walk stopped at a writer while readers hold");
      end else if (visitor[v].counting) begin
        take(lock, node);
        grant(node, v);
        bump("unit handed to a waiter");
      end else begin
        held[lock]   = 1'b1;
        holder[lock] = node;
        take(lock, node);
        grant(node, v);
        bump("writer granted by a visit");
      end
    end else begin
      next_node = visitor[v].resume_valid ? visitor[v].resume : successor(lock, node);
      bump("expired node visited");
      if (next_node < 0) begin
        outcome = VisitEnd;
        bump("walk found no live node");
        if (visitor[v].counting) begin
          unit_count[lock]++;
          bump("unit posted by a walk");
        end
      end else begin
        outcome = VisitContinue;
      end
    end
  endfunction

  function void grant(int node, int v);
    grant_next[node] = 1'b1;
    grant_start_next[node] = visitor[v].start;
    grant_visits_next[node] = visitor[v].visits;
  endfunction

  // S1
  function void execute(bit [NumNodes-1:0] waiting, bit [OwnThreads-1:0] peer_busy,
                        bfa_lock_cfg_t [NumLocks-1:0] cfg, longint unsigned now,
                        bit linked_start[NumNodes], bit expired_start[NumNodes],
                        visit_e result[NumVisitors], output int walk_lock, output bit start_move,
                        output bit step_next, output int inserted);
    bfa_sync_cmd_t command = s1_cmd;
    int thread = node_of(command);
    int lock = int'(command.index);
    bit acquire = command.kind == SyncAcquire || command.kind == SyncAcquireShared;
    bit shared = command.kind == SyncAcquireShared;
    bit releasing = command.kind == SyncRelease;
    bit waits = command.kind == SyncWait;
    bit signals = is_signal(command.kind);
    bit reached = command.deadline != NoDeadline && command.deadline <= now;
    bit walking;
    bit counting;
    int mutex;
    bfa_lock_mode_e lock_mode;
    bfa_lock_mode_e mutex_mode;
    bfa_sync_error_e code;

    walk_lock = -1;
    start_move = 1'b0;
    step_next = 1'b0;
    inserted = -1;
    lock_mode = lock < NumLocks ? cfg[lock].mode : LockFifo;
    mutex = lock < NumLocks ? int'(cfg[lock].mutex) : 0;
    mutex_mode = mutex < NumLocks ? cfg[mutex].mode : LockFifo;
    counting = lock_mode == LockSemaphore;
    walking = walking_on(waits ? mutex : lock, result);

    if (thread < 0) begin
      code = SyncErrBadThread;
    end else if (lock >= NumLocks) begin
      code = SyncErrBadIndex;
    end else if (waiting[thread] || grant_wake[thread] || timeout_wake[thread] ||
                 (linked_start[thread] && (!expired_start[thread] || acquire || waits)) ||
                 (thread < OwnThreads && peer_busy[thread])) begin
      code = SyncErrThreadWaiting;
      if (thread < OwnThreads && peer_busy[thread]) bump("local command of a peer-busy thread");
    end else if (((command.kind == SyncAcquire || releasing) && lock_mode == LockCondition) ||
                 ((waits || signals) && lock_mode != LockCondition) ||
                 (waits && mutex_mode != LockFifo && mutex_mode != LockPriority)) begin
      code = SyncErrWrongMode;
    end else if (shared && lock_mode != LockReaderWriter) begin
      code = SyncErrSharedExclusive;
    end else if (acquire && !counting &&
                 ((held[lock] && holder[lock] == thread) || readers[lock][thread])) begin
      code = SyncErrAlreadyHeld;
    end else if ((releasing && !counting && !(held[lock] && holder[lock] == thread) &&
                  !readers[lock][thread]) || (waits && !(held[mutex] && holder[mutex] == thread)))
    begin
      code = SyncErrNotHolder;
    end else if (releasing && counting && unit_count[lock] == 65535) begin
      code = SyncErrCountOverflow;
    end else begin
      code = SyncErrNone;
    end

    done_valid = 1'b1;
    done.tag = command.tag;
    done.error = code != SyncErrNone;
    done.peer = PeerThreads != 0 && command.peer;
    status_valid = thread >= 0;
    status_thread = thread;
    status = '0;
    status.error = code;
    status.index = command.index;
    status.shared = shared;
    error_valid = code != SyncErrNone;
    error = '0;
    if (error_valid) begin
      error.err_class = ErrClassSync;
      error.code = code;
      error.source = 8'(source_of(command));
      error.addr = AddrWidth'(lock);
      status.state = StatusError;
      bump($sformatf("rejected %s", code.name()));
      return;
    end

    if (acquire) begin
      bit granted_now;
      if (counting) begin
        granted_now = unit_count[lock] > 0;
      end else if (shared) begin
        granted_now = !held[lock] && (any_readers(lock) ? !live_queued(lock) : !walking);
      end else begin
        granted_now = !held[lock] && !any_readers(lock) && !walking;
      end
      if (granted_now) begin
        status.state = StatusGranted;
        if (counting) begin
          unit_count[lock]--;
          bump(visited(lock) ? "unit taken during a walk" : "unit taken");
        end else if (shared) begin
          readers[lock][thread] = 1'b1;
        end else begin
          held[lock]   = 1'b1;
          holder[lock] = thread;
        end
        if (!counting) bump(visited(lock) ? "granted at once, walk ending" : "granted at once");
      end else if (reached) begin
        status.state = StatusTimeout;
        bump("try-lock refused");
      end else begin
        status.state = StatusWaiting;
        enqueue(lock_mode, now);
        inserted = thread;
      end
    end else if (releasing) begin
      status.state = StatusIdle;
      if (counting) begin
        if (queue[lock].size() != 0) begin
          walk_lock = lock;
          bump("hand-off started by a post");
        end else begin
          unit_count[lock]++;
          bump("unit posted at once");
        end
      end else if (held[lock] && holder[lock] == thread) begin
        status.shared = 1'b0;
        held[lock] = 1'b0;
        if (queue[lock].size() != 0 && !walking) walk_lock = lock;
      end else begin
        status.shared = 1'b1;
        readers[lock][thread] = 1'b0;
        if (!any_readers(lock) && queue[lock].size() != 0 && !walking) walk_lock = lock;
      end
      if (walk_lock >= 0 && !counting) bump("hand-off started by a release");
    end else if (waits) begin
      if (reached) begin
        status.state = StatusTimeout;
        bump("WAIT refused at its deadline");
      end else begin
        status.state = StatusWaiting;
        held[mutex]  = 1'b0;
        if (queue[mutex].size() != 0 && !walking) begin
          walk_lock = mutex;
          bump("hand-off started by a WAIT");
        end
        step_next = 1'b1;
      end
    end else begin
      status.state = StatusIdle;
      if (queue[lock].size() != 0) begin
        start_move = 1'b1;
        bump(command.kind == SyncBroadcast ? "BROADCAST started a move" : "SIGNAL started a move");
      end else begin
        bump("signal with no waiter");
      end
    end
  endfunction

  // Second S1 cycle of a WAIT: the node goes to the condition variable's tail, expired if its
  // deadline is the timebase of this cycle
  function void queue_wait(longint unsigned now, output int inserted);
    int thread = node_of(s1_cmd);
    int lock = int'(s1_cmd.index);
    deadline[thread] = s1_cmd.deadline;
    expired[thread]  = 1'b0;
    if (s1_cmd.deadline != NoDeadline && s1_cmd.deadline <= now) begin
      if (s1_cmd.deadline != now) $error("model: WAIT queued past its deadline");
      expired[thread] = 1'b1;
      timeout_next[thread] = 1'b1;
      bump("WAIT queued expired");
    end
    place(lock, thread, int'(s1_cmd.level), 1'b0, LockCondition);
    inserted = thread;
    bump("WAIT queued");
  endfunction

  // Requeue in S1: an ACQUIRE of the mutex by the moved node, without checks or done
  function void requeue(bfa_lock_cfg_t [NumLocks-1:0] cfg, visit_e result[NumVisitors],
                        output int inserted);
    int node = s1_node;
    int mutex = node_lock[node];
    inserted = -1;
    transit[node] = 1'b0;
    if (!expired[node] && !held[mutex] && !any_readers(mutex) && !walking_on(mutex, result)) begin
      held[mutex] = 1'b1;
      holder[mutex] = node;
      grant_next[node] = 1'b1;
      grant_start_next[node] = s1_start >= 0 ? s1_start + 2 : -1;
      grant_visits_next[node] = s1_visits;
      bump("requeue granted");
    end else begin
      // While the peer is down a moved peer node writes no status word
      status_valid = !(down && node >= OwnThreads);
      status_thread = node;
      status = '0;
      status.index = LockIdWidth'(mutex);
      status.state = StatusWaiting;
      place(mutex, node, level[node], 1'b0, cfg[mutex].mode);
      inserted = node;
      bump(expired[node] ? "requeue queued expired" : "requeue queued");
    end
  endfunction

  function void enqueue(bfa_lock_mode_e lock_mode, longint unsigned now);
    bfa_sync_cmd_t command = s1_cmd;
    int thread = node_of(command);
    deadline[thread] = command.deadline;
    expired[thread]  = 1'b0;
    if (command.deadline != NoDeadline && command.deadline - now <= 4) begin
      bump($sformatf("queued with deadline %0d cycles ahead", command.deadline - now));
    end
    place(int'(command.index), thread, int'(command.level), command.kind == SyncAcquireShared,
          lock_mode);
  endfunction

  function void place(int lock, int thread, int node_level, bit node_reader,
                      bfa_lock_mode_e lock_mode);
    int size = queue[lock].size();
    linked[thread] = 1'b1;
    node_lock[thread] = lock;
    level[thread] = node_level;
    reader[thread] = node_reader;
    if (lock_mode == LockPriority) begin
      int place = 0;
      for (int i = 0; i < queue[lock].size(); i++) begin
        if (level[queue[lock][i]] >= node_level) place = i + 1;
      end
      queue[lock].insert(place, thread);
      if (place < size) bump("priority insertion ahead of the tail");
    end else begin
      if (reader[thread] && size != 0 && reader[queue[lock][size-1]]) begin
        run[thread] = run[queue[lock][size-1]];
      end else begin
        run_counter++;
        run[thread] = run_counter;
      end
      queue[lock].push_back(thread);
    end
  endfunction

  // UNLINK
  function void apply_unlink(int node);
    int lock = node_lock[node];
    int i = position(lock, node);
    int size = queue[lock].size();
    unlinked = node;
    if (!reader[node] && i > 0 && i + 1 < size && reader[queue[lock][i-1]] &&
        reader[queue[lock][i+1]]) begin
      int later = run[queue[lock][i+1]];
      int earlier = run[queue[lock][i-1]];
      for (int j = 0; j < queue[lock].size(); j++) begin
        if (reader[queue[lock][j]] && run[queue[lock][j]] == later) run[queue[lock][j]] = earlier;
      end
      bump("runs merged by an unlink");
    end
    take(lock, node);
    bump("unlinked");
  endfunction

endclass
