// Waits for the falling edge of the given cycle
task automatic until_cycle(int at);
  while (cycle < at) tick();
endtask

task automatic acquire_now(int lock, int thread, bfa_sync_kind_e kind = SyncAcquire);
  int id;
  id = send(kind, lock, thread);
  expect_state(id, StatusGranted, $sformatf("thread %0d takes lock %0d", thread, lock));
endtask

// A release presented in the given cycle, which must be accepted there
task automatic release_at(int lock, int thread, int at, output int id);
  until_cycle(at - 1);
  id = send(SyncRelease, lock, thread);
  await(id);
  checks++;
  if (accepted_at[id] != at)
    fail($sformatf("release of lock %0d accepted at %0d, planned %0d", lock, accepted_at[id], at));
endtask

// FIFO HAND-OFF
task automatic fifo_handoff();
  int id;
  set_mode(1, LockFifo);
  acquire_now(1, 1);
  for (int thread = 2; thread <= 5; thread++) begin
    id = send(SyncAcquire, 1, thread);
    expect_state(id, StatusWaiting, "FIFO waiter");
  end
  settle();
  for (int holder = 1; holder <= 4; holder++) begin
    id = send(SyncRelease, 1, holder);
    expect_handoff(holder + 1, id, 0, "FIFO hand-off");
  end
  release_everything();
endtask

// EXPIRED NODES AHEAD OF THE WAITER
// The expired nodes reach their deadline in the release's S1 cycle, so the unlinker never
// sees them before the walk does.
task automatic expired_ahead();
  int id;
  int late;
  int plan;
  set_mode(2, LockFifo);
  for (int k = 1; k <= 4; k++) begin
    acquire_now(2, 10);
    plan = cycle + k + 12;
    for (int i = 0; i < k; i++) void'(send(SyncAcquire, 2, 11 + i, time_of(plan + 1)));
    void'(send(SyncAcquire, 2, 16));
    release_at(2, 10, plan, id);
    expect_handoff(16, id, k, "hand-off past expired nodes");
    release_everything();
  end

  // An acquire in S1 as the walk ends finds the lock free, one a cycle earlier queues behind it
  for (int variant = 0; variant < 2; variant++) begin
    acquire_now(2, 10);
    plan = cycle + 12;
    void'(send(SyncAcquire, 2, 11, time_of(plan + 1)));
    void'(send(SyncAcquire, 2, 12, time_of(plan + 1)));
    release_at(2, 10, plan, id);
    until_cycle(plan + variant);
    late = send(SyncAcquire, 2, 17);
    if (variant == 0) begin
      expect_state(late, StatusWaiting, "acquire while the walk goes on");
      expect_handoff(17, id, 2, "visit of a node queued behind the walk");
    end else begin
      expect_state(late, StatusGranted, "acquire as the walk ends");
    end
    release_everything();
  end
endtask

// RELEASE MEETING THE HEAD'S TIMEOUT
// The head's deadline is swept across the release's S0, S1 and S2 cycles.
task automatic release_meets_timeout();
  int id;
  int plan;
  int earlier;
  set_mode(3, LockFifo);
  for (int offset = -1; offset <= 4; offset++) begin
    acquire_now(3, 20);
    plan = cycle + 10;
    void'(send(SyncAcquire, 3, 21, time_of(plan + offset)));
    void'(send(SyncAcquire, 3, 22));
    earlier = timeout_cycle[21];
    release_at(3, 20, plan, id);
    if (offset <= 0) begin
      expect_handoff(22, id, 0, "head unlinked before the release's S1");
    end else if (offset <= 2) begin
      expect_handoff(22, id, 1, "head expired at its visit");
    end else begin
      expect_handoff(21, id, 0, "head granted before its deadline");
    end
    tick(offset + 4);
    checks++;
    if ((timeout_cycle[21] != earlier) != (offset <= 2)) begin
      fail($sformatf(
           "head with deadline at release + %0d: timeout wake %0d", offset, timeout_cycle[21]));
    end
    release_everything();
  end
endtask

// TRY-LOCK
task automatic try_lock();
  int id;
  int grants;
  int timeouts;
  set_mode(4, LockFifo);
  set_mode(8, LockReaderWriter);
  acquire_now(4, 25);
  acquire_now(8, 25);
  settle();
  grants = grant_cycle[26];
  timeouts = timeout_cycle[26];

  // Deadline equal to the timebase at S1, then one long past
  id = send(SyncAcquire, 4, 26, time_of(cycle + 2));
  expect_state(id, StatusTimeout, "try-lock at its deadline");
  id = send(SyncAcquire, 4, 26, time_of(cycle - 40));
  expect_state(id, StatusTimeout, "try-lock past its deadline");
  id = send(SyncAcquireShared, 8, 26, time_of(cycle + 2));
  expect_state(id, StatusTimeout, "shared try-lock on a written lock");

  // A free lock is granted whatever the deadline
  id = send(SyncAcquire, 9, 26, time_of(cycle - 40));
  expect_state(id, StatusGranted, "free lock with a past deadline");
  tick(20);
  checks++;
  if (grant_cycle[26] != grants || timeout_cycle[26] != timeouts) fail("try-lock sent a wake");
  release_everything();
endtask

// DEADLINES 0 TO 4 CYCLES AFTER S1
task automatic deadline_window();
  int id[5];
  int start;
  set_mode(5, LockFifo);
  acquire_now(5, 30);
  settle();

  // Acquires are presented one per cycle, so the one at offset d reaches S1 at start + 2 + d
  start = cycle;
  for (int offset = 0; offset <= 4; offset++) begin
    id[offset] = send(SyncAcquire, 5, 36 + offset, time_of(start + 2 + offset + offset));
  end
  for (int offset = 0; offset <= 4; offset++) begin
    await(id[offset]);
    checks++;
    if (accepted_at[id[offset]] != start + 1 + offset) fail("deadline window acquire was held");
    expect_state(id[offset], offset == 0 ? StatusTimeout : StatusWaiting, $sformatf(
                 "deadline %0d cycles after S1", offset));
  end
  tick(10);
  for (int offset = 1; offset <= 4; offset++) begin
    checks++;
    if (timeout_cycle[36+offset] != start + 2 + offset + offset + 1) begin
      fail($sformatf(
           "deadline %0d cycles after S1: timeout wake in cycle %0d",
           offset,
           timeout_cycle[36+offset]
           ));
    end
  end
  release_everything();
endtask

// BACK-TO-BACK RELEASES ON LOCKS WITH EXPIRED HEADS
// Forty lower-numbered expired nodes keep the unlinker away from the heads.
task automatic back_to_back_releases();
  int deadline_cycle;
  int id[6];
  for (int lock = 20; lock <= 26; lock++) set_mode(lock, LockFifo);
  acquire_now(20, 39);
  for (int i = 0; i < 6; i++) acquire_now(21 + i, 80 + i);
  deadline_cycle = cycle + 80;
  for (int thread = 40; thread < 80; thread++) begin
    void'(send(SyncAcquire, 20, thread, time_of(deadline_cycle)));
  end
  for (int i = 0; i < 6; i++) begin
    void'(send(SyncAcquire, 21 + i, 86 + i, time_of(deadline_cycle)));
    void'(send(SyncAcquire, 21 + i, 92 + i));
  end
  until_cycle(deadline_cycle + 1);
  for (int i = 0; i < 6; i++) id[i] = send(SyncRelease, 21 + i, 80 + i);
  for (int i = 0; i < 6; i++) expect_handoff(92 + i, id[i], 1, "back-to-back release");
  checks++;
  if (accepted_at[id[5]] - accepted_at[id[0]] < 6) fail("releases never waited for a walker");
  release_everything();
endtask

// TIMEOUT, THEN AT ONCE A RE-ACQUIRE OF THE SAME LOCK
task automatic reacquire_after_timeout();
  int deadline_cycle;
  int id;
  int early;
  int freed;
  for (int lock = 30; lock <= 33; lock++) set_mode(lock, LockFifo);
  acquire_now(30, 100);
  acquire_now(31, 101);
  acquire_now(32, 102);
  deadline_cycle = cycle + 40;
  for (int thread = 40; thread < 60; thread++) begin
    void'(send(SyncAcquire, 32, thread, time_of(deadline_cycle)));
  end
  id = send(SyncAcquire, 30, 101, time_of(deadline_cycle));
  expect_state(id, StatusWaiting, "first acquire");
  early = send(SyncAcquire, 33, 101);
  expect_error(early, SyncErrThreadWaiting, "acquire from a waiting thread");

  // The release passes S0 with its node still linked, the acquire waits one cycle for it
  until_cycle(deadline_cycle + 1);
  freed = send(SyncRelease, 31, 101);
  id = send(SyncAcquire, 30, 101);
  expect_state(freed, StatusIdle, "release with the node still linked");
  expect_state(id, StatusWaiting, "re-acquire of the same lock");
  checks++;
  if (accepted_at[freed] != deadline_cycle + 2 || accepted_at[id] != deadline_cycle + 4) begin
    fail($sformatf(
         "release accepted at %0d and re-acquire at %0d, deadline cycle %0d",
         accepted_at[freed],
         accepted_at[id],
         deadline_cycle
         ));
  end
  release_everything();
endtask

// READER RUNS WITH EXPIRED MEMBERS
task automatic reader_runs();
  int id;
  int plan;
  set_mode(40, LockReaderWriter);

  // Live first reader: the live members wake together, the expired ones leave with the run
  acquire_now(40, 100);
  plan = cycle + 14;
  for (int thread = 101; thread <= 105; thread++) begin
    void'(send(SyncAcquireShared, 40, thread, thread % 2 == 0 ? time_of(plan + 1) : NoDeadline));
  end
  void'(send(SyncAcquire, 40, 106));
  release_at(40, 100, plan, id);
  for (int thread = 101; thread <= 105; thread += 2) expect_handoff(thread, id, 0, "run grant");
  release_everything();

  // Expired first reader: one visit is lost before the run is granted
  acquire_now(40, 100);
  plan = cycle + 14;
  for (int thread = 101; thread <= 104; thread++) begin
    void'(send(SyncAcquireShared, 40, thread, thread % 2 == 1 ? time_of(plan + 1) : NoDeadline));
  end
  release_at(40, 100, plan, id);
  expect_handoff(102, id, 1, "run grant after an expired reader");
  expect_handoff(104, id, 1, "run grant after an expired reader");
  release_everything();
endtask

// PRIORITY INSERTION AHEAD OF A WALK
// Queue 111 (level 3), 112 and 113 (level 1), 114 (level 0); the first three expire at S1.
task automatic priority_ahead_of_walk();
  int id;
  int plan;
  int level;
  longint unsigned deadline;
  set_mode(50, LockPriority);
  for (int variant = 0; variant < 3; variant++) begin
    acquire_now(50, 110);
    plan = cycle + 12;
    void'(send(SyncAcquire, 50, 111, time_of(plan + 1), 3));
    void'(send(SyncAcquire, 50, 112, time_of(plan + 1), 1));
    void'(send(SyncAcquire, 50, 113, time_of(plan + 1), 1));
    void'(send(SyncAcquire, 50, 114, NoDeadline, 0));
    release_at(50, 110, plan, id);

    // 115 reaches S1 while the walk visits 112
    level = variant == 2 ? 1 : 2;
    deadline = variant == 1 ? time_of(plan + 4) : NoDeadline;
    until_cycle(plan + 1);
    void'(send(SyncAcquire, 50, 115, deadline, level));
    case (variant)
      0: expect_handoff(115, id, 2, "live node linked ahead of the walk");
      1: expect_handoff(114, id, 4, "expired node linked ahead of the walk");
      default: expect_handoff(115, id, 3, "node linked behind the walk");
    endcase
    release_everything();
  end
endtask

// WALKS MET BY NEW WAITERS
// A long walk over expired nodes on a priority lock towards one live waiter at the lowest
// level, with acquires at random levels reaching S1 while it runs, some of them already
// expired when queued.
task automatic priority_walks();
  int id;
  int plan;
  int thread;
  set_mode(52, LockPriority);
  for (int round = 0; round < 24; round++) begin
    acquire_now(52, 60);
    plan = cycle + 30;
    for (thread = 61; thread < 80; thread++) begin
      void'(send(SyncAcquire, 52, thread, time_of(plan + 1), $urandom_range(0, 3)));
    end
    void'(send(SyncAcquire, 52, 80, NoDeadline, 0));
    release_at(52, 60, plan, id);
    for (thread = 81; thread < 96; thread++) begin
      case ($urandom_range(
          0, 3
      ))
        0: void'(send(SyncAcquire, 52, thread, time_of(cycle + 3), $urandom_range(0, 3)));
        1: void'(send(SyncAcquire, 52, thread, time_of(cycle + 40), $urandom_range(0, 3)));
        default: void'(send(SyncAcquire, 52, thread, NoDeadline, $urandom_range(0, 3)));
      endcase
      tick($urandom_range(0, 1));
    end
    release_everything();
  end
endtask

// READER-WRITER ERRORS AND THE READER SET
task automatic reader_writer_errors();
  int id;
  int writer;
  int reader;
  set_mode(60, LockReaderWriter);
  set_mode(61, LockFifo);
  acquire_now(60, 1, SyncAcquireShared);
  acquire_now(60, 2, SyncAcquireShared);
  id = send(SyncRelease, 60, 3);
  expect_error(id, SyncErrNotHolder, "release by a thread outside the reader set");
  id = send(SyncAcquireShared, 60, 1);
  expect_error(id, SyncErrAlreadyHeld, "second shared acquire by a reader");
  id = send(SyncAcquire, 60, 1);
  expect_error(id, SyncErrAlreadyHeld, "exclusive acquire by a reader");
  id = send(SyncAcquireShared, 61, 4);
  expect_error(id, SyncErrSharedExclusive, "shared acquire of an exclusive lock");
  writer = send(SyncAcquire, 60, 4);
  expect_state(writer, StatusWaiting, "writer behind readers");
  reader = send(SyncAcquireShared, 60, 5);
  expect_state(reader, StatusWaiting, "reader behind a queued writer");
  id = send(SyncRelease, 60, 4);
  expect_error(id, SyncErrThreadWaiting, "release by a waiting thread");
  id = send(SyncRelease, 60, 1);
  expect_state(id, StatusIdle, "release by one of two readers");
  id = send(SyncRelease, 60, 2);
  expect_handoff(4, id, 0, "last reader hands off to the writer");
  tick(2);
  id = send(SyncRelease, 60, 4);
  expect_handoff(5, id, 0, "writer hands off to a reader");
  id = send(SyncRelease, 60, 1);
  expect_error(id, SyncErrNotHolder, "release by a former reader");
  release_everything();
endtask

// WRITER UNLINKED BETWEEN READER RUNS
task automatic unlink_between_runs();
  int id;
  int deadline_cycle;
  set_mode(70, LockReaderWriter);
  set_mode(71, LockReaderWriter);

  // Readers hold, the expired writer at the head goes, and the run behind it is granted
  acquire_now(70, 1, SyncAcquireShared);
  deadline_cycle = cycle + 20;
  id = send(SyncAcquire, 70, 2, time_of(deadline_cycle));
  expect_state(id, StatusWaiting, "writer behind a reader");
  void'(send(SyncAcquireShared, 70, 3));
  void'(send(SyncAcquireShared, 70, 4));
  until_cycle(deadline_cycle + 4);
  checks++;
  if (grant_cycle[3] != deadline_cycle + 2 || grant_cycle[4] != deadline_cycle + 2) begin
    fail($sformatf(
         "run behind an unlinked writer granted in %0d and %0d, deadline cycle %0d",
         grant_cycle[3],
         grant_cycle[4],
         deadline_cycle
         ));
  end
  release_everything();

  // The runs on both sides of the expired writer merge and are granted by one visit
  acquire_now(71, 5);
  deadline_cycle = cycle + 20;
  void'(send(SyncAcquireShared, 71, 6));
  void'(send(SyncAcquire, 71, 7, time_of(deadline_cycle)));
  void'(send(SyncAcquireShared, 71, 8));
  until_cycle(deadline_cycle + 3);
  id = send(SyncRelease, 71, 5);
  expect_handoff(6, id, 0, "merged run");
  expect_handoff(8, id, 0, "merged run");
  release_everything();
endtask

// A run that the unlinker lets in is granted in the cycle in which the last other reader's
// RELEASE is in S1 and a stray RELEASE of the granted thread reaches S0. The stray command is
// rejected, because a thread granted in that cycle is still waiting.
task automatic stray_release_at_run_grant();
  int id;
  int deadline_cycle;
  set_mode(72, LockReaderWriter);
  acquire_now(72, 9, SyncAcquireShared);
  deadline_cycle = cycle + 20;
  id = send(SyncAcquire, 72, 10, time_of(deadline_cycle));
  expect_state(id, StatusWaiting, "writer behind a reader");
  id = send(SyncAcquireShared, 72, 11);
  expect_state(id, StatusWaiting, "reader behind the writer");

  release_at(72, 9, deadline_cycle, id);
  id = send(SyncRelease, 72, 11);
  expect_error(id, SyncErrThreadWaiting, "release from a thread granted in that cycle");
  checks++;
  if (accepted_at[id] != deadline_cycle + 1 || grant_cycle[11] != deadline_cycle + 2) begin
    fail($sformatf(
         "stray release accepted in %0d and its thread granted in %0d, deadline cycle %0d",
         accepted_at[id],
         grant_cycle[11],
         deadline_cycle
         ));
  end
  release_everything();
endtask

// RELEASE IN THE LAST VISIT OF A WALK
// The unlinker removes the expired writer at the head of a lock that reader 30 holds, and the
// walk it starts skips expired reader 32 and ends at live writer 33. Reader 30's RELEASE is in S1
// in that last visit, so S1 sees no hand-off and starts a new one, which grants 33 after
// skipping 32 again.
task automatic release_at_last_visit();
  int id;
  int deadline_cycle;
  set_mode(73, LockReaderWriter);
  acquire_now(73, 30, SyncAcquireShared);
  deadline_cycle = cycle + 20;
  void'(send(SyncAcquire, 73, 31, time_of(deadline_cycle)));
  void'(send(SyncAcquireShared, 73, 32, time_of(deadline_cycle + 1)));
  void'(send(SyncAcquire, 73, 33));
  until_cycle(deadline_cycle);
  id = send(SyncRelease, 73, 30);
  await(id);
  checks++;
  if (accepted_at[id] != deadline_cycle + 1) begin
    fail($sformatf("release accepted at %0d, expected %0d", accepted_at[id], deadline_cycle + 1));
  end
  expect_handoff(33, id, 1, "writer behind a walk that ended as the last reader left");
  release_everything();
endtask

// HELD ACQUIRE'S NODE UNLINKED AHEAD OF LOWER ONES
// Twenty lower-numbered nodes expire in the same cycle, so the unlinker reaches the held
// acquire's node only through its priority: a writer between two reader runs, then the first
// reader of a run.
task automatic held_acquire_unlinks();
  int id;
  int retry;
  int deadline_cycle;
  set_mode(76, LockReaderWriter);
  set_mode(77, LockReaderWriter);
  set_mode(78, LockFifo);

  // The runs on both sides of the writer merge, and one visit grants both
  acquire_now(78, 21);
  acquire_now(76, 20);
  deadline_cycle = cycle + 40;
  for (int thread = 40; thread < 60; thread++) begin
    void'(send(SyncAcquire, 78, thread, time_of(deadline_cycle)));
  end
  void'(send(SyncAcquireShared, 76, 22));
  void'(send(SyncAcquire, 76, 120, time_of(deadline_cycle)));
  void'(send(SyncAcquireShared, 76, 23));
  until_cycle(deadline_cycle + 1);
  retry = send(SyncAcquire, 79, 120);
  expect_state(retry, StatusGranted, "acquire held for its own node");
  id = send(SyncRelease, 76, 20);
  expect_handoff(22, id, 0, "runs merged by the held acquire's unlink");
  expect_handoff(23, id, 0, "runs merged by the held acquire's unlink");
  release_everything();

  // The run keeps its members when its first reader leaves
  acquire_now(78, 21);
  acquire_now(77, 24);
  deadline_cycle = cycle + 40;
  for (int thread = 40; thread < 60; thread++) begin
    void'(send(SyncAcquire, 78, thread, time_of(deadline_cycle)));
  end
  void'(send(SyncAcquireShared, 77, 121, time_of(deadline_cycle)));
  void'(send(SyncAcquireShared, 77, 25));
  void'(send(SyncAcquireShared, 77, 26));
  until_cycle(deadline_cycle + 1);
  retry = send(SyncAcquire, 79, 121);
  expect_state(retry, StatusGranted, "acquire held for its own node");
  id = send(SyncRelease, 77, 24);
  expect_handoff(25, id, 0, "run after its first reader was unlinked");
  expect_handoff(26, id, 0, "run after its first reader was unlinked");
  release_everything();
endtask

// 128 DEADLINES AT ONCE
task automatic mass_expiry();
  int deadline_cycle;
  int lock;
  int expired_now;
  set_mode(200, LockFifo);
  set_mode(201, LockPriority);
  set_mode(202, LockReaderWriter);
  set_mode(203, LockFifo);
  acquire_now(200, 0);
  acquire_now(202, 0);
  acquire_now(203, 0);
  acquire_now(201, 1);
  deadline_cycle = cycle + NumNodes + 60;
  void'(send(SyncAcquire, 201, 0, time_of(deadline_cycle), 2));
  void'(send(SyncAcquire, 200, 1, time_of(deadline_cycle)));
  for (int thread = 2; thread < NumNodes; thread++) begin
    lock = 200 + thread % 4;
    void'(send(
        (lock == 202 && thread % 3 != 0) ? SyncAcquireShared : SyncAcquire,
        lock,
        thread,
        time_of(
            deadline_cycle
        ),
        thread % 4
    ));
  end
  until_cycle(deadline_cycle + 1);
  expired_now = 0;
  for (int thread = 0; thread < NumNodes; thread++) begin
    if (timeout_cycle[thread] == deadline_cycle + 1) expired_now++;
  end
  checks++;
  if (expired_now != NumNodes) fail($sformatf("%0d timeout wakes in one cycle", expired_now));

  // Releases walk the expired queues while the unlinker clears them, and re-acquires jump it
  void'(send(SyncRelease, 202, 0));
  void'(send(SyncRelease, 203, 0));
  void'(send(SyncRelease, 201, 1));
  void'(send(SyncRelease, 200, 0));
  for (int thread = 120; thread < NumNodes; thread++) void'(send(SyncAcquire, 200, thread));
  release_everything();
endtask

// RANDOM TRAFFIC
// A thread that holds a lock only waits with a deadline, so random traffic never deadlocks.
// In bursts most deadlines fall on one cycle every 32, so the unlinker lags and releases walk
// long runs of expired nodes while new waiters arrive.
// SEMAPHORE COUNT
task automatic semaphore_counts();
  int id;
  int post;
  int plan;
  set_mode(80, LockSemaphore, 0, 2);
  set_mode(81, LockSemaphore, 0, 65534);

  // Two units go at once, the third acquire waits, and any thread posts
  acquire_now(80, 1);
  acquire_now(80, 2);
  id = send(SyncAcquire, 80, 3);
  expect_state(id, StatusWaiting, "acquire of an empty semaphore");
  settle();
  post = send(SyncRelease, 80, 4);
  expect_handoff(3, post, 0, "post to a waiter");
  id = send(SyncRelease, 80, 4);
  expect_state(id, StatusIdle, "post with nobody waiting");
  acquire_now(80, 1);
  id = send(SyncAcquireShared, 80, 5);
  expect_error(id, SyncErrSharedExclusive, "shared acquire of a semaphore");

  // A post over expired waiters, and an acquire that queues behind the walk
  plan = cycle + 14;
  for (int thread = 6; thread <= 8; thread++)
    void'(send(SyncAcquire, 80, thread, time_of(plan + 1)));
  release_at(80, 9, plan, post);
  until_cycle(plan);
  id = send(SyncAcquire, 80, 10);
  expect_state(id, StatusWaiting, "acquire during a post's walk");
  expect_handoff(10, post, 3, "post past expired waiters");
  settle();

  // A walk that finds nobody leaves the unit, and the next acquires take it during a walk
  plan = cycle + 14;
  for (int thread = 11; thread <= 13; thread++)
    void'(send(SyncAcquire, 80, thread, time_of(plan + 1)));
  release_at(80, 9, plan, post);
  void'(send(SyncRelease, 80, 14));
  void'(send(SyncAcquire, 80, 15));
  void'(send(SyncAcquire, 80, 16, time_of(cycle + 3)));
  settle();

  // The count stops at 65535
  id = send(SyncRelease, 81, 20);
  expect_state(id, StatusIdle, "post up to the limit");
  id = send(SyncRelease, 81, 20);
  expect_error(id, SyncErrCountOverflow, "post past the limit");
  acquire_now(81, 20);
  release_everything();
endtask

// WAIT AND SIGNAL
task automatic wait_and_signal();
  int id;
  int signal;
  set_mode(82, LockFifo);
  set_mode(83, LockCondition, 82);

  // The signalled waiter queues on the held mutex and gets it with the next release
  acquire_now(82, 1);
  id = send(SyncWait, 83, 1);
  expect_state(id, StatusWaiting, "WAIT");
  acquire_now(82, 2);
  signal = send(SyncSignal, 83, 2);
  expect_state(signal, StatusIdle, "SIGNAL");
  settle();
  id = send(SyncRelease, 82, 2);
  expect_handoff(1, id, 0, "moved waiter takes the mutex");

  // With the mutex free the waiter wakes six cycles after the SIGNAL
  id = send(SyncWait, 83, 1);
  expect_state(id, StatusWaiting, "WAIT releasing a free mutex");
  settle();
  signal = send(SyncSignal, 83, 3);
  expect_handoff(1, signal, 2, "SIGNAL with the mutex free");
  id = send(SyncRelease, 82, 1);

  // A WAIT hands the mutex to its next waiter
  acquire_now(82, 4);
  void'(send(SyncAcquire, 82, 5));
  settle();
  id = send(SyncWait, 83, 4);
  expect_handoff(5, id, 0, "WAIT hands off the mutex");
  signal = send(SyncSignal, 83, 6);
  settle();
  id = send(SyncRelease, 82, 5);
  expect_handoff(4, id, 0, "second waiter after the release");
  release_everything();
endtask

// BROADCAST OVER LIVE AND EXPIRED WAITERS
task automatic broadcast_moves();
  int id;
  int plan;
  set_mode(84, LockPriority);
  set_mode(85, LockCondition, 84);
  plan = cycle + 60;
  for (int thread = 20; thread < 26; thread++) begin
    acquire_now(84, thread);
    void'(send(SyncWait, 85, thread, thread % 3 == 0 ? time_of(plan) : NoDeadline, thread % 4));
  end
  until_cycle(plan + 1);
  acquire_now(84, 30);
  id = send(SyncBroadcast, 85, 31);
  expect_state(id, StatusIdle, "BROADCAST");
  id = send(SyncSignal, 85, 32);
  settle();
  release_everything();

  // Waiters whose deadlines fall while the move carries them
  for (int offset = 2; offset <= 6; offset++) begin
    acquire_now(84, 40);
    id = send(SyncWait, 85, 40, time_of(cycle + offset + 8));
    acquire_now(84, 41);
    id = send(SyncWait, 85, 41, time_of(cycle + offset + 8));
    settle();
    acquire_now(84, 42);
    until_cycle(cycle + 1);
    void'(send(SyncBroadcast, 85, 43));
    release_everything();
  end
endtask

// SIGNAL AGAINST A RELEASE OF THE MUTEX
// The mutex is released from a few cycles before the SIGNAL to a few after it, so the requeue
// finds it free, held, released in S1 or handed on by a walk. In the second variant the release
// walks past an expired node that reaches its deadline in the release's S1 cycle.
task automatic signal_races();
  int id;
  int plan;
  set_mode(92, LockFifo);
  set_mode(93, LockCondition, 92);
  for (int variant = 0; variant < 2; variant++) begin
    for (int offset = -3; offset <= 6; offset++) begin
      acquire_now(92, 1);
      id = send(SyncWait, 93, 1);
      expect_state(id, StatusWaiting, "WAIT before the race");
      acquire_now(92, 2);
      plan = cycle + 16;
      if (variant == 1) void'(send(SyncAcquire, 92, 3, time_of(plan + offset + 1)));
      if (offset < 0) begin
        until_cycle(plan + offset - 1);
        void'(send(SyncRelease, 92, 2));
        until_cycle(plan - 1);
        void'(send(SyncSignal, 93, 4));
      end else begin
        until_cycle(plan - 1);
        void'(send(SyncSignal, 93, 4));
        until_cycle(plan + offset - 1);
        void'(send(SyncRelease, 92, 2));
      end
      release_everything();
    end
  end
endtask

// WAIT DEADLINES 0 TO 4 CYCLES AFTER ITS FIRST S1 CYCLE, ON A CONTENDED MUTEX
// A WAIT sent at the falling edge of cycle c is presented in c + 1, held there while the mutex
// number is read, accepted in c + 2 and in S1 from c + 3.
task automatic wait_deadlines();
  int id;
  int start;
  set_mode(86, LockFifo);
  set_mode(87, LockCondition, 86);
  for (int offset = 0; offset <= 4; offset++) begin
    acquire_now(86, 50);
    void'(send(SyncAcquire, 86, 51));
    settle();
    start = cycle;
    id = send(SyncWait, 87, 50, time_of(start + 3 + offset));
    await(id);
    checks++;
    if (accepted_at[id] != start + 2) fail("WAIT not accepted in its second cycle");
    expect_state(id, offset == 0 ? StatusTimeout : StatusWaiting, $sformatf(
                 "WAIT with its deadline %0d cycles after S1", offset));
    tick(8);
    release_everything();
  end
endtask

// MOVES WITH THE WALKERS FULL
// Three releases in a row walk six expired nodes each, so a SIGNAL or BROADCAST behind them is
// held by the walker guarantee until the first walk has made its last visit (plan + 8). The move
// then starts beside the other two walks, and its first visit skips an expired head and hands
// the move on to a walker. Each lock's expired nodes reach their deadline in its release's S1
// cycle, so the unlinker never takes them first, and the head on the condition variable waits
// behind the lower-numbered nodes that the unlinker takes once the walks end.
task automatic moves_with_walkers_full();
  int releases[3];
  int move;
  int plan;
  bfa_sync_kind_e kind;
  for (int lock = 100; lock <= 102; lock++) set_mode(lock, LockFifo);
  set_mode(103, LockFifo);
  set_mode(104, LockCondition, 103);
  for (int variant = 0; variant < 2; variant++) begin
    kind = variant == 0 ? SyncBroadcast : SyncSignal;
    plan = cycle + 60;

    // Condition variable: an expired head, then live waiters
    for (int thread = 90; thread < 94; thread++) begin
      acquire_now(103, thread);
      void'(send(SyncWait, 104, thread, thread == 90 ? time_of(plan + 9) : NoDeadline));
    end
    for (int walk = 0; walk < 3; walk++) begin
      acquire_now(100 + walk, 60 + 8 * walk);
      for (int node = 1; node <= 6; node++) begin
        void'(send(SyncAcquire, 100 + walk, 60 + 8 * walk + node, time_of(plan + walk + 1)));
      end
      void'(send(SyncAcquire, 100 + walk, 60 + 8 * walk + 7));
    end
    until_cycle(plan - 1);
    for (int walk = 0; walk < 3; walk++) begin
      releases[walk] = send(SyncRelease, 100 + walk, 60 + 8 * walk);
    end
    move = send(kind, 104, 95);
    for (int walk = 0; walk < 3; walk++) begin
      expect_handoff(60 + 8 * walk + 7, releases[walk], 6, "release beside a held move");
      checks++;
      if (accepted_at[releases[walk]] != plan + walk) fail("release not accepted in its cycle");
    end
    expect_state(move, StatusIdle, kind.name());
    checks++;
    if (accepted_at[move] != plan + 9) begin
      fail($sformatf(
           "%s accepted at %0d, expected %0d after the first walk's last visit",
           kind.name(),
           accepted_at[move],
           plan + 9
           ));
    end
    release_everything();
  end
endtask

// ACQUIRE QUEUED WHILE TWO LOCKS HAND OFF
// Lock 105's release grants its only waiter in the cycle that an ACQUIRE of 105 is in S1, so the
// new node is linked behind a node that leaves in the same cycle. Lock 106's walk grants its
// waiter in that cycle too, after skipping k expired nodes that stay linked, so that grant has
// a node before it. The expired nodes are the highest-numbered of twenty-odd that expire
// together, so the unlinker leaves them in place until lock 105 is released again.
task automatic acquire_beside_other_grant();
  int release_first;
  int release_second;
  int late;
  int id;
  int plan;
  set_mode(105, LockFifo);
  set_mode(106, LockFifo);
  set_mode(107, LockFifo);
  for (int k = 1; k <= 3; k++) begin
    acquire_now(105, 1);
    acquire_now(106, 2);
    acquire_now(107, 3);
    plan = cycle + 40;
    for (int thread = 40; thread < 60; thread++) begin
      void'(send(SyncAcquire, 107, thread, time_of(plan + 1)));
    end
    for (int node = 0; node < k; node++) begin
      void'(send(SyncAcquire, 106, 120 + node, time_of(plan + 1)));
    end
    void'(send(SyncAcquire, 106, 124));
    void'(send(SyncAcquire, 105, 125));
    until_cycle(plan - 1);
    release_first = send(SyncRelease, 106, 2);
    until_cycle(plan + k - 1);
    release_second = send(SyncRelease, 105, 1);
    late = send(SyncAcquire, 105, 126);
    await(late);
    checks++;
    if (accepted_at[release_first] != plan || accepted_at[release_second] != plan + k ||
        accepted_at[late] != plan + k + 1) begin
      fail($sformatf(
           "releases and acquire accepted at %0d, %0d and %0d, planned %0d, %0d and %0d",
           accepted_at[release_first],
           accepted_at[release_second],
           accepted_at[late],
           plan,
           plan + k,
           plan + k + 1
           ));
    end
    expect_state(late, StatusWaiting, "acquire queued behind a node granted in its S1");
    expect_handoff(124, release_first, k, "grant after expired nodes beside an insertion");
    expect_handoff(125, release_second, 0, "grant of the node the insertion follows");
    id = send(SyncRelease, 105, 125);
    expect_handoff(126, id, 0, "node inserted beside two grants");
    release_everything();
  end
endtask

// REJECTED COMMANDS OF A SLEEPING THREAD
// A rejected command writes ERROR into the status word but leaves its thread waiting, so a
// later command of that thread is rejected as well, also while its node sits in the requeue
// slot and is linked nowhere.
task automatic waiting_after_rejection();
  int id;
  int signal;
  int filler;
  set_mode(94, LockFifo);
  set_mode(95, LockCondition, 94);
  set_mode(96, LockFifo);

  // Queued on a lock
  acquire_now(94, 1);
  id = send(SyncAcquire, 94, 2);
  expect_state(id, StatusWaiting, "acquire behind the holder");
  id = send(SyncRelease, 94, 2);
  expect_error(id, SyncErrThreadWaiting, "RELEASE of a queued thread");
  id = send(SyncAcquire, 94, 2);
  expect_error(id, SyncErrThreadWaiting, "second acquire of a queued thread");
  settle();
  id = send(SyncRelease, 94, 1);
  expect_handoff(2, id, 0, "queued thread after two rejections");

  // Moved from a condition variable
  id = send(SyncWait, 95, 2);
  expect_state(id, StatusWaiting, "WAIT");
  id = send(SyncSignal, 95, 2);
  expect_error(id, SyncErrThreadWaiting, "SIGNAL of a waiting thread");
  settle();
  signal = send(SyncSignal, 95, 3);
  filler = send(SyncAcquire, 96, 4);
  id = send(SyncAcquire, 94, 2);
  await(id);
  checks++;
  if (accepted_at[filler] != accepted_at[signal] + 1 || accepted_at[id] != accepted_at[signal] + 2)
  begin
    fail($sformatf(
         "SIGNAL, filler and acquire accepted at %0d, %0d and %0d, planned consecutive",
         accepted_at[signal],
         accepted_at[filler],
         accepted_at[id]
         ));
  end
  expect_error(id, SyncErrThreadWaiting, "acquire while the node is in the requeue slot");
  expect_handoff(2, signal, 2, "moved thread takes the free mutex");
  release_everything();
endtask

// MODE AND HOLDER CHECKS OF THE NEW COMMANDS
task automatic wait_errors();
  int id;
  set_mode(88, LockFifo);
  set_mode(89, LockCondition, 88);
  set_mode(90, LockReaderWriter);
  set_mode(91, LockCondition, 90);
  acquire_now(88, 1);
  id = send(SyncWait, 88, 1);
  expect_error(id, SyncErrWrongMode, "WAIT on a FIFO lock");
  id = send(SyncWait, 89, 2);
  expect_error(id, SyncErrNotHolder, "WAIT without the mutex");
  id = send(SyncAcquire, 89, 2);
  expect_error(id, SyncErrWrongMode, "ACQUIRE of a condition variable");
  id = send(SyncRelease, 89, 1);
  expect_error(id, SyncErrWrongMode, "RELEASE of a condition variable");
  id = send(SyncAcquireShared, 89, 2);
  expect_error(id, SyncErrSharedExclusive, "shared acquire of a condition variable");
  id = send(SyncSignal, 88, 2);
  expect_error(id, SyncErrWrongMode, "SIGNAL on a FIFO lock");
  acquire_now(90, 3);
  id = send(SyncWait, 91, 3);
  expect_error(id, SyncErrWrongMode, "WAIT with a reader-writer mutex");
  id = send(SyncBroadcast, 89, 4);
  expect_state(id, StatusIdle, "BROADCAST with nobody waiting");
  release_everything();
endtask

function automatic longint unsigned random_deadline(bit timed, bit burst = 1'b0);
  if (burst && $urandom_range(0, 9) < 7) return time_of((cycle / 32 + 2) * 32);
  case ($urandom_range(
      timed ? 3 : 0, 9
  ))
    0, 1, 2: return NoDeadline;
    3:       return time_of(cycle + $urandom_range(0, 4));
    4, 5, 6: return time_of(cycle + $urandom_range(3, 24));
    default: return time_of(cycle + $urandom_range(20, 400));
  endcase
endfunction

task automatic random_command(int lock_base, int lock_count, int thread_count, bit burst);
  int thread;
  int lock;
  int held[$];
  bfa_sync_kind_e kind;

  // Anything at all, mostly rejected; the small build reaches bad indices and threads
  if ($urandom_range(0, 99) < 6) begin
    thread = $urandom_range(0, Directed ? thread_count - 1 : NumNodes + 7);
    lock = Directed ? lock_base + $urandom_range(0, lock_count - 1) :
        $urandom_range(0, NumLocks + 3);
    kind = bfa_sync_kind_e'($urandom_range(0, 5));
    if (kind == SyncArrive) kind = SyncBroadcast;
    void'(send(kind, lock, thread, random_deadline(1'b1), $urandom_range(0, 3)));
    return;
  end

  thread = $urandom_range(0, thread_count - 1);
  for (int attempt = 0; attempt < 8 && blocked(thread); attempt++) begin
    thread = $urandom_range(0, thread_count - 1);
  end
  for (int index = lock_base; index < lock_base + lock_count; index++) begin
    if ((model.held[index] && model.holder[index] == thread) || model.readers[index][thread]) begin
      held.push_back(index);
    end
  end
  if (held.size() != 0 && $urandom_range(0, 99) < 55) begin
    void'(send(SyncRelease, held[$urandom_range(0, held.size()-1)], thread));
    return;
  end
  lock = lock_base + $urandom_range(0, lock_count - 1);

  // Any thread posts a semaphore; a mutex holder waits on its condition variable, others signal
  if (lock_mode[lock] == LockSemaphore && $urandom_range(0, 1) == 0) begin
    void'(send(SyncRelease, lock, thread));
    return;
  end
  if (lock_mode[lock] == LockCondition) begin
    int mutex = int'(lock_mutex[lock]);
    if (model.held[mutex] && model.holder[mutex] == thread) begin
      void'(send(SyncWait, lock, thread, random_deadline(1'b1, burst), $urandom_range(0, 3)));
    end else if ($urandom_range(0, 1) == 0) begin
      void'(send($urandom_range(0, 3) == 0 ? SyncBroadcast : SyncSignal, lock, thread));
    end else begin
      void'(send(
          SyncAcquire,
          mutex,
          thread,
          random_deadline(
              holds_any(thread), burst
          ),
          $urandom_range(
              0, 3)
      ));
    end
    return;
  end
  kind = (lock_mode[lock] == LockReaderWriter && $urandom_range(0, 1) != 0) ? SyncAcquireShared :
      SyncAcquire;
  void'(send(kind, lock, thread, random_deadline(holds_any(thread), burst), $urandom_range(0, 3)));
endtask

function automatic bit holds_any(int thread);
  for (int lock = 0; lock < NumLocks; lock++) begin
    if ((model.held[lock] && model.holder[lock] == thread) || model.readers[lock][thread]) return 1;
  end
  return 0;
endfunction

task automatic traffic(int cycles, int lock_base, int lock_count, int thread_count, int load,
                       bit burst = 1'b0);
  for (int count = 0; count < cycles; count++) begin
    if (pending.size() < 2 && $urandom_range(0, 99) < load) begin
      random_command(lock_base, lock_count, thread_count, burst);
    end
    tick();
  end
endtask

function automatic int lock_base_of(int lock_count);
  return Directed ? NumLocks - lock_count : 0;
endfunction

// A condition variable takes a FIFO or priority lock of the range as its mutex, and a
// semaphore a small count or one next to the limit
task automatic random_modes(int lock_base, int lock_count);
  bfa_lock_mode_e modes[$];
  int mutexes[$];
  for (int lock = lock_base; lock < lock_base + lock_count; lock++) begin
    modes.push_back(bfa_lock_mode_e'($urandom_range(0, 4)));
  end
  for (int i = 0; i < lock_count; i++) begin
    if (modes[i] == LockFifo || modes[i] == LockPriority) mutexes.push_back(lock_base + i);
  end
  for (int i = 0; i < lock_count; i++) begin
    int lock = lock_base + i;
    case (modes[i])
      LockSemaphore:
      set_mode(lock, LockSemaphore, 0, $urandom_range(0, 19) == 0 ? 65534 : $urandom_range(0, 3));
      LockCondition:
      if (mutexes.size() == 0) set_mode(lock, LockFifo);
      else set_mode(lock, LockCondition, mutexes[$urandom_range(0, mutexes.size()-1)]);
      default: set_mode(lock, modes[i]);
    endcase
  end
endtask

task automatic random_phase(int phase, int cycles, int lock_count, int thread_count,
                            bit burst = 1'b0);
  int lock_base = lock_base_of(lock_count);
  random_modes(lock_base, lock_count);
  traffic(cycles, lock_base, lock_count, thread_count, phase % 2 == 0 ? 70 : 35, burst);
  release_everything();
endtask

// RESET WHILE THREADS SLEEP
task automatic reset_while_queued();
  int lock_count = Directed ? 4 : NumLocks;
  int lock_base = lock_base_of(lock_count);
  int linked_count;
  int id;
  int first;
  random_modes(lock_base, lock_count);
  traffic(600, lock_base, lock_count, Directed ? 32 : NumNodes, 80);
  linked_count = 0;
  for (int n = 0; n < NumNodes; n++) if (model.linked[n]) linked_count++;
  checks++;
  if (linked_count == 0) fail("nothing queued when reset came");

  // A command waits through reset and is taken in the first cycle after it. The lock is made
  // an ordinary one during reset, since the random modes may have made it anything.
  settle();
  reset_request = 1'b1;
  tick();
  set_mode(lock_base, LockFifo);
  id = send(SyncAcquire, lock_base, 0);
  tick(3);
  reset_request = 1'b0;
  first = cycle + 1;
  await(id);
  checks++;
  if (accepted_at[id] != first)
    fail($sformatf("command after reset accepted at %0d, not %0d", accepted_at[id], first));
  expect_state(id, StatusGranted, "first command after reset");
  traffic(600, lock_base, lock_count, Directed ? 32 : NumNodes, 60);
  release_everything();
endtask

// EVENTS THE RUN MUST REACH
// In a run of one part of the dual-die build only the directed part checks them, and it must
// reach every event that the whole sequence must reach.
task automatic coverage_check();
  string needed[$];
  bit every = !Directed || runs("directed");
  if (every)
    needed = '{
        "expired node visited",
        "walk found no live node",
        "run granted",
        "writer granted by a visit",
        "try-lock refused",
        "release held in S0",
        "queued with deadline 1 cycles ahead",
        "queued with deadline 2 cycles ahead",
        "rejected SyncErrNotHolder",
        "rejected SyncErrAlreadyHeld",
        "rejected SyncErrThreadWaiting",
        "unlinked",
        "hand-off started by a release"
    };
  if (Directed && every) begin
    needed = {
      needed,
      "run of several readers granted",
      "run granted with expired members",
      "visit of a node linked ahead",
      "hand-off started by an unlink",
      "runs merged by an unlink",
      "acquire held in S0",
      "unlink for a held acquire",
      "granted at once, walk ending",
      "rejected SyncErrSharedExclusive",
      "priority insertion ahead of the tail",
      "queued with deadline 3 cycles ahead",
      "queued with deadline 4 cycles ahead",
      "unit taken",
      "unit taken during a walk",
      "unit posted at once",
      "unit posted by a walk",
      "unit handed to a waiter",
      "hand-off started by a post",
      "post held in S0",
      "WAIT queued",
      "WAIT queued expired",
      "WAIT refused at its deadline",
      "WAIT held in its first cycle",
      "command held behind a WAIT",
      "command held for a requeue",
      "hand-off started by a WAIT",
      "SIGNAL started a move",
      "BROADCAST started a move",
      "node moved",
      "expired node skipped by a move",
      "moved node expired in the requeue slot",
      "requeue granted",
      "requeue queued",
      "requeue queued expired",
      "rejected SyncErrWrongMode",
      "rejected SyncErrCountOverflow"
    };
  end else if (!Directed) begin
    needed = {needed, "rejected SyncErrBadIndex", "rejected SyncErrBadThread"};
  end
  if (PeerThreads != 0 && every) begin
    needed = {
      needed,
      "bit-15 SyncAcquire passed",
      "bit-15 SyncRelease passed",
      "bit-15 SyncWait passed",
      "bit-15 rejected SyncErrThreadWaiting",
      "bit-15 rejected SyncErrPeerDown",
      "local command of a peer-busy thread",
      "forwarded command dropped at S0",
      "clean-up started",
      "clean-up ended",
      "revocation accepted",
      "holder revoked",
      "reader revoked",
      "hand-off started by a revocation",
      "peer node unlinked during a clean-up",
      "command held for a revocation"
    };
    if (Directed && every) begin
      needed = {
        needed,
        "bit-15 SyncAcquireShared passed",
        "bit-15 SyncSignal passed",
        "bit-15 SyncBroadcast passed",
        "bit-15 command passing a hold",
        "bit-15 command held",
        "peer node unlinked ahead of a local one",
        "revocation held by the walker guarantee"
      };
    end else if (!Directed) begin
      needed = {needed, "bit-15 rejected SyncErrBadThread"};
    end
  end
  foreach (needed[i]) begin
    checks++;
    if (model.count(needed[i]) == 0) fail($sformatf("never reached: %s", needed[i]));
  end
  if (Directed && every) begin
    checks++;
    if (most_timeouts != NumNodes) fail("the timeouts of all nodes never fell in one cycle");
  end
endtask

// PEER NODES
// Thread t of the peer die is node OwnThreads + t. It shares a thread number with own thread t
// and nothing else, so the pairs below meet on one lock.
task automatic peer_handoffs();
  int peer = OwnThreads;
  int id;
  int late;
  int plan;
  set_mode(6, LockFifo);

  // Hand-offs between the dies, both ways
  acquire_now(6, 0);
  id = send(SyncAcquire, 6, peer);
  expect_state(id, StatusWaiting, "peer thread 0 behind own thread 0");
  id = send(SyncAcquire, 6, 1);
  expect_state(id, StatusWaiting, "own thread 1 behind peer thread 0");
  settle();
  id = send(SyncRelease, 6, 0);
  expect_handoff(peer, id, 0, "hand-off to a peer node");
  id = send(SyncRelease, 6, 1);
  expect_error(id, SyncErrThreadWaiting, "release by a waiting own thread");
  id = send(SyncRelease, 6, peer + 1);
  expect_error(id, SyncErrNotHolder, "release by a peer thread that holds nothing");
  settle();
  id = send(SyncRelease, 6, peer);
  expect_handoff(1, id, 0, "hand-off from a peer node");
  release_everything();

  // The own thread of the same number neither holds nor releases the peer's lock
  acquire_now(6, peer + 2);
  id = send(SyncRelease, 6, 2);
  expect_error(id, SyncErrNotHolder, "release by the own thread of the holder's number");
  id = send(SyncAcquire, 6, 2);
  expect_state(id, StatusWaiting, "own thread queued behind the peer thread of its number");
  id = send(SyncAcquire, 6, peer + 2);
  expect_error(id, SyncErrAlreadyHeld, "peer holder acquiring again");
  release_everything();

  // A peer node skipped as expired ahead of an own waiter
  acquire_now(6, 3);
  plan = cycle + 14;
  void'(send(SyncAcquire, 6, peer + 3, time_of(plan + 1)));
  late = send(SyncAcquire, 6, 4);
  expect_state(late, StatusWaiting, "own waiter behind a timed peer node");
  release_at(6, 3, plan, id);
  expect_handoff(4, id, 1, "hand-off past an expired peer node");
  release_everything();
endtask

// BIT-15 COMMANDS AT THE REQUESTER
// An own thread's command for a lock of the peer die, which S1 passes to the link or rejects
function automatic int send_forward(bfa_sync_kind_e kind, int lock, int thread,
                                    longint unsigned deadline = NoDeadline);
  return send(kind, lock, thread, deadline, 0, 1'b1);
endfunction

task automatic expect_forwarded(int id, string what);
  while (!forwarded_of.exists(id) && !result_of.exists(id)) tick();
  checks++;
  if (!forwarded_of.exists(id)) begin
    fail($sformatf("%s: rejected with %s, expected to pass", what, result_of[id].error.name()));
  end
endtask

task automatic forward_checks();
  int busy_thread = 32;
  int id;
  int first;
  int next;
  int plan;
  bfa_sync_kind_e kinds[6] = '{
      SyncAcquire,
      SyncAcquireShared,
      SyncRelease,
      SyncWait,
      SyncSignal,
      SyncBroadcast
  };
  set_mode(110, LockFifo);
  set_mode(111, LockFifo);
  set_mode(112, LockCondition, 111);

  // Every kind passes, whatever the lock number means here
  foreach (kinds[i]) begin
    id = send_forward(kinds[i], i == 0 ? 110 : 250, 20 + i, time_of(cycle + 2));
    expect_forwarded(id, $sformatf("bit-15 %s", kinds[i].name()));
  end
  settle();

  // A thread that waits here, locally or at the peer die, is rejected
  acquire_now(110, 30);
  id = send(SyncAcquire, 110, 31);
  expect_state(id, StatusWaiting, "local waiter");
  id = send_forward(SyncRelease, 110, 31);
  expect_error(id, SyncErrThreadWaiting, "bit-15 command of a locally waiting thread");
  peer_busy_next[busy_thread] = 1'b1;
  tick();
  id = send_forward(SyncAcquire, 7, 32);
  expect_error(id, SyncErrThreadWaiting, "bit-15 command of a peer-busy thread");
  id = send(SyncAcquire, 111, 32);
  expect_error(id, SyncErrThreadWaiting, "local command of a peer-busy thread");
  peer_busy_next[busy_thread] = 1'b0;
  tick();
  id = send(SyncAcquire, 111, 32);
  expect_state(id, StatusGranted, "local command once the peer wait ends");

  // The link is down in the S1 cycle
  link_up_next = 1'b0;
  tick();
  id = send_forward(SyncAcquire, 3, 33);
  expect_error(id, SyncErrPeerDown, "bit-15 command while the link is down");
  link_up_next = 1'b1;
  tick();
  release_everything();

  // One S1 cycle: the command behind a bit-15 WAIT is accepted in the next cycle, and a bit-15
  // command behind a local WAIT waits for the WAIT's second cycle
  settle();
  first = send_forward(SyncWait, 40, 34);
  next  = send(SyncAcquire, 110, 35);
  await(next);
  checks++;
  if (accepted_at[next] != accepted_at[first] + 1) fail("command held behind a bit-15 WAIT");
  acquire_now(111, 36);
  settle();
  first = send(SyncWait, 112, 36);
  next  = send_forward(SyncRelease, 41, 37);
  await(next);
  checks++;
  if (accepted_at[next] != accepted_at[first] + 2) fail("bit-15 command inside a local WAIT");

  // No walker hold: bit-15 RELEASEs go in while three walks run
  plan = cycle + 40;
  for (int walk = 0; walk < 3; walk++) begin
    set_mode(113 + walk, LockFifo);
    acquire_now(113 + walk, 60 + 8 * walk);
    for (int node = 1; node <= 5; node++) begin
      void'(send(SyncAcquire, 113 + walk, 60 + 8 * walk + node, time_of(plan + 1)));
    end
    void'(send(SyncAcquire, 113 + walk, 60 + 8 * walk + 6));
  end
  until_cycle(plan - 1);
  for (int walk = 0; walk < 3; walk++) void'(send(SyncRelease, 113 + walk, 60 + 8 * walk));
  first = send_forward(SyncRelease, 42, 38);
  next  = send_forward(SyncSignal, 43, 39);
  await(next);
  checks++;
  if (accepted_at[first] != plan + 3 || accepted_at[next] != plan + 4) begin
    fail("bit-15 commands held by the walker guarantee");
  end
  release_everything();
endtask

// HOME CLEAN-UP
// Peer nodes hold, read and wait on locks when the peer's alive falls, with forwarded commands
// at S0 and S1. The model checks every revocation and the clean-up's start and end, and the
// wakes of the local waiters that the revocations let in.
task automatic await_cleanup();
  int limit = cycle + 3000;
  while ((peer_down || peer_down_next || fall_request) && cycle < limit) tick();
  checks++;
  if (peer_down) fail("the home clean-up did not end");
endtask

task automatic peer_fall();
  fall_request = 1'b1;
endtask

task automatic home_cleanup();
  int peer = OwnThreads;
  int id;
  int plan;
  set_mode(120, LockFifo);
  set_mode(121, LockReaderWriter);
  set_mode(122, LockPriority);
  set_mode(123, LockFifo);
  set_mode(124, LockCondition, 123);
  set_mode(125, LockReaderWriter);

  // Holders, readers and waiters of both dies
  acquire_now(120, peer + 1);
  void'(send(SyncAcquire, 120, peer + 2));
  void'(send(SyncAcquire, 120, 1));
  void'(send(SyncAcquire, 120, peer + 3));
  acquire_now(121, peer + 4, SyncAcquireShared);
  acquire_now(121, 2, SyncAcquireShared);
  acquire_now(121, peer + 5, SyncAcquireShared);
  void'(send(SyncAcquire, 121, 3));
  void'(send(SyncAcquireShared, 121, peer + 6));
  acquire_now(122, 4);
  void'(send(SyncAcquire, 122, peer + 7, NoDeadline, 3));
  void'(send(SyncAcquire, 122, 5, NoDeadline, 1));
  acquire_now(125, peer + 8, SyncAcquireShared);
  acquire_now(125, peer + 9, SyncAcquireShared);
  void'(send(SyncAcquire, 125, 6));
  acquire_now(123, peer + 10);
  void'(send(SyncWait, 124, peer + 10));
  acquire_now(123, 7);
  void'(send(SyncWait, 124, 7));
  settle();

  // The fall, with a forwarded command in S1 and one presented behind it
  void'(send(SyncAcquire, 126, peer + 11));
  void'(send(SyncRelease, 120, peer + 12));
  peer_fall();
  id = send(SyncAcquire, 127, 8);
  await_cleanup();
  expect_state(id, StatusGranted, "local command behind the dropped ones");
  settle();
  release_everything();

  // A live peer node visited in the first cycle of the flag, by S2 and by a walker whose copy
  // was taken before the flag rose, is skipped. The expired head of the second variant reaches
  // its deadline in the release's S1, so the unlinker leaves it for the walk.
  set_mode(128, LockFifo);
  for (int variant = 0; variant < 2; variant++) begin
    plan = cycle + 30;
    acquire_now(128, 50);
    if (variant == 1) void'(send(SyncAcquire, 128, 51, time_of(plan)));
    void'(send(SyncAcquire, 128, peer + 40));
    void'(send(SyncAcquire, 128, 52));
    release_at(128, 50, plan - variant, id);
    if (variant == 1) tick();
    peer_fall();
    expect_handoff(52, id, 1 + variant,
                   "local waiter behind a peer node visited as the flag rises");
    await_cleanup();
    release_everything();
  end

  // A revocation offered while three walks hold every RELEASE waits for a walker
  set_mode(129, LockFifo);
  acquire_now(129, peer + 45);
  void'(send(SyncAcquire, 129, 53));
  plan = cycle + 40;
  for (int walk = 0; walk < 3; walk++) begin
    set_mode(113 + walk, LockFifo);
    acquire_now(113 + walk, 60 + 8 * walk);
    for (int node = 1; node <= 5; node++) begin
      void'(send(SyncAcquire, 113 + walk, 60 + 8 * walk + node, time_of(plan + 1)));
    end
    void'(send(SyncAcquire, 113 + walk, 60 + 8 * walk + 6));
  end
  until_cycle(plan - 1);
  for (int walk = 0; walk < 3; walk++) void'(send(SyncRelease, 113 + walk, 60 + 8 * walk));
  until_cycle(plan + 1);
  peer_fall();
  await_cleanup();
  release_everything();

  // A BROADCAST over peer and local waiters with the walkers busy, and the fall in its move
  for (int offset = 0; offset < 6; offset += 2) begin
    plan = cycle + 60;
    for (int thread = 0; thread < 4; thread++) begin
      int node = thread % 2 == 0 ? peer + 20 + thread : 20 + thread;
      acquire_now(123, node);
      void'(send(SyncWait, 124, node));
    end
    acquire_now(123, peer + 30);
    for (int walk = 0; walk < 2; walk++) begin
      set_mode(113 + walk, LockFifo);
      acquire_now(113 + walk, 60 + 8 * walk);
      for (int node = 1; node <= 5; node++) begin
        void'(send(SyncAcquire, 113 + walk, 60 + 8 * walk + node, time_of(plan + 1)));
      end
      void'(send(SyncAcquire, 113 + walk, 60 + 8 * walk + 6));
    end
    until_cycle(plan - 1);
    for (int walk = 0; walk < 2; walk++) void'(send(SyncRelease, 113 + walk, 60 + 8 * walk));
    void'(send(SyncBroadcast, 124, 31));
    until_cycle(plan + offset + 3);
    peer_fall();
    for (int thread = 40; thread < 46; thread++) void'(send(SyncAcquire, 120, thread));
    await_cleanup();
    release_everything();
  end
endtask

// Random traffic from both thread sets with bit-15 commands, peer-busy threads, link changes
// and peer falls
task automatic peer_traffic(int cycles, int lock_count, bit falls);
  int lock_base = lock_base_of(lock_count);
  random_modes(lock_base, lock_count);
  for (int count = 0; count < cycles; count++) begin
    if (pending.size() < 2 && $urandom_range(0, 99) < 60) begin
      if ($urandom_range(0, 99) < 15) begin
        int thread = $urandom_range(0, Directed ? OwnThreads - 1 : NumNodes + 3);
        bfa_sync_kind_e kind = bfa_sync_kind_e'($urandom_range(0, 5));
        if (kind == SyncArrive) kind = SyncWait;
        // A thread number past the own threads fails the requester's thread check
        void'(send(kind, $urandom_range(0, NumLocks - 1), thread, random_deadline(1'b1), 0, 1'b1));
      end else begin
        random_command(lock_base, lock_count, NumNodes, 1'b0);
      end
    end
    if ($urandom_range(0, 99) < 3) peer_busy_next[$urandom_range(0, OwnThreads-1)] ^= 1'b1;
    if ($urandom_range(0, 999) < 3) link_up_next = !link_up_next;
    if (falls && $urandom_range(0, 999) < 4) peer_fall();
    tick();
  end
  peer_busy_next = '0;
  link_up_next   = 1'b1;
  await_cleanup();
  release_everything();
endtask
