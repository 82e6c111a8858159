// Base of the edge tests of semaphores and condition variables, which read the error capture
// back after every refusal
class sync_cv_edge_test extends sync_cv_test;
  int unsigned captures_checked;

  // ERROR CAPTURE

  task automatic clear_errors();
    bit error;
    sync.wait_cycles(6);
    sync.apb_write(RegErrInfo, 32'h8000_0000, error);
    sync.apb_write(RegErrStatus, 32'h0000_001F, error);
    sync.apb_write(RegErrCount, 32'h0, error);
  endtask

  // The one error since the last clear, read once its window has closed, then cleared
  task automatic expect_capture(bfa_err_class_e err_class, bit [3:0] code, int source,
                                bit [43:0] addr, string what);
    bit [31:0] info = {1'b1, 7'b0, 8'(source), 4'b0, code, 5'b0, err_class};
    bit [31:0] data;
    bit error;
    sync.wait_cycles(6);
    sync.apb_read(RegErrStatus, data, error);
    bfa_report::check(data == 32'(1 << int'(err_class)), $sformatf(
                      "%s: ErrStatus %08h, expected class %s only", what, data, err_class.name()));
    sync.apb_read(RegErrCount, data, error);
    bfa_report::check(data == 1, $sformatf("%s: ErrCount %0d, expected 1", what, data));
    sync.apb_read(RegErrInfo, data, error);
    bfa_report::check(data == info, $sformatf("%s: ErrInfo %08h, expected %08h", what, data, info));
    sync.apb_read(RegErrAddrLow, data, error);
    bfa_report::check(data == addr[31:0], $sformatf(
                      "%s: ErrAddrLow %08h, expected %08h", what, data, addr[31:0]));
    sync.apb_read(RegErrAddrHigh, data, error);
    bfa_report::check(data == 32'(addr[43:32]), $sformatf(
                      "%s: ErrAddrHigh %08h, expected %08h", what, data, 32'(addr[43:32])));
    clear_errors();
    captures_checked++;
  endtask

  task automatic rejected_captured(int thread, bfa_sync_kind_e kind, int index,
                                   bfa_sync_error_e error);
    expect_rejected(thread, kind, index, error);
    expect_capture(ErrClassSync, error, thread, 44'(index), $sformatf(
                   "thread %0d %s %0d", thread, kind.name(), index));
  endtask

  static function bit [43:0] mode_address(int lock);
    return 44'(RegLockModeBase + 16'(4 * lock));
  endfunction

  // A LockMode write whose first access cycle is `first_access`, and its capture when refused
  task automatic mode_write_at(sync_time_t first_access, int lock, bit [31:0] value, bit refused,
                               string what);
    wait_for_cycle(first_access - 1);
    lock_mode_write(lock, value, refused, $sformatf("%s, first access at %0d", what, first_access));
    if (refused) expect_capture(ErrClassConfig, ConfigErrBusy, 0, mode_address(lock), what);
  endtask

  // Status as an APB read whose first access cycle is `cycle` returns it
  task automatic expect_status_at(sync_time_t cycle, int thread, bfa_status_t expected,
                                  string what);
    bfa_status_t value;
    wait_for_cycle(cycle - 1);
    sync.read_status_reg(thread, value);
    bfa_report::check(value == expected, $sformatf(
                      "%s: thread %0d status at %0d %s, expected %s",
                      what,
                      thread,
                      cycle,
                      sync_model::status_text(
                          value
                      ),
                      sync_model::status_text(
                          expected
                      )
                      ));
  endtask

  // A unit of a semaphore taken in the background and kept
  task automatic taker(int thread, int lock, sync_time_t deadline);
    running++;
    fork
      begin
        bfa_status_t value;
        bit lost;
        sync.threads[thread].acquire(lock, 0, deadline, 0, value, lost);
        sync.threads[thread].held_lock = -1;
        outcomes[thread] = value;
        running--;
      end
    join_none
    wait_queued(thread);
  endtask

  task automatic release_raw(int thread, int lock);
    bfa_axi_txn txn;
    post_now(thread, SyncRelease, lock, txn);
    finish_txn(txn);
    expect_resp(txn, RespOkay, $sformatf("thread %0d RELEASE %0d", thread, lock));
  endtask
endclass

// Every wrong-mode and not-holder rejection of the command table and the count overflow, each
// with its code, SLVERR, status ERROR and error capture
class sync_cv_reject_capture extends sync_cv_edge_test;
  function new();
    min_checks = 400;
  endfunction

  virtual task scenario(bfa_env env);
    int fifo = 200;
    int priority_lock = 201;
    int reader_lock = 202;
    int semaphore = 203;
    int condition = 204;
    int on_reader_lock = 205;
    int on_semaphore = 206;
    int on_condition = 207;
    int on_priority = 208;
    int full = 209;
    int others[4] = '{fifo, priority_lock, reader_lock, semaphore};
    bfa_sync_kind_e condition_kinds[3] = '{SyncWait, SyncSignal, SyncBroadcast};
    bfa_axi_txn txn;
    sync.set_lock_mode(priority_lock, LockPriority);
    sync.set_lock_mode(reader_lock, LockReaderWriter);
    sync.set_semaphore(semaphore, 1);
    sync.set_semaphore(full, 65535);
    sync.set_condition(condition, fifo);
    sync.set_condition(on_reader_lock, reader_lock);
    sync.set_condition(on_semaphore, semaphore);
    sync.set_condition(on_condition, condition);
    sync.set_condition(on_priority, priority_lock);
    clear_errors();

    // Lock commands on a condition variable, and ACQUIRE_SHARED on a semaphore or one
    rejected_captured(90, SyncAcquire, condition, SyncErrWrongMode);
    rejected_captured(90, SyncRelease, condition, SyncErrWrongMode);
    rejected_captured(90, SyncAcquireShared, condition, SyncErrSharedExclusive);
    rejected_captured(90, SyncAcquireShared, semaphore, SyncErrSharedExclusive);
    expect_count(semaphore, 1, "after ACQUIRE_SHARED on the semaphore");

    // Condition-variable commands on every other mode
    foreach (others[index])
      foreach (condition_kinds[kind])
        rejected_captured(90, condition_kinds[kind], others[index], SyncErrWrongMode);
    expect_count(semaphore, 1, "after WAIT, SIGNAL and BROADCAST on the semaphore");

    // A mutex that is not exclusive, held or not
    rejected_captured(91, SyncWait, on_reader_lock, SyncErrWrongMode);
    acquire_check(91, reader_lock, StatusGranted);
    rejected_captured(91, SyncWait, on_reader_lock, SyncErrWrongMode);
    release_thread(91);
    acquire_check(91, reader_lock, StatusGranted, 1);
    rejected_captured(91, SyncWait, on_reader_lock, SyncErrWrongMode);
    release_thread(91);
    acquire_check(91, semaphore, StatusGranted);
    rejected_captured(91, SyncWait, on_semaphore, SyncErrWrongMode);
    expect_count(semaphore, 0, "unit kept through the rejected WAIT");
    release_thread(91);
    rejected_captured(91, SyncWait, on_condition, SyncErrWrongMode);

    // WAIT by a thread that does not hold the mutex, free or held by another
    rejected_captured(92, SyncWait, condition, SyncErrNotHolder);
    rejected_captured(92, SyncWait, on_priority, SyncErrNotHolder);
    acquire_check(93, fifo, StatusGranted);
    acquire_check(94, priority_lock, StatusGranted);
    rejected_captured(92, SyncWait, condition, SyncErrNotHolder);
    rejected_captured(92, SyncWait, on_priority, SyncErrNotHolder);
    drop_hold(93);
    release_raw(93, fifo);
    expect_status(93, StatusIdle, fifo, "holder after the rejected WAITs");
    drop_hold(94);
    release_raw(94, priority_lock);
    expect_status(94, StatusIdle, priority_lock, "holder after the rejected WAITs");

    // The count at 65,535
    rejected_captured(95, SyncRelease, full, SyncErrCountOverflow);
    expect_count(full, 65535, "after the refused post");
    expect_count(semaphore, 1, "at the end");
    bfa_report::figure(
        $sformatf(
        "sync_cv_reject_capture: %0d rejections read back from the error capture", captures_checked
        ));
    bfa_report::check(captures_checked == 26, $sformatf(
                      "%0d captures checked, expected 26", captures_checked));
  endtask
endclass

// LockMode writes refused while a lock is bound, each with PSLVERR and its capture, at the
// cycles where the Busy rule starts and ends
class sync_cv_busy_capture extends sync_cv_edge_test;
  function new();
    min_checks = 300;
    required_races = '{
        "lock_mode_write_busy_count",
        "lock_mode_write_busy_mutex",
        "lock_mode_write_busy_move"
    };
  endfunction

  // A semaphore whose count is off its initial count, and a condition variable with a waiter
  task automatic bound_locks();
    int semaphore = 210;
    int mutex = 211;
    int condition = 212;
    bfa_axi_txn txn;
    sync.set_semaphore(semaphore, 2);
    acquire_check(96, semaphore, StatusGranted);
    expect_count(semaphore, 1, "one unit taken");
    lock_mode_write(semaphore, sync_env::lock_config(LockFifo), 1, "count 1, initial count 2");
    expect_capture(ErrClassConfig, ConfigErrBusy, 0, mode_address(semaphore),
                   "semaphore count off its initial count");
    expect_lock_mode(semaphore, sync_env::lock_config(LockSemaphore, 0, 2),
                     "after the refused write");
    expect_count(semaphore, 1, "after the refused write");
    release_thread(96);
    lock_mode_write(semaphore, sync_env::lock_config(LockFifo), 0,
                    "count back at its initial count");

    sync.set_condition(condition, mutex);
    waiter_on(97, condition, mutex, NoDeadline, 0, 2);
    lock_mode_write(condition, sync_env::lock_config(LockFifo), 1,
                    "condition variable with a waiter");
    expect_capture(ErrClassConfig, ConfigErrBusy, 0, mode_address(condition),
                   "condition variable with a waiter");
    lock_mode_write(mutex, sync_env::lock_config(LockPriority), 1,
                    "free mutex of a condition variable with a waiter");
    expect_capture(ErrClassConfig, ConfigErrBusy, 0, mode_address(mutex),
                   "mutex of a busy condition variable");
    expect_lock_mode(condition, sync_env::lock_config(LockCondition, mutex),
                     "after the refused write");
    expect_lock_mode(mutex, sync_env::lock_config(LockFifo), "after the refused write");
    post_now(98, SyncSignal, condition, txn);
    finish_txn(txn);
    wait_running();
    sync.wait_settled();
    lock_mode_write(mutex, sync_env::lock_config(LockFifo), 0,
                    "mutex with its condition variable idle");
    lock_mode_write(condition, sync_env::lock_config(LockCondition, mutex), 0,
                    "idle condition variable");
  endtask

  // A post at t with one live waiter on a semaphore of initial count 0. The walk visits at t + 2
  // and grants without touching the count, so the semaphore is busy up to t + 2 and free at t + 3.
  task automatic walk_edge(int offset);
    int semaphore = 214;
    int waiter_thread = 100 + offset;
    sync_time_t post;
    bfa_axi_txn txn;
    if (sync.model.lock_mode[semaphore] != LockSemaphore) sync.set_semaphore(semaphore, 0);
    taker(waiter_thread, semaphore, NoDeadline);
    post = now() + 12;
    fork
      post_for(post, 99, SyncRelease, semaphore, txn);
      mode_write_at(post + sync_time_t'(offset), semaphore, sync_env::lock_config(LockSemaphore),
                    offset <= 2, $sformatf("semaphore write %0d cycles after a post", offset));
    join
    finish_txn(txn);
    expect_accept(txn, post, "post");
    expect_wake(waiter_thread, post + 4, "waiter granted by the post");
    wait_running();
    bfa_report::check(outcomes[waiter_thread].state == StatusGranted, $sformatf(
                      "waiter returned %s", sync_model::status_text(outcomes[waiter_thread])));
    expect_count(semaphore, 0, "unit taken by the walk");
    sync.wait_settled();
  endtask

  // CV-07. A SIGNAL at s moves the one waiter at s + 2, S0 takes it at s + 3 and S1 grants it the
  // free mutex at s + 4. The condition variable is busy through s + 4 and free from s + 5, and
  // the mutex is busy in the two requeue cycles and held afterwards.
  task automatic move_edge(int offset, bit write_mutex);
    int mutex = 215;
    int condition = 216;
    int waiter_thread = 101;
    sync_time_t signal;
    bfa_axi_txn txn;
    bit refused = write_mutex || offset <= 4;
    if (sync.model.lock_mode[condition] != LockCondition) sync.set_condition(condition, mutex);
    waiter_on(waiter_thread, condition, mutex, NoDeadline, 0, 4);
    signal = now() + 12;
    fork
      post_for(signal, 102, SyncSignal, condition, txn);
      if (write_mutex)
        mode_write_at(signal + sync_time_t'(offset), mutex, sync_env::lock_config(LockFifo),
                      refused, $sformatf("mutex write %0d cycles after a SIGNAL", offset));
      else
        mode_write_at(signal + sync_time_t'(offset), condition, sync_env::lock_config(
                      LockCondition, mutex), refused, $sformatf(
                      "condition-variable write %0d cycles after a SIGNAL", offset));
    join
    finish_txn(txn);
    expect_accept(txn, signal, "SIGNAL");
    expect_wake(waiter_thread, signal + 6, "moved waiter granted the free mutex");
    wait_running();
    sync.wait_settled();
    expect_lock_mode(condition, sync_env::lock_config(LockCondition, mutex),
                     "condition variable after the move");
  endtask

  // CV-09. An ACQUIRE at t of a semaphore at its initial count 1 takes the unit at t + 1, which
  // LockCount and the Busy check see from t + 2. A write at t - 1 is taken, one at t or t + 1 is
  // refused for the command, and one at t + 2 for the count.
  task automatic count_edge(int offset);
    int semaphore = 217;
    int thread = 103;
    sync_time_t acquire;
    bfa_axi_txn txn;
    if (sync.model.lock_mode[semaphore] != LockSemaphore) sync.set_semaphore(semaphore, 1);
    acquire = now() + 12;
    fork
      post_for(acquire, thread, SyncAcquire, semaphore, txn);
      mode_write_at(acquire + sync_time_t'(offset), semaphore, sync_env::lock_config(
                    LockSemaphore, 0, 1), offset >= 0, $sformatf(
                    "semaphore write %0d cycles after an ACQUIRE", offset));
    join
    finish_txn(txn);
    expect_accept(txn, acquire, "ACQUIRE");
    expect_status(thread, StatusGranted, semaphore, "ACQUIRE at count 1");
    expect_count(semaphore, 0, "unit taken");
    release_raw(thread, semaphore);
    expect_count(semaphore, 1, "unit back");
    sync.wait_settled();
  endtask

  virtual task scenario(bfa_env env);
    clear_errors();
    bound_locks();
    for (int offset = 0; offset <= 3; offset++) walk_edge(offset);
    for (int offset = -1; offset <= 5; offset++) move_edge(offset, 0);
    for (int offset = 2; offset <= 4; offset++) move_edge(offset, 1);
    for (int offset = -1; offset <= 2; offset++) count_edge(offset);
    bfa_report::figure($sformatf(
                       "sync_cv_busy_capture: %0d refused writes read back from the error capture",
                       captures_checked
                       ));
    bfa_report::check(captures_checked == 18, $sformatf(
                      "%0d captures checked, expected 18", captures_checked));
  endtask
endclass

// Deadlines that meet a semaphore post, a moved node on the mutex queue, an ARRIVE of a moved
// thread and the unlinker in a WAIT's second S1 cycle
class sync_cv_timeout_edges extends sync_cv_edge_test;
  function new();
    min_checks = 400;
    required_races = '{
        "semaphore_post_at_head_deadline",
        "moved_expired_on_mutex_queue",
        "move_skipped_expired",
        "held at S0 (requeue)"
    };
  endfunction

  // A post at t = D + offset on a semaphore at count 0 whose head H has deadline D and whose
  // second node L has none. The first visit at t + 2 grants H when it is before D, and otherwise
  // skips it, so L is granted at t + 5 and H times out at D + 2.
  task automatic post_meets_timeout(int offset);
    int semaphore = 220 + offset + 4;
    int head = 70;
    int behind = 71;
    sync_time_t deadline;
    sync_time_t post;
    bfa_axi_txn txn;
    string what = $sformatf(
        "post at D %s %0d", choose(offset < 0, "-", "+"), offset < 0 ? -offset : offset
    );
    outcomes.delete();
    sync.set_semaphore(semaphore, 0);
    deadline = now() + 200;
    taker(head, semaphore, deadline);
    taker(behind, semaphore, NoDeadline);
    unlinker_backlog(230, 2, 10, 40, deadline - 1);
    post = deadline + sync_time_t'(offset);
    post_for(post, 3, SyncRelease, semaphore, txn);
    finish_txn(txn);
    expect_accept(txn, post, what);
    expect_resp(txn, RespOkay, what);
    while (now() < deadline + 12 || now() < post + 12) @(posedge sync.probe.clk);
    if (post + 2 < deadline) begin
      expect_wake(head, post + 4, {what, ": head granted by the first visit"});
      expect_no_wake(head, post + 5, deadline + 4, {what, ": granted head"});
      expect_no_wake(behind, post, post + 12, {what, ": waiter behind the granted head"});
      expect_status(head, StatusGranted, semaphore, {what, ": head"});
      release_raw(5, semaphore);
    end else begin
      expect_wake(head, deadline + 2, {what, ": head skipped and timed out"});
      expect_wake(behind, post + 5, {what, ": waiter behind the skipped head"});
      expect_status(head, StatusTimeout, semaphore, {what, ": head"});
      expect_status(behind, StatusGranted, semaphore, {what, ": waiter behind"});
    end
    wait_running();
    bfa_report::check(outcomes[head].state == (post + 2 < deadline ? StatusGranted : StatusTimeout),
                      $sformatf(
                      "%s: head returned %s", what, sync_model::status_text(outcomes[head])));
    bfa_report::check(
        outcomes[behind].state == StatusGranted, $sformatf(
        "%s: waiter behind returned %s", what, sync_model::status_text(outcomes[behind])));
    expect_count(semaphore, 0, {what, ": both units taken"});
    sync.wait_settled();
  endtask

  // W waits with deadline D and is moved onto the mutex that H holds, well before D, and X queues
  // behind it. The RELEASE of H at r = D + offset grants W at r + 4 when its first visit is before
  // D. Otherwise W times out at D + 2 on the mutex, and X is granted after the skip, or with no
  // skip once the unlinker has taken W out at D + 39.
  task automatic expire_on_mutex(int offset, bit priority_mutex);
    int mutex = priority_mutex ? 233 : 235;
    int condition = priority_mutex ? 232 : 234;
    int moved = 72;
    int behind = 73;
    int holder = 74;
    sync_time_t deadline;
    sync_time_t signal;
    sync_time_t release_at;
    int skips;
    bfa_axi_txn txn;
    string what = $sformatf(
        "RELEASE at D %s %0d on a %s mutex",
        choose(
            offset < 0, "-", "+"
        ),
        offset < 0 ? -offset : offset,
        choose(
            priority_mutex, "priority", "FIFO"
        )
    );
    if (sync.model.lock_mode[condition] != LockCondition) begin
      if (priority_mutex) sync.set_lock_mode(mutex, LockPriority);
      sync.set_condition(condition, mutex);
    end
    outcomes.delete();
    order.delete();
    deadline = now() + 300;
    waiter_on(moved, condition, mutex, deadline, 1, 2);
    acquire_check(holder, mutex, StatusGranted);
    signal = now() + 12;
    post_for(signal, 75, SyncSignal, condition, txn);
    finish_txn(txn);
    expect_accept(txn, signal, {what, ": SIGNAL"});
    expect_status_at(signal + 5, moved, sync_model::make_status(StatusWaiting, mutex, 0, 0), {
                     what, ": moved node"});
    waiter(behind, mutex, 0, NoDeadline, 1, 2);
    unlinker_backlog(236, 2, 10, 40, deadline - 1);
    release_at = deadline + sync_time_t'(offset);
    bfa_report::check(now() + 20 < release_at, $sformatf(
                      "%s: set-up ran past %0d", what, release_at - 20));

    drop_hold(holder);
    post_for(release_at, holder, SyncRelease, mutex, txn);
    finish_txn(txn);
    expect_accept(txn, release_at, what);
    while (now() < deadline + 12 || now() < release_at + 12) @(posedge sync.probe.clk);
    if (release_at + 2 < deadline) begin
      expect_wake(moved, release_at + 4, {what, ": moved node granted"});
      expect_no_wake(moved, release_at + 5, deadline + 4, {what, ": granted moved node"});
    end else begin
      skips = release_at < deadline + 39 ? 1 : 0;
      expect_wake(moved, deadline + 2, {what, ": moved node timed out on the mutex"});
      expect_wake(behind, release_at + 4 + sync_time_t'(skips), {what, ": node behind it"});
      expect_status(moved, StatusTimeout, mutex, {what, ": moved node"});
    end
    wait_running();
    bfa_report::check(
        outcomes.exists(moved
        ) && outcomes[moved].state == (release_at + 2 < deadline ? StatusGranted : StatusTimeout) &&
            int'(outcomes[moved].index) == mutex,
        $sformatf("%s: moved thread returned %s", what, sync_model::status_text(outcomes[moved])));
    if (release_at + 2 < deadline) expect_order(what, '{moved, behind});
    else expect_order(what, '{behind});
    if (offset == 0) expect_rejected(moved, SyncRelease, mutex, SyncErrNotHolder);
    sync.wait_settled();
  endtask

  // CV-06. The moved thread W sends an ARRIVE at s + gap, around the move of a SIGNAL at s that
  // visits W at s + 2. S0 takes W at s + 3, when the lane hands on nothing, and S1 requeues it at
  // s + 4. The ARRIVE is rejected because W is waiting, and its status shows at a + 2.
  task automatic arrive_of_moved(int gap, bit held);
    int mutex = 239;
    int condition = 238;
    int barrier = 8;
    int moved = 80;
    int holder = 82;
    sync_time_t signal;
    sync_time_t arrive_at = 0;
    sync_time_t read_at;
    bfa_status_t expected;
    bfa_axi_txn signal_txn;
    bfa_axi_txn arrive_txn;
    string what = $sformatf(
        "ARRIVE %0d cycles after the SIGNAL, mutex %s", gap, choose(held, "held", "free")
    );
    if (sync.model.lock_mode[condition] != LockCondition) sync.set_condition(condition, mutex);
    if (!sync.model.bar_enable[barrier]) sync.set_barrier(barrier, 1, 0, 1);
    outcomes.delete();
    waiter_on(moved, condition, mutex, NoDeadline, 0, 2);
    if (held) acquire_check(holder, mutex, StatusGranted);
    signal = now() + 12;
    arrive_at = gap == 3 ? signal + 4 : signal + sync_time_t'(gap);

    // The status read's first access cycle: the ARRIVE's ERROR alone, or against the requeue
    if (gap == 2) begin
      read_at = signal + 5;
      expected = held ? sync_model::make_status(StatusWaiting, mutex, 0, 0) :
          sync_model::make_status(StatusError, barrier, 0, 1, SyncErrThreadWaiting);
    end else begin
      read_at = signal + 6;
      expected = held ? sync_model::make_status(StatusError, barrier, 0, 1, SyncErrThreadWaiting) :
          sync_model::make_status(StatusGranted, mutex, 0, 0);
    end
    fork
      post_for(signal, 81, SyncSignal, condition, signal_txn);
      post_for(signal + sync_time_t'(gap), moved, SyncArrive, barrier, arrive_txn, NoDeadline, 0,
               sync.threads[moved].sense[barrier], 2);
      expect_status_at(read_at, moved, expected, what);
    join
    finish_txn(signal_txn);
    finish_txn(arrive_txn);
    expect_accept(signal_txn, signal, {what, ": SIGNAL"});
    expect_accept(arrive_txn, arrive_at, {what, ": ARRIVE"});
    expect_resp(arrive_txn, RespSlverr, {what, ": ARRIVE of a waiting thread"});
    if (held) begin
      expect_no_wake(moved, signal, signal + 10, {what, ": moved onto the held mutex"});
      drop_hold(holder);
      release_raw(holder, mutex);
    end else begin
      expect_wake(moved, signal + 6, {what, ": moved and granted"});
    end
    wait_running();
    bfa_report::check(
        wakes_between(moved, signal, now()) == 1, $sformatf(
        "%s: thread %0d woken %0d times", what, moved, wakes_between(moved, signal, now())));
    bfa_report::check(outcomes.exists(moved) && outcomes[moved].state == StatusGranted, $sformatf(
                      "%s: moved thread returned %s", what, sync_model::status_text(outcomes[moved])
                      ));
    sync.wait_settled();
  endtask

  // CV-13, second cycle. Twenty expired nodes keep the unlinker busy from D, so the expired
  // head of the condition variable has its turn at D + 20, the second S1 cycle of a WAIT on it
  // accepted at t = D + 18. That cycle and the S1 of a SIGNAL at t + 2 work on the condition
  // variable, so the SIGNAL's move skips the head at t + 4 and wakes the live waiter at t + 9.
  task automatic unlinker_in_second_cycle();
    int mutex = 240;
    int condition = 241;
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
    unlinker_backlog(242, 2, 10, 20, deadline);
    bfa_report::check(now() + 20 < deadline, $sformatf("set-up ran past %0d", deadline - 20));
    drop_hold(waiting);
    accept = deadline + 18;
    fork
      post_for(accept - 1, waiting, SyncWait, condition, wait_txn);
      post_for(accept + 2, 63, SyncSignal, condition, signal);
    join
    finish_txn(wait_txn);
    finish_txn(signal);
    expect_accept(wait_txn, accept, "WAIT");
    expect_accept(signal, accept + 2, "SIGNAL after the WAIT's second S1 cycle");
    expect_wake(expiring, deadline + 2, "expired head");
    expect_wake(live, accept + 2 + 7, "live waiter behind the head that the move skipped");
    wait_running();
    post_now(63, SyncSignal, condition, signal);
    finish_txn(signal);
    sync.wait_cycles(10);
    expect_status(waiting, StatusGranted, mutex, "WAIT, signalled");
    release_raw(waiting, mutex);
    sync.wait_settled();
  endtask

  virtual task scenario(bfa_env env);
    int offsets[6] = '{-4, -3, -2, 0, 3, 60};
    for (int offset = -4; offset <= 2; offset++) post_meets_timeout(offset);
    foreach (offsets[index]) expire_on_mutex(offsets[index], index % 2 == 1);
    for (int gap = 2; gap <= 4; gap++) begin
      arrive_of_moved(gap, 0);
      arrive_of_moved(gap, 1);
    end
    unlinker_in_second_cycle();
  endtask
endclass

// BROADCAST over 127 waiters onto a free mutex while WAITs arrive. The first moved thread is
// granted at once and WAITs again during the move, and the broadcaster WAITs on a second
// condition variable. Both are held until the move and its requeues are over.
class sync_cv_broadcast_arrivals extends sync_cv_edge_test;
  function new();
    min_checks = 1000;
    required_races = '{
        "broadcast_moved_over_100",
        "held at S0 (requeue)",
        "moved_granted_at_requeue",
        "moved_queued_on_mutex",
        "wait_released_into_handoff"
    };
  endfunction

  virtual task scenario(bfa_env env);
    int mutex = 245;
    int condition = 244;
    int other_mutex = 247;
    int other = 246;
    int expected[$];
    sync_time_t broadcast;
    bfa_axi_txn txn;
    bfa_axi_txn first_wait;
    bfa_axi_txn other_wait;
    sync.set_condition(condition, mutex);
    sync.set_condition(other, other_mutex);

    // Thread 1 at the head of the condition variable, raw, then 126 thread models behind it
    acquire_check(1, mutex, StatusGranted);
    drop_hold(1);
    post_now(1, SyncWait, condition, txn);
    finish_txn(txn);
    wait_queued(1);
    for (int thread = 2; thread < 128; thread++) begin
      waiter_on(thread, condition, mutex, NoDeadline, 0, 1);
      expected.push_back(thread);
    end
    acquire_check(0, other_mutex, StatusGranted);
    drop_hold(0);

    // The move visits at s + 2 to s + 128 and S0 takes the last node at s + 129
    broadcast = now() + 12;
    fork
      post_for(broadcast, 0, SyncBroadcast, condition, txn);
      post_for(broadcast + 20, 1, SyncWait, condition, first_wait);
      post_for(broadcast + 40, 0, SyncWait, other, other_wait);
    join
    finish_txn(txn);
    finish_txn(first_wait);
    finish_txn(other_wait);
    expect_accept(txn, broadcast, "BROADCAST");
    expect_accept(first_wait, broadcast + 130, "WAIT held by the move and the last requeue");
    expect_accept(other_wait, broadcast + 132, "second WAIT, behind it");
    expect_status(0, StatusWaiting, other, "broadcaster's WAIT");
    expect_wake(1, broadcast + 6, "first moved node granted at its requeue");
    expect_wake(2, broadcast + 134, "hand-off started by the first thread's WAIT");
    wait_running();
    expect_order("moved threads on the mutex", expected);
    bfa_report::check(
        wakes_between(1, broadcast, now()) == 1, $sformatf(
        "thread 1 woken %0d times, so its second WAIT was moved", wakes_between(1, broadcast, now())
        ));
    expect_status(1, StatusWaiting, condition, "second WAIT of the first moved thread");
    bfa_report::check(sync.model.linked[1] && sync.model.node_lock[1] == condition,
                      "second WAIT of the first moved thread not on the condition variable");

    // Both sleepers are signalled back onto their free mutexes
    post_now(2, SyncSignal, condition, txn);
    finish_txn(txn);
    post_now(3, SyncSignal, other, txn);
    finish_txn(txn);
    sync.wait_cycles(12);
    expect_status(1, StatusGranted, mutex, "first moved thread, signalled");
    expect_status(0, StatusGranted, other_mutex, "broadcaster, signalled");
    release_raw(1, mutex);
    release_raw(0, other_mutex);
    sync.wait_settled();
  endtask
endclass

// Resets while threads sleep on a condition variable, on a semaphore and in a BROADCAST's
// requeues. Every port and APB present a transfer in the first cycle after each reset.
class sync_cv_reset_first_cycle extends sync_scenario_test;
  function new();
    min_checks = 1500;
    required_races = '{
        "reset_with_threads_waiting",
        "reset_with_threads_on_condition",
        "reset_with_threads_on_semaphore",
        "reset_during_requeue"
    };
  endfunction

  // An APB transfer whose setup phase is the first cycle after reset
  task automatic apb_first(bfa_env env, bit write, bit [15:0] addr, bit [31:0] wdata,
                           output bit [31:0] rdata, output bit error, output bit in_first);
    bfa_apb_req_t req = '0;
    int waited = 0;
    while (env.apb.busy) @(posedge env.unit.clk);
    env.apb.busy = 1;
    do @(negedge env.unit.clk); while (!env.unit.rst_n);
    in_first   = sync.probe.timebase == sync.probe.reset_end;
    req.paddr  = addr;
    req.pwrite = write;
    req.pwdata = wdata;
    req.pstrb  = '1;
    req.psel   = 1'b1;
    env.apb.vif.req <= req;
    @(posedge env.unit.clk);
    req.penable = 1'b1;
    env.apb.vif.req <= req;
    do begin
      @(posedge env.unit.clk);
      waited++;
    end while (!env.apb.vif.rsp.pready && waited < 100);
    bfa_report::check(env.apb.vif.rsp.pready && waited == 2, $sformatf(
                      "APB transfer after reset completed after %0d access cycles", waited));
    rdata = env.apb.vif.rsp.prdata;
    error = env.apb.vif.rsp.pslverr;
    env.apb.idle();
    env.apb.busy = 0;
  endtask

  // wake_o in the first two cycles after reset: all ones, then only what is due, which is nothing
  task automatic watch_first_cycles(output bit [127:0] first, output bit [127:0] second,
                                    output bit in_first);
    do @(negedge sync.probe.clk); while (!sync.probe.rst_n);
    in_first = sync.probe.timebase == sync.probe.reset_end;
    first = sync.probe.wake;
    @(negedge sync.probe.clk);
    second = sync.probe.wake;
  endtask

  task automatic reset_round(bfa_env env, int round);
    int condition = 248;
    int mutex = 249;
    int semaphore = 250;
    int spare = 251;
    int locks[3] = '{248, 249, 250};
    bit on_condition = round != 1;
    bit on_semaphore = round != 0;
    int sleepers_condition = 0;
    int sleepers_semaphore = 0;
    bfa_axi_txn first[4];
    bit [127:0] wake_first;
    bit [127:0] wake_second;
    bit [31:0] data;
    bit error;
    bit wake_in_first;
    bit apb_in_first;
    bit lost;
    bit [15:0] apb_addr;
    bit [31:0] apb_data = 0;
    int asleep;
    sync_time_t limit;

    halt = 0;
    make_plain(mutex, LockFifo);
    make_condition(condition, mutex);
    make_semaphore(semaphore, 0);
    if (on_condition) begin
      for (int thread = 0; thread < 40; thread++)
      wait_once_async(thread, condition, thread % 5 == 0 ? now() + 20000 : NoDeadline, 2'(thread));
      sleepers_condition = 40;
    end
    if (on_semaphore) begin
      for (int thread = 40; thread < 80; thread++)
      take_async(thread, semaphore, thread % 7 == 0 ? now() + 20000 : NoDeadline);
      sleepers_semaphore = 40;
    end
    limit = now() + 6000;
    while ((linked_on(
        condition
    ) < sleepers_condition || linked_on(
        semaphore
    ) < sleepers_semaphore) && now() < limit)
      @(posedge sync.probe.clk);
    bfa_report::check(linked_on(condition) == sleepers_condition && linked_on(semaphore
                      ) == sleepers_semaphore, $sformatf(
                      "round %0d: %0d and %0d sleepers, expected %0d and %0d",
                      round,
                      linked_on(
                          condition
                      ),
                      linked_on(
                          semaphore
                      ),
                      sleepers_condition,
                      sleepers_semaphore
                      ));
    asleep = 0;
    foreach (sync.model.waiting[thread]) asleep += int'(sync.model.waiting[thread]);

    // The mutex is held, and in the last round a BROADCAST is moving nodes onto it
    lock_until_held(100, mutex, 0, 400, lost);
    if (round == 2) begin
      sync_time_t start = now() + 20;
      wait_for_cycle(start - sync_time_t'(latency));
      void'(sync.post(101, SyncBroadcast, condition));
      wait_for_cycle(start + 4);
    end

    // Presented in the first cycle after reset, when every lock is in exclusive FIFO mode again.
    // They are issued at once, ahead of the status reads of the threads that the reset wakes.
    halt = 1;
    env.assert_reset();
    foreach (sync.env.axi[port]) sync.env.axi[port].w_after_aw_percent = 0;

    for (int port = 0; port < 4; port++) begin
      int thread = 104 + port;
      case (port)
        0: first[port] = sync.threads[thread].command_txn(SyncAcquire, spare);
        1: first[port] = sync.threads[thread].command_txn(SyncWait, condition);
        2: begin
          first[port] =
              sync.env.axi[port].make_read(sync.cfg.sync_base + 44'(16 * thread), 1, 3'd2);
          first[port].user = UserWidth'(thread);
        end
        default: first[port] = sync.threads[thread].command_txn(SyncRelease, semaphore);
      endcase
      first[port].addr_delay = 0;
      if (first[port].write) first[port].data_delay[0] = 0;
      sync.env.axi[port].send(first[port]);
    end
    forget_holds();

    // Read in the first whole cycle of reset. In the cycle in which reset falls, Verilator showed
    // wake_o low at the falling clock edge where the simulator showed it high.
    @(posedge sync.probe.clk);
    @(negedge sync.probe.clk);
    bfa_report::check(sync.probe.wake == '1, $sformatf(
                      "round %0d: wake_o %032h in reset", round, sync.probe.wake));
    case (round)
      0: apb_addr = 16'(RegStatusBase + 4 * 5);
      1: begin
        apb_addr = 16'(RegLockModeBase + 4 * spare);
        apb_data = sync_env::lock_config(LockSemaphore, 0, 2);
      end
      default: apb_addr = RegErrInfo;
    endcase
    fork
      apb_first(env, round == 1, apb_addr, apb_data, data, error, apb_in_first);
      watch_first_cycles(wake_first, wake_second, wake_in_first);
      env.release_reset(3);
    join

    bfa_report::check(wake_in_first && wake_first == '1, $sformatf(
                      "round %0d: wake_o %032h in the first cycle after reset", round, wake_first));
    bfa_report::check(wake_second == '0, $sformatf(
                      "round %0d: wake_o %032h in the second cycle after reset", round, wake_second
                      ));
    bfa_report::check(apb_in_first, $sformatf(
                      "round %0d: APB setup phase not in the first cycle", round));
    bfa_report::check(!error && data == 0, $sformatf(
                      "round %0d: first APB transfer gave %08h, PSLVERR %0d", round, data, error));
    wait_running();

    // Each port's transfer is taken at the end of the second cycle
    foreach (first[port]) begin
      sync.env.axi[port].wait_done(first[port]);
      bfa_report::check(env.taken_after_reset(first[port].addr_cycle), $sformatf(
                        "%s: handshake in cycle %0d, not the second after reset (first %0d)",
                        first[port].describe(),
                        first[port].addr_cycle,
                        env.first_cycle
                        ));
    end
    bfa_report::check(first[0].bresp == RespOkay, $sformatf(
                      "round %0d: first ACQUIRE answered %0d", round, first[0].bresp));
    bfa_report::check(
        first[1].bresp == RespSlverr, $sformatf(
        "round %0d: WAIT on a lock that reset made FIFO answered %0d", round, first[1].bresp));
    bfa_report::check(first[2].rdata.size() == 1 && first[2].rdata[0][31:0] == 0, $sformatf(
                      "round %0d: status read in the first cycle returned %s",
                      round,
                      first[2].rdata.size() == 0 ? "nothing" : sync_model::status_text(
                          first[2].rdata[0][31:0]
                      )
                      ));
    bfa_report::check(
        first[3].bresp == RespSlverr, $sformatf(
        "round %0d: RELEASE of a lock that reset made FIFO answered %0d", round, first[3].bresp));

    // Every status reads RESET, and the modes are back to FIFO
    for (int thread = 0; thread < 104; thread++) begin
      bfa_status_t value;
      sync.read_status_reg(thread, value);
      bfa_report::check(value == '0, $sformatf(
                        "round %0d: thread %0d reads %s after reset",
                        round,
                        thread,
                        sync_model::status_text(
                            value
                        )
                        ));
    end
    foreach (locks[index]) begin
      int lock = locks[index];
      sync.apb_read(mode_reg(lock), data, error);
      bfa_report::check(data == 0, $sformatf(
                        "round %0d: lock %0d mode %08h after reset", round, lock, data));
      read_count(lock, data);
      bfa_report::check(data == 0, $sformatf(
                        "round %0d: lock %0d count %0d after reset", round, lock, data));
    end

    // The ACQUIRE of the first cycle saw the mode that APB wrote in that cycle
    sync.wait_settled();
    if (round == 1) begin
      read_count(spare, data);
      bfa_report::check(data == 1, $sformatf(
                        "semaphore written in the first cycle: count %0d, expected 1", data));
    end
    sync.raw_command(104, SyncRelease, spare);
    sync.wait_settled();
    if (round == 1) make_plain(spare, LockFifo);
    bfa_report::figure(
        $sformatf(
        "sync_cv_reset_first_cycle: round %0d reset with %0d threads waiting", round, asleep));
  endtask

  virtual task body(bfa_env env);
    exact_ports();
    sync.model.keep_log = 1;
    measure_latency(0, 99, latency);
    for (int round = 0; round < 3; round++) reset_round(env, round);
  endtask
endclass

class sync_cv_edge_tests;
  static function bfa_test create(string name);
    case (name)
      "sync_cv_reject_capture": begin
        sync_cv_reject_capture test = new();
        return test;
      end
      "sync_cv_busy_capture": begin
        sync_cv_busy_capture test = new();
        return test;
      end
      "sync_cv_timeout_edges": begin
        sync_cv_timeout_edges test = new();
        return test;
      end
      "sync_cv_broadcast_arrivals": begin
        sync_cv_broadcast_arrivals test = new();
        return test;
      end
      "sync_cv_reset_first_cycle": begin
        sync_cv_reset_first_cycle test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
