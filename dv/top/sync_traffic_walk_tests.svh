typedef class sync_traffic_walks;

// Passes every timed hand-off on to the test, which sorts them by kind
class sync_walk_board extends sync_scoreboard;
  sync_traffic_walks test;

  function new(sync_model predictor, sync_traffic_walks owner);
    super.new(predictor);
    test = owner;
  endfunction

  virtual function void record_handoff(sync_wake wake, sync_time_t seen);
    super.record_handoff(wake, seen);
    test.tally(wake, seen);
  endfunction
endclass

// Figures of one kind of hand-off
class sync_walk_figure;
  string name;
  int target_skips;  // k that the kind must reach, or -1 for none
  int unsigned wakes;
  int unsigned on_target;
  int unsigned at_target;  // wakes with k at or above target_skips
  int least = -1;
  int most = -1;

  function new(string kind, int skips);
    name = kind;
    target_skips = skips;
  endfunction

  function void add(int skips, bit exact);
    wakes++;
    if (exact) on_target++;
    if (target_skips >= 0 && skips >= target_skips) at_target++;
    if (least < 0 || skips < least) least = skips;
    if (skips > most) most = skips;
  endfunction

  function string describe();
    string text;
    if (wakes == 0) return $sformatf("%s: none", name);
    text = $sformatf("%s %0d of %0d on target, k %0d..%0d", name, on_target, wakes, least, most);
    if (target_skips >= 0) text = {text, $sformatf(", k >= %0d in %0d", target_skips, at_target)};
    return text;
  endfunction
endclass

// Long walks under full memory traffic on all four ports. Each round gives every kind of walk a
// queue of expired nodes ahead of its live waiters, and sends the release, post, SIGNAL or
// BROADCAST over the same ports as the traffic, close to the cycle in which the nodes expire.
class sync_traffic_walks extends sync_scenario_test;
  localparam int unsigned Backlog = 64;  // threads 0 to 63
  localparam int unsigned Several = 3;
  int rounds = 20;
  int setup_cycles = 1500;
  sync_walk_figure figures[string];
  string lock_kind[int];  // kind of a release hand-off on each lock of the test
  string move_kind[int];  // kind of a move grant, by mutex
  int next_lock = 8;

  // Commands that start the walks, with the cycle in which each was handed to its port
  typedef struct {
    int             thread;
    bfa_sync_kind_e kind;
    int             index;
    sync_time_t     sent;
  } starter_t;
  starter_t starters[$];
  int unsigned latency_total;
  int unsigned latency_count;
  int latency_most;
  int unsigned quiet_misses;  // starters sent behind a queue because no port was free

  function new();
    min_checks = 20000;
    figures["posts"] = new("posts", 5);
    figures["FIFO"] = new("FIFO hand-offs", 5);
    figures["priority"] = new("priority hand-offs", 5);
    figures["reader runs"] = new("reader runs", 3);
    figures["SIGNAL"] = new("SIGNAL moves", 3);
    figures["BROADCAST"] = new("BROADCAST moves", 3);
    figures["mutex"] = new("mutex hand-offs", -1);
    figures["unlinker"] = new("unlinker hand-offs", -1);
    figures["other"] = new("other hand-offs", -1);
    required_races = '{
        "semaphore_granted_by_walk",
        "moved_granted_at_requeue",
        "move_skipped_expired",
        "reader_run_woken_together",
        "expired_reader_left_with_run",
        "held at S0 (semaphore post)"
    };
  endfunction

  // TALLY

  function void tally(sync_wake wake, sync_time_t seen);
    longint delay = longint'(seen - wake.origin);
    longint expected = longint'(wake.skips) + (wake.by_unlinker ? 3 : wake.by_move ? 6 : 4);
    string  kind = "other";
    if (wake.by_unlinker) kind = "unlinker";
    else if (wake.by_move && move_kind.exists(wake.lock)) kind = move_kind[wake.lock];
    else if (!wake.by_move && lock_kind.exists(wake.lock)) kind = lock_kind[wake.lock];
    if (kind == "reader runs" && !wake.status.shared) kind = "other";
    figures[kind].add(wake.skips, delay == expected);
  endfunction

  // HELPERS

  function int new_lock();
    return next_lock++;
  endfunction

  // Waits until the thread's node is linked on that lock, or until `limit`
  task automatic wait_on_lock(int thread, int lock, sync_time_t limit);
    while (!(sync.model.linked[thread] && sync.model.node_lock[thread] == lock) && now() < limit)
      @(posedge sync.probe.clk);
  endtask

  task automatic wait_all_on_lock(int threads[$], int lock, sync_time_t limit);
    foreach (threads[index]) wait_on_lock(threads[index], lock, limit);
  endtask

  // Deadlines of the nodes meant to be expired when the walk reaches them
  function sync_time_t expiring(sync_time_t cycle);
    return cycle - sync_time_t'($urandom_range(2));
  endfunction

  // Cycle in which the command that starts a walk is handed to a port. Acceptance follows
  // at least three cycles later, so the first visit comes after the deadlines in nearly every
  // round, and a few rounds send it early enough to meet them.
  function sync_time_t send_cycle(sync_time_t cycle);
    return cycle - 8 + sync_time_t'($urandom_range(8));
  endfunction

  // A port with no request waiting for its AW or W handshake, looked for in every cycle up to
  // `patience` cycles, or else the port with the fewest. Memory traffic keeps eight
  // transactions outstanding on every port, and a command queued behind writes whose beats the
  // unit holds back can take a hundred cycles to reach the lock engine, by which time the
  // unlinker has taken the expired nodes away.
  task automatic pick_port(int patience, output int port);
    int waited = 0;
    forever begin
      int start = $urandom_range(3);
      int fewest = 1 << 30;
      for (int offset = 0; offset < 4; offset++) begin
        int candidate = (start + offset) % 4;
        int waiting = sync.env.axi[candidate].aw_pending.size() + sync.env.axi[candidate].w_pending.size();
        if (waiting < fewest) begin
          fewest = waiting;
          port   = candidate;
        end
      end
      if (fewest == 0 || waited >= patience) begin
        if (fewest != 0) quiet_misses++;
        return;
      end
      @(negedge sync.probe.clk);
      waited++;
    end
  endtask

  // Sends a command that starts a walk, and keeps the thread models' view of the holds
  task automatic start_walk(int thread, bfa_sync_kind_e kind, int index, int port);
    bfa_axi_txn txn;
    if (kind == SyncRelease && sync.model.lock_mode[index] == LockSemaphore) begin
      units_posted[index]++;
    end else if (kind == SyncRelease) begin
      sync.threads[thread].held_lock = -1;
      sync.board.unclaim(thread, index);
    end
    starters.push_back('{thread: thread, kind: kind, index: index, sent: now()});
    txn = sync.post(thread, kind, index, NoDeadline, 0, 0, port);
    sync.env.axi[txn.port].wait_done(txn);
  endtask

  task automatic start_walk_at(sync_time_t cycle, int thread, bfa_sync_kind_e kind, int index);
    running++;
    fork
      begin
        int port;
        wait_for_cycle(cycle);
        pick_port(12, port);
        start_walk(thread, kind, index, port);
        running--;
      end
    join_none
  endtask

  // CASES
  // Each case takes its threads from `first` on: the threads that start the walks, then the
  // expired nodes, then the live waiters. The expired nodes are queued first, and the live
  // waiters only once those are linked, so every expired node is ahead of them.

  task automatic fifo_case(int first, sync_time_t cycle, bfa_lock_mode_e mode);
    int lock = new_lock();
    int skips = $urandom_range(7, 4);
    int expired_threads[$];
    lock_kind[lock] = mode == LockPriority ? "priority" : "FIFO";
    if (mode != LockFifo) make_plain(lock, mode);
    acquire_check(first, lock, StatusGranted);
    for (int index = 0; index < skips; index++) begin
      // Expired nodes at level 1 to 3 stay ahead of live ones at 0 or 1 on a priority lock
      waiter_async(first + 1 + index, lock, 0, expiring(cycle), 2'($urandom_range(3, 1)), 2);
      expired_threads.push_back(first + 1 + index);
    end
    wait_all_on_lock(expired_threads, lock, cycle - 200);
    for (int index = 0; index < 2; index++)
      waiter_async(first + 8 + index, lock, 0, cycle + 500, 2'($urandom_range(1)), $urandom_range(
                   6, 1));
    start_walk_at(send_cycle(cycle), first, SyncRelease, lock);
  endtask

  // A writer holds the lock, expired writers are queued, and a run of readers follows them,
  // with an expired member in most rounds
  task automatic reader_case(int first, sync_time_t cycle);
    int lock = new_lock();
    int skips = $urandom_range(5, 2);
    int expired_threads[$];
    lock_kind[lock] = "reader runs";
    make_plain(lock, LockReaderWriter);
    acquire_check(first, lock, StatusGranted);
    for (int index = 0; index < skips; index++) begin
      waiter_async(first + 1 + index, lock, 0, expiring(cycle), 0, 2);
      expired_threads.push_back(first + 1 + index);
    end
    wait_all_on_lock(expired_threads, lock, cycle - 200);
    if ($urandom_range(3) != 0) waiter_async(first + 6, lock, 1, expiring(cycle), 0, 2);
    for (int index = 0; index < 2; index++)
      waiter_async(first + 7 + index, lock, 1, cycle + 500, 0, $urandom_range(6, 1));
    start_walk_at(send_cycle(cycle), first, SyncRelease, lock);
  endtask

  // Two posts over the same expired nodes
  task automatic post_case(int first, sync_time_t cycle);
    int lock = new_lock();
    int skips = $urandom_range(8, 5);
    int expired_threads[$];
    lock_kind[lock] = "posts";
    make_semaphore(lock, 0);
    for (int index = 0; index < skips; index++) begin
      take_async(first + 2 + index, lock, expiring(cycle));
      expired_threads.push_back(first + 2 + index);
    end
    wait_all_on_lock(expired_threads, lock, cycle - 200);
    for (int index = 0; index < 2; index++) take_async(first + 10 + index, lock, cycle + 500);

    // The second post follows on the same port, close enough to be held while the first walk
    // visits
    running++;
    fork
      begin
        int port;
        wait_for_cycle(send_cycle(cycle));
        pick_port(12, port);
        fork
          start_walk(first, SyncRelease, lock, port);
        join_none
        repeat ($urandom_range(3)) @(negedge sync.probe.clk);
        start_walk(first + 1, SyncRelease, lock, port);
        wait fork;
        running--;
      end
    join_none
  endtask

  // Waiters on a condition variable, expired ones first and live ones behind them. The first
  // live waiter is moved onto a free mutex, so it is granted at its requeue.
  task automatic condition_case(int first, sync_time_t cycle, bit broadcast);
    int mutex = new_lock();
    int condition = new_lock();
    int starts = broadcast ? 1 : 2;
    int most = broadcast ? 5 : 6;
    int skips = $urandom_range(most, 3);
    int live = broadcast ? 3 : 2;
    int expired_threads[$];
    lock_kind[mutex] = "mutex";
    move_kind[mutex] = broadcast ? "BROADCAST" : "SIGNAL";
    make_plain(mutex, broadcast ? LockPriority : LockFifo);
    make_condition(condition, mutex);
    for (int index = 0; index < skips; index++) begin
      wait_once_async(first + starts + index, condition, expiring(cycle), 2'($urandom));
      expired_threads.push_back(first + starts + index);
    end
    wait_all_on_lock(expired_threads, condition, cycle - 200);
    for (int index = 0; index < live; index++) begin
      int thread = first + starts + most + index;
      wait_once_async(thread, condition, cycle + 500, 2'($urandom), $urandom_range(6, 1));
      wait_on_lock(thread, condition, cycle - 20);
    end
    for (int index = 0; index < starts; index++)
      start_walk_at(send_cycle(cycle), first + index, broadcast ? SyncBroadcast : SyncSignal,
                    condition);
  endtask

  // ROUND
  // The backlog expires two cycles ahead of the cases and holds the lowest thread numbers, so
  // the unlinker, which takes the lowest-numbered candidate, removes it first and leaves the
  // cases' expired nodes linked for about 64 cycles.

  task automatic round(int number);
    sync_time_t cycle = now() + sync_time_t'(setup_cycles);
    int backlog = new_lock();
    fork
      unlinker_backlog(backlog, Backlog, 0, Backlog, cycle - 2);
      fifo_case(65, cycle, LockFifo);
      fifo_case(75, cycle, LockPriority);
      reader_case(85, cycle);
      condition_case(94, cycle, 1);
      condition_case(103, cycle, 0);
      post_case(113, cycle);
    join
    wait_running();
    sync.wait_settled();

    // Time from the port to the lock engine, which the memory traffic ahead on each port sets
    foreach (starters[index]) begin
      sync_time_t accepted = accepted_at(
          starters[index].thread, starters[index].kind, starters[index].index
      );
      int latency;
      if (!bfa_report::holds(
              accepted != '1 && accepted > starters[index].sent,
              $sformatf(
                  "thread %0d %s %0d sent at %0d was never accepted",
                  starters[index].thread,
                  starters[index].kind.name(),
                  starters[index].index,
                  starters[index].sent)
          ))
        continue;
      latency = int'(accepted - starters[index].sent);
      latency_total += latency;
      latency_count++;
      if (latency > latency_most) latency_most = latency;
    end
    starters.delete();
    sync.model.accepted_log.delete();
    bfa_report::note($sformatf("round %0d done", number));
  endtask

  virtual task body(bfa_env env);
    sync_walk_board board = new(sync.model, this);
    sync.board = board;
    sync.model.keep_log = 1;
    void'($value$plusargs("rounds=%d", rounds));
    start_traffic(env, 0, 8);
    sync.wait_cycles(200);
    for (int number = 0; number < rounds; number++) round(number);
    traffic_stop = 1;
    while (traffic_running != 0) @(posedge sync.probe.clk);
    report_walks();
  endtask

  // REPORT

  function void report_walks();
    string order[$] = '{
        "posts",
        "FIFO",
        "priority",
        "reader runs",
        "SIGNAL",
        "BROADCAST",
        "mutex",
        "unlinker",
        "other"
    };
    bfa_report::figure(
        $sformatf(
        "sync_traffic_walks: %0d memory transactions alongside, %0d rounds", traffic_sent, rounds));
    if (latency_count != 0)
      bfa_report::figure($sformatf(
                         "sync_traffic_walks: walk starters took %0d cycles on average and at most %0d from their port to acceptance, %0d of %0d sent behind a queue",
                         latency_total / latency_count,
                         latency_most,
                         quiet_misses,
                         latency_count
                         ));
    foreach (order[index]) begin
      sync_walk_figure figure = figures[order[index]];
      bfa_report::figure({"sync_traffic_walks: ", figure.describe()});
      if (figure.target_skips < 0) continue;
      bfa_report::check(figure.at_target >= Several, $sformatf(
                        "%s reached k >= %0d only %0d times, %0d needed",
                        figure.name,
                        figure.target_skips,
                        figure.at_target,
                        Several
                        ));
    end
  endfunction
endclass

class sync_traffic_walk_tests;
  static function bfa_test create(string name);
    case (name)
      "sync_traffic_walks": begin
        sync_traffic_walks test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
