// Base of the semaphore and condition-variable tests. Each case computes its own expected
// cycles and values and checks them besides the model's checks.
class sync_cv_test extends sync_test;
  int latency;
  sync_time_t wake_log[128][$];  // wake cycles seen on wake_o, by thread
  bfa_status_t outcomes[int];  // last value a background waiter returned

  virtual task body(bfa_env env);
    sync.model.keep_log = 1;
    exact_ports();
    fork
      watch_wakes();
    join_none
    measure_latency(127, 255, latency);
    scenario(env);
  endtask

  virtual task scenario(bfa_env env);
  endtask

  task automatic watch_wakes();
    forever begin
      @(posedge sync.probe.clk);
      if (!sync.probe.rst_n) continue;
      for (int thread = 0; thread < 128; thread++)
      if (sync.probe.wake[thread]) wake_log[thread].push_back(sync.probe.timebase);
    end
  endtask

  // STIMULUS

  // Posts a command so that, with nothing ahead of it and no hold, it is accepted in `cycle`
  task automatic post_for(sync_time_t cycle, int thread, bfa_sync_kind_e kind, int index,
                          output bfa_axi_txn txn, input sync_time_t deadline = NoDeadline,
                          bit [1:0] level = 0, bit sense_value = 0, int port = -1);
    wait_for_cycle(cycle - sync_time_t'(latency));
    bfa_report::check(now() == cycle - sync_time_t'(latency), $sformatf(
                      "stimulus for %0d late: posted at %0d", cycle, now()));
    txn = sync.post(thread, kind, index, deadline, level, sense_value, port);
  endtask

  task automatic post_now(int thread, bfa_sync_kind_e kind, int index, output bfa_axi_txn txn,
                          input sync_time_t deadline = NoDeadline, bit [1:0] level = 0,
                          int port = -1);
    @(negedge sync.probe.clk);
    txn = sync.post(thread, kind, index, deadline, level, 0, port);
  endtask

  task automatic finish_txn(bfa_axi_txn txn);
    sync.env.axi[txn.port].wait_done(txn);
  endtask

  // Thread takes the mutex, then waits on the condition variable in the background
  task automatic waiter_on(int thread, int condition, int mutex, sync_time_t deadline,
                           bit [1:0] level, int hold);
    acquire_check(thread, mutex, StatusGranted);
    running++;
    fork
      begin
        bfa_status_t value;
        bit lost;
        sync.threads[thread].wait_on(condition, deadline, level, value, lost);
        outcomes[thread] = value;
        if (!lost && value.state == StatusGranted) begin
          order.push_back(thread);
          repeat (hold) @(posedge sync.probe.clk);
          sync.threads[thread].release_lock(value, lost);
        end
        running--;
      end
    join_none
    wait_queued(thread);
  endtask

  // Gives up a hold that a raw command will release
  function void drop_hold(int thread);
    if (sync.threads[thread].held_lock >= 0)
      sync.board.unclaim(thread, sync.threads[thread].held_lock);
    sync.threads[thread].held_lock = -1;
  endfunction

  // CHECKS

  function sync_time_t accepted_at(bfa_axi_txn txn);
    foreach (sync.model.accepted_log[index])
    if (sync.model.accepted_log[index].txn == txn)
      return sync.model.accepted_log[index].accept_time;
    return '1;
  endfunction

  function void expect_accept(bfa_axi_txn txn, sync_time_t cycle, string what);
    sync_time_t seen = accepted_at(txn);
    bfa_report::check(seen == cycle, $sformatf(
                      "%s: accepted at %0d, expected %0d", what, seen, cycle));
  endfunction

  function void expect_resp(bfa_axi_txn txn, bit [1:0] resp, string what);
    bfa_report::check(txn.bresp == resp, $sformatf(
                      "%s: BRESP %0d, expected %0d", what, txn.bresp, resp));
  endfunction

  function bit woke_at(int thread, sync_time_t cycle);
    sync_time_t cycles[$] = wake_log[thread];
    foreach (cycles[index]) if (cycles[index] == cycle) return 1;
    return 0;
  endfunction

  function int wakes_between(int thread, sync_time_t first, sync_time_t last);
    sync_time_t cycles[$] = wake_log[thread];
    int count = 0;
    foreach (cycles[index]) if (cycles[index] >= first && cycles[index] <= last) count++;
    return count;
  endfunction

  // Waits until the cycle has gone by
  task automatic expect_wake(int thread, sync_time_t cycle, string what);
    sync_time_t cycles[$];
    string seen = "";
    while (now() <= cycle) @(posedge sync.probe.clk);
    cycles = wake_log[thread];
    foreach (cycles[index]) seen = {seen, $sformatf(" %0d", cycles[index])};
    bfa_report::check(woke_at(thread, cycle), $sformatf(
                      "%s: thread %0d not woken at %0d (wakes at%s)", what, thread, cycle, seen));
  endtask

  task automatic expect_no_wake(int thread, sync_time_t first, sync_time_t last, string what);
    while (now() <= last) @(posedge sync.probe.clk);
    bfa_report::check(wakes_between(thread, first, last) == 0, $sformatf(
                      "%s: thread %0d woken between %0d and %0d", what, thread, first, last));
  endtask

  // Status over APB, which the model checks too
  task automatic expect_status(int thread, bfa_status_state_e state, int index, string what,
                               bfa_sync_error_e error = SyncErrNone, bit barrier = 0,
                               bit shared = 0);
    bfa_status_t value;
    bfa_status_t expected = sync_model::make_status(state, index, shared, barrier, error);
    sync.read_status_reg(thread, value);
    bfa_report::check(value == expected, $sformatf(
                      "%s: thread %0d status %s, expected %s",
                      what,
                      thread,
                      sync_model::status_text(
                          value
                      ),
                      sync_model::status_text(
                          expected
                      )
                      ));
  endtask

  task automatic expect_count(int lock, int count, string what);
    int seen;
    sync.read_lock_count(lock, seen);
    bfa_report::check(seen == count, $sformatf(
                      "%s: LockCount %0d reads %0d, expected %0d", what, lock, seen, count));
  endtask

  // A raw command answered with SLVERR and status ERROR with that code
  task automatic expect_rejected(int thread, bfa_sync_kind_e kind, int index,
                                 bfa_sync_error_e error, bit [1:0] level = 0);
    bfa_axi_txn txn;
    string what = $sformatf("thread %0d %s %0d", thread, kind.name(), index);
    post_now(thread, kind, index, txn, NoDeadline, level);
    finish_txn(txn);
    expect_resp(txn, RespSlverr, what);
    expect_status(thread, StatusError, index, what, error, 0, kind == SyncAcquireShared);
  endtask

  // LockCount reads back to back until `last`, each checked by the model for its cycle
  task automatic count_poller(int lock, sync_time_t last);
    running++;
    fork
      begin
        int seen;
        while (now() < last) sync.read_lock_count(lock, seen);
        running--;
      end
    join_none
  endtask

  task automatic lock_mode_write(int lock, bit [31:0] value, bit refused, string what);
    bit error;
    sync.apb_write(16'(RegLockModeBase + 4 * lock), value, error);
    bfa_report::check(
        error == refused, $sformatf(
        "%s: LockMode %0d write of %08h %s", what, lock, value, choose(error, "refused", "taken")));
  endtask

  task automatic expect_lock_mode(int lock, bit [31:0] value, string what);
    bit [31:0] data;
    bit error;
    sync.apb_read(16'(RegLockModeBase + 4 * lock), data, error);
    bfa_report::check(data == value, $sformatf(
                      "%s: LockMode %0d reads %08h, expected %08h", what, lock, data, value));
  endtask
endclass

// The example of the specification, the posts of CV-01 and the count at its limit
class sync_cv_semaphore extends sync_cv_test;
  function new();
    min_checks = 150;
    required_races = '{
        "semaphore_walk_ended_without_grant",
        "semaphore_acquire_as_walk_ended",
        "semaphore_acquire_during_walk",
        "held at S0 (semaphore post)",
        "semaphore_count_max",
        "semaphore_granted_by_walk"
    };
  endfunction

  // Expired nodes of the threads from `first` on, kept linked while the unlinker works on a
  // backlog of lower-numbered nodes
  task automatic expired_nodes(int lock, int first, int count, output sync_time_t deadline);
    int members[$];
    deadline = now() + 150;
    for (int thread = first; thread < first + count; thread++) begin
      waiter_async(thread, lock, 0, deadline, 0, 0);
      members.push_back(thread);
    end
    wait_all_queued(members);
    unlinker_backlog(lock + 1, 2, 10, 40, deadline - 1);
  endtask

  // Count 0 and expired nodes A and B: a post at t skips A at t + 2 and B at t + 3 and adds one
  // there. An ACQUIRE in S1 at t + 3 is granted at once, one in S1 at t + 2 queues and is granted
  // by the walk at t + 4.
  task automatic example(int lock, bit early);
    int taker = 60;
    sync_time_t deadline;
    sync_time_t post;
    bfa_axi_txn release_txn;
    bfa_axi_txn acquire_txn;
    sync.set_semaphore(lock, 0);
    expired_nodes(lock, 120, 2, deadline);
    post = deadline + 5;
    count_poller(lock, post + 12);
    fork
      post_for(post, 3, SyncRelease, lock, release_txn);
      post_for(post + (early ? 1 : 2), taker, SyncAcquire, lock, acquire_txn);
    join
    finish_txn(release_txn);
    finish_txn(acquire_txn);
    expect_accept(release_txn, post, "post");
    expect_accept(acquire_txn, post + (early ? 1 : 2), "ACQUIRE");
    if (early) begin
      expect_wake(taker, post + 6, "ACQUIRE queued behind B");
      expect_count(lock, 0, "unit taken by the walk's grant");
    end else begin
      expect_no_wake(taker, post, post + 20, "ACQUIRE granted at once");
      expect_count(lock, 0, "unit taken at once");
    end
    expect_status(taker, StatusGranted, lock, "ACQUIRE");
    wait_running();
    sync.wait_settled();

    // Any thread may post
    post_now(5, SyncRelease, lock, release_txn);
    finish_txn(release_txn);
    expect_count(lock, 1, "after the post");
    sync.wait_settled();
  endtask

  // CV-01: a post's walk over three expired nodes ends without a grant, a second post waits for
  // that walk and starts one over the same nodes, and two ACQUIREs come during the second walk.
  // The first takes the unit at once and the second queues and is granted by the walk.
  task automatic posts_over_expired();
    int lock = 102;
    sync_time_t deadline;
    sync_time_t first;
    sync_time_t second;
    bfa_axi_txn posts[2];
    bfa_axi_txn takers[2];
    sync.set_semaphore(lock, 0);
    expired_nodes(lock, 120, 3, deadline);
    first  = deadline + 4;
    second = first + 5;
    count_poller(lock, second + 20);
    fork
      post_for(first, 4, SyncRelease, lock, posts[0]);
      post_for(first + 1, 5, SyncRelease, lock, posts[1]);
      post_for(second + 1, 62, SyncAcquire, lock, takers[0]);
      post_for(second + 2, 63, SyncAcquire, lock, takers[1]);
    join
    foreach (posts[index]) finish_txn(posts[index]);
    foreach (takers[index]) finish_txn(takers[index]);
    expect_accept(posts[0], first, "first post");
    expect_accept(posts[1], second,
                  "second post, held until the cycle after the walk's last visit");
    expect_accept(takers[0], second + 1, "first ACQUIRE");
    expect_accept(takers[1], second + 2, "second ACQUIRE");
    expect_no_wake(62, second, second + 20, "first ACQUIRE granted at once");
    expect_wake(63, second + 4 + 3, "second ACQUIRE granted by the walk after three skips");
    expect_status(62, StatusGranted, lock, "first ACQUIRE");
    expect_status(63, StatusGranted, lock, "second ACQUIRE");
    expect_count(lock, 0, "both units taken");
    wait_running();
    sync.wait_settled();

    post_now(62, SyncRelease, lock, posts[0]);
    finish_txn(posts[0]);
    post_now(63, SyncRelease, lock, posts[1]);
    finish_txn(posts[1]);
    sync.wait_settled();
    expect_count(lock, 2, "both units back");
    lock_mode_write(lock, sync_env::lock_config(LockSemaphore, 0, 0), 1,
                    "count 2 against initial count 0");
  endtask

  // The count stops at 65,535, and RELEASE there is rejected
  task automatic overflow();
    int lock = 104;
    bfa_axi_txn txn;
    sync.set_semaphore(lock, 65534);
    expect_count(lock, 65534, "initial count");
    post_now(6, SyncRelease, lock, txn);
    finish_txn(txn);
    expect_resp(txn, RespOkay, "post to 65,535");
    expect_status(6, StatusIdle, lock, "post to 65,535");
    expect_count(lock, 65535, "count at its limit");
    lock_mode_write(lock, sync_env::lock_config(LockSemaphore, 0, 65535), 1,
                    "count differs from initial count");
    expect_rejected(7, SyncRelease, lock, SyncErrCountOverflow);
    expect_count(lock, 65535, "after the refused post");
    acquire_check(8, lock, StatusGranted);
    expect_count(lock, 65534, "after an ACQUIRE");
    lock_mode_write(lock, sync_env::lock_config(LockSemaphore, 0, 65534), 0,
                    "count equals initial count");
    expect_count(lock, 65534, "rewritten");

    // One thread may take several units, and each ACQUIRE is granted at once
    acquire_check(8, lock, StatusGranted);
    acquire_check(8, lock, StatusGranted);
    expect_count(lock, 65532, "three units taken by one thread");
    sync.set_semaphore(lock + 1, 65535);
    expect_rejected(9, SyncRelease, lock + 1, SyncErrCountOverflow);
    sync.wait_settled();
  endtask

  virtual task scenario(bfa_env env);
    example(100, 0);
    example(106, 1);
    posts_over_expired();
    overflow();
  endtask
endclass

// WAIT, SIGNAL and BROADCAST on free and held mutexes, and the cases CV-02 and CV-03
class sync_cv_wait extends sync_cv_test;
  function new();
    min_checks = 250;
    required_races = '{
        "held at S0 (mutex read)",
        "held at S0 (requeue)",
        "moved_granted_at_requeue",
        "moved_queued_on_mutex",
        "wait_released_into_handoff",
        "wait_expired_between_cycles",
        "signal_without_waiter",
        "held at S0 (move)",
        "held at S0 (second WAIT cycle)"
    };
  endfunction

  task automatic release_raw(int thread, int lock);
    bfa_axi_txn txn;
    post_now(thread, SyncRelease, lock, txn);
    finish_txn(txn);
    expect_resp(txn, RespOkay, $sformatf("thread %0d RELEASE %0d", thread, lock));
  endtask

  // A WAIT is accepted one cycle late because of the mutex read, and a SIGNAL at s grants its
  // waiter at s + 6 when the mutex is free
  task automatic signal_free_mutex();
    int mutex = 110;
    int condition = 111;
    sync_time_t wait_cycle;
    sync_time_t signal;
    bfa_axi_txn txn;
    bfa_axi_txn behind;
    sync.set_condition(condition, mutex);
    expect_lock_mode(condition, sync_env::lock_config(LockCondition, mutex, 0),
                     "condition variable");

    post_now(21, SyncSignal, condition, txn);
    finish_txn(txn);
    expect_resp(txn, RespOkay, "SIGNAL with no waiter");
    expect_status(21, StatusIdle, condition, "SIGNAL with no waiter");

    // An ACQUIRE right behind the WAIT waits out the WAIT's second S1 cycle
    acquire_check(20, mutex, StatusGranted);
    drop_hold(20);
    wait_cycle = now() + 10;
    fork
      post_for(wait_cycle, 20, SyncWait, condition, txn);
      post_for(wait_cycle + 1, 26, SyncAcquire, 119, behind);
    join
    finish_txn(txn);
    finish_txn(behind);
    expect_accept(txn, wait_cycle + 1, "WAIT held for its mutex read");
    expect_accept(behind, wait_cycle + 3, "ACQUIRE held in the WAIT's second S1 cycle");
    expect_status(26, StatusGranted, 119, "ACQUIRE behind the WAIT");
    release_raw(26, 119);
    expect_resp(txn, RespOkay, "WAIT");
    expect_status(20, StatusWaiting, condition, "WAIT queued");
    wait_queued(20);

    signal = now() + 10;
    post_for(signal, 21, SyncSignal, condition, txn);
    finish_txn(txn);
    expect_accept(txn, signal, "SIGNAL");
    expect_status(21, StatusIdle, condition, "SIGNAL");
    sync.wait_cycles(10);
    expect_wake(20, signal + 6, "moved waiter, mutex free");
    expect_status(20, StatusGranted, mutex, "moved waiter");
    release_raw(20, mutex);
    sync.wait_settled();
  endtask

  // A SIGNAL presented while another's move runs waits for the move and its requeue
  task automatic signal_behind_signal();
    int mutex = 110;
    int condition = 111;
    sync_time_t signal;
    bfa_axi_txn signals[2];
    waiter_on(27, condition, mutex, NoDeadline, 0, 4);
    waiter_on(28, condition, mutex, NoDeadline, 0, 2);
    signal = now() + 10;
    fork
      post_for(signal, 21, SyncSignal, condition, signals[0]);
      post_for(signal + 1, 29, SyncSignal, condition, signals[1]);
    join
    foreach (signals[index]) finish_txn(signals[index]);
    expect_accept(signals[0], signal, "first SIGNAL");
    expect_accept(signals[1], signal + 4, "second SIGNAL, held by the move and its requeue");
    wait_running();
    expect_wake(27, signal + 6, "first SIGNAL's waiter");
    expect_order("two SIGNALs", '{27, 28});
    sync.wait_settled();
  endtask

  // The holder BROADCASTs and then WAITs at once. The WAIT is held until the move and its
  // requeues are over, so the move never visits its node, and its release hands the mutex to
  // the first moved waiter.
  task automatic broadcast_then_wait();
    int mutex = 110;
    int condition = 111;
    int holder = 36;
    sync_time_t broadcast;
    bfa_axi_txn txns[2];
    for (int thread = 33; thread <= 35; thread++)
      waiter_on(thread, condition, mutex, NoDeadline, 0, 2);
    acquire_check(holder, mutex, StatusGranted);
    drop_hold(holder);
    broadcast = now() + 10;
    fork
      post_for(broadcast, holder, SyncBroadcast, condition, txns[0]);
      post_for(broadcast + 1, holder, SyncWait, condition, txns[1]);
    join
    foreach (txns[index]) finish_txn(txns[index]);
    expect_accept(txns[0], broadcast, "BROADCAST");
    expect_accept(txns[1], broadcast + 6, "WAIT held by the move and three requeues");
    expect_wake(33, broadcast + 6 + 4, "hand-off started by the WAIT");
    wait_running();
    expect_order("BROADCAST then WAIT", '{33, 34, 35});
    expect_status(holder, StatusWaiting, condition, "WAIT behind the BROADCAST");
    post_now(21, SyncSignal, condition, txns[0]);
    finish_txn(txns[0]);
    sync.wait_cycles(10);
    expect_status(holder, StatusGranted, mutex, "WAIT behind the BROADCAST, then signalled");
    release_raw(holder, mutex);
    sync.wait_settled();
  endtask

  // BROADCAST by the holder of a priority mutex: both waiters queue on the mutex by priority.
  // An ACQUIRE or ARRIVE presented in the cycles in which S0 takes the moved nodes waits for both.
  task automatic broadcast_held_mutex(bit arrive);
    int mutex = 112;
    int condition = 113;
    int other = 114;
    sync_time_t broadcast;
    bfa_axi_txn txn;
    bfa_axi_txn acquire;
    int barrier = 6;
    if (sync.model.lock_mode[condition] != LockCondition) begin
      sync.set_lock_mode(mutex, LockPriority);
      sync.set_condition(condition, mutex);
      sync.set_barrier(barrier, 1, 0, 1);
    end
    waiter_on(22, condition, mutex, NoDeadline, 1, 2);
    waiter_on(23, condition, mutex, NoDeadline, 3, 2);
    acquire_check(24, mutex, StatusGranted);
    drop_hold(24);

    broadcast = now() + 10;
    fork
      post_for(broadcast, 24, SyncBroadcast, condition, txn);
      if (arrive)
        post_for(broadcast + 3, 25, SyncArrive, barrier, acquire, NoDeadline, 0,
                 sync.threads[25].sense[barrier]);
      else post_for(broadcast + 3, 25, SyncAcquire, other, acquire);
    join
    finish_txn(txn);
    finish_txn(acquire);
    expect_accept(txn, broadcast, "BROADCAST");
    expect_accept(acquire, broadcast + 5, $sformatf(
                  "%s held while S0 takes two moved nodes", choose(arrive, "ARRIVE", "ACQUIRE")));
    expect_status(24, StatusIdle, condition, "BROADCAST");
    expect_status(22, StatusWaiting, mutex, "moved onto the held mutex");
    expect_status(23, StatusWaiting, mutex, "moved onto the held mutex");
    expect_no_wake(22, broadcast, now(), "moved onto the held mutex");
    release_raw(24, mutex);
    if (arrive) begin
      expect_wake(25, broadcast + 5 + 3, "barrier of one");
      sync.threads[25].sense[barrier] = !sync.threads[25].sense[barrier];
    end else begin
      release_raw(25, other);
    end
    wait_running();
    expect_order("BROADCAST onto a priority mutex", '{23, 22});
    sync.wait_settled();
  endtask

  // CV-02: the thread granted the mutex by a WAIT's hand-off sends its own WAIT at once. Its B
  // responses are held back, so the grant wake comes before the ACQUIRE's B and the move's
  // grant before the WAIT's B when `hold_wait` is set.
  task automatic wait_after_handoff(bit hold_wait);
    int mutex = 115;
    int condition = 116;
    int first = 30;
    int second = 31;
    int port = second % 4;
    sync_time_t wait_cycle;
    sync_time_t signals[2];
    sync_time_t returned;
    int wakes_before;
    bfa_status_t second_value;
    bfa_axi_txn txn;
    bit done = 0;
    if (sync.model.lock_mode[condition] != LockCondition) sync.set_condition(condition, mutex);
    acquire_check(first, mutex, StatusGranted);
    sync.env.axi[port].b_ready_percent = 0;
    fork
      begin
        bfa_status_t value;
        bit lost;
        sync.threads[second].acquire(mutex, 0, NoDeadline, 0, value, lost);
        bfa_report::check(value.state == StatusGranted && int'(value.index) == mutex, $sformatf(
                          "second thread's ACQUIRE: %s", sync_model::status_text(value)));
        wakes_before = sync.threads[second].wakes;
        sync.env.axi[port].b_ready_percent = hold_wait ? 0 : 100;
        sync.threads[second].wait_on(condition, NoDeadline, 0, second_value, lost);
        returned = now();
        sync.threads[second].release_lock(value, lost);
        done = 1;
      end
    join_none
    wait_queued(second);

    drop_hold(first);
    wait_cycle = now() + 10;
    post_for(wait_cycle, first, SyncWait, condition, txn);
    sync.wait_cycles(12);
    expect_wake(second, wait_cycle + 1 + 4, "hand-off started by the WAIT");
    sync.env.axi[port].b_ready_percent = 100;
    finish_txn(txn);
    wait_queued(second);

    signals[0] = now() + 10;
    post_for(signals[0], 32, SyncSignal, condition, txn);
    finish_txn(txn);
    sync.wait_cycles(8);
    expect_wake(first, signals[0] + 6, "first waiter moved onto the free mutex");
    release_raw(first, mutex);
    signals[1] = now() + 10;
    post_for(signals[1], 32, SyncSignal, condition, txn);
    finish_txn(txn);
    sync.wait_cycles(12);
    expect_wake(second, signals[1] + 6, "second waiter moved onto the free mutex");
    sync.env.axi[port].b_ready_percent = 100;
    while (!done) @(posedge sync.probe.clk);
    bfa_report::check(second_value.state == StatusGranted && int'(second_value.index) == mutex,
                      $sformatf(
                      "second thread's WAIT returned %s", sync_model::status_text(second_value)));
    bfa_report::check(
        returned > signals[1] + 6, $sformatf(
        "second thread's WAIT returned at %0d, before its wake at %0d", returned, signals[1] + 6));
    bfa_report::check(
        sync.threads[second].wakes == wakes_before + 1, $sformatf(
        "second thread woken %0d times during its WAIT", sync.threads[second].wakes - wakes_before
        ));
    sync.wait_settled();
  endtask

  // CV-03: WAIT with D zero to four cycles after its acceptance t, on a mutex that another
  // thread waits for. At D <= t + 1 the WAIT is refused and the thread keeps the mutex.
  // Otherwise the waiter is granted at t + 4 and the WAIT times out at D + 2.
  task automatic wait_deadlines(int ahead);
    int mutex = 117;
    int condition = 118;
    int thread = 40 + ahead;
    int waiting = 50 + ahead;
    sync_time_t accept;
    sync_time_t deadline;
    bfa_axi_txn txn;
    if (sync.model.lock_mode[condition] != LockCondition) sync.set_condition(condition, mutex);
    acquire_check(thread, mutex, StatusGranted);
    waiter(waiting, mutex, 0, NoDeadline, 0, 2);
    drop_hold(thread);
    accept   = now() + 10;
    deadline = accept + sync_time_t'(ahead);
    post_for(accept - 1, thread, SyncWait, condition, txn, deadline);
    finish_txn(txn);
    expect_accept(txn, accept, "WAIT");
    expect_resp(txn, RespOkay, "WAIT");
    sync.wait_cycles(12);
    if (ahead <= 1) begin
      expect_status(thread, StatusTimeout, condition, "WAIT refused at once");
      expect_no_wake(thread, accept, now(), "WAIT refused at once");
      expect_no_wake(waiting, accept, now(), "mutex kept by the refused WAIT");
      release_raw(thread, mutex);
    end else begin
      expect_wake(waiting, accept + 4, "hand-off started by the WAIT");
      expect_wake(thread, deadline + 2, "WAIT timed out on the condition variable");
      expect_status(thread, StatusTimeout, condition, "WAIT timed out");
      expect_rejected(thread, SyncRelease, mutex, SyncErrNotHolder);
    end
    wait_running();
    sync.wait_settled();
  endtask

  virtual task scenario(bfa_env env);
    signal_free_mutex();
    signal_behind_signal();
    broadcast_then_wait();
    broadcast_held_mutex(0);
    broadcast_held_mutex(1);
    wait_after_handoff(0);
    wait_after_handoff(1);
    for (int ahead = 0; ahead <= 4; ahead++) wait_deadlines(ahead);
  endtask
endclass

// SIGNAL against the head waiter's deadline D. The first visit v = t + 2 skips the head when
// v >= D. Otherwise the head is moved, and its requeue S1 at v + 2 grants it when that is before
// D or queues it expired on the mutex. Every timeout comes at D + 2.
class sync_cv_deadline extends sync_cv_test;
  function new();
    min_checks = 300;
    required_races = '{
        "signal_skipped_expiring_head",
        "moved_expired_in_requeue",
        "moved_timeout_on_mutex",
        "moved_granted_at_requeue",
        "move_skipped_expired",
        "moved_expiring_before_requeue"
    };
  endfunction

  task automatic signal_case(int offset);
    int mutex = 121;
    int condition = 122;
    int head = 70;
    int behind = 71;
    int signaller = 72;
    sync_time_t deadline;
    sync_time_t signal;
    sync_time_t visit;
    bfa_axi_txn txn;
    if (sync.model.lock_mode[condition] != LockCondition) sync.set_condition(condition, mutex);
    outcomes.delete();
    order.delete();
    deadline = now() + 200;
    waiter_on(head, condition, mutex, deadline, 0, 2);
    waiter_on(behind, condition, mutex, NoDeadline, 0, 2);
    unlinker_backlog(123, 2, 10, 40, deadline - 1);

    signal = deadline + sync_time_t'(offset);
    visit  = signal + 2;
    post_for(signal, signaller, SyncSignal, condition, txn);
    finish_txn(txn);
    expect_accept(txn, signal, "SIGNAL");
    while (now() < deadline + 12 || now() < signal + 12) @(posedge sync.probe.clk);

    if (visit >= deadline) begin
      expect_wake(head, deadline + 2, "head skipped, timed out on the condition variable");
      expect_wake(behind, signal + 7, "waiter behind the skipped head");
      expect_status(head, StatusTimeout, condition, "skipped head");
    end else if (visit + 2 >= deadline) begin
      expect_wake(head, deadline + 2, "head moved and expired in the requeue slot");
      expect_status(head, StatusTimeout, mutex, "head timed out on the mutex");
      expect_no_wake(behind, signal, now(), "SIGNAL ends at the moved head");
    end else begin
      expect_wake(head, signal + 6, "head moved and granted");
      expect_no_wake(behind, signal, now(), "SIGNAL ends at the moved head");
    end

    // The waiter left on the condition variable is moved by a second SIGNAL, once the head has
    // let go of the mutex
    while (sync.model.holder[mutex] >= 0 || sync.threads[head].busy) @(posedge sync.probe.clk);
    if (sync.model.linked[behind] && sync.model.node_lock[behind] == condition) begin
      sync_time_t second = now() + 10;
      post_for(second, signaller, SyncSignal, condition, txn);
      finish_txn(txn);
      sync.wait_cycles(10);
      expect_wake(behind, second + 6, "second SIGNAL");
    end
    wait_running();
    bfa_report::check(
        outcomes.exists(head
        ) && outcomes[head].state == (visit + 2 < deadline ? StatusGranted : StatusTimeout),
        $sformatf(
        "SIGNAL at D%0d: head thread returned %s", offset, sync_model::status_text(outcomes[head])
        ));
    sync.wait_settled();
  endtask

  virtual task scenario(bfa_env env);
    for (int offset = -5; offset <= 3; offset++) signal_case(offset);
  endtask
endclass

// CV-04 and CV-05
class sync_cv_review extends sync_cv_test;
  function new();
    min_checks = 400;
    required_races = '{
        "walkers_counted_with_move",
        "unlinker_stopped_by_walkers",
        "unlinker_started_handoff",
        "held at S0 (walkers)",
        "held at S0 (own WAIT)",
        "held at S0 (requeue)"
    };
  endfunction

  // CV-04. RELEASEs at D - 2 and D - 1 start walks over 20 expired nodes each. At D the
  // unlinker takes the expired head of a reader-held lock and starts a hand-off there, and a
  // SIGNAL is accepted. At D + 1 three walks visit and the SIGNAL is in S1, so the unlinker
  // stops. A RELEASE behind the SIGNAL waits for a walker until the move's requeue is over.
  task automatic walkers_with_move();
    int locks[2] = '{124, 125};
    int mutex = 126;
    int condition = 127;
    int reader_lock = 128;
    int spare = 129;
    int members[$];
    sync_time_t deadline;
    bfa_axi_txn releases[2];
    bfa_axi_txn signal;
    bfa_axi_txn spare_release;
    sync.set_condition(condition, mutex);
    sync.set_lock_mode(reader_lock, LockReaderWriter);
    foreach (locks[index]) acquire_check(index, locks[index], StatusGranted);
    acquire_check(3, reader_lock, StatusGranted, 1);
    acquire_check(6, spare, StatusGranted);
    deadline = now() + 700;
    waiter(4, reader_lock, 0, deadline, 0, 0);
    waiter(5, reader_lock, 1, NoDeadline, 0, 2);
    for (int thread = 10; thread < 50; thread++) begin
      waiter_async(thread, locks[thread%2], 0, deadline, 0, 0);
      members.push_back(thread);
    end
    for (int thread = 60; thread < 70; thread++) begin
      waiter_async(thread, spare, 0, deadline, 0, 0);
      members.push_back(thread);
    end
    wait_all_queued(members);
    waiter(100, locks[0], 0, NoDeadline, 0, 2);
    waiter(101, locks[1], 0, NoDeadline, 0, 2);
    waiter(103, spare, 0, NoDeadline, 0, 2);
    for (int thread = 50; thread < 60; thread++)
      waiter_on(thread, condition, mutex, deadline, 0, 0);
    waiter_on(102, condition, mutex, NoDeadline, 0, 2);
    bfa_report::check(now() + 10 < deadline, $sformatf("set-up ran past %0d", deadline - 10));

    foreach (locks[index]) begin
      drop_hold(index);
    end
    fork
      post_for(deadline - 2, 0, SyncRelease, locks[0], releases[0]);
      post_for(deadline - 1, 1, SyncRelease, locks[1], releases[1]);
      post_for(deadline, 7, SyncSignal, condition, signal);
      begin
        wait_for_cycle(deadline - sync_time_t'(latency) + 1);
        drop_hold(6);
        spare_release = sync.post(6, SyncRelease, spare);
      end
    join
    finish_txn(releases[0]);
    finish_txn(releases[1]);
    finish_txn(signal);
    finish_txn(spare_release);
    expect_accept(releases[0], deadline - 2, "first RELEASE");
    expect_accept(releases[1], deadline - 1, "second RELEASE");
    expect_accept(signal, deadline, "SIGNAL");
    expect_accept(spare_release, deadline + 14, "RELEASE held by the walkers, then by the requeue");
    wait_running();
    expect_wake(5, deadline + 3, "hand-off that the unlinker started");
    expect_wake(102, deadline + 6 + 10, "SIGNAL past ten expired waiters");
    expect_wake(100, deadline - 2 + 4 + 20, "first walk past twenty expired nodes");
    expect_wake(101, deadline - 1 + 4 + 20, "second walk past twenty expired nodes");
    release_thread(3);
    sync.wait_settled();
  endtask

  // The unlinker works through 20 expired nodes from D and reaches the expired head of a
  // condition variable at D + 20, the first S1 cycle of a WAIT on it accepted at t = D + 19.
  // That cycle works on the mutex, so the head is removed there, and a SIGNAL at t + 2 reaches
  // the live waiter behind it at its first visit.
  task automatic unlinker_in_wait_cycles();
    int mutex = 133;
    int condition = 134;
    int expiring = 60;
    int live = 61;
    int waiting = 62;
    sync_time_t deadline;
    sync_time_t accept;
    bfa_axi_txn wait_txn;
    bfa_axi_txn signal;
    sync.set_condition(condition, mutex);
    deadline = now() + 300;
    waiter_on(expiring, condition, mutex, deadline, 0, 0);
    waiter_on(live, condition, mutex, NoDeadline, 0, 2);
    acquire_check(waiting, mutex, StatusGranted);
    unlinker_backlog(132, 2, 10, 20, deadline);
    drop_hold(waiting);
    accept = deadline + 19;
    fork
      post_for(accept - 1, waiting, SyncWait, condition, wait_txn);
      post_for(accept + 2, 63, SyncSignal, condition, signal);
    join
    finish_txn(wait_txn);
    finish_txn(signal);
    expect_accept(wait_txn, accept, "WAIT");
    expect_accept(signal, accept + 2, "SIGNAL after the WAIT's second S1 cycle");
    expect_wake(live, accept + 2 + 6, "live waiter behind the head that the unlinker removed");
    expect_wake(expiring, deadline + 2, "expired head");
    wait_running();
    post_now(63, SyncSignal, condition, signal);
    finish_txn(signal);
    sync.wait_cycles(10);
    expect_status(waiting, StatusGranted, mutex, "WAIT, signalled");
    post_now(waiting, SyncRelease, mutex, signal);
    finish_txn(signal);
    sync.wait_settled();
  endtask

  // CV-05. WAIT and ARRIVE of one thread on two ports. The ARRIVE, presented one or two cycles
  // after the WAIT's acceptance t, is held until t + 3. It is rejected as from a waiting thread
  // unless the WAIT was refused or rejected.
  task automatic wait_then_arrive(int gap, int wait_kind);
    int mutex = 130;
    int condition = 131;
    int barrier = 5;
    int thread = 90;
    int signaller = 91;
    sync_time_t accept;
    sync_time_t arrive_cycle;
    sync_time_t deadline;
    bfa_axi_txn wait_txn;
    bfa_axi_txn arrive_txn;
    bfa_axi_txn txn;
    if (sync.model.lock_mode[condition] != LockCondition) sync.set_condition(condition, mutex);
    if (!sync.model.bar_enable[barrier]) sync.set_barrier(barrier, 1, 0, 1);
    if (wait_kind != 2) acquire_check(thread, mutex, StatusGranted);
    drop_hold(thread);
    accept = now() + 10;
    deadline = wait_kind == 1 ? accept : NoDeadline;
    arrive_cycle = accept + sync_time_t'(gap);
    fork
      post_for(accept - 1, thread, SyncWait, condition, wait_txn, deadline, 0, 0, 0);
      begin
        // Presented in arrive_cycle, once the lane is free of the WAIT
        wait_for_cycle(arrive_cycle - sync_time_t'(latency));
        arrive_txn = sync.post(thread, SyncArrive, barrier, NoDeadline, 0,
                               sync.threads[thread].sense[barrier], 1);
      end
    join
    finish_txn(wait_txn);
    finish_txn(arrive_txn);
    expect_accept(wait_txn, accept, "WAIT");
    expect_accept(arrive_txn, accept + 3, $sformatf(
                  "ARRIVE presented %0d cycles after the WAIT", gap));
    case (wait_kind)
      0: begin
        expect_resp(arrive_txn, RespSlverr, "ARRIVE of a waiting thread");
        expect_status(thread, StatusError, barrier, "ARRIVE of a waiting thread",
                      SyncErrThreadWaiting, 1);
        post_now(signaller, SyncSignal, condition, txn);
        finish_txn(txn);
        sync.wait_cycles(10);
        bfa_report::check(wakes_between(thread, accept, now()) == 1,
                          "thread woken other than once");
        expect_status(thread, StatusGranted, mutex, "waiter after the SIGNAL");
        post_now(thread, SyncRelease, mutex, txn);
        finish_txn(txn);
      end
      1, 2: begin
        expect_resp(arrive_txn, RespOkay, "ARRIVE after a refused or rejected WAIT");
        sync.wait_cycles(8);
        expect_wake(thread, accept + 3 + 3, "barrier of one");
        expect_status(thread, StatusReleased, barrier, "barrier of one", SyncErrNone, 1);
        sync.threads[thread].sense[barrier] = !sync.threads[thread].sense[barrier];
        if (wait_kind == 1) begin
          post_now(thread, SyncRelease, mutex, txn);
          finish_txn(txn);
          expect_resp(txn, RespOkay, "mutex kept by the refused WAIT");
        end
      end
      default: ;
    endcase
    sync.wait_settled();
  endtask

  virtual task scenario(bfa_env env);
    walkers_with_move();
    unlinker_in_wait_cycles();
    for (int gap = 1; gap <= 3; gap++) wait_then_arrive(gap, 0);
    wait_then_arrive(1, 1);
    wait_then_arrive(2, 2);
  endtask
endclass

// A moved node queued behind an expired one, and a WAIT held by its own expired node
class sync_cv_unlinker extends sync_cv_test;
  function new();
    min_checks = 150;
    required_races = '{
        "moved_queued_on_mutex",
        "unlinker_took_held_acquire_node",
        "unlinker_with_several_candidates",
        "held at S0 (mutex read)",
        "held at S0 (second WAIT cycle)"
    };
  endfunction

  task automatic release_raw(int thread, int lock);
    bfa_axi_txn txn;
    post_now(thread, SyncRelease, lock, txn);
    finish_txn(txn);
    expect_resp(txn, RespOkay, $sformatf("thread %0d RELEASE %0d", thread, lock));
  endtask

  // The mutex is held with the expired node X at its tail, and six lower-numbered expired nodes
  // on another lock give X its turn at the unlinker at D + 6 = t + 4 + shift. A SIGNAL at t moves
  // W, whose requeue S1 at t + 4 works on the mutex, so X is not removed there and waits for t + 5.
  // Nor is it removed while the holder's RELEASE at r is in S1 or walks, and the walk skips X
  // whenever X is still linked at r + 1.
  task automatic requeue_behind_expired(int shift, int gap);
    int mutex = 140;
    int condition = 141;
    int backlog = 142;
    int expired = 80;
    int moved = 81;
    int holder = 82;
    int signaller = 83;
    int count = 6;
    string what = $sformatf("shift %0d, gap %0d", shift, gap);
    sync_time_t start = now();
    sync_time_t deadline;
    sync_time_t signal;
    sync_time_t release_at;
    sync_time_t removal;
    int lead = count - 4 - shift;
    int skips;
    bfa_axi_txn signal_txn;
    bfa_axi_txn release_txn;
    if (sync.model.lock_mode[condition] != LockCondition) sync.set_condition(condition, mutex);
    outcomes.delete();
    order.delete();
    deadline = now() + 250;
    waiter_on(moved, condition, mutex, NoDeadline, 0, 2);
    acquire_check(holder, mutex, StatusGranted);
    waiter(expired, mutex, 0, deadline, 0, 0);
    unlinker_backlog(backlog, 2, 10, count, deadline);
    bfa_report::check(now() + 20 < deadline, $sformatf("set-up ran past %0d", deadline - 20));

    // Expected removal of X and skips of the RELEASE's walk
    signal = deadline + sync_time_t'(lead);
    release_at = signal + 4 + sync_time_t'(gap);
    removal = deadline + sync_time_t'(count);
    if (removal == signal + 4) removal++;
    skips = removal > release_at ? 1 : 0;

    drop_hold(holder);
    fork
      post_for(signal, signaller, SyncSignal, condition, signal_txn);
      post_for(release_at, holder, SyncRelease, mutex, release_txn);
    join
    finish_txn(signal_txn);
    finish_txn(release_txn);
    expect_accept(signal_txn, signal, {what, ": SIGNAL"});
    expect_accept(release_txn, release_at, {what, ": RELEASE"});
    expect_resp(release_txn, RespOkay, {what, ": RELEASE"});
    expect_wake(expired, deadline + 2, {what, ": expired node behind the holder"});
    expect_wake(moved, release_at + 4 + sync_time_t'(skips), {
                what, ": moved node granted by the RELEASE"});
    wait_running();
    bfa_report::check(
        wakes_between(expired, start, now()) == 1, $sformatf(
        "%s: thread %0d woken %0d times", what, expired, wakes_between(expired, start, now())));
    bfa_report::check(
        wakes_between(moved, signal, now()) == 1, $sformatf(
        "%s: thread %0d woken %0d times", what, moved, wakes_between(moved, signal, now())));
    bfa_report::check(
        outcomes.exists(moved
        ) && outcomes[moved].state == StatusGranted && int'(outcomes[moved].index) == mutex,
        $sformatf("%s: moved thread returned %s", what, sync_model::status_text(outcomes[moved])));
    expect_status(expired, StatusTimeout, mutex, {what, ": expired node"});
    sync.wait_settled();
  endtask

  // T holds the mutex, and its own node is expired on another lock behind 40 lower-numbered
  // expired nodes (threads 10 to 49) that the unlinker removes one per cycle from D. The WAIT of
  // T presented at p = D + 12 is held for the mutex read and by its own node, so the unlinker
  // takes that node at p and the WAIT is accepted at p + 1. An ACQUIRE behind it, whose thread
  // also timed out on that lock, is held at p + 2 by the second WAIT cycle and by its own node,
  // which the unlinker takes there.
  task automatic wait_with_own_node();
    int mutex = 143;
    int condition = 144;
    int lock = 145;
    int backlog = 146;
    int spare = 147;
    int thread = 90;
    int owner = 91;
    int signaller = 92;
    int late = 95;
    int count = 40;
    sync_time_t deadline;
    sync_time_t present;
    sync_time_t signal;
    bfa_axi_txn wait_txn;
    bfa_axi_txn acquire_txn;
    bfa_axi_txn signal_txn;
    bfa_axi_txn txn;
    sync.set_condition(condition, mutex);
    acquire_check(thread, mutex, StatusGranted);
    acquire_check(owner, lock, StatusGranted);
    deadline = now() + 250;

    // Raw acquires, so no thread model reads the status after the timeout
    post_now(thread, SyncAcquire, lock, txn, deadline);
    finish_txn(txn);
    post_now(late, SyncAcquire, lock, txn, deadline);
    finish_txn(txn);
    unlinker_backlog(backlog, 3, 10, count, deadline);
    bfa_report::check(now() + 20 < deadline, $sformatf("set-up ran past %0d", deadline - 20));

    present = deadline + 12;
    drop_hold(thread);
    fork
      post_for(present, thread, SyncWait, condition, wait_txn);
      post_for(present + 2, late, SyncAcquire, spare, acquire_txn);
    join
    finish_txn(wait_txn);
    finish_txn(acquire_txn);
    expect_accept(wait_txn, present + 1, "WAIT with its own node expired");
    expect_accept(acquire_txn, present + 3, "ACQUIRE with its own node expired, behind the WAIT");
    expect_resp(wait_txn, RespOkay, "WAIT");
    expect_resp(acquire_txn, RespOkay, "ACQUIRE");
    expect_wake(thread, deadline + 2, "timeout on the other lock");
    expect_wake(late, deadline + 2, "timeout on the other lock");
    bfa_report::check(wakes_between(late, deadline + 3, now()) == 0,
                      "ACQUIRE granted at once, but woken");
    expect_status(thread, StatusWaiting, condition, "WAIT queued");
    expect_status(late, StatusGranted, spare, "ACQUIRE");
    release_raw(late, spare);
    wait_running();

    signal = now() + 10;
    post_for(signal, signaller, SyncSignal, condition, signal_txn);
    finish_txn(signal_txn);
    expect_accept(signal_txn, signal, "SIGNAL");
    expect_wake(thread, signal + 6, "waiter moved onto the free mutex");
    expect_status(thread, StatusGranted, mutex, "WAIT, signalled");
    release_raw(thread, mutex);
    release_thread(owner);
    sync.wait_settled();
  endtask

  virtual task scenario(bfa_env env);
    int shifts[7] = '{-2, -1, 0, 1, 0, 2, 3};
    int gaps  [7] = '{0, 0, 0, 0, 2, 2, 2};
    foreach (shifts[index]) requeue_behind_expired(shifts[index], gaps[index]);
    wait_with_own_node();
  endtask
endclass

// Wrong-mode rejections, Busy and BadValue on LockMode writes, and the register fields
class sync_cv_registers extends sync_cv_test;
  function new();
    min_checks = 250;
    required_races = '{
        "lock_mode_write_busy_count",
        "lock_mode_write_busy_mutex",
        "lock_mode_write_busy_move"
    };
  endfunction

  task automatic wrong_modes();
    int fifo = 140;
    int priority_lock = 141;
    int reader_lock = 142;
    int semaphore = 143;
    int condition = 144;
    int on_reader_lock = 145;
    int on_semaphore = 146;
    int on_condition = 147;
    int on_priority = 148;
    int others[4] = '{fifo, priority_lock, reader_lock, semaphore};
    bfa_sync_kind_e condition_kinds[3] = '{SyncWait, SyncSignal, SyncBroadcast};
    bfa_axi_txn txn;
    sync.set_lock_mode(priority_lock, LockPriority);
    sync.set_lock_mode(reader_lock, LockReaderWriter);
    sync.set_semaphore(semaphore, 1);
    sync.set_condition(condition, fifo);
    sync.set_condition(on_reader_lock, reader_lock);
    sync.set_condition(on_semaphore, semaphore);
    sync.set_condition(on_condition, condition);
    sync.set_condition(on_priority, priority_lock);

    // Lock commands on a condition variable, and ACQUIRE_SHARED outside reader-writer mode
    expect_rejected(95, SyncAcquire, condition, SyncErrWrongMode);
    expect_rejected(95, SyncRelease, condition, SyncErrWrongMode);
    expect_rejected(95, SyncAcquireShared, condition, SyncErrSharedExclusive);
    expect_rejected(95, SyncAcquireShared, semaphore, SyncErrSharedExclusive);

    // Condition-variable commands on every other mode
    foreach (others[index])
      foreach (condition_kinds[kind])
        expect_rejected(95, condition_kinds[kind], others[index], SyncErrWrongMode);

    // WAIT whose mutex is not exclusive comes before the holder check
    acquire_check(95, reader_lock, StatusGranted);
    expect_rejected(95, SyncWait, on_reader_lock, SyncErrWrongMode);
    release_thread(95);
    expect_rejected(95, SyncWait, on_semaphore, SyncErrWrongMode);
    expect_rejected(95, SyncWait, on_condition, SyncErrWrongMode);
    expect_rejected(95, SyncWait, condition, SyncErrNotHolder);
    expect_rejected(95, SyncWait, on_priority, SyncErrNotHolder);
    expect_count(semaphore, 1, "after the rejections");

    // A waiting thread is rejected before its command's mode is looked at, and stays waiting
    waiter_on(96, condition, fifo, NoDeadline, 0, 0);
    while (!sync.threads[96].sleeping) @(posedge sync.probe.clk);
    expect_rejected(96, SyncSignal, fifo, SyncErrThreadWaiting);
    expect_rejected(96, SyncAcquire, condition, SyncErrThreadWaiting);
    expect_rejected(96, SyncRelease, semaphore, SyncErrThreadWaiting);
    expect_count(semaphore, 1, "after the waiting thread's post");
    post_now(97, SyncSignal, condition, txn);
    finish_txn(txn);
    wait_running();
    bfa_report::check(outcomes[96].state == StatusGranted && int'(outcomes[96].index) == fifo,
                      $sformatf(
                      "waiter after the rejections: %s", sync_model::status_text(outcomes[96])));

    // No holder checks on a semaphore: any thread posts, one thread takes several units
    post_now(95, SyncRelease, semaphore, txn);
    finish_txn(txn);
    expect_resp(txn, RespOkay, "post without a unit");
    acquire_check(95, semaphore, StatusGranted);
    acquire_check(95, semaphore, StatusGranted);
    expect_count(semaphore, 0, "two units taken by one thread");
    acquire_check(95, semaphore, StatusTimeout, 0, now());
    sync.wait_settled();
  endtask

  task automatic busy_writes();
    int semaphore = 150;
    int mutex = 151;
    int condition = 152;
    bit [1:0] resp;
    bit lost;
    bfa_axi_txn txn;

    // A semaphore whose count differs from its initial count
    sync.set_semaphore(semaphore, 2);
    acquire_check(98, semaphore, StatusGranted);
    expect_count(semaphore, 1, "one unit taken");
    lock_mode_write(semaphore, sync_env::lock_config(LockSemaphore, 0, 2), 1,
                    "count 1, initial count 2");
    expect_lock_mode(semaphore, sync_env::lock_config(LockSemaphore, 0, 2),
                     "after the refused write");
    sync.threads[98].post_semaphore(semaphore, resp, lost);
    lock_mode_write(semaphore, sync_env::lock_config(LockSemaphore, 0, 2), 0,
                    "count back at its initial value");

    // The mutex of a condition variable with a waiter, though the mutex itself is free
    sync.set_condition(condition, mutex);
    waiter_on(99, condition, mutex, NoDeadline, 0, 2);
    lock_mode_write(mutex, sync_env::lock_config(LockFifo), 1,
                    "mutex of a condition variable with a waiter");
    lock_mode_write(condition, sync_env::lock_config(LockCondition, mutex), 1,
                    "condition variable with a waiter");
    lock_mode_write(mutex + 2, sync_env::lock_config(LockPriority), 0, "unrelated lock");
    post_now(97, SyncSignal, condition, txn);
    finish_txn(txn);
    wait_running();
    sync.wait_settled();
    lock_mode_write(mutex, sync_env::lock_config(LockFifo), 0,
                    "mutex with its condition variable idle");
    lock_mode_write(condition, sync_env::lock_config(LockCondition, mutex), 0,
                    "idle condition variable");

    // Writes of the mutex in every cycle around a SIGNAL, its move, requeue and grant
    for (int offset = -4; offset <= 8; offset++) begin
      sync_time_t signal;
      waiter_on(99, condition, mutex, NoDeadline, 0, 2);
      signal = now() + 12;
      running++;
      fork
        begin
          bit error;
          wait_for_cycle(signal + sync_time_t'(offset));
          sync.apb_write(16'(RegLockModeBase + 4 * mutex), sync_env::lock_config(LockFifo), error);
          running--;
        end
      join_none
      post_for(signal, 97, SyncSignal, condition, txn);
      finish_txn(txn);
      wait_running();
      sync.wait_settled();
    end
  endtask

  // The mutex number of a 256-lock configuration can't be at or above num_locks, so the
  // BadValue case left is a condition variable naming itself
  task automatic bad_values();
    int lock = 155;
    bit error;
    lock_mode_write(lock, sync_env::lock_config(LockFifo, 'h12, 'h3456), 0,
                    "fields kept in FIFO mode");
    expect_lock_mode(lock, 32'h3456_1200, "fields kept in FIFO mode");
    expect_count(lock, 0, "count outside semaphore mode");
    for (int mode = 5; mode <= 7; mode++) begin
      lock_mode_write(lock, {16'h0001, 8'h02, 5'b0, 3'(mode)}, 1, "reserved mode");
      expect_lock_mode(lock, 32'h3456_1200, "after a reserved mode");
    end
    lock_mode_write(lock, sync_env::lock_config(LockCondition, lock), 1,
                    "condition variable naming itself");
    lock_mode_write(lock, 32'h0000_00F9, 0, "reserved bits set");
    expect_lock_mode(lock, 32'h0000_0001, "reserved bits read as zero");
    sync.apb_write_strobes(16'(RegLockModeBase + 4 * lock), sync_env::lock_config(
                           LockSemaphore, 0, 5), 4'b0111, error);
    bfa_report::check(error, "LockMode write with partial strobes taken");
    lock_mode_write(lock, sync_env::lock_config(LockSemaphore, 'h77, 5), 0, "semaphore");
    expect_lock_mode(lock, 32'h0005_7703, "semaphore");
    expect_count(lock, 5, "initial count");
    lock_mode_write(lock, sync_env::lock_config(LockCondition, 3, 9), 0, "condition variable");
    expect_lock_mode(lock, 32'h0009_0304, "condition variable");
    expect_count(lock, 0, "count of a condition variable");
    sync.apb_write(16'(RegLockCountBase + 4 * lock), 32'h0000_0001, error);
    bfa_report::check(error, "write to LockCount taken");
    lock_mode_write(lock, sync_env::lock_config(LockFifo), 0, "back to FIFO");
  endtask

  virtual task scenario(bfa_env env);
    bad_values();
    wrong_modes();
    busy_writes();
  endtask
endclass

class sync_cv_tests;
  static function bfa_test create(string name);
    case (name)
      "sync_cv_semaphore": begin
        sync_cv_semaphore test = new();
        return test;
      end
      "sync_cv_wait": begin
        sync_cv_wait test = new();
        return test;
      end
      "sync_cv_deadline": begin
        sync_cv_deadline test = new();
        return test;
      end
      "sync_cv_review": begin
        sync_cv_review test = new();
        return test;
      end
      "sync_cv_registers": begin
        sync_cv_registers test = new();
        return test;
      end
      "sync_cv_unlinker": begin
        sync_cv_unlinker test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
