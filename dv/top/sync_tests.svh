// Base of the sync tests
class sync_test extends bfa_test;
  // Stray arrivals of the lock workers go to this barrier, which tests with lock workers keep disabled
  localparam int StrayBarrier = 62;

  sync_env sync;
  int running;  // background thread tasks still going
  int traffic_running;
  bit traffic_stop;
  int unsigned traffic_sent;
  string required_races[$];

  virtual task run(bfa_env env);
    sync = env.sync;
    body(env);
    wait_running();
    sync.finish();
    foreach (required_races[index])
      bfa_report::check(sync.model.race_count(required_races[index]) != 0, $sformatf(
                        "case not reached: %s", required_races[index]));
  endtask

  virtual task body(bfa_env env);
  endtask

  // TIMING

  function sync_time_t now();
    return sync.timebase();
  endfunction

  // Returns in the middle of the cycle whose timebase is `cycle`, so that a command posted
  // there has its handshakes in the next cycle
  task automatic wait_for_cycle(sync_time_t cycle);
    do @(negedge sync.probe.clk); while (sync.timebase() < cycle);
  endtask

  task automatic wait_queued(int thread);
    int waited = 0;
    while (!sync.model.linked[thread] && waited < 1000) begin
      @(posedge sync.probe.clk);
      waited++;
    end
    bfa_report::check(sync.model.linked[thread], $sformatf("thread %0d never queued", thread));
  endtask

  task automatic wait_all_queued(int threads[$]);
    foreach (threads[index]) wait_queued(threads[index]);
  endtask

  task automatic wait_running();
    while (running != 0) @(posedge sync.probe.clk);
  endtask

  function void exact_ports();
    foreach (sync.env.axi[port]) sync.env.axi[port].w_after_aw_percent = 0;
    foreach (sync.threads[thread]) sync.threads[thread].gap_max = 0;
  endfunction

  // Cycles from posting a command in the middle of a cycle to its acceptance, with nothing else
  // on the lane
  task automatic measure_latency(int thread, int lock, output int latency);
    bfa_axi_txn txn;
    sync_time_t posted;
    sync.model.keep_log = 1;
    @(negedge sync.probe.clk);
    posted = now();
    txn = sync.post(thread, SyncRelease, lock);
    sync.env.axi[txn.port].wait_done(txn);
    latency = 3;
    foreach (sync.model.accepted_log[index])
      if (sync.model.accepted_log[index].txn == txn)
        latency = int'(sync.model.accepted_log[index].accept_time - posted);
    bfa_report::note($sformatf("sync lane latency %0d cycles", latency));
  endtask

  // THREAD SEQUENCES

  task automatic acquire_check(int thread, int lock, bfa_status_state_e state, bit shared = 0,
                               sync_time_t deadline = NoDeadline, bit [1:0] level = 0);
    bfa_status_t value;
    bit lost;
    sync.threads[thread].acquire(lock, shared, deadline, level, value, lost);
    bfa_report::check(!lost && value.state == state, $sformatf(
                      "thread %0d acquire of lock %0d: %s, expected %s",
                      thread,
                      lock,
                      sync_model::status_text(
                          value
                      ),
                      state.name()
                      ));
  endtask

  task automatic release_thread(int thread);
    bfa_status_t value;
    bit lost;
    if (sync.threads[thread].held_lock < 0) begin
      bfa_report::fail($sformatf("thread %0d holds no lock to release", thread));
      return;
    end
    sync.threads[thread].release_lock(value, lost);
  endtask

  // Queues thread on lock in the background, holds the lock for `hold` cycles once granted,
  // and appends the thread to `order`
  int order[$];

  task automatic waiter_async(int thread, int lock, bit shared, sync_time_t deadline,
                              bit [1:0] level, int hold);
    running++;
    fork
      begin
        bfa_status_t value;
        bit lost;
        sync.threads[thread].acquire(lock, shared, deadline, level, value, lost);
        if (!lost && value.state == StatusGranted) begin
          order.push_back(thread);
          repeat (hold) @(posedge sync.probe.clk);
          sync.threads[thread].release_lock(value, lost);
        end
        running--;
      end
    join_none
  endtask

  task automatic waiter(int thread, int lock, bit shared, sync_time_t deadline, bit [1:0] level,
                        int hold);
    waiter_async(thread, lock, shared, deadline, level, hold);
    wait_queued(thread);
  endtask

  // Grants of one cycle are compared in thread order
  task automatic expect_order(string what, int expected[$]);
    string seen = "";
    string wanted = "";
    order.sort() with (longint'(sync.threads[item].last_wake) * 256 + longint'(item));
    foreach (order[index]) seen = {seen, $sformatf(" %0d", order[index])};
    foreach (expected[index]) wanted = {wanted, $sformatf(" %0d", expected[index])};
    bfa_report::check(seen == wanted, $sformatf("%s: grant order%s, expected%s", what, seen, wanted
                      ));
    order.delete();
  endtask

  // Expired nodes of low thread numbers on their own lock, so the unlinker is busy with them
  // for a while from `deadline` on
  task automatic unlinker_backlog(int lock, int holder, int first, int count, sync_time_t deadline);
    int members[$];
    acquire_check(holder, lock, StatusGranted);
    for (int thread = first; thread < first + count; thread++) begin
      waiter_async(thread, lock, 0, deadline, 0, 0);
      members.push_back(thread);
    end
    wait_all_queued(members);
    running++;
    fork
      begin
        // A release would start a walk, which takes the lock's nodes away from the unlinker
        while (now() < deadline + sync_time_t'(count) + 20) @(posedge sync.probe.clk);
        release_thread(holder);
        running--;
      end
    join_none
  endtask

  // MEMORY TRAFFIC

  task automatic memory_traffic(bfa_traffic traffic, int port, int depth);
    bfa_axi_manager manager = sync.env.axi[port];
    traffic_running++;
    fork
      begin
        while (!traffic_stop) begin
          bfa_axi_txn txn = traffic.next();
          while (manager.outstanding() >= depth) @(posedge manager.vif.clk);
          manager.send(txn);
          traffic_sent++;
        end
        traffic_running--;
      end
    join_none
  endtask

  task automatic start_traffic(bfa_env env, int gap_max, int depth);
    for (int port = 0; port < 4; port++) begin
      bfa_traffic traffic = new(env.model, 12, 120);
      traffic.gap_max = gap_max;
      memory_traffic(traffic, port, depth);
    end
  endtask

  // RANDOM LOCK WORK

  function sync_time_t random_deadline(int grid);
    int draw = $urandom_range(99);
    sync_time_t base = now();
    if (draw < 25) return NoDeadline;
    if (draw < 35) return base - sync_time_t'($urandom_range(60, 1));
    if (draw < 45) return base + sync_time_t'($urandom_range(12, 3));
    // Deadlines on a coarse grid expire in groups, which leaves expired nodes linked
    // ahead of live ones while the unlinker works through them
    base = base + sync_time_t'($urandom_range(220, 30));
    return grid > 1 ? base - base % sync_time_t'(grid) : base;
  endfunction

  task automatic lock_worker(int thread, int locks[$], int iterations, int hold_max, int think_max,
                             int grid, int stray_percent);
    sync_thread worker = sync.threads[thread];
    running++;
    fork
      begin
        bfa_status_t value;
        bit lost;
        bit [1:0] resp;
        for (int round = 0; round < iterations; round++) begin
          int lock = locks[$urandom_range(locks.size()-1)];
          bit shared = sync.model.lock_mode[lock] == LockReaderWriter && $urandom_range(1) == 1;
          if ($urandom_range(99) < stray_percent) begin
            case ($urandom_range(
                2
            ))
              0: worker.command(SyncRelease, lock, NoDeadline, 0, 0, resp, lost);
              1: begin
                // A reader hold taken by mistake would never be released
                if (sync.model.lock_mode[lock] == LockReaderWriter) lock = 252;
                worker.command(SyncAcquireShared, lock, random_deadline(0), 0, 0, resp, lost);
              end
              default: worker.command(SyncArrive, StrayBarrier, NoDeadline, 0, 0, resp, lost);
            endcase
            if (!lost) worker.outcome(value, lost);
            continue;
          end
          worker.acquire(lock, shared, random_deadline(grid), 2'($urandom), value, lost);
          if (lost) break;
          if (worker.held_lock >= 0) begin
            repeat ($urandom_range(hold_max, 1)) @(posedge sync.probe.clk);
            if ($urandom_range(99) < stray_percent) begin
              worker.command(SyncAcquire, worker.held_lock, NoDeadline, 0, 0, resp, lost);
              if (!lost) worker.outcome(value, lost);
            end
            worker.release_lock(value, lost);
            if (lost) break;
          end
          repeat ($urandom_range(think_max)) @(posedge sync.probe.clk);
        end
        running--;
      end
    join_none
  endtask

  task automatic barrier_worker(int thread, int barrier, int episodes, int think_max);
    sync_thread worker = sync.threads[thread];
    running++;
    fork
      begin
        bfa_status_t value;
        bit lost;
        for (int round = 0; round < episodes; round++) begin
          repeat ($urandom_range(think_max)) @(posedge sync.probe.clk);
          worker.arrive(barrier, value, lost);
          if (lost || value.state == StatusReset) break;
          bfa_report::check(
              value.state == StatusReleased && value.barrier && int'(value.index) == barrier,
              $sformatf(
              "thread %0d at barrier %0d: %s", thread, barrier, sync_model::status_text(value)));
        end
        running--;
      end
    join_none
  endtask
endclass

// FIFO hand-off to a wake pulse on one port
class sync_fifo_smoke extends sync_test;
  function new();
    min_checks = 40;
  endfunction

  virtual task body(bfa_env env);
    bfa_status_t value;
    int lock = 1;
    int threads[3] = '{0, 4, 8};

    acquire_check(0, lock, StatusGranted);
    waiter(4, lock, 0, NoDeadline, 0, 6);
    waiter(8, lock, 0, NoDeadline, 0, 6);
    sync.wait_cycles(10);
    release_thread(0);
    wait_running();
    sync.wait_settled();
    expect_order("FIFO lock", '{4, 8});

    foreach (threads[index]) begin
      sync.read_status_reg(threads[index], value);
      bfa_report::check(
          value.state == StatusIdle && int'(value.index) == lock, $sformatf(
          "thread %0d status %s at the end", threads[index], sync_model::status_text(value)));
    end
    bfa_report::check(sync.board.handoffs == 2, $sformatf(
                      "%0d hand-offs, expected 2", sync.board.handoffs));
  endtask
endclass

// Release-to-wake delay of every hand-off under full memory traffic on all four ports
class sync_handoff extends sync_test;
  int iterations = 10;

  function new();
    min_checks = 3000;
  endfunction

  // Long walks under traffic: each lock has many expired nodes ahead of one live waiter
  task automatic long_skips();
    int locks[4] = '{60, 61, 62, 63};
    int members[$];
    sync_time_t deadline;
    sync.set_lock_mode(61, LockPriority);
    sync.set_lock_mode(62, LockReaderWriter);
    foreach (locks[index]) acquire_check(index, locks[index], StatusGranted);
    deadline = now() + 500;
    for (int thread = 4; thread < 124; thread++) begin
      waiter_async(thread, locks[thread%4], 0, deadline, 0, 0);
      members.push_back(thread);
    end
    wait_all_queued(members);
    for (int thread = 124; thread < 128; thread++)
      waiter(thread, locks[thread%4], 0, NoDeadline, 0, 2);
    wait_for_cycle(deadline);
    foreach (locks[index]) begin
      sync.threads[index].held_lock = -1;
      sync.board.unclaim(index, locks[index]);
      void'(sync.post(index, SyncRelease, locks[index]));
    end
    wait_running();
  endtask

  virtual task body(bfa_env env);
    int locks[$] = '{3, 17, 42, 99, 128, 200, 231, 255};
    void'($value$plusargs("iterations=%d", iterations));
    sync.set_lock_mode(128, LockPriority);
    sync.set_lock_mode(200, LockPriority);
    sync.set_lock_mode(231, LockReaderWriter);
    sync.set_lock_mode(255, LockReaderWriter);
    start_traffic(env, 0, 8);
    sync.wait_cycles(200);
    for (int thread = 0; thread < 128; thread++)
      lock_worker(thread, locks, iterations, 40, 30, 64, 0);
    wait_running();
    long_skips();
    traffic_stop = 1;
    while (traffic_running != 0) @(posedge sync.probe.clk);
    bfa_report::figure($sformatf("sync_handoff: %0d memory transactions alongside", traffic_sent));
    bfa_report::check(sync.board.handoffs >= 200, $sformatf(
                      "only %0d hand-offs measured", sync.board.handoffs));
    bfa_report::check(sync.board.longest_skip >= 3, $sformatf(
                      "longest skip only %0d nodes", sync.board.longest_skip));
  endtask
endclass

// Timeouts: all 128 at once, and a release meeting the head waiter's deadline
class sync_timeout extends sync_test;
  function new();
    min_checks = 600;
    required_races = '{
        "expire_all_threads",
        "release_at_head_deadline_minus_3",
        "release_at_head_deadline_minus_2",
        "release_at_head_deadline_plus_2",
        "held at S0 (own node)",
        "queued_expiring_within_two"
    };
  endfunction

  task automatic all_expire();
    sync_time_t deadline;
    int locks[3] = '{10, 11, 12};
    int members[$];
    sync.set_lock_mode(11, LockPriority);
    sync.set_lock_mode(12, LockReaderWriter);
    acquire_check(0, 10, StatusGranted);
    acquire_check(1, 11, StatusGranted);
    acquire_check(2, 12, StatusGranted);
    deadline = now() + 600;
    for (int thread = 0; thread < 128; thread++) begin
      int lock = locks[(thread+1)%3];
      waiter_async(thread, lock, lock == 12 && thread % 2 == 0, deadline, 2'(thread), 0);
      members.push_back(thread);
    end
    wait_all_queued(members);
    wait_running();
    bfa_report::check(sync.board.timeout_wakes >= 128, $sformatf(
                      "%0d timeouts", sync.board.timeout_wakes));

    // The holders still hold, and their releases walk past the expired nodes
    for (int thread = 0; thread < 3; thread++) begin
      sync.threads[thread].held_lock = locks[thread];
      release_thread(thread);
    end
    sync.wait_settled();
  endtask

  // Threads that acquire again as soon as they read TIMEOUT wait at S0 until the unlinker has
  // taken their old nodes, which it does first
  task automatic acquire_after_timeout();
    sync_time_t deadline;
    int members[$];
    acquire_check(0, 14, StatusGranted);
    deadline = now() + 300;
    // Lower-numbered nodes expiring with them keep the unlinker busy
    unlinker_backlog(16, 1, 10, 50, deadline);
    for (int thread = 90; thread < 128; thread++) begin
      automatic int member = thread;
      members.push_back(member);
      running++;
      fork
        begin
          bfa_status_t value;
          bit lost;
          sync.threads[member].acquire(14, 0, deadline, 0, value, lost);
          if (!lost && value.state == StatusTimeout)
            sync.threads[member].acquire(15, 0, NoDeadline, 0, value, lost);
          if (!lost && value.state == StatusGranted) sync.threads[member].release_lock(value, lost);
          running--;
        end
      join_none
    end
    wait_all_queued(members);
    wait_running();
    release_thread(0);
    sync.wait_settled();
  endtask

  // Head waiter with deadline D, and a release accepted at D + offset
  task automatic release_against_deadline(int offset, int latency);
    sync_time_t deadline;
    int lock = 20;
    acquire_check(5, lock, StatusGranted);
    deadline = now() + 200;
    waiter(127, lock, 0, deadline, 0, 3);
    waiter(126, lock, 0, NoDeadline, 0, 3);
    // Low-numbered nodes expiring just before keep the head linked past its deadline
    unlinker_backlog(21, 6, 30, 40, deadline - 1);
    wait_for_cycle(deadline + sync_time_t'(offset) - sync_time_t'(latency));
    sync.threads[5].held_lock = -1;
    sync.board.unclaim(5, lock);
    void'(sync.post(5, SyncRelease, lock));
    wait_running();
    sync.wait_settled();
  endtask

  // An acquire whose deadline is one or two ahead at S1
  task automatic short_deadline(int ahead, int latency);
    int lock = 22;
    int until_s1 = latency + 1;
    sync_time_t posted;
    acquire_check(7, lock, StatusGranted);
    @(negedge sync.probe.clk);
    posted = now() + sync_time_t'(until_s1);
    waiter(9, lock, 0, posted + sync_time_t'(ahead), 0, 0);
    wait_running();
    release_thread(7);
    sync.wait_settled();
  endtask

  virtual task body(bfa_env env);
    int latency;
    exact_ports();
    all_expire();
    acquire_after_timeout();
    measure_latency(5, 19, latency);
    for (int offset = -4; offset <= 3; offset++) release_against_deadline(offset, latency);
    short_deadline(1, latency);
    short_deadline(2, latency);
  endtask
endclass

// Priority and reader-writer locks, and the cases the review settled
class sync_modes extends sync_test;
  function new();
    min_checks = 400;
    required_races = '{
        "inserted_ahead_of_walk",
        "runs_merged",
        "unlinker_started_handoff",
        "reader_run_woken_together",
        "held at S0 (walkers)",
        "writer_blocked_by_readers",
        "unlinker_stopped_by_walkers"
    };
  endfunction

  task automatic priority_order();
    int lock = 30;
    sync.set_lock_mode(lock, LockPriority);
    acquire_check(1, lock, StatusGranted);
    waiter(2, lock, 0, NoDeadline, 0, 2);
    waiter(3, lock, 0, NoDeadline, 2, 2);
    waiter(5, lock, 0, NoDeadline, 2, 2);
    waiter(6, lock, 0, NoDeadline, 3, 2);
    waiter(7, lock, 0, NoDeadline, 1, 2);
    release_thread(1);
    wait_running();
    expect_order("priority lock", '{6, 3, 5, 7, 2});
    sync.wait_settled();
  endtask

  // A waiter queued ahead of the node that a running walk visits next
  task automatic insert_during_walk(bit expiring, int latency);
    int lock = 31;
    sync_time_t deadline;
    sync.set_lock_mode(lock, LockPriority);
    acquire_check(40, lock, StatusGranted);
    deadline = now() + 300;
    for (int thread = 120; thread < 127; thread++) waiter(thread, lock, 0, deadline, 1, 0);
    waiter(127, lock, 0, NoDeadline, 0, 2);
    unlinker_backlog(32, 41, 10, 30, deadline - 1);
    wait_for_cycle(deadline + 2);

    // Both in one cycle, on ports 0 and 2: the release goes first, and the acquire reaches
    // S1 in the cycle of the walk's first visit
    sync.threads[40].held_lock = -1;
    sync.board.unclaim(40, lock);
    void'(sync.post(40, SyncRelease, lock));
    // Accepted one cycle after the release, so D is one cycle past its S1
    if (expiring) waiter(50, lock, 0, now() + sync_time_t'(latency) + 3, 3, 2);
    else waiter(50, lock, 0, NoDeadline, 3, 2);
    wait_running();
    if (expiring) expect_order("expired insert skipped", '{127});
    else expect_order("insert granted", '{50, 127});
    sync.wait_settled();
  endtask

  task automatic reader_set_errors();
    int lock = 40;
    sync.set_lock_mode(lock, LockReaderWriter);
    acquire_check(60, lock, StatusGranted, 1);
    acquire_check(61, lock, StatusGranted, 1);
    sync.raw_command(62, SyncRelease, lock);
    sync.raw_command(60, SyncAcquire, lock);
    sync.raw_command(61, SyncAcquireShared, lock);
    sync.raw_command(63, SyncAcquireShared, 41);
    release_thread(60);
    release_thread(61);
    sync.wait_settled();
  endtask

  // A writer that times out between two reader runs: the unlinker merges the runs
  task automatic merged_runs();
    int lock = 41;
    sync_time_t deadline;
    sync.set_lock_mode(lock, LockReaderWriter);
    acquire_check(64, lock, StatusGranted);
    deadline = now() + 120;
    waiter(65, lock, 1, NoDeadline, 0, 4);
    waiter(66, lock, 0, deadline, 0, 4);
    waiter(67, lock, 1, NoDeadline, 0, 4);
    waiter(68, lock, 1, NoDeadline, 0, 4);
    wait_for_cycle(deadline + 10);
    release_thread(64);
    wait_running();
    expect_order("merged runs", '{65, 67, 68});
    sync.wait_settled();
  endtask

  // A grant that takes a writer from between two runs leaves them separate
  task automatic separate_runs();
    int lock = 42;
    sync_time_t deadline;
    sync.set_lock_mode(lock, LockReaderWriter);
    acquire_check(70, lock, StatusGranted);
    deadline = now() + 300;
    waiter(126, lock, 1, deadline, 0, 4);
    waiter(71, lock, 0, NoDeadline, 0, 6);
    waiter(72, lock, 1, NoDeadline, 0, 4);
    waiter(73, lock, 1, NoDeadline, 0, 4);
    unlinker_backlog(43, 74, 0, 40, deadline - 1);
    wait_for_cycle(deadline + 2);
    release_thread(70);
    wait_running();
    expect_order("separate runs", '{71, 72, 73});
    sync.wait_settled();
  endtask

  // The unlinker takes the first node of a reader-held lock and lets the readers behind it in
  task automatic reader_becomes_first();
    int lock = 44;
    sync_time_t deadline;
    sync.set_lock_mode(lock, LockReaderWriter);
    acquire_check(80, lock, StatusGranted, 1);
    deadline = now() + 100;
    waiter(81, lock, 0, deadline, 0, 2);
    waiter(82, lock, 1, NoDeadline, 0, 2);
    waiter(83, lock, 1, NoDeadline, 0, 2);
    wait_running();
    expect_order("readers after an expired writer", '{82, 83});
    release_thread(80);
    sync.wait_settled();
  endtask

  // The unlinker opens a hand-off that skips an expired reader and stops at a writer, because
  // readers still hold the lock
  task automatic writer_blocked();
    int lock = 48;
    sync_time_t deadline;
    sync.set_lock_mode(lock, LockReaderWriter);
    acquire_check(84, lock, StatusGranted, 1);
    deadline = now() + 100;
    waiter(85, lock, 0, deadline, 0, 2);
    waiter(86, lock, 1, deadline, 0, 2);
    waiter(87, lock, 0, NoDeadline, 0, 2);
    wait_for_cycle(deadline + 20);
    release_thread(84);
    wait_running();
    expect_order("writer behind readers", '{87});
    sync.wait_settled();
  endtask

  // Readers queued together wake together, and a writer behind them waits for all of them
  task automatic reader_runs();
    int lock = 45;
    sync.set_lock_mode(lock, LockReaderWriter);
    acquire_check(90, lock, StatusGranted);
    waiter(91, lock, 1, NoDeadline, 0, 10);
    waiter(92, lock, 1, NoDeadline, 0, 20);
    waiter(93, lock, 1, NoDeadline, 0, 5);
    waiter(94, lock, 0, NoDeadline, 0, 5);
    waiter(95, lock, 1, NoDeadline, 0, 5);
    release_thread(90);
    wait_running();
    expect_order("reader runs", '{91, 92, 93, 94, 95});
    sync.wait_settled();
  endtask

  // A wake between reading WAITING and going to sleep is kept by the wake-pending bit
  task automatic wake_before_sleep();
    int lock = 46;
    sync_thread waiting = sync.threads[101];
    int previous = waiting.wakes;
    bfa_status_t value;
    bit [1:0] resp;
    bit lost;
    acquire_check(100, lock, StatusGranted);
    waiting.wake_pending = 0;
    waiting.command(SyncAcquire, lock, NoDeadline, 0, 0, resp, lost);
    waiting.read_status(value, lost);
    bfa_report::check(value.state == StatusWaiting, "waiter did not read WAITING");
    release_thread(100);
    // The core is slow to reach its sleep, and the wake comes in between
    repeat (30) @(posedge sync.probe.clk);
    bfa_report::check(waiting.wake_pending, "wake did not arrive before the sleep");
    waiting.sleep();
    waiting.read_status(value, lost);
    bfa_report::check(value.state == StatusGranted, "waiter not granted after its wake");
    waiting.held_lock = lock;
    release_thread(101);
    bfa_report::check(waiting.wakes == previous + 1, "waiter woken more than once");
    sync.wait_settled();
  endtask

  // Rejected commands. A rejection overwrites the status of a waiting thread, but the thread
  // stays waiting and its wake still comes.
  task automatic rejections();
    acquire_check(102, 47, StatusGranted);
    sync.raw_command(103, SyncAcquireShared, 47);
    sync.raw_command(102, SyncAcquire, 47);
    sync.raw_command(103, SyncRelease, 48);
    sync.raw_command(104, SyncAcquire, 47);
    sync.raw_command(104, SyncRelease, 47);
    sync.raw_command(104, SyncArrive, 0);
    release_thread(102);
    sync.wait_settled();
    sync.raw_command(104, SyncRelease, 47);
    sync.wait_settled();
  endtask

  // Four locks with long walks: the fourth release waits at S0 for a walker
  task automatic walker_hold(int latency);
    sync_time_t deadline;
    int locks[4] = '{50, 51, 52, 53};
    int members[$];
    foreach (locks[index]) acquire_check(index, locks[index], StatusGranted);
    deadline = now() + 400;
    for (int thread = 4; thread < 104; thread++) begin
      waiter_async(thread, locks[thread%4], 0, deadline, 0, 0);
      members.push_back(thread);
    end
    wait_all_queued(members);
    wait_for_cycle(deadline - sync_time_t'(latency) + 1);
    foreach (locks[index]) begin
      sync.threads[index].held_lock = -1;
      sync.board.unclaim(index, locks[index]);
      void'(sync.post(index, SyncRelease, locks[index]));
    end
    wait_running();
    sync.wait_settled();
  endtask

  // Three walks visit and a fourth release is in S1, so the unlinker takes no node. The third
  // walk is one that the unlinker itself started on a reader-held lock one cycle earlier. A
  // fifth lock shows it: its live waiter is reached past exactly the expired nodes left linked.
  task automatic unlinker_walker_limit(int latency);
    int locks[3] = '{55, 56, 57};
    int reader_lock = 58;
    int spare_lock = 59;
    int members[$];
    sync_time_t deadline;
    sync.set_lock_mode(reader_lock, LockReaderWriter);
    foreach (locks[index]) acquire_check(index, locks[index], StatusGranted);
    acquire_check(3, reader_lock, StatusGranted, 1);
    acquire_check(6, spare_lock, StatusGranted);
    deadline = now() + 500;
    waiter(4, reader_lock, 0, deadline, 0, 0);
    waiter(5, reader_lock, 1, NoDeadline, 0, 2);
    for (int thread = 10; thread < 110; thread++) begin
      waiter_async(thread, thread < 70 ? locks[thread%3] : spare_lock, 0, deadline, 0, 0);
      members.push_back(thread);
    end
    wait_all_queued(members);
    waiter(110, spare_lock, 0, NoDeadline, 0, 2);
    for (int index = 0; index < 3; index++) begin
      wait_for_cycle(deadline - sync_time_t'(latency) - 2 + sync_time_t'(index));
      sync.threads[index].held_lock = -1;
      sync.board.unclaim(index, locks[index]);
      void'(sync.post(index, SyncRelease, locks[index]));
    end
    sync.threads[6].held_lock = -1;
    sync.board.unclaim(6, spare_lock);
    void'(sync.post(6, SyncRelease, spare_lock));
    wait_running();
    release_thread(3);
    sync.wait_settled();
  endtask

  virtual task body(bfa_env env);
    int latency;
    exact_ports();
    measure_latency(10, 54, latency);
    priority_order();
    insert_during_walk(0, latency);
    insert_during_walk(1, latency);
    reader_set_errors();
    merged_runs();
    separate_runs();
    reader_becomes_first();
    writer_blocked();
    reader_runs();
    wake_before_sleep();
    rejections();
    walker_hold(latency);
    unlinker_walker_limit(latency);
  endtask
endclass

// Counting and timed barriers
class sync_barrier extends sync_test;
  function new();
    min_checks = 600;
    required_races = '{
        "timed_release_at_r",
        "timed_release_at_arrival",
        "arrived_while_release_pending",
        "two_episodes_pending",
        "sense_release_still_pending",
        "barrier_write_busy"
    };
  endfunction

  task automatic group(int barrier, int first, int count, int episodes, int think_max);
    for (int thread = first; thread < first + count; thread++)
      barrier_worker(thread, barrier, episodes, think_max);
  endtask

  virtual task body(bfa_env env);
    sync_time_t release_time;
    bit [31:0] data;
    bit error;

    // Counting barrier of two, as in the example
    sync.set_barrier(3, 1, 0, 2);
    barrier_worker(4, 3, 1, 0);
    sync.wait_cycles(2);
    barrier_worker(9, 3, 1, 0);
    wait_running();

    // A counting barrier of one wakes three cycles after acceptance, often before B
    sync.set_barrier(4, 1, 0, 1);
    barrier_worker(12, 4, 4, 3);
    wait_running();

    // Timed barrier: two episodes that arrive before R, then a late one. R moves by P as each
    // episode closes.
    release_time = now() + 300;
    sync.set_barrier(5, 1, 1, 4, release_time, 100);
    group(5, 16, 4, 2, 30);
    wait_running();
    wait_for_cycle(release_time + 350);
    group(5, 16, 4, 1, 5);
    wait_running();
    sync.apb_read(sync.barrier_reg(5, RegBarrierReleaseLow), data, error);
    sync.apb_read(sync.barrier_reg(5, RegBarrierReleaseHigh), data, error);

    // A busy barrier refuses configuration
    barrier_worker(16, 5, 1, 0);
    while (sync.model.bar_arrived[5] == 0) @(posedge sync.probe.clk);
    sync.apb_write(sync.barrier_reg(5, RegBarrierPeriodLow), 32'd50, error);
    sync.apb_write(sync.barrier_reg(5, RegBarrierConfig), sync_env::barrier_config(1, 1, 4), error);
    sync.apb_read(sync.barrier_reg(5, RegBarrierState), data, error);
    group(5, 17, 3, 1, 5);
    while (!sync.model.release_pending(5)) @(posedge sync.probe.clk);
    sync.apb_write(sync.barrier_reg(5, RegBarrierReleaseLow), 32'd0, error);
    wait_running();

    // Participant counts of 0 and 129 are refused
    sync.apb_write(sync.barrier_reg(6, RegBarrierConfig), sync_env::barrier_config(1, 0, 0), error);
    sync.apb_write(sync.barrier_reg(6, RegBarrierConfig), sync_env::barrier_config(1, 0, 129),
                   error);

    // Wrong sense, disabled barrier and barrier numbers past the last
    sync.set_barrier(7, 1, 0, 2);
    sync.raw_command(20, SyncArrive, 7, NoDeadline, 0, 1);
    sync.raw_command(21, SyncArrive, 6);
    sync.raw_command(22, SyncArrive, 64);
    sync.raw_command(23, SyncArrive, 255);
    sync.wait_settled();

    // Every thread in one episode wakes in one cycle
    sync.set_barrier(8, 1, 0, 128);
    group(8, 0, 128, 1, 20);
    wait_running();
    bfa_report::check(sync.board.most_woken == 128, $sformatf(
                      "at most %0d threads woke together", sync.board.most_woken));

    // A second episode closes while the first release waits for R. Each wakes its own threads
    // at its own time, and an ARRIVE whose sense still has a release pending is refused.
    release_time = now() + 150;
    sync.set_barrier(9, 1, 1, 2, release_time, 40);
    group(9, 30, 2, 1, 0);
    while (!sync.model.release_pending(9)) @(posedge sync.probe.clk);
    sync.threads[32].sense[9] = 1;
    sync.threads[33].sense[9] = 1;
    group(9, 32, 2, 1, 0);
    while (!sync.model.bar_pending[9][1]) @(posedge sync.probe.clk);
    sync.raw_command(34, SyncArrive, 9, NoDeadline, 0, 0);
    wait_running();

    // Back-to-back arrivals at a counting barrier of one from four ports in one cycle
    sync.set_barrier(10, 1, 0, 1);
    foreach (sync.env.axi[port])
      void'(sync.post(36 + port, SyncArrive, 10, NoDeadline, 0, port == 1));
    foreach (sync.env.axi[port]) sync.env.axi[port].wait_idle();
    sync.wait_settled();
  endtask
endclass

// Reset while threads sleep, and commands in the first cycle after it
class sync_reset extends sync_test;
  function new();
    min_checks = 300;
  endfunction

  task automatic release_all(int first, int last);
    bit holding;
    do begin
      sync.wait_cycles(20);
      holding = 0;
      for (int thread = first; thread <= last; thread++) begin
        foreach (sync.model.holder[lock]) begin
          if (sync.model.holder[lock] != thread) continue;
          sync.raw_command(thread, SyncRelease, lock);
          holding = 1;
        end
      end
    end while (holding);
    sync.wait_settled();
  endtask

  virtual task body(bfa_env env);
    bfa_axi_txn first[$];
    bit [31:0] data;
    bit error;
    int unsigned woken_before[128];

    sync.set_lock_mode(61, LockReaderWriter);
    sync.set_lock_mode(62, LockPriority);
    sync.set_barrier(11, 1, 0, 40);
    acquire_check(0, 60, StatusGranted);
    acquire_check(1, 61, StatusGranted);
    acquire_check(2, 62, StatusGranted);
    for (int thread = 3; thread < 60; thread++)
      waiter_async(thread, 60 + thread % 3, thread % 3 == 1 && thread % 2 == 0,
                   thread % 5 == 0 ? now() + 2000 : NoDeadline, 2'(thread), 0);
    for (int thread = 60; thread < 90; thread++) barrier_worker(thread, 11, 1, 0);
    sync.wait_cycles(150);
    foreach (woken_before[thread]) woken_before[thread] = sync.threads[thread].wakes;

    // Reset in mid-operation. Commands and status reads issued during reset are presented
    // in the first cycle after it, where AW and AR are taken.
    env.assert_reset();
    foreach (sync.env.axi[port]) sync.env.axi[port].w_after_aw_percent = 0;
    for (int thread = 100; thread < 108; thread++) begin
      bfa_axi_txn txn;
      if (thread < 104) begin
        txn = sync.threads[thread].command_txn(SyncAcquire, 70 + thread % 2);
        txn.data_delay[0] = 0;
      end else begin
        txn = sync.env.axi[0].make_read(sync.cfg.sync_base + 44'(16 * thread), 1, 3'd2);
        txn.user = UserWidth'(thread);
      end
      txn.addr_delay = 0;
      sync.env.axi[thread%4].send(txn);
      first.push_back(txn);
    end
    env.release_reset(3);
    wait_running();

    foreach (woken_before[thread])
      bfa_report::check(sync.threads[thread].wakes > woken_before[thread], $sformatf(
                        "thread %0d not woken by reset", thread));
    foreach (first[index]) begin
      longint handshake;
      sync.env.axi[first[index].port].wait_done(first[index]);
      handshake = first[index].addr_cycle;
      bfa_report::check(env.taken_after_reset(handshake), $sformatf(
                        "%s: handshake in cycle %0d, not the second after reset (first %0d)",
                        first[index].describe(),
                        handshake,
                        env.first_cycle
                        ));
    end

    // Every status reads RESET, lock modes are FIFO again and barriers disabled
    for (int thread = 0; thread < 100; thread++) begin
      bfa_status_t value;
      bit lost;
      sync.threads[thread].read_status(value, lost);
      bfa_report::check(value == '0, $sformatf(
                        "thread %0d reads %s after reset", thread, sync_model::status_text(value)));
    end
    sync.apb_read(16'(RegLockModeBase + 4 * 61), data, error);
    sync.apb_read(sync.barrier_reg(11, RegBarrierConfig), data, error);
    sync.apb_read(sync.barrier_reg(11, RegBarrierState), data, error);

    // The unit works as before
    release_all(100, 103);
    acquire_check(0, 60, StatusGranted);
    waiter(4, 60, 0, NoDeadline, 0, 1);
    release_thread(0);
    wait_running();
    traffic_reset(env);
  endtask

  // Reset in the middle of random lock traffic and memory traffic. The workers carry on after
  // it with modes back at FIFO.
  task automatic traffic_reset(bfa_env env);
    int locks[$] = '{5, 6, 7, 8};
    sync.set_lock_mode(7, LockPriority);
    sync.set_lock_mode(8, LockReaderWriter);
    start_traffic(env, 2, 4);
    for (int thread = 0; thread < 128; thread++) lock_worker(thread, locks, 12, 30, 30, 16, 4);
    sync.wait_cycles($urandom_range(1500, 800));
    env.reset(4);
    wait_running();
    traffic_stop = 1;
    while (traffic_running != 0) @(posedge sync.probe.clk);
  endtask
endclass

// Registers, refused writes and error capture
class sync_regs extends sync_test;
  function new();
    min_checks = 250;
  endfunction

  task automatic read(bit [15:0] addr);
    bit [31:0] data;
    bit error;
    sync.apb_read(addr, data, error);
  endtask

  task automatic write(bit [15:0] addr, bit [31:0] data);
    bit error;
    sync.apb_write(addr, data, error);
  endtask

  // Waits past the cycles in which an error may or may not show yet
  task automatic settle_errors();
    sync.wait_cycles(6);
  endtask

  task automatic sync_access(int port, bit write_kind, bit [AddrWidth-1:0] addr, int len,
                             bit [15:0] strobe, bit [5:0] atop = 0);
    bfa_axi_txn txn = new();
    txn.write = write_kind;
    txn.addr  = addr;
    txn.len   = 8'(len);
    txn.size  = 3'd4;
    txn.atop  = atop;
    if (write_kind) begin
      for (int beat = 0; beat <= len; beat++) begin
        txn.wdata.push_back(bfa_traffic::random_beat());
        txn.wstrb.push_back(strobe);
      end
    end
    sync.env.axi[port].run(txn);
    settle_errors();
  endtask

  virtual task body(bfa_env env);
    bit [15:0] unmapped[$] = '{
        16'h0004,
        16'h0008,
        16'h001C,
        16'h002C,
        16'h0200,
        16'h0A00,
        16'h1018,
        16'h101C,
        16'h17F8,
        16'h1800,
        16'hFFFC
    };
    bit [15:0] errors[6] = '{
        RegErrStatus,
        RegErrEnable,
        RegErrCount,
        RegErrInfo,
        RegErrAddrLow,
        RegErrAddrHigh
    };
    int locks[5] = '{0, 1, 77, 254, 255};
    bit error;
    read(RegId);
    foreach (errors[index]) read(errors[index]);

    // Pages
    for (int index = 0; index < 8; index++) begin
      bit [31:0] pattern = $urandom;
      write(16'(RegPageBase + 4 * index), pattern);
      for (int page = 0; page < 32; page++)
      env.model.set_page(32 * index + page, pattern[page], env.cycle);
      read(16'(RegPageBase + 4 * index));
    end
    for (int index = 0; index < 8; index++) begin
      write(16'(RegPageBase + 4 * index), 32'h0);
      for (int page = 0; page < 32; page++) env.model.set_page(32 * index + page, 0, env.cycle);
    end

    // Lock modes, the reserved value, partial strobes and a busy lock
    foreach (locks[index]) begin
      bit [15:0] addr = 16'(RegLockModeBase + 4 * locks[index]);
      write(addr, 32'hFFFF_FFF0 | 32'(index % 3));
      read(addr);
      write(addr, 32'(5 + index % 3));
      read(addr);
      sync.apb_write_strobes(addr, 32'd1, 4'b0001, error);
      read(addr);
      write(addr, 32'd0);
    end
    foreach (errors[index]) read(errors[index]);
    acquire_check(3, 80, StatusGranted);
    write(16'(RegLockModeBase + 4 * 80), 32'd1);
    write(16'(RegLockModeBase + 4 * 80), 32'd7);
    waiter(4, 80, 0, now() + 40, 0, 0);
    release_thread(3);
    write(16'(RegLockModeBase + 4 * 80), 32'd1);
    wait_running();
    sync.wait_settled();
    write(16'(RegLockModeBase + 4 * 80), 32'd1);
    read(16'(RegLockModeBase + 4 * 80));

    // Read-only registers refuse writes
    write(RegId, 32'h0);
    write(RegErrAddrLow, 32'h0);
    write(RegErrAddrHigh, 32'h0);
    write(16'(RegStatusBase + 4 * 3), 32'hFFFF_FFFF);
    write(sync.barrier_reg(63, RegBarrierState), 32'hFFFF_FFFF);
    read(16'(RegStatusBase + 4 * 3));
    read(16'(RegStatusBase + 4 * 127));

    // Barrier registers, with the shared staging of R's low half
    write(sync.barrier_reg(63, RegBarrierReleaseLow), 32'h1234_5678);
    write(sync.barrier_reg(62, RegBarrierReleaseHigh), 32'h0000_00AB);
    write(sync.barrier_reg(63, RegBarrierReleaseHigh), 32'h0000_00CD);
    write(sync.barrier_reg(63, RegBarrierPeriodLow), 32'hDEAD_BEEF);
    write(sync.barrier_reg(63, RegBarrierPeriodHigh), 32'h0000_0001);
    write(sync.barrier_reg(63, RegBarrierConfig), 32'hFFFF_FFFF);
    write(sync.barrier_reg(63, RegBarrierConfig), sync_env::barrier_config(1, 1, 128
          ) | 32'h00FF_0F00);
    for (int offset = 0; offset < 24; offset += 4) begin
      read(sync.barrier_reg(63, 5'(offset)));
      read(sync.barrier_reg(62, 5'(offset)));
    end
    write(sync.barrier_reg(62, RegBarrierConfig), sync_env::barrier_config(1, 0, 0));
    write(sync.barrier_reg(62, RegBarrierConfig), sync_env::barrier_config(1, 0, 129));
    write(sync.barrier_reg(62, RegBarrierConfig), sync_env::barrier_config(0, 0, 0));
    write(sync.barrier_reg(63, RegBarrierConfig), sync_env::barrier_config(0, 0, 0));

    // Unmapped offsets
    foreach (unmapped[index]) begin
      read(unmapped[index]);
      write(unmapped[index], 32'hFFFF_FFFF);
    end
    foreach (errors[index]) read(errors[index]);

    // W1C, record clearing, count clearing and the interrupt
    write(RegErrStatus, 32'h0000_0000);
    read(RegErrStatus);
    write(RegErrEnable, 32'h0000_001F);
    read(RegErrEnable);
    sync.wait_cycles(3);
    write(RegErrStatus, 32'h0000_0008);
    read(RegErrStatus);
    write(RegErrInfo, 32'h7FFF_FFFF);
    read(RegErrInfo);
    write(RegErrInfo, 32'h8000_0000);
    read(RegErrInfo);
    read(RegErrAddrLow);
    write(RegErrCount, 32'h0);
    read(RegErrCount);

    // Sync, access and decode errors, each captured with its source and address
    sync.raw_command(17, SyncRelease, 200);
    settle_errors();
    foreach (errors[index]) read(errors[index]);
    write(RegErrInfo, 32'h8000_0000);
    write(RegErrStatus, 32'h0000_001F);
    sync_access(2, 1, sync.cfg.sync_base + 44'h0120, 0, 16'h00FF);
    foreach (errors[index]) read(errors[index]);
    write(RegErrInfo, 32'h8000_0000);
    sync_access(1, 0, sync.cfg.sync_base + 44'h0200, 1, 16'h0);
    read(RegErrInfo);
    read(RegErrAddrLow);
    write(RegErrInfo, 32'h8000_0000);
    sync_access(3, 1, sync.cfg.sync_base + 44'h0300, 0, 16'hFFFF, {AtopLoad, 4'h0});
    read(RegErrInfo);
    write(RegErrInfo, 32'h8000_0000);
    sync_access(0, 1, 44'h000_2000_0040, 0, 16'hFFFF);
    foreach (errors[index]) read(errors[index]);
    sync_access(0, 0, 44'h000_2000_0080, 0, 16'h0);
    foreach (errors[index]) read(errors[index]);
    write(RegErrEnable, 32'h0000_0004);
    sync.wait_cycles(3);
    write(RegErrStatus, 32'h0000_001B);
    sync.wait_cycles(3);
    write(RegErrStatus, 32'h0000_0004);
    sync.wait_cycles(3);
    write(RegErrEnable, 32'h0);
    read(RegErrStatus);
  endtask
endclass

// Long random mix on a few locks and barriers in every mode
class sync_random extends sync_test;
  int iterations = 24;
  int episodes   = 10;

  function new();
    min_checks = 4000;
  endfunction

  task automatic register_poker();
    running++;
    fork
      begin
        bit [31:0] data;
        bit error;
        int locks[6] = '{5, 6, 7, 8, 9, 10};
        while (running > 1) begin
          int lock = locks[$urandom_range(5)];
          int barrier = $urandom_range(4);
          repeat ($urandom_range(40, 5)) @(posedge sync.probe.clk);
          case ($urandom_range(
              6
          ))
            // The mode a lock already has, to test the busy check without changing behaviour
            0: sync.apb_write(16'(RegLockModeBase + 4 * lock), sync.model.lock_config(lock), error);
            1: sync.apb_read(sync.barrier_reg(barrier, RegBarrierState), data, error);
            2:
            sync.apb_write(sync.barrier_reg(barrier, RegBarrierConfig), sync_env::barrier_config(
                           sync.model.bar_enable[barrier],
                           sync.model.bar_timed[barrier],
                           int'(sync.model.bar_participants[barrier])
                           ), error);
            3:
            sync.apb_read(sync.barrier_reg(barrier, 5'($urandom_range(1) * 4) + RegBarrierReleaseLow
                          ), data, error);
            4: sync.apb_read(16'(RegErrStatus + 4 * $urandom_range(2)), data, error);
            default: sync.apb_read(16'(RegStatusBase + 4 * $urandom_range(127)), data, error);
          endcase
        end
        running--;
      end
    join_none
  endtask

  virtual task body(bfa_env env);
    int locks[$] = '{5, 6, 7, 8, 9, 10};
    void'($value$plusargs("iterations=%d", iterations));
    void'($value$plusargs("episodes=%d", episodes));
    env.set_backpressure(80, 3);
    sync.set_lock_mode(7, LockPriority);
    sync.set_lock_mode(8, LockPriority);
    sync.set_lock_mode(9, LockReaderWriter);
    sync.set_lock_mode(10, LockReaderWriter);
    sync.set_barrier(0, 1, 0, 8);
    sync.set_barrier(1, 1, 1, 8, now() + 400, 97);
    sync.set_barrier(2, 1, 0, 1);
    sync.set_barrier(3, 1, 1, 4, now() + 100, 31);
    sync.set_barrier(4, 1, 0, 11);

    for (int thread = 0; thread < 96; thread++)
      lock_worker(thread, locks, iterations, 30, 40, 16, 4);
    group(0, 96, 8);
    group(1, 104, 8);
    barrier_worker(112, 2, episodes * 2, 10);
    group(3, 113, 4);
    group(4, 117, 11);
    register_poker();
    wait_running();
  endtask

  task automatic group(int barrier, int first, int count);
    for (int thread = first; thread < first + count; thread++)
      barrier_worker(thread, barrier, episodes, 40);
  endtask
endclass

// An ARRIVE sent right behind an acquire of the same thread waits one cycle at the barrier unit
class sync_arrive_behind_acquire extends sync_test;
  function new();
    min_checks = 100;
    required_races = '{"held at S0 (own acquire in S1)"};
  endfunction

  // ACQUIRE and ARRIVE of one thread posted in one cycle on ports 0 and 1, so the lane takes
  // them one behind the other
  task automatic back_to_back(int thread, int lock, int barrier);
    bfa_axi_txn acquire;
    bfa_axi_txn arrive;
    @(negedge sync.probe.clk);
    acquire = sync.post(thread, SyncAcquire, lock, NoDeadline, 0, 0, 0);
    arrive  = sync.post(thread, SyncArrive, barrier, NoDeadline, 0, 0, 1);
    sync.env.axi[acquire.port].wait_done(acquire);
    sync.env.axi[arrive.port].wait_done(arrive);
  endtask

  virtual task body(bfa_env env);
    exact_ports();
    sync.set_barrier(0, 1, 0, 1);

    // The acquire queues, so the ARRIVE finds its thread waiting and is rejected, and the
    // thread's one wake is the grant
    acquire_check(1, 2, StatusGranted);
    back_to_back(5, 2, 0);
    sync.wait_cycles(10);
    release_thread(1);
    sync.wait_settled();
    sync.raw_command(5, SyncRelease, 2);

    // The acquire is granted at once, and the ARRIVE releases the barrier of one
    back_to_back(6, 3, 0);
    sync.wait_settled();
    sync.raw_command(6, SyncRelease, 3);
    sync.wait_settled();
  endtask
endclass

// Short run for the synthesized netlist, checked from the ports alone: a few memory
// operations, a hand-off and a timeout
class sync_gate_smoke extends sync_test;
  function new();
    min_checks = 30;
  endfunction

  task automatic memory_traffic(bfa_env env);
    bfa_axi_manager manager = env.axi[1];
    bit [AddrWidth-1:0] addr = sync.cfg.atomic_base + AddrWidth'('h240);
    beat_data_t data[$];
    beat_data_t rdata;
    bit [1:0] resp;
    bit [1:0] responses[$];

    for (int beat = 0; beat < 4; beat++) data.push_back(bfa_traffic::random_beat());
    manager.write(addr, data, resp);
    bfa_report::check(resp == RespOkay, "gate smoke: line write not OKAY");
    manager.read(addr, data, responses, 4);
    manager.atomic({AtopLoad, 1'b0, AtomicAdd}, addr + 8, 3'd3, '{bfa_traffic::random_beat()}, resp,
                   rdata);
    manager.atomic(AtopCompare, addr + 32, 3'd4,
                   '{bfa_traffic::random_beat(), bfa_traffic::random_beat()}, resp, rdata);
    manager.read(addr, data, responses, 4);
  endtask

  virtual task body(bfa_env env);
    int lock = 3;

    memory_traffic(env);

    // Thread 9 times out behind the holder, then thread 5 takes the lock from it
    acquire_check(0, lock, StatusGranted);
    waiter(9, lock, 0, now() + 60, 0, 0);
    waiter(5, lock, 0, NoDeadline, 0, 4);
    sync.wait_cycles(80);
    release_thread(0);
    wait_running();
    sync.wait_settled();
    expect_order("gate smoke", '{5});
    bfa_report::check(sync.board.handoffs == 1 && sync.board.timeout_wakes == 1, $sformatf(
                      "%0d hand-offs and %0d timeouts, expected one of each",
                      sync.board.handoffs,
                      sync.board.timeout_wakes
                      ));
  endtask
endclass

class sync_tests;
  static function bfa_test create(string name);
    case (name)
      "sync_fifo_smoke": begin
        sync_fifo_smoke test = new();
        return test;
      end
      "sync_handoff": begin
        sync_handoff test = new();
        return test;
      end
      "sync_timeout": begin
        sync_timeout test = new();
        return test;
      end
      "sync_modes": begin
        sync_modes test = new();
        return test;
      end
      "sync_barrier": begin
        sync_barrier test = new();
        return test;
      end
      "sync_reset": begin
        sync_reset test = new();
        return test;
      end
      "sync_regs": begin
        sync_regs test = new();
        return test;
      end
      "sync_random": begin
        sync_random test = new();
        return test;
      end
      "sync_arrive_behind_acquire": begin
        sync_arrive_behind_acquire test = new();
        return test;
      end
      "gate_smoke": begin
        sync_gate_smoke test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
