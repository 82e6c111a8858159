// Shared state of one producer and consumer group, kept by the threads under its mutex
class sync_scenario_group;
  int mutex;
  int not_empty;
  int not_full;
  int capacity;
  int items;
  int produced;
  int consumed;
  int most_items;
endclass

// Thread behaviour on semaphores and condition variables, and the helpers of the scenarios
class sync_scenario_test extends sync_test;
  int mutex_owner[256];  // thread that read GRANTED on a mutex and has not let it go since
  int units_taken[256];  // semaphore units that threads read as GRANTED
  int units_posted[256];  // posts sent and not known to be rejected
  int units_initial[256];
  int mutex_of[256];  // mutex of each condition variable, as written
  int latency;  // cycles from posting in mid-cycle to acceptance, on an idle lane
  bit halt;  // set before a reset that ends the background threads
  int unsigned moved_grants;
  int unsigned wait_timeouts;
  int unsigned wait_refusals;

  function new();
    foreach (mutex_owner[lock]) begin
      mutex_owner[lock] = -1;
      mutex_of[lock] = -1;
    end
  endfunction

  // MODE REGISTERS

  static function bit [31:0] mode_value(bfa_lock_mode_e mode, int mutex = 0, int count = 0);
    bfa_lock_cfg_t value = '0;
    value.mode = mode;
    value.mutex = LockIdWidth'(mutex);
    value.initial_count = SemCountWidth'(count);
    return value;
  endfunction

  static function bit [15:0] mode_reg(int lock);
    return 16'(RegLockModeBase + 4 * lock);
  endfunction

  static function bit [15:0] count_reg(int lock);
    return 16'(RegLockCountBase + 4 * lock);
  endfunction

  task automatic write_mode(int lock, bit [31:0] value, string what);
    bit error;
    sync.apb_write(mode_reg(lock), value, error);
    bfa_report::check(!error, $sformatf("%s %0d: mode write refused", what, lock));
  endtask

  task automatic make_semaphore(int lock, int count);
    write_mode(lock, mode_value(LockSemaphore, 0, count), "semaphore");
    units_initial[lock] = count;
    units_taken[lock]   = 0;
    units_posted[lock]  = 0;
  endtask

  task automatic make_condition(int lock, int mutex);
    write_mode(lock, mode_value(LockCondition, mutex), "condition variable");
    mutex_of[lock] = mutex;
  endtask

  task automatic make_plain(int lock, bfa_lock_mode_e mode);
    write_mode(lock, mode_value(mode), "lock");
  endtask

  task automatic read_count(int lock, output bit [31:0] data);
    bit error;
    sync.apb_read(count_reg(lock), data, error);
  endtask

  // MUTEX HOLDS SEEN BY THE THREADS
  // The thread models claim and unclaim their holds at the scoreboard. The test keeps its own
  // record of each mutex's owner on top, which the shared counts are checked against.

  function void took_mutex(int thread, int mutex);
    bfa_report::check(mutex_owner[mutex] < 0, $sformatf(
                      "thread %0d reads GRANTED on mutex %0d, which thread %0d holds",
                      thread,
                      mutex,
                      mutex_owner[mutex]
                      ));
    mutex_owner[mutex] = thread;
  endfunction

  function void gave_mutex(int thread, int mutex);
    if (mutex_owner[mutex] == thread) mutex_owner[mutex] = -1;
  endfunction

  // For a WAIT sent raw, which the thread model does not see
  function void drop_hold(int thread, int mutex);
    gave_mutex(thread, mutex);
    sync.board.unclaim(thread, mutex);
    sync.threads[thread].held_lock = -1;
  endfunction

  function bit holds(int thread, int mutex);
    return mutex_owner[mutex] == thread && sync.threads[thread].held_lock == mutex;
  endfunction

  // Threads drop their holds with a reset
  function void forget_holds();
    foreach (mutex_owner[lock]) mutex_owner[lock] = -1;
    foreach (sync.threads[thread]) sync.threads[thread].held_lock = -1;
  endfunction

  // THREAD COMMANDS
  // The thread models follow the wake-pending rule: the bit is cleared before a command that
  // can make the thread wait, and after B a thread that reads WAITING sleeps only while the
  // bit is clear.

  task automatic lock_mutex(int thread, int mutex, sync_time_t deadline, bit [1:0] level,
                            output bfa_status_t value, output bit lost);
    sync.threads[thread].acquire(mutex, 0, deadline, level, value, lost);
    if (!lost && value.state == StatusGranted && int'(value.index) == mutex)
      took_mutex(thread, mutex);
  endtask

  // Retries after each timeout until the mutex is held. A rejection here means the threads'
  // view of the locks went wrong, so it ends the thread's work.
  task automatic lock_until_held(int thread, int mutex, bit [1:0] level, int patience,
                                 output bit lost);
    bfa_status_t value;
    lost = halt;
    while (!holds(
        thread, mutex
    ) && !lost) begin
      sync_time_t deadline = NoDeadline;
      if ($urandom_range(99) < 30) deadline = now() + sync_time_t'($urandom_range(patience, 2));
      lock_mutex(thread, mutex, deadline, level, value, lost);
      if (halt || value.state == StatusReset) lost = 1;
      if (!lost && value.state == StatusError) begin
        bfa_report::fail($sformatf(
                         "thread %0d: ACQUIRE of mutex %0d rejected (%s)",
                         thread,
                         mutex,
                         sync_model::status_text(
                             value
                         )
                         ));
        lost = 1;
      end
    end
  endtask

  task automatic unlock_mutex(int thread, int mutex);
    bfa_status_t value;
    bit lost;
    gave_mutex(thread, mutex);
    sync.threads[thread].release_lock(value, lost);
  endtask

  // WAIT on a condition variable. A GRANTED wake gives the mutex back, a TIMEOUT with a wake
  // leaves it free, and a refusal at once (TIMEOUT with no wake) or a rejection leaves the
  // thread holding what it held.
  task automatic wait_on(int thread, int condition, sync_time_t deadline, bit [1:0] level,
                         output bfa_status_t value, output bit lost);
    sync_thread worker = sync.threads[thread];
    int mutex = mutex_of[condition];
    bit held = mutex >= 0 && holds(thread, mutex);
    // A mutex granted by a hand-off leaves the wake-pending bit set until this WAIT clears it
    if (held && worker.wake_pending) sync.coverage.hit_review(ReviewWaitAfterHandoffGrant);
    if (held) gave_mutex(thread, mutex);
    else worker.held_lock = -1;
    worker.wait_on(condition, deadline, level, value, lost);
    if (lost) return;
    if (worker.held_lock >= 0) took_mutex(thread, worker.held_lock);
    case (value.state)
      StatusGranted: begin
        bfa_report::check(int'(value.index) == mutex, $sformatf(
                          "thread %0d woke from WAIT on %0d holding lock %0d, not its mutex %0d",
                          thread,
                          condition,
                          value.index,
                          mutex
                          ));
        moved_grants++;
      end
      StatusTimeout: begin
        if (worker.wake_pending) wait_timeouts++;
        else wait_refusals++;
      end
      default: ;
    endcase
  endtask

  task automatic notify(int thread, int condition, bit all);
    bfa_status_t value;
    bit lost;
    sync.threads[thread].signal(condition, all, value, lost);
  endtask

  // Takes one unit of a semaphore. Units are counted here, not held by the thread model.
  task automatic take(int thread, int lock, sync_time_t deadline, output bfa_status_t value,
                      output bit lost);
    sync_thread worker = sync.threads[thread];
    worker.acquire(lock, 0, deadline, 2'($urandom), value, lost);
    if (!lost && value.state == StatusGranted && int'(value.index) == lock) begin
      worker.held_lock = -1;
      units_taken[lock]++;
      bfa_report::check(units_taken[lock] <= units_initial[lock] + units_posted[lock], $sformatf(
                        "semaphore %0d: %0d units granted with %0d initial and at most %0d posted",
                        lock,
                        units_taken[lock],
                        units_initial[lock],
                        units_posted[lock]
                        ));
    end
  endtask

  // A post counts from when it is sent, because its unit can be taken before its B returns,
  // and stops counting when B shows that it was rejected
  task automatic post_unit(int thread, int lock, output bit [1:0] resp);
    bit lost;
    units_posted[lock]++;
    sync.threads[thread].post_semaphore(lock, resp, lost);
    if (lost || resp != RespOkay) units_posted[lock]--;
  endtask

  // A command posted in the middle of cycle `cycle`, so that its handshakes fall in the next
  task automatic post_at(sync_time_t cycle, int thread, bfa_sync_kind_e kind, int index,
                         sync_time_t deadline = NoDeadline, bit [1:0] level = 0, int port = -1);
    running++;
    fork
      begin
        bfa_axi_txn txn;
        wait_for_cycle(cycle);
        txn = sync.post(thread, kind, index, deadline, level, 0, port);
        sync.env.axi[txn.port].wait_done(txn);
        running--;
      end
    join_none
  endtask

  // Acceptance cycle of the latest logged command of a thread, or all ones
  function sync_time_t accepted_at(int thread, bfa_sync_kind_e kind, int index);
    for (int position = sync.model.accepted_log.size() - 1; position >= 0; position--) begin
      sync_command command = sync.model.accepted_log[position];
      if (command.thread == thread && command.kind == kind && command.index == index)
        return command.accept_time;
    end
    return '1;
  endfunction

  // BACKGROUND THREADS

  // Takes a unit, and gives it back after `hold` cycles unless hold is negative
  task automatic take_async(int thread, int lock, sync_time_t deadline, int hold = -1);
    running++;
    fork
      begin
        bfa_status_t value;
        bit lost;
        bit [1:0] resp;
        take(thread, lock, deadline, value, lost);
        if (!lost && !halt && value.state == StatusGranted && hold >= 0) begin
          repeat (hold) @(posedge sync.probe.clk);
          post_unit(thread, lock, resp);
        end
        running--;
      end
    join_none
  endtask

  // Locks the mutex, waits on the condition variable once, and lets the mutex go `hold`
  // cycles after a wake hands it back
  task automatic wait_once_async(int thread, int condition, sync_time_t deadline,
                                 bit [1:0] level = 0, int hold = 0);
    running++;
    fork
      begin
        bfa_status_t value;
        bit lost;
        int mutex = mutex_of[condition];
        lock_until_held(thread, mutex, level, 200, lost);
        if (!lost && !halt) wait_on(thread, condition, deadline, level, value, lost);
        if (!lost && !halt && holds(thread, mutex)) begin
          repeat (hold) @(posedge sync.probe.clk);
          unlock_mutex(thread, mutex);
        end
        running--;
      end
    join_none
  endtask

  task automatic wait_linked(int thread);
    int waited = 0;
    while (!sync.model.linked[thread] && waited < 3000) begin
      @(posedge sync.probe.clk);
      waited++;
    end
    bfa_report::check(sync.model.linked[thread], $sformatf("thread %0d never queued", thread));
  endtask

  function int linked_on(int lock);
    int count = 0;
    foreach (sync.model.linked[thread])
    if (sync.model.linked[thread] && sync.model.node_lock[thread] == lock) count++;
    return count;
  endfunction

  // PRODUCERS AND CONSUMERS

  function sync_time_t wait_deadline();
    int draw = $urandom_range(99);
    if (draw < 60) return NoDeadline;
    if (draw < 75) return now() + sync_time_t'($urandom_range(400, 60));
    // Close to acceptance, so the deadline falls before, between or just after the two S1 cycles
    if (draw < 92) return now() + sync_time_t'($urandom_range(8, 1));
    return now() - sync_time_t'($urandom_range(20));
  endfunction

  // Every change of the shared count is made under the mutex and checked against its bounds
  function void change_items(sync_scenario_group group, int thread, int delta);
    bfa_report::check(holds(thread, group.mutex) && sync.board.claimed_by[group.mutex] == thread,
                      $sformatf(
                      "thread %0d changes the count of mutex %0d without holding it (owner %0d)",
                      thread,
                      group.mutex,
                      mutex_owner[group.mutex]
                      ));
    group.items += delta;
    if (delta > 0) group.produced++;
    else group.consumed++;
    if (group.items > group.most_items) group.most_items = group.items;
    bfa_report::check(
        group.items >= 0 && group.items <= group.capacity, $sformatf(
        "mutex %0d: count %0d outside 0 to %0d", group.mutex, group.items, group.capacity));
  endfunction

  // One item a round: lock, wait in a loop until the condition holds, change the count, notify
  // the other side and let the mutex go
  task automatic pc_worker(int thread, sync_scenario_group group, bit producer, int quota,
                           int think_max);
    running++;
    fork
      begin
        bfa_status_t value;
        bit lost = 0;
        bit [1:0] resp;
        bit [1:0] level = 2'($urandom);
        int own_condition = producer ? group.not_full : group.not_empty;
        int other_condition = producer ? group.not_empty : group.not_full;
        for (int round = 0; round < quota && !lost && !halt; round++) begin
          lock_until_held(thread, group.mutex, level, 300, lost);
          while (!lost && (producer ? group.items == group.capacity : group.items == 0)) begin
            wait_on(thread, own_condition, wait_deadline(), level, value, lost);
            if (halt || value.state == StatusReset) lost = 1;
            if (!lost && !holds(thread, group.mutex))
              lock_until_held(thread, group.mutex, level, 300, lost);
          end
          if (lost) break;
          repeat ($urandom_range(3)) @(posedge sync.probe.clk);
          change_items(group, thread, producer ? 1 : -1);

          // The notify comes before or after the mutex is let go
          if ($urandom_range(1) == 0) begin
            notify(thread, other_condition, $urandom_range(7) == 0);
            unlock_mutex(thread, group.mutex);
          end else begin
            unlock_mutex(thread, group.mutex);
            notify(thread, other_condition, $urandom_range(7) == 0);
          end
          repeat ($urandom_range(think_max)) @(posedge sync.probe.clk);
        end
        running--;
      end
    join_none
  endtask

  // REPORT

  function void report_threads(string name);
    bfa_report::figure($sformatf(
                       "%s: %0d grants after WAIT, %0d WAIT timeouts, %0d WAITs refused at once",
                       name,
                       moved_grants,
                       wait_timeouts,
                       wait_refusals
                       ));
  endfunction
endclass

// A semaphore posted and taken by many threads while all four ports carry memory traffic
class sync_semaphore_traffic extends sync_scenario_test;
  int rounds = 12;

  function new();
    min_checks = 3000;
    required_races = '{
        "semaphore_count_zero",
        "held at S0 (semaphore post)",
        "semaphore_granted_by_walk"
    };
  endfunction

  function sync_time_t take_deadline();
    int draw = $urandom_range(99);
    if (draw < 50) return NoDeadline;
    if (draw < 60) return now() - sync_time_t'($urandom_range(10));
    // A coarse grid leaves expired nodes linked ahead of live ones for the posts to walk past
    return (now() + sync_time_t'($urandom_range(160, 20))) & ~sync_time_t'(15);
  endfunction

  // A granted unit goes back after a while, posted by the thread or, a quarter of the time,
  // by one of the posting threads, which never wait
  task automatic sem_worker(int thread, int lock, int iterations);
    running++;
    fork
      begin
        bfa_status_t value;
        bit lost;
        bit [1:0] resp;
        for (int round = 0; round < iterations; round++) begin
          take(thread, lock, take_deadline(), value, lost);
          if (lost) break;
          if (value.state == StatusGranted) begin
            repeat ($urandom_range(30, 1)) @(posedge sync.probe.clk);
            if ($urandom_range(3) == 0) post_unit(120 + thread % 8, lock, resp);
            else post_unit(thread, lock, resp);
          end
          repeat ($urandom_range(20)) @(posedge sync.probe.clk);
        end
        running--;
      end
    join_none
  endtask

  virtual task body(bfa_env env);
    int locks[3] = '{70, 71, 72};
    int counts[3] = '{1, 3, 0};
    bit [31:0] data;
    void'($value$plusargs("rounds=%d", rounds));
    foreach (locks[index]) make_semaphore(locks[index], counts[index]);
    start_traffic(env, 0, 8);
    sync.wait_cycles(200);

    // Semaphore 72 starts empty, and the posting threads add to it while the others take
    for (int thread = 0; thread < 120; thread++) sem_worker(thread, locks[thread%3], rounds);
    for (int thread = 120; thread < 128; thread++) begin
      automatic int poster = thread;
      running++;
      fork
        begin
          bit [1:0] resp;
          for (int round = 0; round < rounds; round++) begin
            repeat ($urandom_range(80, 10)) @(posedge sync.probe.clk);
            post_unit(poster, 72, resp);
          end
          running--;
        end
      join_none
    end
    wait_running();
    traffic_stop = 1;
    while (traffic_running != 0) @(posedge sync.probe.clk);
    sync.wait_settled();
    foreach (locks[index]) read_count(locks[index], data);
    bfa_report::figure($sformatf(
                       "sync_semaphore_traffic: %0d memory transactions alongside, units taken %0d %0d %0d",
                       traffic_sent,
                       units_taken[70],
                       units_taken[71],
                       units_taken[72]
                       ));
    // Every lock of this test is a semaphore, so each hand-off the scoreboard timed is a post's
    bfa_report::figure($sformatf(
                       "sync_semaphore_traffic: %0d semaphore post hand-offs at t + 4 + k, %0d off it, k up to %0d",
                       sync.board.handoffs - sync.board.handoff_misses,
                       sync.board.handoff_misses,
                       sync.board.longest_skip
                       ));
    bfa_report::check(sync.board.handoffs >= 100, $sformatf(
                      "only %0d hand-offs measured", sync.board.handoffs));
  endtask
endclass

// Producers and consumers on condition variables with contended mutexes, FIFO and priority
class sync_producer_consumer extends sync_scenario_test;
  int quota = 6;
  sync_scenario_group groups[4];

  function new();
    min_checks = 3000;
    required_races = '{"moved_queued_on_mutex", "wait_released_into_handoff"};
  endfunction

  virtual task body(bfa_env env);
    void'($value$plusargs("quota=%d", quota));
    // B is held back now and then, so wakes overtake the B of the WAIT they answer
    env.set_backpressure(70, 3);
    foreach (groups[index]) begin
      groups[index] = new();
      groups[index].mutex = 80 + 3 * index;
      groups[index].not_empty = 81 + 3 * index;
      groups[index].not_full = 82 + 3 * index;
      groups[index].capacity = 1 + index;
      make_plain(groups[index].mutex, index % 2 == 0 ? LockFifo : LockPriority);
      make_condition(groups[index].not_empty, groups[index].mutex);
      make_condition(groups[index].not_full, groups[index].mutex);
    end

    // Each group has 12 producers and 20 consumers, whose quotas add up to the same number
    for (int thread = 0; thread < 128; thread++) begin
      sync_scenario_group group = groups[thread%4];
      if (thread / 4 < 12) pc_worker(thread, group, 1, quota * 5, 20);
      else pc_worker(thread, group, 0, quota * 3, 20);
    end
    wait_running();
    sync.wait_settled();

    foreach (groups[index]) begin
      bfa_report::check(
          groups[index].items == 0 && groups[index].produced == groups[index].consumed &&
                        groups[index].produced == 60 * quota,
          $sformatf(
          "mutex %0d: %0d items left, %0d produced, %0d consumed",
          groups[index].mutex,
          groups[index].items,
          groups[index].produced,
          groups[index].consumed
          ));
      bfa_report::figure($sformatf(
                         "mutex %0d (%s, capacity %0d): %0d items through, at most %0d waiting",
                         groups[index].mutex,
                         choose(
                             index % 2 == 0, "FIFO", "priority"
                         ),
                         groups[index].capacity,
                         groups[index].produced,
                         groups[index].most_items
                         ));
    end
    report_threads("sync_producer_consumer");
  endtask
endclass

// BROADCAST over 127 waiters, half of which wait again while its move still runs, and a few
// whose deadlines fall during the move
class sync_broadcast_waiters extends sync_scenario_test;
  int generation;

  function new();
    min_checks = 1500;
    required_races = '{"broadcast_moved_over_100", "held at S0 (move)", "move_skipped_expired"};
  endfunction

  // Waits until its generation has come, then lets the mutex go
  task automatic ticket_waiter(int thread, int condition, int wanted, sync_time_t first_deadline);
    running++;
    fork
      begin
        bfa_status_t value;
        bit lost;
        int mutex = mutex_of[condition];
        sync_time_t deadline = first_deadline;
        lock_until_held(thread, mutex, 2'(thread), 400, lost);
        while (!lost && generation < wanted) begin
          wait_on(thread, condition, deadline, 2'(thread), value, lost);
          deadline = NoDeadline;
          if (!lost && !holds(thread, mutex)) lock_until_held(thread, mutex, 2'(thread), 400, lost);
        end
        if (!lost) unlock_mutex(thread, mutex);
        running--;
      end
    join_none
  endtask

  task automatic broadcast_round(int condition, int mutex);
    bit lost;
    bfa_status_t value;
    sync_time_t start;
    sync_time_t limit;
    int unsigned wakes_before[128];
    generation = 0;
    foreach (wakes_before[thread]) wakes_before[thread] = sync.threads[thread].wakes;

    // Every waiter takes the mutex in turn before its WAIT, which takes a few thousand cycles.
    // The first twenty to wait expire in the BROADCAST's S1 at `start` + 1, so the move skips
    // them first and the lane is free of requeues for those visits.
    start = now() + 6000;
    for (int thread = 1; thread <= 20; thread++)
      ticket_waiter(thread, condition, thread % 2 == 0 ? 1 : 2, start + 1);
    limit = now() + 2000;
    while (linked_on(condition) < 20 && now() < limit) @(posedge sync.probe.clk);
    for (int thread = 21; thread < 128; thread++)
      ticket_waiter(thread, condition, thread % 2 == 0 ? 1 : 2, NoDeadline);
    while (linked_on(condition) < 127 && now() < start - 100) @(posedge sync.probe.clk);
    bfa_report::check(
        linked_on(condition) == 127, $sformatf(
        "only %0d waiters on %0d before the BROADCAST", linked_on(condition), condition));

    // The broadcaster then waits on the same condition variable. Its WAIT is held while the
    // move visits, and its node is not visited by that move, so it times out.
    lock_until_held(0, mutex, 0, 400, lost);
    generation = 1;
    wait_for_cycle(start - sync_time_t'(latency));
    notify(0, condition, 1);
    wait_on(0, condition, start + 500, 0, value, lost);
    bfa_report::check(
        !lost && value.state == StatusTimeout, $sformatf(
        "broadcaster's WAIT on %0d ended %s", condition, sync_model::status_text(value)));

    // The odd threads come back to the condition variable
    limit = now() + 4000;
    while (running != 0 && linked_on(condition) < 64 && now() < limit) @(posedge sync.probe.clk);
    lock_until_held(0, mutex, 0, 400, lost);
    generation = 2;
    notify(0, condition, 1);
    unlock_mutex(0, mutex);
    wait_running();
    sync.wait_settled();
    for (int thread = 1; thread < 128; thread++)
      bfa_report::check(sync.threads[thread].wakes > wakes_before[thread], $sformatf(
                        "thread %0d never woke on condition variable %0d", thread, condition));
  endtask

  virtual task body(bfa_env env);
    exact_ports();
    sync.model.keep_log = 1;
    measure_latency(0, 99, latency);
    make_plain(91, LockFifo);
    make_condition(90, 91);
    make_plain(93, LockPriority);
    make_condition(92, 93);
    broadcast_round(90, 91);
    broadcast_round(92, 93);
    report_threads("sync_broadcast_waiters");
  endtask
endclass

// Reset while threads sleep on a condition variable, on a semaphore and in a requeue, then
// commands in the first cycle after it
class sync_sleeper_reset extends sync_scenario_test;
  function new();
    min_checks = 1500;
    required_races = '{
        "reset_with_threads_waiting",
        "reset_with_threads_on_condition",
        "reset_with_threads_on_semaphore",
        "reset_during_requeue"
    };
  endfunction

  task automatic check_after_reset(int locks[$]);
    bit [31:0] data;
    bit error;
    for (int thread = 0; thread < 104; thread++) begin
      bfa_status_t value;
      sync.read_status_reg(thread, value);
      bfa_report::check(value == '0, $sformatf(
                        "thread %0d reads %s after reset", thread, sync_model::status_text(value)));
    end
    foreach (locks[index]) begin
      sync.apb_read(mode_reg(locks[index]), data, error);
      bfa_report::check(data == 0, $sformatf(
                        "lock %0d mode register %08h after reset", locks[index], data));
      read_count(locks[index], data);
      bfa_report::check(data == 0, $sformatf("lock %0d count %0d after reset", locks[index], data));
    end
  endtask

  // Releases what the commands of the first cycle after reset took, until nothing is held
  task automatic release_first(int first, int last);
    bit holding;
    do begin
      sync.wait_cycles(20);
      holding = 0;
      foreach (sync.model.holder[lock]) begin
        if (sync.model.holder[lock] < first || sync.model.holder[lock] > last) continue;
        sync.raw_command(sync.model.holder[lock], SyncRelease, lock);
        holding = 1;
      end
    end while (holding);
    sync.wait_settled();
  endtask

  // Semaphore 110 at count 0 with sleepers, condition variable 111 on mutex 112 with sleepers,
  // and a BROADCAST over them that is still moving nodes when the reset comes
  task automatic sleepers_case(bfa_env env, int offset);
    bit [1:0] resp;
    bit lost;
    bfa_axi_txn first[$];
    int unsigned woken_before[128];
    sync_time_t start;
    int locks[$] = '{110, 111, 112};

    halt = 0;
    make_semaphore(110, 0);
    make_plain(112, offset % 2 == 0 ? LockFifo : LockPriority);
    make_condition(111, 112);
    for (int thread = 0; thread < 40; thread++)
      take_async(thread, 110, thread % 7 == 0 ? now() + 5000 : NoDeadline);
    for (int thread = 40; thread < 100; thread++)
      wait_once_async(thread, 111, thread % 9 == 0 ? now() + 5000 : NoDeadline, 2'(thread));
    begin
      sync_time_t limit = now() + 4000;
      while ((linked_on(
          111
      ) < 60 || linked_on(
          110
      ) < 40) && now() < limit)
      @(posedge sync.probe.clk);
      bfa_report::check(linked_on(111) == 60 && linked_on(110) == 40, $sformatf(
                        "%0d and %0d sleepers before the reset, expected 60 and 40",
                        linked_on(
                            111
                        ),
                        linked_on(
                            110
                        )
                        ));
    end

    // Thread 100 holds the mutex, so the moved nodes queue behind it
    lock_until_held(100, 112, 0, 400, lost);
    start = now() + 20;
    wait_for_cycle(start - sync_time_t'(latency));
    void'(sync.post(101, SyncBroadcast, 111));
    wait_for_cycle(start + sync_time_t'(offset));
    foreach (woken_before[thread]) woken_before[thread] = sync.threads[thread].wakes;

    halt = 1;
    env.assert_reset();
    forget_holds();
    foreach (sync.env.axi[port]) sync.env.axi[port].w_after_aw_percent = 0;
    // Presented in the first cycle after reset: commands on the same locks, FIFO again by then
    for (int thread = 104; thread < 112; thread++) begin
      bfa_axi_txn txn;
      if (thread < 108) begin
        txn = sync.threads[thread].command_txn(thread % 2 == 0 ? SyncAcquire : SyncWait,
                                               110 + thread % 2);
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

    for (int thread = 0; thread < 102; thread++)
      bfa_report::check(sync.threads[thread].wakes > woken_before[thread], $sformatf(
                        "thread %0d not woken by reset", thread));
    foreach (first[index]) begin
      sync.env.axi[first[index].port].wait_done(first[index]);
      bfa_report::check(env.taken_after_reset(first[index].addr_cycle), $sformatf(
                        "%s: handshake in cycle %0d, not the second after reset (first %0d)",
                        first[index].describe(),
                        first[index].addr_cycle,
                        env.first_cycle
                        ));
    end
    release_first(104, 107);
    check_after_reset(locks);

    // Both work again once their modes are written
    halt = 0;
    make_semaphore(110, 1);
    make_plain(112, LockFifo);
    make_condition(111, 112);
    take_async(0, 110, NoDeadline, 3);
    take_async(1, 110, NoDeadline, 3);
    wait_once_async(2, 111, NoDeadline);
    wait_linked(2);
    lock_until_held(3, 112, 0, 400, lost);
    notify(3, 111, 0);
    unlock_mutex(3, 112);
    wait_running();
    sync.wait_settled();
    make_plain(110, LockFifo);
    make_plain(111, LockFifo);
  endtask

  // Reset in the middle of the work of producers and consumers beside memory traffic
  task automatic traffic_case(bfa_env env);
    sync_scenario_group group = new();
    group.mutex = 113;
    group.not_empty = 114;
    group.not_full = 115;
    group.capacity = 2;
    halt = 0;
    make_plain(113, LockPriority);
    make_condition(114, 113);
    make_condition(115, 113);
    foreach (sync.env.axi[port]) sync.env.axi[port].w_after_aw_percent = 50;
    start_traffic(env, 2, 4);
    for (int thread = 0; thread < 48; thread++)
      pc_worker(thread, group, thread % 3 == 0, thread % 3 == 0 ? 40 : 20, 10);
    sync.wait_cycles($urandom_range(1500, 700));
    halt = 1;
    env.reset(4);
    forget_holds();
    wait_running();
    traffic_stop = 1;
    while (traffic_running != 0) @(posedge sync.probe.clk);
    sync.wait_settled();
  endtask

  virtual task body(bfa_env env);
    exact_ports();
    sync.model.keep_log = 1;
    measure_latency(0, 99, latency);
    // Offsets from the BROADCAST's acceptance: before it, in its S1, and during its first
    // visits and requeues
    for (int offset = -1; offset <= 6; offset++) sleepers_case(env, offset);
    traffic_case(env);
  endtask
endclass

// Exact cycles of a semaphore post's hand-off and of a SIGNAL's grant, measured by the test
// from the acceptance points and the wake lines, and the review cases of the new commands
class sync_post_timing extends sync_scenario_test;
  int unsigned post_cases;
  int unsigned post_misses;
  int unsigned signal_cases;
  int unsigned signal_misses;
  string figures = "";

  function new();
    min_checks = 1200;
    required_races = '{
        "semaphore_walk_ended_without_grant",
        "semaphore_acquire_as_walk_ended",
        "semaphore_acquire_during_walk",
        "mutex_command_beside_requeue",
        "semaphore_count_max",
        "semaphore_count_zero",
        "wait_expired_between_cycles",
        "signal_skipped_expiring_head",
        "moved_expired_in_requeue",
        "moved_granted_at_requeue",
        "moved_timeout_on_mutex",
        "walkers_counted_with_move",
        "lock_mode_write_busy_count",
        "lock_mode_write_busy_mutex",
        "lock_mode_write_busy_move",
        "held at S0 (own WAIT)",
        "held at S0 (semaphore post)",
        "held at S0 (mutex read)",
        "held at S0 (second WAIT cycle)",
        "held at S0 (requeue)"
    };
  endfunction

  // A post accepted at t with k expired nodes ahead of a live one. The nodes expire in the
  // post's S1, so the unlinker cannot take them first, and the waiter must wake at t + 4 + k.
  task automatic post_case(int skips);
    int lock = 120;
    int target = 60;
    sync_time_t accept;
    int delay;
    make_semaphore(lock, 0);
    accept = now() + 60;
    for (int index = 0; index < skips; index++) begin
      take_async(10 + index, lock, accept + 1);
      wait_linked(10 + index);
    end
    // The target keeps its unit, so the count is back at its start for the next case
    take_async(target, lock, NoDeadline);
    wait_linked(target);
    wait_for_cycle(accept - sync_time_t'(latency));
    units_posted[lock]++;
    void'(sync.post(50, SyncRelease, lock));
    wait_running();
    sync.wait_settled();
    accept = accepted_at(50, SyncRelease, lock);
    if (!bfa_report::holds(
            accept != '1 && sync.threads[target].last_wake > accept,
            $sformatf(
                "semaphore post with k=%0d: no acceptance or no wake to measure", skips)
        ))
      return;
    delay = int'(sync.threads[target].last_wake - accept);
    post_cases++;
    figures = {figures, $sformatf(" post k=%0d:%0d", skips, delay)};
    if (delay != 4 + skips) post_misses++;
    bfa_report::check(delay == 4 + skips, $sformatf(
                      "semaphore post with k=%0d: wake %0d cycles after acceptance, expected %0d",
                      skips,
                      delay,
                      4 + skips
                      ));
  endtask

  // A SIGNAL accepted at t with k expired waiters ahead of a live one and the mutex free: the
  // live one wakes GRANTED at t + 6 + k
  task automatic signal_case(int skips);
    int condition = 121;
    int target = 61;
    sync_time_t accept;
    int delay;
    accept = now() + 120;
    for (int index = 0; index < skips; index++) begin
      wait_once_async(20 + index, condition, accept + 1);
      wait_linked(20 + index);
    end
    wait_once_async(target, condition, NoDeadline, 0, 2);
    wait_linked(target);
    wait_for_cycle(accept - sync_time_t'(latency));
    void'(sync.post(51, SyncSignal, condition));
    // An ACQUIRE presented in the cycle in which S0 takes the moved node, of the mutex itself
    // when k is even and of another lock when it is odd
    post_at(accept + 3 + sync_time_t'(skips) - sync_time_t'(latency), 62, SyncAcquire,
            skips % 2 == 0 ? 122 : 133);
    wait_running();
    sync.wait_settled();
    if (sync.model.holder[skips%2==0?122 : 133] == 62)
      sync.raw_command(62, SyncRelease, skips % 2 == 0 ? 122 : 133);
    sync.wait_settled();
    accept = accepted_at(51, SyncSignal, condition);
    if (!bfa_report::holds(
            accept != '1 && sync.threads[target].last_wake > accept,
            $sformatf(
                "SIGNAL with k=%0d: no acceptance or no wake to measure", skips)
        ))
      return;
    delay = int'(sync.threads[target].last_wake - accept);
    signal_cases++;
    figures = {figures, $sformatf(" signal k=%0d:%0d", skips, delay)};
    if (delay != 6 + skips) signal_misses++;
    bfa_report::check(
        delay == 6 + skips, $sformatf(
        "SIGNAL with k=%0d: wake %0d cycles after acceptance, expected %0d", skips, delay, 6 + skips
        ));
  endtask

  // A post over six expired nodes ends its walk without a grant, an ACQUIRE in S1 in that
  // last cycle takes the unit, and a second post, held while the walk visits, walks over the
  // nodes that the unlinker has not yet removed while two more ACQUIREs arrive
  task automatic posts_over_expired(int gap);
    int lock = 123;
    sync_time_t accept;
    make_semaphore(lock, 0);
    accept = now() + 60;
    for (int thread = 10; thread < 16; thread++) begin
      take_async(thread, lock, accept + 1);
      wait_linked(thread);
    end
    units_posted[lock] += 2;
    post_at(accept - sync_time_t'(latency), 50, SyncRelease, lock);
    // With no gap an ACQUIRE takes the unit in the walk's last cycle, so the second walk runs
    // at count 0. Otherwise the count is 1 while the second walk runs.
    if (gap == 0) begin
      running++;
      fork
        begin
          wait_for_cycle(accept + 6 - sync_time_t'(latency));
          take_async(30, lock, NoDeadline, 3);
          running--;
        end
      join_none
    end
    post_at(accept + 7 + sync_time_t'(gap) - sync_time_t'(latency), 51, SyncRelease, lock);
    for (int index = 0; index < 2; index++) begin
      automatic int thread = 31 + index;
      automatic
      sync_time_t
      cycle = accept + 9 + sync_time_t'(gap) + sync_time_t'(index) - sync_time_t'(latency);
      running++;
      fork
        begin
          wait_for_cycle(cycle);
          take_async(thread, lock, NoDeadline);
          running--;
        end
      join_none
    end
    wait_running();
    sync.wait_settled();
  endtask

  // Count 65,535 and count 0, and the Busy rule of a count away from its initial value
  task automatic count_limits();
    int lock = 124;
    bit [1:0] resp;
    bit [31:0] data;
    bit error;
    bfa_status_t value;
    bit lost;
    make_semaphore(lock, 65535);
    post_unit(50, lock, resp);
    bfa_report::check(resp == RespSlverr, $sformatf("post at count 65,535 answered %0d", resp));
    take(51, lock, NoDeadline, value, lost);
    read_count(lock, data);
    post_unit(51, lock, resp);
    read_count(lock, data);
    make_semaphore(lock, 1);
    take(52, lock, NoDeadline, value, lost);
    read_count(lock, data);
    take(53, lock, now() - 1, value, lost);
    take_async(54, lock, NoDeadline);
    wait_linked(54);
    post_unit(52, lock, resp);
    wait_running();
    sync.wait_settled();
    sync.apb_write(mode_reg(lock), mode_value(LockFifo), error);
    bfa_report::check(
        error, "mode write of a semaphore whose count is away from its initial count was taken");
    post_unit(54, lock, resp);
    make_semaphore(lock, 0);
    sync.wait_settled();
  endtask

  // WAIT accepted with its deadline zero to four cycles after acceptance on a contended
  // mutex, whose waiter the WAIT's release hands the mutex to
  task automatic wait_short_deadline(int ahead);
    int condition = 125;
    int mutex = 126;
    bit lost;
    bfa_status_t value;
    sync_time_t posted;
    lock_until_held(70, mutex, 0, 400, lost);
    running++;
    fork
      begin
        bit dropped;
        lock_until_held(71, mutex, 0, 400, dropped);
        if (!dropped) unlock_mutex(71, mutex);
        running--;
      end
    join_none
    wait_linked(71);
    @(negedge sync.probe.clk);
    posted = now();
    wait_on(70, condition, posted + sync_time_t'(latency) + sync_time_t'(ahead), 0, value, lost);
    if (holds(70, mutex)) unlock_mutex(70, mutex);
    wait_running();
    sync.wait_settled();
  endtask

  // A SIGNAL whose first visit falls before, at or after the head waiter's deadline, with a
  // live waiter behind it. The mutex is held by `holder` or free.
  task automatic signal_meets_timeout(int offset, int holder);
    int condition = 121;
    int mutex = 122;
    bit lost;
    bit [1:0] resp;
    sync_time_t accept;
    accept = now() + 120;
    wait_once_async(24, condition, accept + 2 + sync_time_t'(offset), 0, 1);
    wait_linked(24);
    wait_once_async(25, condition, NoDeadline, 0, 1);
    wait_linked(25);
    if (holder >= 0) lock_until_held(holder, mutex, 0, 400, lost);
    wait_for_cycle(accept - sync_time_t'(latency));
    void'(sync.post(51, SyncSignal, condition));
    sync.wait_cycles(40);
    if (holder >= 0) unlock_mutex(holder, mutex);
    if (sync.model.linked[25] && sync.model.node_lock[25] == condition) begin
      lock_until_held(52, mutex, 0, 400, lost);
      notify(52, condition, 0);
      unlock_mutex(52, mutex);
    end
    wait_running();
    sync.wait_settled();
  endtask

  // WAIT and then ARRIVE of one thread on two ports, zero to two cycles apart. The WAIT is
  // rejected when the thread does not hold the mutex.
  task automatic wait_then_arrive(int gap, bit rejected);
    int condition = 121;
    int mutex = 122;
    bit lost;
    bit [1:0] resp;
    bfa_axi_txn wait_txn;
    bfa_axi_txn arrive_txn;
    if (!rejected) lock_until_held(72, mutex, 0, 400, lost);
    sync.threads[72].wake_pending = 0;
    @(negedge sync.probe.clk);
    if (holds(72, mutex)) drop_hold(72, mutex);
    wait_txn = sync.post(72, SyncWait, condition, NoDeadline, 0, 0, 0);
    repeat (gap) @(negedge sync.probe.clk);
    arrive_txn = sync.post(72, SyncArrive, 0, NoDeadline, 0, sync.threads[72].sense[0], 1);
    sync.env.axi[0].wait_done(wait_txn);
    sync.env.axi[1].wait_done(arrive_txn);
    sync.wait_cycles(10);
    if (sync.model.linked[72]) begin
      lock_until_held(73, mutex, 0, 400, lost);
      notify(73, condition, 0);
      unlock_mutex(73, mutex);
      while (!sync.threads[72].wake_pending) @(posedge sync.probe.clk);
      sync.wait_settled();
      if (sync.model.holder[mutex] == 72) sync.raw_command(72, SyncRelease, mutex);
    end
    sync.wait_settled();
    if (sync.model.status[72].state == StatusReleased)
      sync.threads[72].sense[0] = !sync.threads[72].sense[0];
  endtask

  // A WAIT and an ACQUIRE of another lock posted together, so the ACQUIRE is presented in the
  // cycle after the WAIT's acceptance
  task automatic wait_then_command();
    int condition = 121;
    int mutex = 122;
    bit lost;
    bit [1:0] resp;
    lock_until_held(74, mutex, 0, 400, lost);
    @(negedge sync.probe.clk);
    drop_hold(74, mutex);
    void'(sync.post(74, SyncWait, condition));
    void'(sync.post(75, SyncAcquire, 133));
    sync.wait_cycles(10);
    sync.raw_command(75, SyncRelease, 133);
    lock_until_held(76, mutex, 0, 400, lost);
    notify(76, condition, 0);
    unlock_mutex(76, mutex);
    sync.wait_settled();
    bfa_report::check(sync.model.holder[mutex] == 74,
                      "thread 74 did not get its mutex back after the SIGNAL");
    if (sync.model.holder[mutex] == 74) sync.raw_command(74, SyncRelease, mutex);
    sync.wait_settled();
  endtask

  // Two walks on long expired runs and a SIGNAL in S1 make three walkers, so a RELEASE right
  // behind the SIGNAL waits at S0, and a BROADCAST behind it waits for the SIGNAL's move
  task automatic walkers_with_signal();
    int locks[3] = '{130, 131, 132};
    int holders[3] = '{0, 1, 3};
    int condition = 121;
    int members[$];
    sync_time_t deadline;
    foreach (locks[index]) acquire_check(holders[index], locks[index], StatusGranted);
    wait_once_async(26, condition, NoDeadline, 0, 1);
    wait_linked(26);
    wait_once_async(27, condition, NoDeadline, 0, 1);
    wait_linked(27);
    deadline = now() + 300;
    for (int thread = 30; thread < 90; thread++) begin
      waiter_async(thread, locks[thread%3], 0, deadline, 0, 0);
      members.push_back(thread);
    end
    wait_all_queued(members);

    // Equal stamps go in port order: RELEASEs on ports 0 and 1, SIGNAL on port 2, RELEASE on
    // port 3, and the BROADCAST one cycle later
    wait_for_cycle(deadline - sync_time_t'(latency) + 1);
    foreach (locks[index]) begin
      sync.threads[holders[index]].held_lock = -1;
      sync.board.unclaim(holders[index], locks[index]);
    end
    void'(sync.post(0, SyncRelease, 130));
    void'(sync.post(1, SyncRelease, 131));
    void'(sync.post(54, SyncSignal, condition));
    void'(sync.post(3, SyncRelease, 132));
    @(negedge sync.probe.clk);
    void'(sync.post(55, SyncBroadcast, condition));
    wait_running();
    sync.wait_settled();
  endtask

  // Every rejection of the new commands, and the checks that never apply to a semaphore
  task automatic rejections();
    int condition = 121;
    int mutex = 122;
    bfa_lock_mode_e modes[4] = '{LockFifo, LockPriority, LockReaderWriter, LockSemaphore};
    int plain[4] = '{133, 134, 135, 136};
    bfa_axi_txn txn;
    bit lost;
    bit [1:0] resp;
    bfa_status_t value;
    foreach (plain[index]) begin
      if (modes[index] == LockSemaphore) make_semaphore(plain[index], 1);
      else make_plain(plain[index], modes[index]);
      sync.raw_command(80, SyncWait, plain[index]);
      sync.raw_command(80, SyncSignal, plain[index]);
      sync.raw_command(80, SyncBroadcast, plain[index]);
    end
    sync.raw_command(80, SyncAcquire, condition);
    sync.raw_command(80, SyncRelease, condition);
    sync.raw_command(80, SyncAcquireShared, condition);
    sync.raw_command(80, SyncAcquireShared, 136);
    sync.raw_command(80, SyncWait, condition);

    // Condition variables on a reader-writer lock, a semaphore and another condition variable
    make_condition(137, 135);
    make_condition(138, 136);
    make_condition(139, condition);
    sync.raw_command(81, SyncWait, 137);
    sync.raw_command(81, SyncWait, 138);
    sync.raw_command(81, SyncWait, 139);

    // A semaphore takes no notice of holders
    take(82, 136, NoDeadline, value, lost);
    take(83, 136, now() - 1, value, lost);
    post_unit(84, 136, resp);
    take(82, 136, NoDeadline, value, lost);
    post_unit(82, 136, resp);

    // Commands from threads that sleep on a semaphore and on a condition variable
    make_semaphore(136, 0);
    take_async(85, 136, NoDeadline);
    wait_once_async(86, condition, NoDeadline, 0, 1);
    wait_linked(85);
    wait_linked(86);
    for (int thread = 85; thread <= 86; thread++) begin
      sync.raw_command(thread, SyncWait, condition);
      sync.raw_command(thread, SyncSignal, condition);
      sync.raw_command(thread, SyncBroadcast, condition);
      sync.raw_command(thread, SyncRelease, 136);
      sync.raw_command(thread, SyncAcquire, 136);
    end
    post_unit(87, 136, resp);
    lock_until_held(87, mutex, 0, 400, lost);
    notify(87, condition, 1);
    unlock_mutex(87, mutex);

    // Kind 7 is no command, and a barrier number past the last is rejected
    txn = sync.threads[88].command_txn(SyncWait, condition);
    txn.addr[SyncKindLsb+:SyncKindWidth] = 3'd7;
    sync.env.axi[0].run(txn);
    sync.raw_command(88, SyncArrive, 200);
    wait_running();
    sync.wait_settled();
    foreach (plain[index]) make_plain(plain[index], LockFifo);
    for (int lock = 137; lock <= 139; lock++) make_plain(lock, LockFifo);
  endtask

  // LockMode writes whose first access cycle falls from the SIGNAL's acceptance through its
  // move and requeue, alternately to the mutex and to the condition variable
  task automatic busy_mode_writes(int offset);
    int condition = 121;
    int mutex = 122;
    bit error;
    sync_time_t accept;
    wait_once_async(28, condition, NoDeadline, 0, 3);
    wait_linked(28);
    // The mutex is free, but its condition variable has a waiter
    sync.apb_write(mode_reg(mutex), mode_value(LockPriority), error);
    bfa_report::check(error, "mode write of the mutex of a busy condition variable was taken");
    accept = now() + 30;
    wait_for_cycle(accept - sync_time_t'(latency));
    void'(sync.post(51, SyncSignal, condition));
    wait_for_cycle(accept + sync_time_t'(offset) - 1);
    if (offset % 2 == 0) sync.apb_write(mode_reg(mutex), mode_value(LockFifo), error);
    else sync.apb_write(mode_reg(condition), mode_value(LockCondition, mutex), error);
    wait_running();
    sync.wait_settled();
  endtask

  virtual task body(bfa_env env);
    exact_ports();
    sync.model.keep_log = 1;
    measure_latency(0, 99, latency);
    make_plain(122, LockFifo);
    make_condition(121, 122);
    make_plain(126, LockPriority);
    make_condition(125, 126);

    for (int skips = 0; skips <= 5; skips++) post_case(skips);
    for (int skips = 0; skips <= 3; skips++) signal_case(skips);
    for (int gap = 0; gap <= 3; gap++) posts_over_expired(gap);
    count_limits();
    for (int ahead = 0; ahead <= 4; ahead++) wait_short_deadline(ahead);
    for (int offset = -1; offset <= 3; offset++) begin
      signal_meets_timeout(offset, -1);
      signal_meets_timeout(offset, 53);
    end
    sync.set_barrier(0, 1, 0, 1);
    for (int gap = 0; gap <= 2; gap++) begin
      wait_then_arrive(gap, 0);
      wait_then_arrive(gap, 1);
    end
    wait_then_command();
    walkers_with_signal();
    rejections();
    for (int offset = 0; offset <= 6; offset++) busy_mode_writes(offset);

    bfa_report::figure($sformatf(
                       "sync_post_timing: %0d semaphore posts (%0d off t + 4 + k), %0d signals (%0d off t + 6 + k):%s",
                       post_cases,
                       post_misses,
                       signal_cases,
                       signal_misses,
                       figures
                       ));
  endtask
endclass

// A WAIT holds S1 in the two cycles after its acceptance whatever its outcome, so a LockMode
// write of its condition variable whose first access cycle falls in either is refused as busy
class sync_wait_busy_cycles extends sync_scenario_test;
  function new();
    min_checks = 200;
  endfunction

  // The WAIT is refused at once (deadline passed, mutex held), rejected (mutex not held) or
  // queued. The write's first access cycle is `offset` cycles after the WAIT's acceptance,
  // which comes one cycle after the lane's latency because the WAIT is held while its mutex
  // number is read.
  task automatic wait_case(int outcome, int offset);
    int condition = 180;
    int mutex = 181;
    int thread = 5;
    bit error;
    bit lost;
    bit busy;
    sync_time_t accept;
    sync_time_t first_access;
    sync_time_t deadline = outcome == 0 ? sync_time_t'(1) : NoDeadline;
    if (outcome != 1) lock_until_held(thread, mutex, 0, 400, lost);
    if (holds(thread, mutex)) drop_hold(thread, mutex);
    accept = now() + 40;
    post_at(accept - sync_time_t'(latency) - 1, thread, SyncWait, condition, deadline);
    wait_for_cycle(accept + sync_time_t'(offset) - 1);
    first_access = now() + 1;
    sync.apb_write(mode_reg(condition), mode_value(LockCondition, mutex), error);
    wait_running();

    // Busy from the WAIT's presentation through its two S1 cycles, and on while it is queued
    accept = accepted_at(thread, SyncWait, condition);
    busy   = first_access <= accept + 2 || outcome == 2;
    bfa_report::check(error == busy, $sformatf(
                      "LockMode write of condition variable %0d at %0d, %0d cycles after a %s WAIT: PSLVERR %0d",
                      condition,
                      first_access,
                      longint'(first_access - accept),
                      choose(
                          outcome == 0, "refused", choose(outcome == 1, "rejected", "queued")
                      ),
                      error
                      ));

    // The thread ends up without the mutex and with nothing linked
    if (sync.model.linked[thread]) begin
      lock_until_held(6, mutex, 0, 400, lost);
      notify(6, condition, 0);
      unlock_mutex(6, mutex);
    end
    sync.wait_settled();
    if (sync.model.holder[mutex] == thread) sync.raw_command(thread, SyncRelease, mutex);
    sync.wait_settled();
  endtask

  virtual task body(bfa_env env);
    exact_ports();
    sync.model.keep_log = 1;
    measure_latency(0, 99, latency);
    make_plain(181, LockFifo);
    make_condition(180, 181);
    for (int outcome = 0; outcome < 3; outcome++)
      for (int offset = 0; offset <= 3; offset++) wait_case(outcome, offset);
  endtask
endclass

// Long random mix of every command over locks in all five modes, with deadlines, priorities,
// rejected commands, refused commands and mode writes, beside two barriers and memory traffic
class sync_five_mode_random extends sync_scenario_test;
  localparam int Janitor = 127;
  localparam int FirstArriving = 123;  // two threads at each of two barriers
  int rounds = 3;
  int iterations = 10;
  int locks[$] = '{160, 161, 162, 163, 164, 165, 166, 167, 168, 169, 170, 171};
  bfa_lock_mode_e modes[256];
  bit mixing;
  int workers_running;

  function new();
    min_checks = 5000;
    required_races = '{
        "lock_mode_write_busy_count",
        "held at S0 (move)",
        "held at S0 (semaphore post)",
        "moved_timeout_on_mutex",
        "signal_without_waiter"
    };
  endfunction

  function sync_time_t mix_deadline();
    int draw = $urandom_range(99);
    if (draw < 40) return NoDeadline;
    if (draw < 50) return now() - sync_time_t'($urandom_range(30));
    if (draw < 65) return now() + sync_time_t'($urandom_range(10, 1));
    return (now() + sync_time_t'($urandom_range(200, 20))) & ~sync_time_t'(7);
  endfunction

  // Brings a semaphore's count back to its initial value, which the Busy rule requires before
  // its mode can change
  task automatic restore_count(int lock);
    bit [31:0] data;
    bit [1:0] resp;
    bfa_status_t value;
    bit lost;
    read_count(lock, data);
    for (int count = int'(data); count > units_initial[lock]; count--)
      take(Janitor, lock, NoDeadline, value, lost);
    for (int count = int'(data); count < units_initial[lock]; count++)
      post_unit(Janitor, lock, resp);
  endtask

  // Two locks of each plain mode and two semaphores for the round, and condition variables
  // on the FIFO and priority locks
  task automatic assign_modes();
    bfa_lock_mode_e pool[$] = '{
        LockFifo,
        LockFifo,
        LockPriority,
        LockPriority,
        LockReaderWriter,
        LockReaderWriter,
        LockSemaphore,
        LockSemaphore
    };
    int mutexes[$];
    for (int index = 0; index < 8; index++)
      if (modes[locks[index]] == LockSemaphore) restore_count(locks[index]);
    pool.shuffle();
    foreach (pool[index]) begin
      int lock = locks[index];
      modes[lock] = pool[index];
      if (pool[index] == LockSemaphore) make_semaphore(lock, $urandom_range(3));
      else make_plain(lock, pool[index]);
      if (pool[index] inside {LockFifo, LockPriority}) mutexes.push_back(lock);
    end
    for (int index = 8; index < locks.size(); index++) begin
      int lock = locks[index];
      modes[lock] = LockCondition;
      make_condition(lock, mutexes[$urandom_range(mutexes.size()-1)]);
    end
  endtask

  function int pick(bfa_lock_mode_e mode);
    int found[$];
    foreach (locks[index]) if (modes[locks[index]] == mode) found.push_back(locks[index]);
    return found[$urandom_range(found.size()-1)];
  endfunction

  // A command that is rejected or refused, or a SIGNAL from a thread that holds no mutex. The
  // thread holds nothing, so a WAIT is rejected whatever it names.
  task automatic stray(int thread);
    sync_thread worker = sync.threads[thread];
    bfa_status_t value;
    bit lost;
    bit [1:0] resp;
    int lock = locks[$urandom_range(locks.size()-1)];
    case ($urandom_range(
        7
    ))
      0: worker.command(SyncWait, lock, NoDeadline, 0, 0, resp, lost);
      1: worker.command(SyncSignal, lock, NoDeadline, 0, 0, resp, lost);
      2: worker.command(SyncBroadcast, lock, NoDeadline, 0, 0, resp, lost);
      3: worker.command(SyncRelease, pick(LockCondition), NoDeadline, 0, 0, resp, lost);
      4: worker.command(SyncAcquire, pick(LockCondition), NoDeadline, 0, 0, resp, lost);
      5: worker.command(SyncAcquireShared, pick(LockSemaphore), mix_deadline(), 0, 0, resp, lost);
      6: worker.command(SyncArrive, 64 + $urandom_range(191), NoDeadline, 0, 0, resp, lost);
      default: begin
        bfa_axi_txn txn = worker.command_txn(SyncAcquire, lock);
        txn.addr[SyncKindLsb+:SyncKindWidth] = 3'd7;
        worker.send(txn, lost);
      end
    endcase
    if (!lost) worker.read_status(value, lost);
  endtask

  task automatic semaphore_round(int thread, output bit lost);
    bfa_status_t value;
    bit [1:0] resp;
    int lock = pick(LockSemaphore);
    take(thread, lock, mix_deadline(), value, lost);
    if (!lost && value.state == StatusGranted) begin
      repeat ($urandom_range(20, 1)) @(posedge sync.probe.clk);
      post_unit(thread, lock, resp);
    end else if (!lost && $urandom_range(4) == 0) begin
      post_unit(thread, lock, resp);
    end
  endtask

  task automatic condition_round(int thread, output bit lost);
    bfa_status_t value;
    bit [1:0] resp;
    int condition = pick(LockCondition);
    int mutex = mutex_of[condition];
    lock_until_held(thread, mutex, 2'($urandom), 100, lost);
    if (lost) return;
    if ($urandom_range(1) == 0)
      wait_on(thread, condition, mix_deadline(), 2'($urandom), value, lost);
    else notify(thread, condition, $urandom_range(2) == 0);
    if (!lost && $urandom_range(3) == 0) notify(thread, pick(LockCondition), 1'($urandom_range(1)));
    if (!lost && holds(thread, mutex)) begin
      repeat ($urandom_range(10)) @(posedge sync.probe.clk);
      unlock_mutex(thread, mutex);
    end
  endtask

  task automatic lock_round(int thread, output bit lost);
    sync_thread worker = sync.threads[thread];
    bfa_status_t value;
    bfa_lock_mode_e mode = bfa_lock_mode_e'($urandom_range(2));
    int lock = pick(mode);
    bit shared = mode == LockReaderWriter && $urandom_range(1) == 1;
    if (shared) begin
      worker.acquire(lock, 1, mix_deadline(), 2'($urandom), value, lost);
      if (!lost && worker.held_lock == lock) begin
        repeat ($urandom_range(15, 1)) @(posedge sync.probe.clk);
        worker.release_lock(value, lost);
      end
    end else begin
      lock_mutex(thread, lock, mix_deadline(), 2'($urandom), value, lost);
      if (!lost && holds(thread, lock)) begin
        repeat ($urandom_range(15, 1)) @(posedge sync.probe.clk);
        unlock_mutex(thread, lock);
      end
    end
  endtask

  task automatic mix_worker(int thread);
    running++;
    workers_running++;
    fork
      begin
        bit lost = 0;
        for (int round = 0; round < iterations && !lost; round++) begin
          int draw = $urandom_range(99);
          if (draw < 8) stray(thread);
          else if (draw < 35) semaphore_round(thread, lost);
          else if (draw < 70) condition_round(thread, lost);
          else lock_round(thread, lost);
          repeat ($urandom_range(15)) @(posedge sync.probe.clk);
        end
        workers_running--;
        running--;
      end
    join_none
  endtask

  // Wakes the threads left waiting with no deadline once the others have gone: BROADCAST on
  // every condition variable with a node, and a post to every semaphore with a node
  task automatic janitor();
    running++;
    fork
      begin
        bit [1:0] resp;
        while (workers_running != 0) begin
          repeat (150) @(posedge sync.probe.clk);
          foreach (locks[index]) begin
            int lock = locks[index];
            if (linked_on(lock) == 0) continue;
            if (modes[lock] == LockCondition) notify(Janitor, lock, 1);
            else if (modes[lock] == LockSemaphore) post_unit(Janitor, lock, resp);
          end
        end
        running--;
      end
    join_none
  endtask

  // Mode writes during the round: the value a lock already has (refused while busy, and
  // otherwise changing nothing, since a semaphore's count then equals its initial count),
  // reserved modes, a condition variable naming itself and partial strobes
  task automatic register_poker();
    running++;
    fork
      begin
        bit [31:0] data;
        bit error;
        while (mixing) begin
          int lock = locks[$urandom_range(locks.size()-1)];
          bit [31:0] current = mode_value(
              modes[lock],
              mutex_of[lock] < 0 ? 0 : mutex_of[lock],
              modes[lock] == LockSemaphore ? units_initial[lock] : 0
          );
          repeat ($urandom_range(20, 3)) @(posedge sync.probe.clk);
          case ($urandom_range(
              9
          ))
            0:
            sync.apb_write(mode_reg(lock), mode_value(bfa_lock_mode_e'($urandom_range(7, 5))),
                           error);
            1: sync.apb_write(mode_reg(lock), mode_value(LockCondition, lock), error);
            2: sync.apb_write_strobes(mode_reg(lock), current, 4'b0111, error);
            3, 4: read_count(lock, data);
            5: sync.apb_read(mode_reg(lock), data, error);
            6: sync.apb_read(16'(RegStatusBase + 4 * $urandom_range(127)), data, error);
            default: sync.apb_write(mode_reg(lock), current, error);
          endcase
        end
        running--;
      end
    join_none
  endtask

  virtual task body(bfa_env env);
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("iterations=%d", iterations));
    foreach (modes[lock]) modes[lock] = LockFifo;
    env.set_backpressure(85, 2);
    sync.set_barrier(40, 1, 0, 2);
    sync.set_barrier(41, 1, 1, 2, now() + 300, 37);
    start_traffic(env, 4, 4);
    for (int round = 0; round < rounds; round++) begin
      assign_modes();
      mixing = 1;
      register_poker();
      for (int thread = 0; thread < FirstArriving; thread++) mix_worker(thread);
      for (int thread = FirstArriving; thread < Janitor; thread++)
      barrier_worker(thread, thread < FirstArriving + 2 ? 40 : 41, iterations / 2, 80);
      janitor();
      while (workers_running != 0) @(posedge sync.probe.clk);
      mixing = 0;
      wait_running();
      sync.wait_settled();
    end
    traffic_stop = 1;
    while (traffic_running != 0) @(posedge sync.probe.clk);
    report_threads("sync_five_mode_random");
  endtask
endclass

class sync_cv_random_tests;
  static function bfa_test create(string name);
    case (name)
      "sync_semaphore_traffic": begin
        sync_semaphore_traffic test = new();
        return test;
      end
      "sync_producer_consumer": begin
        sync_producer_consumer test = new();
        return test;
      end
      "sync_broadcast_waiters": begin
        sync_broadcast_waiters test = new();
        return test;
      end
      "sync_sleeper_reset": begin
        sync_sleeper_reset test = new();
        return test;
      end
      "sync_post_timing": begin
        sync_post_timing test = new();
        return test;
      end
      "sync_wait_busy_cycles": begin
        sync_wait_busy_cycles test = new();
        return test;
      end
      "sync_five_mode_random": begin
        sync_five_mode_random test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
