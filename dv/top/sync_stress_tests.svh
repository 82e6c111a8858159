// Long random lock and barrier work with deadlines bunched on one cycle, memory traffic on every
// port, status reads of other threads and mode writes to busy and idle locks
class sync_storm extends sync_test;
  int rounds = 4;
  int locks[$] = '{20, 21, 22, 23, 24, 25};
  int barrier_groups[2] = '{5, 6};
  int workers = 112;
  bit group_sense[2];  // each round closes one episode of each barrier
  bit storming;

  function new();
    min_checks = 6000;
    required_races = '{
        "lock_mode_write_busy",
        "held at S0 (own node)",
        "unlinker_with_several_candidates",
        "runs_merged"
    };
  endfunction

  // Deadlines mostly within three cycles of the cluster, so walks meet expiring nodes at every
  // queue position
  function sync_time_t storm_deadline(sync_time_t cluster);
    int draw = $urandom_range(99);
    if (draw < 70) return cluster + sync_time_t'($urandom_range(6)) - 3;
    if (draw < 80) return NoDeadline;
    if (draw < 95) return cluster + sync_time_t'($urandom_range(80, 20));
    return now() - sync_time_t'($urandom_range(5));
  endfunction

  // One round of one thread: an acquire, a retry after a timeout, and a release aimed near the
  // cluster
  task automatic storm_worker(int thread, sync_time_t cluster);
    running++;
    fork
      begin
        sync_thread worker = sync.threads[thread];
        bfa_status_t value;
        bit lost;
        bit [1:0] resp;
        repeat ($urandom_range(40)) @(posedge sync.probe.clk);
        for (int attempt = 0; attempt < 2; attempt++) begin
          int lock = locks[$urandom_range(locks.size()-1)];
          bit shared = sync.model.lock_mode[lock] == LockReaderWriter && $urandom_range(1) == 1;
          sync_time_t deadline = attempt == 0 ? storm_deadline(
              cluster
          ) : now() + sync_time_t'($urandom_range(
              60, 1
          ));
          if ($urandom_range(99) < 3) begin
            worker.command(SyncRelease, lock, NoDeadline, 0, 0, resp, lost);
            if (!lost) worker.outcome(value, lost);
          end
          worker.acquire(lock, shared, deadline, 2'($urandom), value, lost);
          if (lost) break;
          if (worker.held_lock >= 0) begin
            sync_time_t hold_end = cluster + sync_time_t'($urandom_range(20)) - 4;
            if (hold_end <= now()) hold_end = now() + sync_time_t'($urandom_range(12, 1));
            while (now() < hold_end) @(posedge sync.probe.clk);
            worker.release_lock(value, lost);
            break;
          end
          if (value.state != StatusTimeout) break;
        end
        running--;
      end
    join_none
  endtask

  // Status reads of random threads at the sync aperture, on every port, which often meet a wake
  task automatic status_poller(int port);
    running++;
    fork
      begin
        bfa_axi_manager manager = sync.env.axi[port];
        while (storming) begin
          bfa_axi_txn txn = new();
          txn.addr = sync.cfg.sync_base + AddrWidth'($urandom_range(16'hFFFF));
          txn.size = 3'($urandom_range(4, 2));
          txn.user = UserWidth'($urandom_range(127));
          txn.addr_delay = $urandom_range(3);
          manager.run(txn);
        end
        running--;
      end
    join_none
  endtask

  // Mode writes of any value to the storm's locks, which busy locks refuse, status reads over
  // APB and barrier state reads
  task automatic register_poker();
    running++;
    fork
      begin
        bit [31:0] data;
        bit error;
        while (storming) begin
          int lock = locks[$urandom_range(locks.size()-1)];
          repeat ($urandom_range(12, 1)) @(posedge sync.probe.clk);
          case ($urandom_range(
              5
          ))
            // A reserved mode in place of a semaphore or condition variable, which would
            // change what the workers' commands do
            0, 1: begin
              int mode = $urandom_range(3);
              sync.apb_write(16'(RegLockModeBase + 4 * lock), 32'(mode == 3 ? $urandom_range(7, 5
                             ) : mode), error);
            end
            2:
            sync.apb_read(sync.barrier_reg(barrier_groups[$urandom_range(1)], RegBarrierState),
                          data, error);
            default: sync.apb_read(16'(RegStatusBase + 4 * $urandom_range(127)), data, error);
          endcase
        end
        running--;
      end
    join_none
  endtask

  // Each round the two barriers take a new type, count, release time and period, and only as
  // many threads as the count arrive
  task automatic barrier_round(sync_time_t cluster);
    foreach (barrier_groups[group]) begin
      int barrier = barrier_groups[group];
      int count = $urandom_range(8, 1);
      bit timed = 1'($urandom_range(1));
      sync_time_t release_time = cluster + sync_time_t'($urandom_range(10)) - 5;
      sync.set_barrier(barrier, 1, timed, count, release_time, sync_time_t'($urandom_range(200)));
      for (int member = 0; member < count; member++) begin
        sync.threads[workers+8*group+member].sense[barrier] = group_sense[group];
        barrier_worker(workers + 8 * group + member, barrier, 1, $urandom_range(120));
      end
      group_sense[group] = !group_sense[group];
    end
  endtask

  virtual task body(bfa_env env);
    void'($value$plusargs("rounds=%d", rounds));
    sync.model.keep_log = 1;
    start_traffic(env, 0, 8);
    sync.wait_cycles(100);
    for (int round = 0; round < rounds; round++) begin
      sync_time_t cluster;
      // The mode writes of the last round may have changed any of them
      foreach (locks[index]) sync.set_lock_mode(locks[index], bfa_lock_mode_e'(index / 2));
      cluster  = now() + 160;
      storming = 1;
      foreach (sync.env.axi[port]) status_poller(port);
      register_poker();
      barrier_round(cluster);
      for (int thread = 0; thread < workers; thread++) storm_worker(thread, cluster);
      while (now() < cluster + 120) @(posedge sync.probe.clk);
      storming = 0;
      wait_running();
      sync.wait_settled();
    end
    traffic_stop = 1;
    while (traffic_running != 0) @(posedge sync.probe.clk);
    begin
      longint port_wait = 0;
      longint lane_wait = 0;
      longint worst = 0;
      foreach (sync.model.accepted_log[index]) begin
        sync_command command = sync.model.accepted_log[index];
        longint wait_cycles = command.txn.addr_cycle - command.txn.issue_cycle;
        port_wait += wait_cycles;
        lane_wait += longint'(command.accept_time - command.data_time);
        if (wait_cycles > worst) worst = wait_cycles;
      end
      bfa_report::figure($sformatf(
                         "sync_storm: %0d commands, %0d cycles on average from issue to AW (at most %0d), %0d from data to acceptance",
                         sync.model.accepted_log.size(),
                         port_wait / longint'(sync.model.accepted_log.size()),
                         worst,
                         lane_wait / longint'(sync.model.accepted_log.size())
                         ));
    end
    bfa_report::figure($sformatf("sync_storm: %0d memory transactions alongside", traffic_sent));
    bfa_report::check(sync.board.longest_skip >= 3, $sformatf(
                      "longest skip only %0d nodes", sync.board.longest_skip));
  endtask
endclass

// Releases whose walk reaches a waiter at, just before or just after its deadline, with the
// waiter at each queue position and in each mode, and priority waiters queued ahead of a walk at
// each of its visits
class sync_walk_positions extends sync_test;
  localparam int Holder = 50;
  localparam int Target = 80;
  localparam int Tail = 81;
  localparam int Inserted = 91;

  function new();
    min_checks = 800;
    required_races = '{
        "inserted_ahead_of_walk",
        "expired_reader_left_with_run",
        "queued_expiring_within_two",
        "queued_during_walk",
        "reader_run_woken_together"
    };
  endfunction

  task automatic release_at(int lock, sync_time_t accept, int latency);
    wait_for_cycle(accept - sync_time_t'(latency));
    sync.threads[Holder].held_lock = -1;
    sync.board.unclaim(Holder, lock);
    void'(sync.post(Holder, SyncRelease, lock));
  endtask

  // Nodes ahead of the target expire in the cycle of the release's S1, so the unlinker, which
  // leaves a lock alone while it is in S1 or walking, never takes them before the walk skips
  // them. The target has deadline D and the walk visits it at D + offset. A live tail follows.
  task automatic position_case(bfa_lock_mode_e mode, int position, int offset, int latency);
    int lock = 140 + int'(mode);
    bit target_reader = mode == LockReaderWriter && position % 2 == 0;
    sync_time_t accept;
    int expected[$];
    acquire_check(Holder, lock, StatusGranted);
    accept = now() + 80;
    for (int index = 0; index < position; index++) waiter(60 + index, lock, 0, accept + 1, 1, 0);
    waiter(Target, lock, target_reader, accept + sync_time_t'(position) + 2 - sync_time_t'(offset),
           1, 3);
    waiter(Tail, lock, mode == LockReaderWriter, NoDeadline, 0, 3);
    release_at(lock, accept, latency);
    wait_running();
    if (offset < 0) expected = '{Target, Tail};
    else expected = '{Tail};
    expect_order(
        $sformatf(
        "%s lock, target at position %0d visited %0d cycles from D", mode.name(), position, offset),
        expected);
    sync.wait_settled();
  endtask

  // Six level-2 nodes that expire as above and a live level-0 tail on a priority lock. An
  // acquire at `level` reaches S1 in the cycle of the walk's visit `step`.
  task automatic insert_case(int level, int step, bit expiring, int latency);
    int lock = 144;
    sync_time_t accept;
    sync_time_t deadline = NoDeadline;
    acquire_check(Holder, lock, StatusGranted);
    accept = now() + 80;
    for (int thread = 60; thread < 66; thread++) waiter(thread, lock, 0, accept + 1, 2, 0);
    waiter(Tail, lock, 0, NoDeadline, 0, 3);
    release_at(lock, accept, latency);
    wait_for_cycle(accept + sync_time_t'(step) - sync_time_t'(latency));
    // An expiring insert has its deadline on the cycle after its S1, where the walk would visit it
    if (expiring) deadline = accept + sync_time_t'(step) + 2;
    waiter_async(Inserted, lock, 0, deadline, 2'(level), 3);
    wait_running();
    order.delete();
    sync.wait_settled();
  endtask

  // Acquires whose deadline is at, below or just above the timebase of their S1, on a lock
  // that a writer holds
  task automatic try_lock_case(bfa_lock_mode_e mode, bit shared, int ahead, int latency);
    int lock = 145 + int'(mode);
    sync_time_t posted;
    acquire_check(Holder, lock, StatusGranted);
    @(negedge sync.probe.clk);
    posted = now();
    waiter_async(Inserted, lock, shared, posted + sync_time_t'(latency) + 1 + sync_time_t'(ahead),
                 0, 0);
    wait_running();
    release_thread(Holder);
    sync.wait_settled();
  endtask

  virtual task body(bfa_env env);
    int latency;
    bfa_lock_mode_e modes[3] = '{LockFifo, LockPriority, LockReaderWriter};
    exact_ports();
    measure_latency(10, 139, latency);
    sync.set_lock_mode(141, LockPriority);
    sync.set_lock_mode(142, LockReaderWriter);
    sync.set_lock_mode(144, LockPriority);
    sync.set_lock_mode(146, LockPriority);
    sync.set_lock_mode(147, LockReaderWriter);

    foreach (modes[index]) begin
      for (int position = 0; position <= 5; position++) begin
        if (position == 4) continue;
        for (int offset = -1; offset <= 1; offset++)
        position_case(modes[index], position, offset, latency);
      end
    end

    for (int level = 3; level >= 0; level--)
      for (int step = 1; step <= 7; step++) if (level != 1) insert_case(level, step, 0, latency);
    for (int step = 1; step <= 6; step++) insert_case(3, step, 1, latency);

    foreach (modes[index])
      for (int ahead = -1; ahead <= 3; ahead++) try_lock_case(modes[index], 0, ahead, latency);
    for (int ahead = -1; ahead <= 3; ahead++) try_lock_case(LockReaderWriter, 1, ahead, latency);
  endtask
endclass

// Directed sync tests that judge their cases by acceptance cycles
class sync_edge_test extends bfa_directed_test;
  // Acceptance cycle of the latest such command, or all ones
  function sync_time_t last_accepted(int thread, bfa_sync_kind_e kind, int index);
    for (int position = sync_seen.size() - 1; position >= 0; position--)
    if (int'(sync_seen[position].command.thread) == thread && sync_seen[position].command.kind == kind &&
          int'(sync_seen[position].command.index) == index)
      return sync_seen[position].cycle;
    return '1;
  endfunction

endclass

// Barrier configuration changed between episodes, release times at the edges of a + 3, a period
// that moves R back, and barrier writes that meet an ARRIVE at the barrier unit
class sync_barrier_phases extends sync_edge_test;
  function new();
    min_checks = 300;
    required_cases = '{
        "closing ARRIVE in the second access cycle of a release time write",
        "barrier write refused by a held ARRIVE",
        "ARRIVE accepted in the release cycle of its sense"
    };
    required_races = '{
        "timed_release_at_r",
        "timed_release_at_arrival",
        "sense_release_still_pending"
    };
  endfunction

  task automatic arrive_check(int thread, int barrier, bfa_status_state_e state);
    bfa_status_t value;
    bit lost;
    sync.threads[thread].arrive(barrier, value, lost);
    bfa_report::check(!lost && value.state == state, $sformatf(
                      "thread %0d at barrier %0d: %s, expected %s",
                      thread,
                      barrier,
                      sync_model::status_text(
                          value
                      ),
                      state.name()
                      ));
  endtask

  task automatic arrive_async(int thread, int barrier);
    running++;
    fork
      begin
        arrive_check(thread, barrier, StatusReleased);
        running--;
      end
    join_none
  endtask

  task automatic read_barrier(int barrier);
    bit [31:0] data;
    bit error;
    for (int offset = 0; offset < 24; offset += 4)
      sync.apb_read(sync.barrier_reg(barrier, 5'(offset)), data, error);
  endtask

  // One barrier through counting, timed, disabled and counting again. Its sense carries over
  // every change, and so does each thread's.
  task automatic reconfigure();
    int barrier = 30;
    bit error;
    sync.set_barrier(barrier, 1, 0, 3);
    for (int thread = 100; thread < 103; thread++) arrive_async(thread, barrier);
    wait_running();
    read_barrier(barrier);

    sync.set_barrier(barrier, 1, 1, 2, now() + 80, 50);
    arrive_async(100, barrier);
    arrive_async(101, barrier);
    wait_running();
    read_barrier(barrier);

    sync.set_barrier(barrier, 0, 1, 2, now(), 50);
    arrive_check(102, barrier, StatusError);
    sync.set_barrier(barrier, 1, 0, 1);
    arrive_check(102, barrier, StatusError);
    sync.threads[102].sense[barrier] = 0;
    arrive_check(102, barrier, StatusReleased);
    read_barrier(barrier);
    sync.apb_write(sync.barrier_reg(barrier, RegBarrierConfig), sync_env::barrier_config(1, 0, 2),
                   error);
    sync.threads[100].sense[barrier] = 1;
    arrive_async(100, barrier);
    arrive_async(102, barrier);
    wait_running();
    sync.wait_settled();
  endtask

  // A period of all ones moves R back by one as each episode closes, and one of 2^63 moves it
  // far ahead
  task automatic wrapping_period();
    int barrier = 31;
    sync.set_barrier(barrier, 1, 1, 1, now() + 40, '1);
    arrive_check(103, barrier, StatusReleased);
    read_barrier(barrier);
    arrive_check(103, barrier, StatusReleased);
    read_barrier(barrier);
    sync.set_barrier(barrier, 1, 1, 1, now() + 30, 64'h8000_0000_0000_0000);
    arrive_check(103, barrier, StatusReleased);
    read_barrier(barrier);
    sync.set_barrier(barrier, 1, 1, 1, now() + 30, 64'h0000_0001_0000_0000);
    arrive_check(103, barrier, StatusReleased);
    read_barrier(barrier);
    sync.wait_settled();
  endtask

  // Timed barriers of one with R from a + 1 to a + 5
  task automatic release_edges(int latency);
    for (int ahead = 1; ahead <= 5; ahead++) begin
      int barrier = 32 + ahead;
      int thread = 104 + ahead;
      sync_time_t release_time = now() + 100;
      sync.set_barrier(barrier, 1, 1, 1, release_time, 0);
      wait_for_cycle(release_time - sync_time_t'(latency) - sync_time_t'(ahead));
      arrive_check(thread, barrier, StatusReleased);
      sync.wait_settled();
    end
  endtask

  // A BarrierReleaseHigh write whose access cycles meet a closing ARRIVE. The old R is long
  // past and the new one 60 cycles ahead, so the wake shows which one the ARRIVE used.
  task automatic release_write_meets_arrive();
    for (int offset = -3; offset <= 5; offset++) begin
      int barrier = 40 + offset + 3;
      int thread = 20 + offset + 3;
      sync_time_t setup;
      sync_time_t release_time;
      bit error;
      sync.set_barrier(barrier, 1, 1, 1, 0, 0);
      release_time = now() + 60;
      sync.apb_write(sync.barrier_reg(barrier, RegBarrierReleaseLow), release_time[31:0], error);
      @(negedge sync.probe.clk);
      fork
        begin
          if (offset < 0) repeat (-offset) @(negedge sync.probe.clk);
          arrive_check(thread, barrier, StatusReleased);
        end
        begin
          if (offset > 0) repeat (offset) @(negedge sync.probe.clk);
          setup = now();
          sync.apb_write(sync.barrier_reg(barrier, RegBarrierReleaseHigh), release_time[63:32],
                         error);
        end
      join
      if (!error && sync_accepted(thread, SyncArrive, barrier) == setup + 2)
        reach("closing ARRIVE in the second access cycle of a release time write");
      sync.wait_settled();
    end
  endtask

  // ACQUIRE and ARRIVE of one thread posted together, so the ARRIVE is held for a cycle at the
  // barrier unit, and a configuration write whose first access cycle is near that cycle
  task automatic held_arrive_meets_write();
    for (int offset = 0; offset <= 5; offset++) begin
      int barrier = 50 + offset;
      int thread = 60 + 4 * offset;
      int lock = 150 + offset;
      sync_time_t setup;
      bfa_axi_txn acquire;
      bfa_axi_txn arrive;
      bit error;
      sync.set_barrier(barrier, 1, 0, 1);
      @(negedge sync.probe.clk);
      fork
        begin
          acquire = sync.post(thread, SyncAcquire, lock, NoDeadline, 0, 0, 0);
          arrive  = sync.post(thread, SyncArrive, barrier, NoDeadline, 0, 0, 1);
          sync.env.axi[0].wait_done(acquire);
          sync.env.axi[1].wait_done(arrive);
        end
        begin
          if (offset > 0) repeat (offset) @(negedge sync.probe.clk);
          setup = now();
          sync.apb_write(sync.barrier_reg(barrier, RegBarrierConfig), sync_env::barrier_config(
                         1, 0, 1), error);
        end
      join
      sync.wait_settled();
      if (error && sync_accepted(
              thread, SyncArrive, barrier
          ) == setup + 2 && sync_accepted(
              thread, SyncAcquire, lock
          ) == setup)
        reach("barrier write refused by a held ARRIVE");
      sync.raw_command(thread, SyncRelease, lock);
      sync.wait_settled();
    end
  endtask

  // Two closed episodes wait for R, and an ARRIVE of the first sense is refused
  task automatic pending_sense();
    int barrier = 32;
    sync.set_barrier(barrier, 1, 1, 1, now() + 100, 30);
    arrive_async(110, barrier);
    while (!sync.model.bar_pending[barrier][0]) @(posedge sync.probe.clk);
    sync.threads[111].sense[barrier] = 1;
    arrive_async(111, barrier);
    while (!sync.model.bar_pending[barrier][1]) @(posedge sync.probe.clk);
    sync.raw_command(112, SyncArrive, barrier, NoDeadline, 0, 0);
    sync.raw_command(113, SyncArrive, barrier, NoDeadline, 0, 1);
    wait_running();
    read_barrier(barrier);
    sync.wait_settled();
  endtask

  // Two closed episodes of a timed barrier of one wait for R and R + 10. An ARRIVE of the first
  // sense lands in the cycle before, in or after the first release, and only from that cycle on
  // is its sense free again.
  task automatic sense_edge(int offset, int latency);
    int barrier = 24 + offset + 2;
    sync_time_t release_time = now() + 100;
    bfa_axi_txn txns[$];
    sync.set_barrier(barrier, 1, 1, 1, release_time, 10);
    txns.push_back(sync.post(114, SyncArrive, barrier, NoDeadline, 0, 0));
    sync.wait_cycles(8);
    txns.push_back(sync.post(115, SyncArrive, barrier, NoDeadline, 0, 1));
    wait_for_cycle(release_time + sync_time_t'(offset) - sync_time_t'(latency));
    txns.push_back(sync.post(116, SyncArrive, barrier, NoDeadline, 0, 0));
    wait_txns(txns);
    sync.wait_settled();
    if (last_accepted(116, SyncArrive, barrier) == release_time)
      reach("ARRIVE accepted in the release cycle of its sense");
  endtask

  // Every thread at one timed barrier, released first at R and then at the last arrival + 3
  task automatic timed_all_threads();
    int barrier = 61;
    sync.set_barrier(barrier, 1, 1, 128, now() + 400, 0);
    for (int thread = 0; thread < 128; thread++) barrier_worker(thread, barrier, 1, 30);
    wait_running();
    sync.set_barrier(barrier, 1, 1, 128, now(), 0);
    for (int thread = 0; thread < 128; thread++) barrier_worker(thread, barrier, 1, 30);
    wait_running();
    bfa_report::check(sync.board.most_woken == 128, $sformatf(
                      "at most %0d threads woke together", sync.board.most_woken));
  endtask

  virtual task scenario(bfa_env env);
    int latency;
    exact_ports();
    measure_latency(10, 139, latency);
    for (int offset = -2; offset <= 2; offset++) sense_edge(offset, latency);
    reconfigure();
    wrapping_period();
    release_edges(latency);
    pending_sense();
    release_write_meets_arrive();
    held_arrive_meets_write();
    timed_all_threads();
  endtask
endclass

// Busy checks at their edges: a LockMode write just after the unlinker takes the last node of a
// free lock, one whose lock is named by an acquire held at S0, and barrier writes and reads
// around the cycle of a pending release
class sync_busy_edges extends sync_edge_test;
  function new();
    min_checks = 200;
    required_cases = '{
        "LockMode write refused by the last linked node",
        "LockMode write accepted after the last unlink",
        "LockMode write refused by a held acquire",
        "barrier write accepted in the release cycle",
        "barrier write refused in the cycle before the release"
    };
    required_races = '{"held at S0 (own node)"};
  endfunction

  function bit [15:0] mode_reg(int lock);
    return 16'(RegLockModeBase + 4 * lock);
  endfunction

  // Three expired nodes stay linked on a free lock while lower-numbered nodes keep the unlinker
  // busy. A mode write is set up `offset` cycles after the unlinker has taken the first one.
  task automatic last_unlink(int offset);
    int lock = 160;
    sync_time_t expiry;
    sync_time_t setup;
    bit error;
    acquire_check(50, lock, StatusGranted);
    expiry = now() + 100;
    unlinker_backlog(161, 2, 3, 30, expiry - 1);
    for (int thread = 60; thread < 63; thread++) waiter(thread, lock, 0, expiry, 0, 0);
    wait_for_cycle(expiry + 4);
    release_thread(50);
    while (sync.model.linked[60]) @(posedge sync.probe.clk);
    repeat (offset) @(posedge sync.probe.clk);
    @(negedge sync.probe.clk);
    setup = now();
    sync.apb_write(mode_reg(lock), {29'b0, LockReaderWriter}, error);
    if (error) reach("LockMode write refused by the last linked node");
    if (!error) begin
      reach("LockMode write accepted after the last unlink");
      wait_running();
      sync.set_lock_mode(lock, LockFifo);
    end
    wait_running();
    sync.wait_settled();
  endtask

  // A thread reads TIMEOUT while its node is still linked and acquires another lock at once,
  // so the acquire is held at S0 for the cycle in which the unlinker takes that node. A mode
  // write of the second lock has its first access cycle near that cycle.
  task automatic held_acquire(int offset, int latency);
    int lock = 162;
    int target = 163;
    int thread = 70;
    sync_time_t expiry;
    sync_time_t setup;
    bit error;
    bfa_status_t value;
    bit lost;
    acquire_check(51, lock, StatusGranted);
    expiry = now() + 100;
    unlinker_backlog(161, 2, 3, 60, expiry - 1);
    waiter(thread, lock, 0, expiry, 0, 0);
    wait_for_cycle(expiry + 2);
    while (sync.threads[thread].busy) @(posedge sync.probe.clk);
    @(negedge sync.probe.clk);
    fork
      begin
        sync.threads[thread].acquire(target, 0, NoDeadline, 0, value, lost);
        bfa_report::check(
            !lost && value.state == StatusGranted, $sformatf(
            "thread %0d acquire after its timeout: %s", thread, sync_model::status_text(value)));
      end
      begin
        repeat (latency + offset) @(negedge sync.probe.clk);
        setup = now();
        sync.apb_write(mode_reg(target), {29'b0, LockPriority}, error);
      end
    join
    if (error && last_accepted(thread, SyncAcquire, target) == setup + 2)
      reach("LockMode write refused by a held acquire");
    release_thread(thread);
    release_thread(51);
    wait_running();
    sync.wait_settled();
    sync.set_lock_mode(target, LockFifo);
  endtask

  // A timed barrier of one releases at R. A configuration write or a state read has its first
  // access cycle at R - 1, R or R + 1.
  task automatic release_cycle(bit write, int offset);
    int barrier = 56;
    sync_time_t release_time;
    sync_time_t setup;
    bit [31:0] data;
    bit error;
    release_time = now() + 80;
    sync.set_barrier(barrier, 1, 1, 1, release_time, 0);
    running++;
    fork
      begin
        bfa_status_t value;
        bit lost;
        sync.threads[71].arrive(barrier, value, lost);
        running--;
      end
    join_none
    wait_for_cycle(release_time - 2 + sync_time_t'(offset));
    setup = now();
    if (write) begin
      sync.apb_write(sync.barrier_reg(barrier, RegBarrierConfig), sync_env::barrier_config(1, 1, 1),
                     error);
      if (!error && setup + 1 == release_time) reach("barrier write accepted in the release cycle");
      if (error && setup + 2 == release_time)
        reach("barrier write refused in the cycle before the release");
    end else begin
      sync.apb_read(sync.barrier_reg(barrier, RegBarrierState), data, error);
    end
    wait_running();
    sync.wait_settled();
  endtask

  // An APB read whose first access cycle is `cycle`
  task automatic read_at(bit [15:0] addr, sync_time_t cycle);
    bit [31:0] data;
    bit error;
    wait_for_cycle(cycle - 1);
    sync.apb_read(addr, data, error);
  endtask

  function bit [15:0] status_reg(int thread);
    return 16'(RegStatusBase + 4 * thread);
  endfunction

  // Status, BarrierState and release time reads whose first access cycle falls from one cycle
  // before to one after the cycle in which the value changes
  task automatic read_edges(int offset, int latency);
    int lock = 170;
    int barrier = 58;
    sync_time_t posted;
    sync_time_t deadline;
    bfa_axi_txn txn;

    // Immediate grant, visible from S1 + 1
    @(negedge sync.probe.clk);
    posted = now();
    txn = sync.post(90, SyncAcquire, lock);
    read_at(status_reg(90), posted + sync_time_t'(latency) + 1 + sync_time_t'(offset));
    sync.env.axi[txn.port].wait_done(txn);

    // Hand-off wake at t + 4, to a holder that keeps the lock past the next waiter's timeout
    waiter(91, lock, 0, NoDeadline, 0, 80);
    wait_for_cycle(now() + 5);
    posted = now();
    txn = sync.post(90, SyncRelease, lock);
    read_at(status_reg(91), posted + sync_time_t'(latency) + 3 + sync_time_t'(offset));
    sync.env.axi[txn.port].wait_done(txn);

    // Timeout wake at D + 2
    deadline = now() + 40;
    waiter(92, lock, 0, deadline, 0, 0);
    read_at(status_reg(92), deadline + 1 + sync_time_t'(offset));
    wait_running();

    // Arrival count from a + 1, and R from a + 2 after a timed episode closes
    sync.set_barrier(barrier, 1, 1, 2, now() + 300, 77);
    @(negedge sync.probe.clk);
    posted = now();
    txn = sync.post(93, SyncArrive, barrier);
    read_at(sync.barrier_reg(barrier, RegBarrierState),
            posted + sync_time_t'(latency) + sync_time_t'(offset));
    sync.env.axi[txn.port].wait_done(txn);
    @(negedge sync.probe.clk);
    posted = now();
    txn = sync.post(94, SyncArrive, barrier);
    read_at(sync.barrier_reg(barrier, RegBarrierReleaseLow),
            posted + sync_time_t'(latency) + 1 + sync_time_t'(offset));
    sync.env.axi[txn.port].wait_done(txn);
    sync.wait_settled();
  endtask

  virtual task scenario(bfa_env env);
    int latency;
    exact_ports();
    measure_latency(10, 139, latency);
    for (int offset = -1; offset <= 1; offset++) read_edges(offset, latency);
    for (int offset = 0; offset < 4; offset++) last_unlink(offset);
    for (int offset = -2; offset <= 2; offset++) held_acquire(offset, latency);
    for (int offset = 0; offset < 3; offset++) begin
      release_cycle(1, offset);
      release_cycle(0, offset);
    end
  endtask
endclass

// Commands that meet a hand-off or a wake in the same cycle: the last reader's RELEASE around a
// walk that the unlinker started, and a second ARRIVE of a thread that has just arrived
class sync_same_cycle extends sync_edge_test;
  function new();
    min_checks = 150;
    required_cases = '{
        "last reader released in the cycle of the walk's last visit",
        "second ARRIVE rejected with its status under the release",
        "RELEASE held behind a refused RELEASE",
        "RELEASE held behind a reader's RELEASE",
        "acquire held at S0 for a whole walk",
        "acquire in S1 in the cycle of the granting visit"
    };
    required_races = '{"unlinker_started_handoff", "writer_blocked_by_readers", "wake_over_write"};
  endfunction

  // One reader holds. Behind it wait an expiring writer, an expiring reader and a live writer.
  // The unlinker takes the writer at E and starts a walk that skips the reader at E + 1 and stops
  // at the live writer at E + 2. The reader's RELEASE reaches S1 from E - 1 to E + 4.
  task automatic reader_release(int offset, int latency);
    int lock = 148;
    sync_time_t expiry;
    sync_time_t accept;
    acquire_check(84, lock, StatusGranted, 1);
    expiry = now() + 80;
    waiter(85, lock, 0, expiry, 0, 0);
    waiter(86, lock, 1, expiry, 0, 0);
    waiter(87, lock, 0, NoDeadline, 0, 2);
    accept = expiry - 2 + sync_time_t'(offset);
    wait_for_cycle(accept - sync_time_t'(latency));
    sync.threads[84].held_lock = -1;
    sync.board.unclaim(84, lock);
    void'(sync.post(84, SyncRelease, lock));
    wait_running();
    if (last_accepted(84, SyncRelease, lock) == expiry + 1)
      reach("last reader released in the cycle of the walk's last visit");
    sync.wait_settled();
  endtask

  // ARRIVE at a counting barrier of one, and the same thread's second ARRIVE `gap` cycles later
  // on another port. Up to the wake the thread is waiting, and a rejection two cycles before the
  // wake writes its status in the wake's cycle.
  task automatic second_arrive(int gap);
    int barrier = 57 + gap;
    int thread = 72;
    sync_time_t first;
    sync_time_t second;
    bfa_axi_txn txns[$];
    sync.set_barrier(barrier, 1, 0, 1);
    @(negedge sync.probe.clk);
    txns.push_back(sync.post(thread, SyncArrive, barrier, NoDeadline, 0, 0, 0));
    repeat (gap) @(negedge sync.probe.clk);
    txns.push_back(sync.post(thread, SyncArrive, barrier, NoDeadline, 0, 1, 1));
    wait_txns(txns);
    sync.wait_settled();
    first  = sync_accepted(thread, SyncArrive, barrier);
    second = last_accepted(thread, SyncArrive, barrier);
    if (second == first + 1) reach("second ARRIVE rejected with its status under the release");
  endtask

  // Two walks visit while a RELEASE that starts none is in S1, so the RELEASE behind it waits a
  // cycle at S0. The one in S1 is refused (not the holder) or is a reader leaving a set of two.
  task automatic walker_count(bit reader, int latency);
    int locks[2] = '{164, 165};
    int spare = 166;
    int last = 167;
    int members[$];
    sync_time_t expiry;
    bfa_axi_txn txns[$];
    if (reader) begin
      acquire_check(54, spare, StatusGranted, 1);
      acquire_check(57, spare, StatusGranted, 1);
    end
    acquire_check(52, locks[0], StatusGranted);
    acquire_check(53, locks[1], StatusGranted);
    acquire_check(55, last, StatusGranted);
    expiry = now() + 100;
    for (int thread = 100; thread < 124; thread++) begin
      waiter_async(thread, locks[thread%2], 0, expiry, 0, 0);
      members.push_back(thread);
    end
    wait_all_queued(members);
    wait_for_cycle(expiry + 1 - sync_time_t'(latency));
    txns.push_back(sync.post(52, SyncRelease, locks[0]));
    txns.push_back(sync.post(53, SyncRelease, locks[1]));
    txns.push_back(sync.post(54, SyncRelease, spare));
    txns.push_back(sync.post(55, SyncRelease, last));
    foreach (locks[index]) begin
      sync.threads[52+index].held_lock = -1;
      sync.board.unclaim(52 + index, locks[index]);
    end
    sync.threads[55].held_lock = -1;
    sync.board.unclaim(55, last);
    if (reader) begin
      sync.threads[54].held_lock = -1;
      sync.board.unclaim(54, spare);
    end
    wait_txns(txns);
    wait_running();
    if (last_accepted(55, SyncRelease, last) == last_accepted(54, SyncRelease, spare) + 2)
      reach($sformatf(
            "RELEASE held behind a %s", choose(reader, "reader's RELEASE", "refused RELEASE")));
    if (reader) release_thread(57);
    sync.wait_settled();
  endtask

  // A thread reads TIMEOUT and acquires another lock while a walk passes over its expired node.
  // The unlinker leaves a walking lock alone, so the acquire waits at S0 for the whole walk while
  // the unlinker takes other nodes, and then the thread's node goes first.
  task automatic held_behind_walk(int latency);
    int lock = 168;
    int other = 169;
    int thread = 75;
    int members[$];
    sync_time_t expiry;
    acquire_check(56, lock, StatusGranted);
    expiry = now() + 120;
    unlinker_backlog(161, 2, 3, 40, expiry - 1);
    for (int member = thread; member < thread + 13; member++) begin
      waiter_async(member, lock, 0, expiry, 0, 0);
      members.push_back(member);
    end
    wait_all_queued(members);
    waiter(88, lock, 0, NoDeadline, 0, 2);
    wait_for_cycle(expiry + 10 - sync_time_t'(latency));
    sync.threads[56].held_lock = -1;
    sync.board.unclaim(56, lock);
    void'(sync.post(56, SyncRelease, lock));
    wait_for_cycle(expiry + 13);
    acquire_check(thread, other, StatusGranted);
    if (last_accepted(thread, SyncAcquire, other) >= expiry + 24)
      reach("acquire held at S0 for a whole walk");
    release_thread(thread);
    wait_running();
    sync.wait_settled();
  endtask

  // A rejected command, and the status word it leaves, read over APB
  task automatic rejected(int thread, bfa_sync_kind_e kind, int index);
    bfa_status_t value;
    sync.raw_command(thread, kind, index);
    sync.read_status_reg(thread, value);
  endtask

  // Commands that more than one check refuses take the code of the first check in the
  // specification's order. A thread that holds one lock and waits for another is refused
  // everything, the RELEASE of the lock it holds included.
  task automatic rejection_order();
    int held = 171;
    int wanted = 172;
    int shared_lock = 173;
    acquire_check(95, held, StatusGranted);
    acquire_check(96, wanted, StatusGranted);
    waiter(95, wanted, 0, NoDeadline, 0, 0);
    sync.threads[95].held_lock = held;
    rejected(95, SyncRelease, held);
    rejected(95, SyncAcquireShared, held);
    rejected(95, SyncAcquire, held);
    rejected(95, SyncArrive, 59);
    release_thread(96);
    wait_running();
    rejected(95, SyncAcquireShared, held);
    rejected(95, SyncAcquire, held);
    rejected(97, SyncRelease, held);
    sync.raw_command(95, SyncRelease, held);
    acquire_check(95, shared_lock, StatusGranted);
    rejected(95, SyncAcquireShared, shared_lock);
    rejected(95, SyncAcquire, shared_lock);
    release_thread(95);
    acquire_check(95, shared_lock, StatusGranted, 1);
    rejected(95, SyncAcquire, shared_lock);
    rejected(97, SyncRelease, shared_lock);
    release_thread(95);
    sync.wait_settled();
  endtask

  // A visit grants the last queued node, or the last reader run, while S1 queues a new node
  // of the same lock in the cycle of that visit or one or two cycles later. The new node is then
  // handed the lock by the next release.
  task automatic insert_meets_grant(bfa_lock_mode_e mode, bit shared, int offset, int latency);
    int lock = 178 + int'(mode);
    sync_time_t accept;
    bfa_axi_txn txn;
    acquire_check(30, lock, StatusGranted);
    waiter(31, lock, mode == LockReaderWriter, NoDeadline, 1, 4);
    if (mode == LockReaderWriter) waiter(32, lock, 1, NoDeadline, 0, 4);
    accept = now() + 20;
    wait_for_cycle(accept - sync_time_t'(latency));
    sync.threads[30].held_lock = -1;
    sync.board.unclaim(30, lock);
    txn = sync.post(30, SyncRelease, lock);
    // The visit that grants is at accept + 2, and this acquire reaches S1 at accept + 2 + offset
    wait_for_cycle(accept + 1 + sync_time_t'(offset) - sync_time_t'(latency));
    waiter_async(33, lock, shared, NoDeadline, 2, 2);
    wait_running();
    sync.env.axi[txn.port].wait_done(txn);
    if (last_accepted(33, shared ? SyncAcquireShared : SyncAcquire, lock) == accept + 1)
      reach("acquire in S1 in the cycle of the granting visit");
    order.delete();
    sync.wait_settled();
  endtask

  virtual task scenario(bfa_env env);
    int latency;
    exact_ports();
    measure_latency(10, 139, latency);
    sync.set_lock_mode(148, LockReaderWriter);
    for (int offset = 0; offset <= 5; offset++) reader_release(offset, latency);
    for (int gap = 0; gap <= 4; gap++) second_arrive(gap);
    sync.set_lock_mode(166, LockReaderWriter);
    walker_count(0, latency);
    walker_count(1, latency);
    held_behind_walk(latency);
    sync.set_lock_mode(173, LockReaderWriter);
    rejection_order();
    sync.set_lock_mode(179, LockPriority);
    sync.set_lock_mode(180, LockReaderWriter);
    for (int offset = 0; offset <= 2; offset++) begin
      insert_meets_grant(LockFifo, 0, offset, latency);
      insert_meets_grant(LockPriority, 0, offset, latency);
      insert_meets_grant(LockReaderWriter, 0, offset, latency);
      insert_meets_grant(LockReaderWriter, 1, offset, latency);
    end
  endtask
endclass

// Random queues on one lock per round, with deadlines, releases, late acquires, status reads
// and mode writes all placed within a few cycles of one pivot cycle, on exact ports so that
// the offsets hold
class sync_pivot_random extends sync_test;
  int rounds = 30;
  int locks[3] = '{174, 175, 176};

  function new();
    min_checks = 3000;
    required_races = '{
        "lock_mode_write_busy",
        "unlinker_with_several_candidates",
        "reader_run_woken_together"
    };
  endfunction

  function sync_time_t pivot_deadline(sync_time_t pivot);
    int draw = $urandom_range(99);
    if (draw < 60) return pivot + sync_time_t'($urandom_range(4)) - 2;
    if (draw < 85) return NoDeadline;
    return pivot + sync_time_t'($urandom_range(20, 4));
  endfunction

  // A command posted in the middle of cycle `cycle`, in the background
  task automatic post_at(sync_time_t cycle, int thread, bfa_sync_kind_e kind, int lock);
    running++;
    fork
      begin
        bfa_axi_txn txn;
        wait_for_cycle(cycle);
        txn = sync.post(thread, kind, lock);
        sync.env.axi[txn.port].wait_done(txn);
        running--;
      end
    join_none
  endtask

  task automatic late_acquire(sync_time_t cycle, int thread, int lock, bit shared,
                              sync_time_t pivot);
    running++;
    fork
      begin
        wait_for_cycle(cycle);
        waiter_async(thread, lock, shared, pivot_deadline(pivot), 2'($urandom), $urandom_range(3));
        running--;
      end
    join_none
  endtask

  task automatic apb_at(sync_time_t cycle, bit [15:0] addr, bit write, bit [31:0] data);
    running++;
    fork
      begin
        bit [31:0] seen;
        bit error;
        wait_for_cycle(cycle);
        if (write) sync.apb_write(addr, data, error);
        else sync.apb_read(addr, seen, error);
        running--;
      end
    join_none
  endtask

  task automatic round(int latency);
    int threads[$];
    int lock = locks[$urandom_range(2)];
    bfa_lock_mode_e mode = sync.model.lock_mode[lock];
    int holders = mode == LockReaderWriter ? $urandom_range(2, 1) : 1;
    bit holder_shared = mode == LockReaderWriter && (holders == 2 || $urandom_range(1) == 1);
    int waiting = $urandom_range(10, 3);
    int late = $urandom_range(2);
    sync_time_t pivot;
    for (int thread = 0; thread < 128; thread++) threads.push_back(thread);
    threads.shuffle();

    for (int index = 0; index < holders; index++)
      acquire_check(threads[index], lock, StatusGranted, holder_shared);
    pivot = now() + 70;
    // A reader may be granted at once, so each waiter is only waited for until it has queued or
    // its acquire has finished
    for (int index = holders; index < holders + waiting; index++) begin
      int thread = threads[index];
      waiter_async(thread, lock, mode == LockReaderWriter && $urandom_range(1) == 1, pivot_deadline(
                   pivot), 2'($urandom), $urandom_range(3));
      @(posedge sync.probe.clk);
      while (!sync.model.linked[thread] && sync.threads[thread].busy) @(posedge sync.probe.clk);
    end

    for (int index = 0; index < holders; index++) begin
      sync.threads[threads[index]].held_lock = -1;
      sync.board.unclaim(threads[index], lock);
      post_at(pivot + sync_time_t'($urandom_range(6)) - 3 - sync_time_t'(latency), threads[index],
              SyncRelease, lock);
    end
    for (int index = 0; index < late; index++)
      late_acquire(pivot + sync_time_t'($urandom_range(7)) - 1 - sync_time_t'(latency),
                   threads[holders+waiting+index], lock, mode == LockReaderWriter && $urandom_range(
                   1) == 1, pivot);
    apb_at(pivot + sync_time_t'($urandom_range(8)) - 2,
           16'(RegStatusBase + 4 * threads[$urandom_range(holders+waiting)]), 0, 0);
    apb_at(pivot + sync_time_t'($urandom_range(12)) - 2, 16'(RegLockModeBase + 4 * lock), 1, {
           29'b0, mode});
    wait_running();
    order.delete();
    sync.wait_settled();
  endtask

  virtual task body(bfa_env env);
    int latency;
    void'($value$plusargs("rounds=%d", rounds));
    exact_ports();
    measure_latency(10, 139, latency);
    sync.set_lock_mode(175, LockPriority);
    sync.set_lock_mode(176, LockReaderWriter);
    for (int index = 0; index < rounds; index++) round(latency);
  endtask
endclass

// Reset asserted in each cycle of a hand-off that walks past expired nodes while a timed barrier
// release is pending, with the same lock and barrier used again right after
class sync_reset_sweep extends sync_test;
  function new();
    min_checks = 300;
    required_races = '{"reset_with_threads_waiting"};
  endfunction

  task automatic sweep_case(bfa_env env, int offset, int latency);
    int lock = 177;
    int barrier = 60;
    sync_time_t accept;
    sync.set_lock_mode(lock, bfa_lock_mode_e'(offset % 3));
    sync.set_barrier(barrier, 1, 1, 2, now() + 200, 5);
    acquire_check(0, lock, StatusGranted);
    accept = now() + 70;
    for (int thread = 1; thread < 7; thread++) waiter(thread, lock, 0, accept + 1, 0, 0);
    waiter(7, lock, offset % 3 == 2, NoDeadline, 0, 2);
    waiter(8, lock, 0, NoDeadline, 0, 2);
    // The episode after the last reset flipped the barrier's sense
    sync.threads[9].sense[barrier]  = offset > 0;
    sync.threads[10].sense[barrier] = offset > 0;
    barrier_worker(9, barrier, 1, 0);
    barrier_worker(10, barrier, 1, 0);
    wait_for_cycle(accept - sync_time_t'(latency));
    sync.threads[0].held_lock = -1;
    sync.board.unclaim(0, lock);
    void'(sync.post(0, SyncRelease, lock));
    wait_for_cycle(accept + sync_time_t'(offset) - 1);
    env.reset(3);
    wait_running();

    // The lock and barrier start from reset: FIFO, disabled, every thread's sense zero
    acquire_check(11, lock, StatusGranted);
    waiter(12, lock, 0, NoDeadline, 0, 1);
    waiter(13, lock, 0, now() + 30, 0, 1);
    release_thread(11);
    sync.set_barrier(barrier, 1, 0, 2);
    barrier_worker(14, barrier, 1, 0);
    barrier_worker(15, barrier, 1, 0);
    wait_running();
    sync.wait_settled();
  endtask

  virtual task body(bfa_env env);
    int latency;
    exact_ports();
    measure_latency(20, 139, latency);
    for (int offset = 0; offset <= 8; offset++) sweep_case(env, offset, latency);
  endtask
endclass

class sync_stress_tests;
  static function bfa_test create(string name);
    case (name)
      "sync_storm": begin
        sync_storm test = new();
        return test;
      end
      "sync_walk_positions": begin
        sync_walk_positions test = new();
        return test;
      end
      "sync_barrier_phases": begin
        sync_barrier_phases test = new();
        return test;
      end
      "sync_busy_edges": begin
        sync_busy_edges test = new();
        return test;
      end
      "sync_same_cycle": begin
        sync_same_cycle test = new();
        return test;
      end
      "sync_pivot_random": begin
        sync_pivot_random test = new();
        return test;
      end
      "sync_reset_sweep": begin
        sync_reset_sweep test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
