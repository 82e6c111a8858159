virtual class dual_test;
  localparam int DieA = 0;
  localparam int DieB = 1;

  int unsigned min_checks = 1;
  dual_env env;
  sync_env sync[2];
  int running;
  int order[$];  // threads in grant order, as die * 1000 + thread

  virtual task run(dual_env harness);
    env = harness;
    sync[0] = env.sync[0];
    sync[1] = env.sync[1];
    env.start();
    env.wait_link_up();
    body();
    while (running != 0) @(posedge env.link.clk);
    env.finish();
  endtask

  pure virtual task body();

  // TIMING

  function sync_time_t now();
    return sync[0].timebase();
  endfunction

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge env.link.clk);
  endtask

  // Node of a thread at a home: own threads first, then the peer's
  function int node(int home, int die, int thread);
    return home == die ? thread : int'(BfaDualDieCfg.num_threads) + thread;
  endfunction

  task automatic wait_queued(int home, int die, int thread);
    int waited = 0;
    int number = node(home, die, thread);
    while (!sync[home].model.linked[number] && waited < 2000) begin
      @(posedge env.link.clk);
      waited++;
    end
    bfa_report::check(sync[home].model.linked[number], $sformatf(
                      "die %0d thread %0d never queued at die %0d", die, thread, home));
  endtask

  // COMMANDS
  // A command for a lock of `home`, sent with bit 15 when the home is the other die

  task automatic command(int die, int thread, int home, bfa_sync_kind_e kind, int index,
                         output bit [1:0] resp, input sync_time_t deadline = NoDeadline,
                         input bit [1:0] level = 0);
    bit lost;
    sync[die].threads[thread].command(kind, index, deadline, level, 0, resp, lost, home != die);
    if (lost) resp = 2'bxx;
  endtask

  task automatic expect_command(int die, int thread, int home, bfa_sync_kind_e kind, int index,
                                bit [1:0] expected, input sync_time_t deadline = NoDeadline,
                                input bit [1:0] level = 0);
    bit [1:0] resp;
    command(die, thread, home, kind, index, resp, deadline, level);
    bfa_report::check(resp === expected, $sformatf(
                      "die %0d thread %0d %s %0d at die %0d: BRESP %0d, expected %0d",
                      die,
                      thread,
                      kind.name(),
                      index,
                      home,
                      resp,
                      expected
                      ));
  endtask

  task automatic read_status(int die, int thread, int home, output bfa_status_t value);
    bit lost;
    sync[die].threads[thread].read_status(value, lost, home != die);
  endtask

  // Acquires and sleeps through WAITING, as a thread does, and returns the outcome
  task automatic acquire(int die, int thread, int home, int lock, output bfa_status_t value,
                         input bit shared = 0, input sync_time_t deadline = NoDeadline,
                         input bit [1:0] level = 0);
    bit [1:0] resp;
    sync_thread worker = sync[die].threads[thread];
    worker.busy = 1;
    worker.clear_wake_pending();
    command(die, thread, home, shared ? SyncAcquireShared : SyncAcquire, lock, resp, deadline,
            level);
    read_status(die, thread, home, value);
    if (value.state == StatusWaiting) begin
      worker.sleep();
      read_status(die, thread, home, value);
    end
    worker.busy = 0;
  endtask

  task automatic expect_acquire(int die, int thread, int home, int lock, bfa_status_state_e state,
                                input bit shared = 0, input sync_time_t deadline = NoDeadline,
                                input bit [1:0] level = 0);
    bfa_status_t value;
    acquire(die, thread, home, lock, value, shared, deadline, level);
    bfa_report::check(value.state == state && int'(value.index) == lock, $sformatf(
                      "die %0d thread %0d acquire of lock %0d at die %0d: %s, expected %s",
                      die,
                      thread,
                      lock,
                      home,
                      sync_model::status_text(
                          value
                      ),
                      state.name()
                      ));
  endtask

  task automatic unlock(int die, int thread, int home, int lock);
    expect_command(die, thread, home, SyncRelease, lock, RespOkay);
  endtask

  // Waits in the background for a lock, holds it for `hold` cycles and releases it
  task automatic contender(int die, int thread, int home, int lock, bit shared = 0,
                           bit [1:0] level = 0, int hold = 3, sync_time_t deadline = NoDeadline);
    running++;
    fork
      begin
        bfa_status_t value;
        acquire(die, thread, home, lock, value, shared, deadline, level);
        if (value.state == StatusGranted) begin
          order.push_back(die * 1000 + thread);
          wait_cycles(hold);
          unlock(die, thread, home, lock);
        end
        running--;
      end
    join_none
  endtask

  // Waits until the thread has read WAITING and sleeps, so later commands of its own cannot
  // change the word it reads
  task automatic wait_asleep(int die, int thread);
    int waited = 0;
    while (!sync[die].threads[thread].sleeping && waited < 2000) begin
      @(posedge env.link.clk);
      waited++;
    end
    bfa_report::check(sync[die].threads[thread].sleeping, $sformatf(
                      "die %0d thread %0d never went to sleep", die, thread));
  endtask

  task automatic expect_order(string what, int expected[$]);
    string seen = "";
    string wanted = "";
    while (running != 0) @(posedge env.link.clk);
    foreach (order[index]) seen = {seen, $sformatf(" %0d", order[index])};
    foreach (expected[index]) wanted = {wanted, $sformatf(" %0d", expected[index])};
    bfa_report::check(seen == wanted, $sformatf("%s: grant order%s, expected%s", what, seen, wanted
                      ));
    order.delete();
  endtask

  task automatic set_lock_mode(int home, int lock, bfa_lock_mode_e mode, int mutex = 0,
                               int initial_count = 0);
    sync[home].set_lock_mode(lock, mode, mutex, initial_count);
  endtask

  // Reads a status word of the home over its own APB, which the home's model checks
  task automatic read_peer_status_reg(int home, int thread);
    bit [31:0] data;
    bit error;
    sync[home].apb_read(16'(RegPeerStatusBase + 4 * thread), data, error);
    bfa_report::check(!error, $sformatf("die %0d: PeerStatus %0d read refused", home, thread));
  endtask

  // Issues a command at once on a given port without waiting for it
  function bfa_axi_txn post(int die, int thread, int home, bfa_sync_kind_e kind, int index,
                            int port, sync_time_t deadline = NoDeadline);
    bfa_axi_txn txn = sync[die].threads[thread].command_txn(
        kind, index, deadline, 0, 0, home != die
    );
    txn.addr_delay = 0;
    txn.data_delay[0] = 0;
    if (!env.die[die].axi[port].try_issue(txn))
      bfa_report::fail($sformatf("die %0d port %0d: no free ID for thread %0d", die, port, thread));
    return txn;
  endfunction

  // A bit-15 status read issued at once on a given port
  function bfa_axi_txn post_read(int die, int thread, int port);
    bfa_axi_txn txn = new();
    txn.addr = sync[die].cfg.sync_base + AddrWidth'(16'h8000);
    txn.size = 3'd4;
    txn.user = UserWidth'(thread);
    txn.addr_delay = 0;
    if (!env.die[die].axi[port].try_issue(txn))
      bfa_report::fail($sformatf("die %0d port %0d: no free ID for a read", die, port));
    return txn;
  endfunction

  task automatic wait_txns(bfa_axi_txn txns[$]);
    foreach (txns[index]) env.die[0].axi[0].wait_done(txns[index]);
  endtask

  // Holds one side's fwd rsp ready low, or lets exactly one cycle of it through
  task automatic stall_answers(int home, bit stall);
    @(negedge env.link.clk);
    env.link.rsp_stall[home] = stall;
  endtask

  task automatic pass_one_answer(int home);
    @(negedge env.link.clk);
    env.link.rsp_stall[home] = 0;
    @(negedge env.link.clk);
    env.link.rsp_stall[home] = 1;
  endtask

  // Reads LinkStatus of a die over its APB, which its model checks
  task automatic read_link_status(int die);
    bit [31:0] data;
    bit error;
    sync[die].apb_read(RegLinkStatus, data, error);
    bfa_report::check(!error, $sformatf("die %0d: LinkStatus read refused", die));
  endtask

  // MEMORY TRAFFIC ON ALL EIGHT PORTS

  bit traffic_stop;
  int traffic_running;

  task automatic start_traffic(int gap_max = 4, int depth = 4);
    traffic_stop = 0;
    for (int die = 0; die < 2; die++) begin
      for (int port = 0; port < 4; port++) begin
        bfa_traffic traffic = new(env.die[die].model, 12, 120);
        bfa_axi_manager manager = env.die[die].axi[port];
        traffic.gap_max = gap_max;
        traffic.refused_weight = 0;
        traffic_running++;
        fork
          begin
            while (!traffic_stop) begin
              bfa_axi_txn txn = traffic.next();
              while (manager.outstanding() >= depth) @(posedge manager.vif.clk);
              manager.send(txn);
            end
            traffic_running--;
          end
        join_none
      end
    end
  endtask

  task automatic stop_traffic();
    traffic_stop = 1;
    while (traffic_running != 0) @(posedge env.link.clk);
  endtask

  // RESETS

  task automatic reset_die(int die, int cycles);
    env.die[die].assert_reset();
    env.die[die].release_reset(cycles);
  endtask
endclass

// A peer ACQUIRE granted at once, its status read through bit 15 and over the home's APB, and
// its RELEASE, in both directions
class dual_smoke extends dual_test;
  function new();
    min_checks = 40;
  endfunction

  virtual task body();
    read_link_status(DieA);
    read_link_status(DieB);
    for (int die = 0; die < 2; die++) begin
      int home = 1 - die;
      int thread = 5 + die;
      int lock = 7;
      bfa_status_t value;
      expect_command(die, thread, home, SyncAcquire, lock, RespOkay);
      read_status(die, thread, home, value);
      bfa_report::check(value.state == StatusGranted && int'(value.index) == lock, $sformatf(
                        "die %0d thread %0d reads %s at the peer, expected GRANTED lock %0d",
                        die,
                        thread,
                        sync_model::status_text(
                            value
                        ),
                        lock
                        ));
      read_peer_status_reg(home, thread);
      read_status(die, thread, die, value);
      bfa_report::check(value.state == StatusReset, $sformatf(
                        "die %0d thread %0d own word %s after a peer command, expected RESET",
                        die,
                        thread,
                        sync_model::status_text(
                            value
                        )
                        ));
      unlock(die, thread, home, lock);
      read_status(die, thread, home, value);
      bfa_report::check(value.state == StatusIdle && int'(value.index) == lock, $sformatf(
                        "die %0d thread %0d reads %s at the peer after RELEASE, expected IDLE",
                        die,
                        thread,
                        sync_model::status_text(
                            value
                        )
                        ));
      read_peer_status_reg(home, thread);
    end
  endtask
endclass

// A FIFO hand-off chain across the dies, then a priority chain and a reader run with members of
// both dies, every wake at its exact cycle
class dual_handoff_chain extends dual_test;
  function new();
    min_checks = 80;
  endfunction

  virtual task body();
    int fifo = 9;
    int priority_lock = 10;
    int reader_lock = 11;
    for (int home = 0; home < 2; home++) begin
      int peer = 1 - home;
      set_lock_mode(home, priority_lock, LockPriority);
      set_lock_mode(home, reader_lock, LockReaderWriter);

      // FIFO: local holder, then peer, peer, local, peer
      expect_acquire(home, 1, home, fifo, StatusGranted);
      contender(peer, 2, home, fifo);
      wait_queued(home, peer, 2);
      contender(peer, 3, home, fifo);
      wait_queued(home, peer, 3);
      contender(home, 4, home, fifo);
      wait_queued(home, home, 4);
      contender(peer, 5, home, fifo, 0, 0, 0);
      wait_queued(home, peer, 5);
      unlock(home, 1, home, fifo);
      expect_order("FIFO chain",
                   '{peer * 1000 + 2, peer * 1000 + 3, home * 1000 + 4, peer * 1000 + 5});

      // Priority: the peer's level 3 goes ahead of a local level 1
      expect_acquire(peer, 6, home, priority_lock, StatusGranted);
      contender(home, 7, home, priority_lock, 0, 1);
      wait_queued(home, home, 7);
      contender(peer, 8, home, priority_lock, 0, 3);
      wait_queued(home, peer, 8);
      contender(home, 9, home, priority_lock, 0, 3);
      wait_queued(home, home, 9);
      unlock(peer, 6, home, priority_lock);
      expect_order("priority chain", '{peer * 1000 + 8, home * 1000 + 9, home * 1000 + 7});

      // Reader run of both dies behind a peer writer, granted together
      expect_acquire(peer, 10, home, reader_lock, StatusGranted);
      contender(home, 11, home, reader_lock, 1, 0, 6);
      wait_queued(home, home, 11);
      contender(peer, 12, home, reader_lock, 1, 0, 6);
      wait_queued(home, peer, 12);
      contender(peer, 13, home, reader_lock, 0, 0, 2);
      wait_queued(home, peer, 13);
      unlock(peer, 10, home, reader_lock);
      while (running != 0) @(posedge env.link.clk);
      order.delete();
    end
  endtask
endclass

// Semaphores and condition variables used from the other die: posts that hand units across
// the dies, and WAITs of both dies woken by SIGNAL and BROADCAST through their mutex
class dual_peer_modes extends dual_test;
  function new();
    min_checks = 80;
  endfunction

  // Takes the mutex, waits on the condition variable and gives the mutex back once woken with it
  task automatic condition_waiter(int die, int thread, int home, int condition, int mutex);
    running++;
    fork
      begin
        bfa_status_t value;
        bit [1:0] resp;
        sync_thread waiter = sync[die].threads[thread];
        expect_acquire(die, thread, home, mutex, StatusGranted);
        waiter.busy = 1;
        waiter.clear_wake_pending();
        command(die, thread, home, SyncWait, condition, resp);
        read_status(die, thread, home, value);
        if (value.state == StatusWaiting) begin
          waiter.sleep();
          read_status(die, thread, home, value);
        end
        bfa_report::check(value.state == StatusGranted && int'(value.index) == mutex, $sformatf(
                          "die %0d thread %0d woken from condition variable %0d with %s",
                          die,
                          thread,
                          condition,
                          sync_model::status_text(
                              value
                          )
                          ));
        order.push_back(die * 1000 + thread);
        if (value.state == StatusGranted) unlock(die, thread, home, mutex);
        waiter.busy = 0;
        running--;
      end
    join_none
  endtask

  virtual task body();
    int semaphore = 20;
    int condition = 21;
    int mutex = 22;
    for (int home = 0; home < 2; home++) begin
      int peer = 1 - home;
      bit [1:0] resp;
      set_lock_mode(home, semaphore, LockSemaphore, 0, 1);
      set_lock_mode(home, condition, LockCondition, mutex);

      // Units handed from a peer holder to a peer waiter and on to a local one
      expect_acquire(peer, 30, home, semaphore, StatusGranted);
      contender(peer, 31, home, semaphore, 0, 0, 2);
      wait_queued(home, peer, 31);
      contender(home, 32, home, semaphore, 0, 0, 2);
      wait_queued(home, home, 32);
      unlock(peer, 30, home, semaphore);
      expect_order("semaphore", '{peer * 1000 + 31, home * 1000 + 32});

      // SIGNAL moves the peer waiter first, then BROADCAST moves the rest
      condition_waiter(peer, 33, home, condition, mutex);
      wait_queued(home, peer, 33);
      condition_waiter(home, 34, home, condition, mutex);
      wait_queued(home, home, 34);
      condition_waiter(peer, 35, home, condition, mutex);
      wait_queued(home, peer, 35);
      command(home, 36, home, SyncSignal, condition, resp);
      wait_cycles(3 * int'(env.link.latency) + 40);
      command(peer, 37, home, SyncBroadcast, condition, resp);
      expect_order("condition variable", '{peer * 1000 + 33, home * 1000 + 34, peer * 1000 + 35});
    end
  endtask
endclass

// A single peer waiter times out at D + 2 at its home and wakes at D + 2 + L + 2, and then all
// 128 threads of one die time out together at the other
class dual_timeout_peer extends dual_test;
  function new();
    min_checks = 300;
  endfunction

  virtual task body();
    int lock = 12;
    bfa_status_t value;
    for (int home = 0; home < 2; home++) begin
      int peer = 1 - home;
      expect_acquire(home, 0, home, lock, StatusGranted);
      expect_acquire(peer, 20, home, lock, StatusTimeout, 0, now() + 80);
      unlock(home, 0, home, lock);
    end

    // Every thread of die A queues at die B with one deadline
    expect_acquire(DieB, 0, DieB, lock, StatusGranted);
    begin
      sync_time_t deadline = now() + 3000;
      for (int thread = 0; thread < 128; thread++) begin
        automatic int worker = thread;
        running++;
        fork
          begin
            expect_acquire(DieA, worker, DieB, lock, StatusTimeout, 0, deadline);
            running--;
          end
        join_none
      end
      while (running != 0) @(posedge env.link.clk);
    end
    unlock(DieB, 0, DieB, lock);
  endtask
endclass

// One wait per thread across the package, in both directions: a thread waiting at the peer is
// refused locally and for a second peer command, and one waiting locally is refused for a peer
// command
class dual_one_wait extends dual_test;
  function new();
    min_checks = 80;
  endfunction

  virtual task body();
    int remote = 11;
    int other_remote = 13;
    int local_lock = 12;
    int barrier = 3;
    for (int die = 0; die < 2; die++) begin
      int home = 1 - die;
      bfa_status_t value;
      sync[die].set_barrier(barrier, 1, 0, 1);

      // Peer-busy blocks local commands and a second forward
      expect_acquire(home, 1, home, remote, StatusGranted);
      contender(die, 7, home, remote, 0, 0, 2);
      wait_queued(home, die, 7);
      wait_asleep(die, 7);
      expect_command(die, 7, die, SyncAcquire, local_lock, RespSlverr);
      read_status(die, 7, die, value);
      bfa_report::check(value.state == StatusError && value.error == SyncErrThreadWaiting,
                        $sformatf(
                        "die %0d thread 7 own word %s after a local ACQUIRE while peer-busy",
                        die,
                        sync_model::status_text(
                            value
                        )
                        ));
      expect_command(die, 7, die, SyncArrive, barrier, RespSlverr);
      expect_command(die, 7, home, SyncAcquire, other_remote, RespSlverr);
      unlock(home, 1, home, remote);
      while (running != 0) @(posedge env.link.clk);
      expect_acquire(die, 7, die, local_lock, StatusGranted);
      unlock(die, 7, die, local_lock);

      // A local wait blocks a forward
      expect_acquire(die, 2, die, local_lock, StatusGranted);
      contender(die, 8, die, local_lock, 0, 0, 2);
      wait_queued(die, die, 8);
      wait_asleep(die, 8);
      expect_command(die, 8, home, SyncAcquire, remote, RespSlverr);
      expect_command(die, 8, home, SyncRelease, remote, RespSlverr);
      unlock(die, 2, die, local_lock);
      while (running != 0) @(posedge env.link.clk);
      expect_acquire(die, 8, home, remote, StatusGranted);
      unlock(die, 8, home, remote);
    end
  endtask
endclass

// ARRIVE with bit 15 is refused at its own die, which leaves the barrier and the status word alone
class dual_arrive_refused extends dual_test;
  function new();
    min_checks = 30;
  endfunction

  virtual task body();
    int barrier = 4;
    for (int die = 0; die < 2; die++) begin
      bfa_status_t value;
      sync[0].set_barrier(barrier, 1, 0, 2);
      sync[1].set_barrier(barrier, 1, 0, 2);
      expect_command(die, 3, 1 - die, SyncArrive, barrier, RespSlverr);
      read_status(die, 3, die, value);
      bfa_report::check(
          value.state == StatusReset, $sformatf(
          "die %0d thread 3 reads %s after ARRIVE with bit 15", die, sync_model::status_text(value)
          ));
      read_status(die, 3, 1 - die, value);
      bfa_report::check(value.state == StatusReset, $sformatf(
                        "die %0d thread 3 reads %s at the peer after ARRIVE with bit 15",
                        die,
                        sync_model::status_text(
                            value
                        )
                        ));
    end

    // Both barriers still count from zero: two plain arrivals release each
    for (int die = 0; die < 2; die++) begin
      for (int thread = 3; thread < 5; thread++) begin
        automatic int member = thread;
        automatic int where = die;
        running++;
        fork
          begin
            bfa_status_t value;
            bit lost;
            sync[where].threads[member].arrive(barrier, value, lost);
            bfa_report::check(
                !lost && value.state == StatusReleased, $sformatf(
                "die %0d thread %0d plain ARRIVE: %s", where, member, sync_model::status_text(value)
                ));
            running--;
          end
        join_none
      end
      while (running != 0) @(posedge env.link.clk);
    end
  endtask
endclass

// Review case LF-01: forwarded ACQUIREs granted at once, queued and refused at once, each followed
// by a local and a forwarded command of the same thread, and a WAITING answer that comes after
// its peer wake
class dual_answer_state extends dual_test;
  function new();
    min_checks = 80;
  endfunction

  virtual task body();
    for (int die = 0; die < 2; die++) begin
      int home = 1 - die;
      int remote = 30;
      int other_remote = 31;
      int local_lock = 32;
      bfa_status_t value;

      // The lowest and highest peer threads run at the home
      expect_acquire(die, 0, home, 33, StatusGranted);
      unlock(die, 0, home, 33);
      expect_acquire(die, 127, home, 33, StatusGranted);
      unlock(die, 127, home, 33);

      // Granted at once: nothing is left peer-busy
      expect_acquire(die, 20, home, remote, StatusGranted);
      expect_acquire(die, 20, die, local_lock, StatusGranted);
      expect_acquire(die, 20, home, other_remote, StatusGranted);
      unlock(die, 20, home, remote);
      unlock(die, 20, home, other_remote);
      unlock(die, 20, die, local_lock);

      // Queued: peer-busy until the peer wake
      expect_acquire(home, 3, home, remote, StatusGranted);
      contender(die, 21, home, remote, 0, 0, 2);
      wait_queued(home, die, 21);
      wait_asleep(die, 21);
      expect_command(die, 21, die, SyncAcquire, local_lock, RespSlverr);
      expect_command(die, 21, home, SyncAcquire, other_remote, RespSlverr);
      unlock(home, 3, home, remote);
      while (running != 0) @(posedge env.link.clk);
      expect_acquire(die, 21, die, local_lock, StatusGranted);
      unlock(die, 21, die, local_lock);

      // Refused at once: nothing is left peer-busy
      expect_acquire(home, 3, home, remote, StatusGranted);
      expect_acquire(die, 22, home, remote, StatusTimeout, 0, now());
      expect_acquire(die, 22, die, local_lock, StatusGranted);
      expect_acquire(die, 22, home, other_remote, StatusGranted);
      unlock(die, 22, home, other_remote);
      unlock(die, 22, die, local_lock);

      // The answer WAITING is held on fwd rsp until after the hand-off's peer wake
      env.link.rsp_stall[home] = 1;
      contender(die, 23, home, remote, 0, 0, 2);
      wait_queued(home, die, 23);
      unlock(home, 3, home, remote);
      wait_cycles(int'(env.link.latency) + 20);
      env.link.rsp_stall[home] = 0;
      while (running != 0) @(posedge env.link.clk);
      expect_acquire(die, 23, die, local_lock, StatusGranted);
      unlock(die, 23, die, local_lock);
    end
    bfa_report::check(sync[0].model.race_count("peer wake before its WAITING answer"
                      ) + sync[1].model.race_count("peer wake before its WAITING answer") != 0,
                      "case not reached: peer wake before its WAITING answer");
  endtask
endclass

// Review case LF-04: fwd rsp held low far longer than F cycles with a full forward table, while
// local hand-offs at the stalled home keep their exact timing
class dual_rsp_stall extends dual_test;
  function new();
    min_checks = 150;
  endfunction

  virtual task body();
    int fifo = 40;
    for (int home = 0; home < 2; home++)
      for (int lock = 50; lock < 56; lock++) set_lock_mode(home, lock, LockReaderWriter);
    start_traffic();
    for (int home = 0; home < 2; home++) begin
      int die = 1 - home;
      env.link.rsp_stall[home] = 1;
      for (int thread = 0; thread < 12; thread++) begin
        automatic int worker = 40 + thread;
        automatic int where = die;
        automatic int at = home;
        running++;
        fork
          begin
            expect_acquire(where, worker, at, 50 + worker % 6, StatusGranted, 1);
            unlock(where, worker, at, 50 + worker % 6);
            running--;
          end
        join_none
      end

      // Local hand-offs at the home meanwhile
      expect_acquire(home, 1, home, fifo, StatusGranted);
      for (int thread = 2; thread < 6; thread++) begin
        contender(home, thread, home, fifo);
        wait_queued(home, home, thread);
      end
      wait_cycles(300);
      unlock(home, 1, home, fifo);
      wait_cycles(100);
      env.link.rsp_stall[home] = 0;
      while (running != 0) @(posedge env.link.clk);
      order.delete();
    end
    stop_traffic();
  endtask
endclass

// Review case LF-02: the requester resets while its forwarded commands wait in the home's
// intake, at S0, at S1 and in a walk, and no peer node is granted after the loss
class dual_requester_reset extends dual_test;
  function new();
    min_checks = 100;
  endfunction

  task automatic round(int requester, int offset);
    int home = 1 - requester;
    int lock = 60 + offset % 4;
    int held = 70 + offset % 4;

    // The requester's thread holds one lock at the home, which the clean-up revokes, and local
    // threads of the home queue behind it and behind a walk
    expect_acquire(requester, 30, home, held, StatusGranted);
    contender(home, 40, home, held, 0, 0, 2);
    wait_queued(home, home, 40);
    expect_acquire(home, 41, home, lock, StatusGranted);
    contender(home, 42, home, lock, 0, 0, 2, now() + 40);
    wait_queued(home, home, 42);
    contender(home, 43, home, lock, 0, 0, 2);
    wait_queued(home, home, 43);

    // A burst of forwards meets the local release and the reset
    for (int thread = 0; thread < 6; thread++) begin
      automatic int worker = thread;
      fork
        begin
          bit [1:0] resp;
          command(requester, worker, home, SyncAcquire, lock, resp);
        end
      join_none
    end
    wait_cycles(int'(env.link.latency) + offset);
    fork
      unlock(home, 41, home, lock);
    join_none
    wait_cycles(offset % 3);
    reset_die(requester, 3 + offset % 5);
    while (running != 0) @(posedge env.link.clk);
    env.wait_settled();
    env.wait_link_up();
  endtask

  virtual task body();
    for (int offset = 0; offset < 8; offset++) round(offset % 2, offset);
    expect_acquire(DieA, 9, DieB, 60, StatusGranted);
    unlock(DieA, 9, DieB, 60);
    expect_acquire(DieB, 9, DieA, 60, StatusGranted);
    unlock(DieB, 9, DieA, 60);
  endtask
endclass

// Review case LF-03: resets shorter than L and back-to-back resets of each side under traffic,
// after which the link settles and forwards again both ways
class dual_short_reset extends dual_test;
  function new();
    min_checks = 100;
  endfunction

  virtual task body();
    start_traffic();
    for (int round = 0; round < 6; round++) begin
      int die = round % 2;
      for (int thread = 0; thread < 4; thread++) contender(1 - die, 60 + thread, die, 80 + thread);

      // Review case LF-06: bit-15 commands in every cycle around the reset
      running++;
      fork
        begin
          bfa_axi_txn txns[$];
          for (int cycle = 0; cycle < 3 * int'(env.link.latency) + 10; cycle++) begin
            @(negedge env.link.clk);
            txns.push_back(post(1 - die, 64 + cycle % 4, die, SyncRelease, 85 + cycle % 4, cycle % 4
                           ));
          end
          wait_txns(txns);
          running--;
        end
      join_none
      wait_cycles(round * 3 + int'(env.link.latency));
      reset_die(die, 1 + round % 3);
      if (round % 3 == 2) reset_die(1 - die, 2);
      for (int poll = 0; poll < 12; poll++) begin
        read_link_status(1 - die);
        wait_cycles(int'(env.link.latency));
      end
      while (running != 0) @(posedge env.link.clk);
    end
    stop_traffic();
    env.wait_settled();
    env.wait_link_up();
    for (int die = 0; die < 2; die++) begin
      expect_acquire(die, 70, 1 - die, 90, StatusGranted);
      unlock(die, 70, 1 - die, 90);
    end
  endtask
endclass

// Review case LF-05: the requester resets during a BROADCAST over peer and local waiters at the
// home, with the walkers busy, so revocations meet the requeues at S0
class dual_revoke_broadcast extends dual_test;
  function new();
    min_checks = 100;
  endfunction

  virtual task body();
    int condition = 100;
    int mutex = 101;
    int held = 102;
    int home = DieB;
    int requester = DieA;
    set_lock_mode(home, condition, LockCondition, mutex);

    // Waiters of both dies on the condition variable, each having held the mutex
    for (int thread = 0; thread < 8; thread++) begin
      automatic int worker = thread;
      automatic int where = thread % 2 == 0 ? requester : home;
      running++;
      fork
        begin
          bfa_status_t value;
          bit [1:0] resp;
          sync_thread waiter = sync[where].threads[80+worker];
          acquire(where, 80 + worker, home, mutex, value);
          waiter.busy = 1;
          waiter.clear_wake_pending();
          command(where, 80 + worker, home, SyncWait, condition, resp);
          read_status(where, 80 + worker, home, value);
          if (value.state == StatusWaiting) begin
            waiter.sleep();
            read_status(where, 80 + worker, home, value);
          end
          // A waiter of the die that resets may find its hold revoked, so its RELEASE is not checked
          if (value.state == StatusGranted)
            command(where, 80 + worker, home, SyncRelease, mutex, resp);
          waiter.busy = 0;
          running--;
        end
      join_none
      wait_cycles(40 + 2 * int'(env.link.latency));
    end

    // Peer holds to revoke, with local waiters behind them
    for (int lock = 0; lock < 3; lock++) begin
      expect_acquire(requester, 90 + lock, home, held + lock, StatusGranted);
      contender(home, 95 + lock, home, held + lock, 0, 0, 2);
      wait_queued(home, home, 95 + lock);
    end
    expect_acquire(home, 99, home, mutex, StatusGranted);
    fork
      begin
        bit [1:0] resp;
        command(home, 98, home, SyncBroadcast, condition, resp);
      end
    join_none
    wait_cycles(4);
    reset_die(requester, 4);
    wait_cycles(50);
    unlock(home, 99, home, mutex);
    env.wait_settled();
    env.wait_link_up();
  endtask
endclass

// Random lock work of both dies on both homes' locks (FIFO, priority, reader-writer and a
// semaphore of two units), with memory traffic on all eight ports and random backpressure on the
// link
class dual_random extends dual_test;
  function new();
    min_checks = 500;
  endfunction

  task automatic worker(int die, int thread, int iterations);
    running++;
    fork
      begin
        for (int round = 0; round < iterations; round++) begin
          int home = $urandom_range(1);
          int lock = 110 + $urandom_range(6);
          bit shared = (lock == 114 || lock == 115) && $urandom_range(1) == 1;
          sync_time_t deadline = $urandom_range(
              3
          ) == 0 ? NoDeadline : now() + sync_time_t'($urandom_range(
              300, 5
          ));
          bfa_status_t value;
          acquire(die, thread, home, lock, value, shared, deadline, 2'($urandom_range(3)));
          if (value.state == StatusGranted) begin
            wait_cycles($urandom_range(20));
            unlock(die, thread, home, lock);
          end
          wait_cycles($urandom_range(30));
        end
        running--;
      end
    join_none
  endtask

  virtual task body();
    int iterations = 12;
    void'($value$plusargs("iterations=%d", iterations));
    env.link.req_ready_percent = 70;
    env.link.rsp_ready_percent = 60;
    for (int home = 0; home < 2; home++) begin
      set_lock_mode(home, 112, LockPriority);
      set_lock_mode(home, 113, LockPriority);
      set_lock_mode(home, 114, LockReaderWriter);
      set_lock_mode(home, 115, LockReaderWriter);
      set_lock_mode(home, 116, LockSemaphore, 0, 2);
    end
    start_traffic(6, 3);
    for (int thread = 0; thread < 24; thread++) begin
      worker(DieA, thread, iterations);
      worker(DieB, thread + 50, iterations);
    end
    while (running != 0) @(posedge env.link.clk);
    stop_traffic();
  endtask
endclass

// Review case LF-07: each die held in reset for more than ten times L while the other's threads
// sleep on its locks, after which the link comes back up
class dual_long_reset extends dual_test;
  function new();
    min_checks = 60;
  endfunction

  virtual task body();
    for (int home = 0; home < 2; home++) begin
      int peer = 1 - home;
      expect_acquire(home, 1, home, 130, StatusGranted);
      for (int thread = 40; thread < 44; thread++) begin
        contender(peer, thread, home, 130, 0, 0, 2);
        wait_queued(home, peer, thread);
        wait_asleep(peer, thread);
      end
      reset_die(home, 10 * int'(env.link.latency) + 40);
      while (running != 0) @(posedge env.link.clk);
      env.wait_link_up();
      expect_acquire(peer, 40, home, 130, StatusGranted);
      unlock(peer, 40, home, 130);
    end
  endtask
endclass

// Review case LF-08: both forward tables full of bit-15 commands, with and without a stall of
// fwd rsp, while local releases and hand-offs on both dies keep their timing
class dual_table_full_both extends dual_test;
  function new();
    min_checks = 150;
  endfunction

  task automatic burst(int die, int first);
    for (int thread = first; thread < first + 12; thread++) begin
      automatic int worker = thread;
      running++;
      fork
        begin
          expect_acquire(die, worker, 1 - die, worker, StatusGranted);
          unlock(die, worker, 1 - die, worker);
          running--;
        end
      join_none
    end
  endtask

  // A local hand-off chain, which waits behind the bit-15 commands at its ports
  task automatic local_chain(int die);
    running++;
    fork
      begin
        expect_acquire(die, 100, die, 200, StatusGranted);
        for (int thread = 101; thread < 104; thread++) begin
          contender(die, thread, die, 200);
          wait_queued(die, die, thread);
        end
        unlock(die, 100, die, 200);
        running--;
      end
    join_none
  endtask

  virtual task body();
    for (int round = 0; round < 2; round++) begin
      if (round == 1) begin
        stall_answers(DieA, 1);
        stall_answers(DieB, 1);
      end
      burst(DieA, 10);
      burst(DieB, 30);
      local_chain(DieA);
      local_chain(DieB);
      if (round == 1) begin
        wait_cycles(300);
        stall_answers(DieA, 0);
        stall_answers(DieB, 0);
      end
      while (running != 0) @(posedge env.link.clk);
      order.delete();
    end
  endtask
endclass

// Review case LF-09: the IDLE answer of a thread's bit-15 RELEASE is taken while the WAITING
// answer of its bit-15 ACQUIRE is held, and a local ACQUIRE of the thread must still be refused
class dual_busy_answer_order extends dual_test;
  function new();
    min_checks = 40;
  endfunction

  virtual task body();
    for (int die = 0; die < 2; die++) begin
      int home = 1 - die;
      bfa_axi_txn txns[$];
      expect_acquire(die, 5, home, 140, StatusGranted);
      expect_acquire(home, 1, home, 141, StatusGranted);
      stall_answers(home, 1);
      sync[die].threads[5].clear_wake_pending();
      txns.push_back(post(die, 5, home, SyncRelease, 140, 0));
      @(negedge env.link.clk);
      txns.push_back(post(die, 5, home, SyncAcquire, 141, 1));
      wait_cycles(2 * int'(env.link.latency) + 20);
      pass_one_answer(home);
      wait_cycles(int'(env.link.latency) + 4);
      for (int offset = 0; offset < 6; offset++) begin
        txns.push_back(post(die, 5, die, SyncAcquire, 142, 2));
        wait_cycles(3);
      end
      stall_answers(home, 0);
      wait_cycles(2 * int'(env.link.latency) + 10);
      unlock(home, 1, home, 141);
      wait_txns(txns);
      while (!sync[die].threads[5].wake_pending) @(posedge env.link.clk);
      unlock(die, 5, home, 141);
      expect_acquire(die, 5, die, 142, StatusGranted);
      unlock(die, 5, die, 142);
    end
  endtask
endclass

// Review case LF-10: a home reset while a remembered peer wake waits for its answer, and while a
// WAITING answer waits for its wake, so each thread gets exactly one wake
class dual_cleanup_remembered_wake extends dual_test;
  function new();
    min_checks = 40;
  endfunction

  virtual task body();
    for (int home = 0; home < 2; home++) begin
      int die = 1 - home;
      expect_acquire(home, 2, home, 151, StatusGranted);
      contender(die, 7, home, 151);
      wait_queued(home, die, 7);
      wait_asleep(die, 7);
      expect_acquire(home, 1, home, 150, StatusGranted);
      stall_answers(home, 1);
      contender(die, 6, home, 150);
      wait_queued(home, die, 6);
      unlock(home, 1, home, 150);
      wait_cycles(int'(env.link.latency) + 10);
      reset_die(home, 4);
      stall_answers(home, 0);
      while (running != 0) @(posedge env.link.clk);
      env.wait_link_up();
    end
  endtask
endclass

// Review case LF-12: each bit-15 kind followed in the next cycle by each local kind on the same
// index, every acceptance checked
class dual_peer_holds extends dual_test;
  function new();
    min_checks = 200;
  endfunction

  virtual task body();
    bfa_sync_kind_e kinds[6] = '{
        SyncAcquire,
        SyncAcquireShared,
        SyncRelease,
        SyncWait,
        SyncSignal,
        SyncBroadcast
    };
    int lock = 160;
    foreach (kinds[remote]) begin
      foreach (kinds[near]) begin
        bfa_axi_txn txns[$];
        bfa_axi_txn remote_txn;
        bfa_axi_txn near_txn;
        @(negedge env.link.clk);
        remote_txn = post(DieA, 60, DieB, kinds[remote], lock, 0);
        @(negedge env.link.clk);
        near_txn = post(DieA, 61, DieA, kinds[near], lock, 1);
        txns.push_back(remote_txn);
        txns.push_back(near_txn);
        wait_txns(txns);
        if (kinds[near] == SyncAcquire && near_txn.bresp == RespOkay) unlock(DieA, 61, DieA, lock);
        if (kinds[remote] == SyncAcquire && remote_txn.bresp == RespOkay)
          unlock(DieA, 60, DieB, lock);
      end
    end
  endtask
endclass

// Review case LF-13: thread 127 of both dies forwarding, waiting and reading
class dual_thread_edges extends dual_test;
  function new();
    min_checks = 40;
  endfunction

  virtual task body();
    for (int die = 0; die < 2; die++) begin
      int home = 1 - die;
      bfa_status_t value;
      expect_acquire(die, 127, home, 170, StatusGranted);
      read_status(die, 127, home, value);
      read_peer_status_reg(home, 127);
      contender(die, 0, home, 170);
      wait_queued(home, die, 0);
      unlock(die, 127, home, 170);
      while (running != 0) @(posedge env.link.clk);
      expect_acquire(home, 3, home, 171, StatusGranted);
      expect_acquire(die, 127, home, 171, StatusTimeout, 0, now() + 60);
      unlock(home, 3, home, 171);
    end
  endtask
endclass

// Review case LF-14: bit-15 commands whose S1 falls just before, in and just after the cycle in
// which the requester sees the home's reset, and open reads, with the PEER count checked
class dual_cleanup_s1_edges extends dual_test;
  function new();
    min_checks = 60;
  endfunction

  virtual task body();
    for (int offset = 0; offset < 8; offset++) begin
      bfa_axi_txn txns[$];
      int home = offset % 2;
      int die = 1 - home;
      sync_time_t start = now();
      fork
        reset_die(home, 3);
      join_none
      while (now() < start + sync_time_t'(env.link.latency) - 4 + sync_time_t'(offset))
      @(negedge env.link.clk);
      for (int step = 0; step < 4; step++) begin
        txns.push_back(post(die, 70 + step, home, SyncRelease, 180, step));
        txns.push_back(post_read(die, 80 + step, step));
        @(negedge env.link.clk);
      end
      wait_txns(txns);
      env.wait_settled();
      env.wait_link_up();
    end
  endtask
endclass

// Review case LF-16: bit-15 status reads in every cycle around a reset of the peer
class dual_status_read_link_change extends dual_test;
  function new();
    min_checks = 100;
  endfunction

  virtual task body();
    for (int home = 0; home < 2; home++) begin
      int die = 1 - home;
      bfa_axi_txn txns[$];
      expect_command(die, 9, home, SyncAcquire, 185, RespOkay);
      fork
        begin
          wait_cycles(int'(env.link.latency));
          reset_die(home, 2);
        end
      join_none
      for (int cycle = 0; cycle < 6 * int'(env.link.latency) + 60; cycle++) begin
        @(negedge env.link.clk);
        txns.push_back(post_read(die, 9, cycle % 4));
        if (txns.size() > 24) begin
          env.die[die].axi[0].wait_done(txns[0]);
          void'(txns.pop_front());
        end
      end
      wait_txns(txns);
      env.wait_link_up();
    end
  endtask
endclass

// Review case LF-17: a reset of the peer under a stream of expiring local nodes, so that the
// unlinker must still take the peer nodes first
class dual_cleanup_unlinker extends dual_test;
  function new();
    min_checks = 100;
  endfunction

  virtual task body();
    int home = DieB;
    int peer = DieA;
    expect_acquire(home, 1, home, 190, StatusGranted);
    expect_acquire(home, 2, home, 191, StatusGranted);
    for (int thread = 50; thread < 56; thread++) begin
      contender(peer, thread, home, 191);
      wait_queued(home, peer, thread);
    end
    fork
      begin
        wait_cycles(10);
        reset_die(peer, 3);
      end
    join_none
    for (int thread = 10; thread < 40; thread++) begin
      automatic int worker = thread;
      running++;
      fork
        begin
          bfa_status_t value;
          acquire(home, worker, home, 190, value, 0, now() + 6);
          running--;
        end
      join_none
      @(negedge env.link.clk);
    end
    while (running != 0) @(posedge env.link.clk);
    env.wait_settled();
    env.wait_link_up();
    unlock(home, 1, home, 190);
    unlock(home, 2, home, 191);
  endtask
endclass

// Review case LF-18: two resets of one die within 2L cycles under bit-15 traffic
class dual_double_reset extends dual_test;
  int target;  // the die that resets: the home of the traffic, or its requester

  // The workers' stop flag is a member, not a local of body(). Verilator gives a forked process
  // its own copy of a local that only the parent writes, and the workers then never stop.
  bit stop;

  function new(int which);
    target = which;
    min_checks = 60;
  endfunction

  virtual task body();
    int done = 0;

    // Die A sends bit-15 traffic to die B throughout
    for (int thread = 0; thread < 4; thread++) begin
      automatic int worker = 20 + thread;
      fork
        begin
          while (!stop) begin
            bit [1:0] resp;
            command(DieA, worker, DieB, SyncAcquire, 195 + worker % 4, resp);
            if (resp == RespOkay) command(DieA, worker, DieB, SyncRelease, 195 + worker % 4, resp);
            wait_cycles(2);
          end
          done++;
        end
      join_none
    end
    wait_cycles(100);
    reset_die(target, 2);
    wait_cycles(int'(env.link.latency) + 3);
    reset_die(target, 2);
    wait_cycles(400);
    stop = 1;
    while (done != 4) @(posedge env.link.clk);
    env.wait_settled();
    env.wait_link_up();
    expect_acquire(DieA, 9, DieB, 199, StatusGranted);
    unlock(DieA, 9, DieB, 199);
  endtask
endclass

// Review case LF-11: a peer reset with holds to revoke while local commands are presented in
// every cycle, so every acceptance next to a revocation is checked
class dual_revoke_lane extends dual_test;
  bit stop;  // a member for the same reason as in dual_double_reset

  function new();
    min_checks = 100;
  endfunction

  virtual task body();
    int home = DieB;
    int peer = DieA;
    int done = 0;
    for (int lock = 0; lock < 4; lock++) begin
      expect_acquire(peer, 90 + lock, home, 210 + lock, StatusGranted);
      contender(home, 95 + lock, home, 210 + lock, 0, 0, 2);
      wait_queued(home, home, 95 + lock);
    end
    for (int port = 0; port < 4; port++) begin
      automatic int worker = 40 + port;
      fork
        begin
          while (!stop) begin
            bit [1:0] resp;
            command(home, worker, home, SyncAcquire, 220 + worker % 4, resp);
            command(home, worker, home, SyncRelease, 220 + worker % 4, resp);
          end
          done++;
        end
      join_none
    end
    wait_cycles(20);
    reset_die(peer, 3);
    wait_cycles(300);
    stop = 1;
    while (done != 4) @(posedge env.link.clk);
    while (running != 0) @(posedge env.link.clk);
    env.wait_settled();
    env.wait_link_up();
  endtask
endclass

// Forwarded commands with each outcome that their lock mode has at the home, every kind and a
// status read meeting a link that is down or answered by the requester's clean-up, and resets
// that meet a revocation in the revoke slot, a peer wake on the link and a forwarded command at
// the home's S0
class dual_forward_cases extends dual_test;
  bfa_sync_kind_e kinds[6] = '{
      SyncAcquire,
      SyncAcquireShared,
      SyncRelease,
      SyncWait,
      SyncSignal,
      SyncBroadcast
  };

  function new();
    min_checks = 200;
  endfunction

  task automatic expect_responses(bfa_axi_txn txns[$], bit [1:0] expected, string what);
    wait_txns(txns);
    foreach (txns[index]) begin
      bit [1:0] resp = txns[index].write ? txns[index].bresp : txns[index].rresp[0];
      bfa_report::check(
          resp == expected, $sformatf(
          "%s: %s answered %0d, expected %0d", what, txns[index].describe(), resp, expected));
    end
  endtask

  task automatic settle();
    while (running != 0) @(posedge env.link.clk);
    env.wait_settled();
    env.wait_link_up();
  endtask

  // Outcomes at the home by lock mode
  task automatic outcomes(int die);
    int home = 1 - die;
    int fifo = 230;
    int priority_lock = 231;
    int reader_lock = 232;
    int semaphore = 233;
    int condition = 234;
    int mutex = 235;
    set_lock_mode(home, priority_lock, LockPriority);
    set_lock_mode(home, reader_lock, LockReaderWriter);
    set_lock_mode(home, semaphore, LockSemaphore, 0, 0);
    set_lock_mode(home, condition, LockCondition, mutex);

    expect_acquire(die, 10, home, fifo, StatusGranted);
    expect_command(die, 10, home, SyncAcquire, fifo, RespSlverr);
    unlock(die, 10, home, fifo);

    expect_acquire(home, 1, home, priority_lock, StatusGranted);
    expect_acquire(die, 11, home, priority_lock, StatusTimeout, 0, now());
    unlock(home, 1, home, priority_lock);

    expect_acquire(home, 2, home, reader_lock, StatusGranted);
    expect_acquire(die, 12, home, reader_lock, StatusTimeout, 1, now());
    unlock(home, 2, home, reader_lock);
    expect_acquire(die, 12, home, reader_lock, StatusGranted, 1);
    unlock(die, 12, home, reader_lock);

    expect_acquire(die, 13, home, semaphore, StatusTimeout, 0, now());
    unlock(die, 13, home, semaphore);
    expect_acquire(die, 13, home, semaphore, StatusGranted);

    // A WAIT refused by its deadline leaves the thread holding the mutex
    expect_command(die, 14, home, SyncAcquire, condition, RespSlverr);
    expect_command(die, 14, home, SyncWait, condition, RespSlverr);
    expect_acquire(die, 14, home, mutex, StatusGranted);
    expect_command(die, 14, home, SyncWait, condition, RespOkay, now());
    unlock(die, 14, home, mutex);
    expect_command(die, 15, home, SyncSignal, condition, RespOkay);
    expect_command(die, 15, home, SyncBroadcast, condition, RespOkay);
  endtask

  // Every kind and a read sent after the requester has seen its home reset
  task automatic link_down(int die);
    int home = 1 - die;
    bfa_axi_txn txns[$];
    bfa_axi_txn reads[$];
    fork
      reset_die(home, 3);
    join_none
    while (env.model.link_up_now[die]) @(negedge env.link.clk);
    foreach (kinds[index])
      txns.push_back(post(die, 20 + index, home, kinds[index], 236, index % 4));
    reads.push_back(post_read(die, 26, 2));
    expect_responses(txns, RespSlverr, "bit-15 command while the link is down");
    expect_responses(reads, RespOkay, "bit-15 status read while the link is down");
    settle();
  endtask

  // Every kind and a read whose answers wait at a home that resets
  task automatic answers_lost(int die);
    int home = 1 - die;
    bfa_axi_txn txns[$];
    stall_answers(home, 1);
    foreach (kinds[index]) begin
      txns.push_back(post(die, 20 + index, home, kinds[index], 237, index % 4));
      @(negedge env.link.clk);
    end
    txns.push_back(post_read(die, 26, 0));
    wait_cycles(2 * int'(env.link.latency) + 30);
    reset_die(home, 3);
    stall_answers(home, 0);
    expect_responses(txns, RespSlverr, "bit-15 message open at a home reset");
    settle();
  endtask

  // The requester resets with a reader hold and three exclusive holds at the home, and the home
  // resets once the first two revocations have been accepted
  task automatic revocation_pending();
    int home = DieB;
    int requester = DieA;
    int locks[4] = '{100, 101, 250, 251};
    int waited = 0;
    set_lock_mode(home, 101, LockReaderWriter);
    foreach (locks[index])
      expect_acquire(requester, 30 + index, home, locks[index], StatusGranted, index == 1);
    contender(home, 40, home, 100, 0, 0, 2);
    wait_queued(home, home, 40);
    contender(home, 41, home, 101, 0, 0, 2);
    wait_queued(home, home, 41);
    reset_die(requester, 3);
    while (!env.model.flag_now[home] && waited < 4000) begin
      @(negedge env.link.clk);
      waited++;
    end
    while (!(env.model.cleanup_started[home] && sync[home].model.revokes.size() <= 2) &&
           waited < 4000) begin
      @(negedge env.link.clk);
      waited++;
    end
    bfa_report::check(
        env.model.cleanup_started[home], $sformatf(
        "die %0d: clean-up not started %0d cycles after the peer's reset", home, waited));
    reset_die(home, 3);
    settle();
  endtask

  // A home's fwd_wake_o pulse still on the link when the home or its requester resets. The pulse
  // is seen mid-cycle, so that the reset starts in the next cycle.
  task automatic wake_in_flight(bit home_resets);
    int home = DieB;
    int requester = DieA;
    expect_acquire(home, 1, home, 248, StatusGranted);
    contender(requester, 50, home, 248, 0, 0, 2);
    wait_queued(home, requester, 50);
    wait_asleep(requester, 50);
    fork
      unlock(home, 1, home, 248);
    join_none
    @(negedge env.link.clk);
    while (env.link.wake_out[home] == '0) @(negedge env.link.clk);
    reset_die(home_resets ? home : requester, 2);
    settle();
  endtask

  function bit request_handshake(int die);
    return env.link.req_valid_out[die] === 1'b1 && env.link.req_ready_in[die] === 1'b1;
  endfunction

  // A requester reset that starts 1 to 4 cycles after the fwd req handshake of a bit-15 ACQUIRE.
  // With L = 1 the home sees the fall while the command is at its S0 or in S1. The handshake is
  // taken mid-cycle, so that the reset can start in the very next cycle.
  task automatic reset_behind_command(int offset);
    int home = DieB;
    int requester = DieA;
    void'(post(requester, 60, home, SyncAcquire, 249, 0));
    @(negedge env.link.clk);
    while (!request_handshake(requester)) @(negedge env.link.clk);
    wait_cycles(offset);
    reset_die(requester, 2);
    settle();
  endtask

  virtual task body();
    for (int die = 0; die < 2; die++) outcomes(die);
    for (int die = 0; die < 2; die++) link_down(die);
    for (int die = 0; die < 2; die++) answers_lost(die);
    revocation_pending();
    wake_in_flight(1);
    wake_in_flight(0);
    for (int offset = 0; offset < 4; offset++) reset_behind_command(offset);
  endtask
endclass

// Bit-15 heads wait at ports 2 and 0 of die A for more than half the stamp range while die A's
// forward table is full, and local commands of ports 1 to 3 queue at the lane when entries free.
// Both heads are capped and ahead of every local command. Capped ties start at port 0 after
// reset, so port 0 goes first and port 2 next.
class dual_lane_stamp_wrap extends dual_test;
  localparam int unsigned Entries = BfaDualDieCfg.fwd_depth;
  localparam int unsigned HeadWait = 2 ** (StampWidth - 1) + 800;

  function new();
    min_checks = 40;
  endfunction

  virtual task body();
    bfa_axi_txn txns[$];

    // Table full, answers held at die B
    stall_answers(DieB, 1);
    for (int entry = 0; entry < int'(Entries); entry++) begin
      txns.push_back(post(DieA, 10 + entry, DieB, SyncAcquire, 10 + entry, entry % 4));
      @(negedge env.link.clk);
    end
    wait_cycles(2 * int'(env.link.latency) + 40);

    // Masked heads at ports 2 and 0
    txns.push_back(post(DieA, 31, DieB, SyncAcquire, 31, 2));
    wait_cycles(100);
    txns.push_back(post(DieA, 30, DieB, SyncAcquire, 30, 0));
    wait_cycles(HeadWait);

    // Local backlog on ports 1 to 3, with the answers let through meanwhile
    for (int round = 0; round < 6; round++) begin
      for (int port = 1; port < 4; port++) begin
        int thread = 40 + 3 * round + port - 1;
        txns.push_back(post(DieA, thread, DieA, SyncAcquire, thread, port));
      end
      if (round == 1) env.link.rsp_stall[DieB] = 0;
      @(negedge env.link.clk);
    end
    wait_txns(txns);
    wait_cycles(2 * int'(env.link.latency) + 40);

    // Locks released
    for (int entry = 0; entry < int'(Entries); entry++) unlock(DieA, 10 + entry, DieB, 10 + entry);
    unlock(DieA, 30, DieB, 30);
    unlock(DieA, 31, DieB, 31);
    for (int thread = 40; thread < 58; thread++) unlock(DieA, thread, DieA, thread);
  endtask
endclass

// Bit-15 heads of die A wait at ports 0 and 1 past the age limit while die A's forward table is
// full, and die B lets one answer through at a time. Each freed entry goes to a capped head, in
// turn after the port that took the last one, so port 1 is not starved by port 0's next head. A
// local command on port 2 passes the masked heads meanwhile.
class dual_lane_capped_rotation extends dual_test;
  localparam int unsigned Entries = BfaDualDieCfg.fwd_depth;
  localparam int unsigned CapWait = 2 ** (StampWidth - 2) + 400;
  localparam int Rounds = 4;
  localparam int FirstThread = 20;

  function new();
    min_checks = 20;
  endfunction

  // Bit-15 commands of the rotation that die A's lane has taken, in order
  function void taken(ref int threads[$]);
    threads.delete();
    foreach (sync[DieA].model.accepted_log[position]) begin
      sync_command command = sync[DieA].model.accepted_log[position];
      if (command.forward && command.thread >= FirstThread &&
          command.thread < FirstThread + 2 * Rounds)
        threads.push_back(command.thread);
    end
  endfunction

  task automatic expect_taken(int round, int expected[$]);
    int seen[$];
    string seen_text = "";
    string wanted_text = "";
    taken(seen);
    foreach (seen[index]) seen_text = {seen_text, $sformatf(" %0d", seen[index])};
    foreach (expected[index]) wanted_text = {wanted_text, $sformatf(" %0d", expected[index])};
    bfa_report::check(
        seen_text == wanted_text, $sformatf(
        "round %0d: bit-15 commands taken:%s, expected%s", round, seen_text, wanted_text));
  endtask

  virtual task body();
    bfa_axi_txn txns[$];
    bfa_axi_txn local_txn;
    int expected[$];
    int head[2];
    int last_port = 1;

    sync[DieA].model.keep_log = 1;

    // Table full, answers held at die B
    stall_answers(DieB, 1);
    for (int entry = 0; entry < int'(Entries); entry++) begin
      txns.push_back(post(DieA, 10 + entry, DieB, SyncAcquire, 10 + entry, entry % 4));
      @(negedge env.link.clk);
    end
    wait_cycles(2 * int'(env.link.latency) + 40);

    // Bit-15 commands queued on ports 0 and 1, even threads on port 0
    for (int index = 0; index < 2 * Rounds; index++) begin
      int thread = FirstThread + index;
      txns.push_back(post(DieA, thread, DieB, SyncAcquire, thread, index % 2));
      @(negedge env.link.clk);
    end
    head = '{FirstThread, FirstThread + 1};

    for (int round = 0; round < Rounds; round++) begin
      wait_cycles(CapWait);

      // A local command passes the masked heads
      if (round == 0) begin
        local_txn = post(DieA, 50, DieA, SyncAcquire, 50, 2);
        wait_cycles(200);
        bfa_report::check(local_txn.done,
                          "local ACQUIRE on port 2 still waits behind masked heads");
      end

      // One entry freed, taken by the next capped port in turn
      pass_one_answer(DieB);
      last_port = 1 - last_port;
      expected.push_back(head[last_port]);
      head[last_port] += 2;
      wait_cycles(2 * int'(env.link.latency) + 40);
      expect_taken(round, expected);
    end

    // Answers let through
    stall_answers(DieB, 0);
    wait_txns(txns);
    env.die[DieA].axi[2].wait_done(local_txn);
    wait_cycles(2 * int'(env.link.latency) + 40);

    // Locks released
    for (int entry = 0; entry < int'(Entries); entry++) unlock(DieA, 10 + entry, DieB, 10 + entry);
    for (int index = 0; index < 2 * Rounds; index++)
      unlock(DieA, FirstThread + index, DieB, FirstThread + index);
    unlock(DieA, 50, DieA, 50);
  endtask
endclass

// Bit-15 status reads of die A in every cycle on all four ports while die B resets for 2 to 8
// cycles, again and again. Die B holds its answers before each reset, so the forward table is
// full and every port has reads waiting for an entry when the link goes down.
class dual_down_reads extends dual_test;
  localparam int Depth = 12;
  localparam int Rounds = 8;
  bit stop;  // a member for the same reason as in dual_double_reset
  int streams;
  int falls;

  function new();
    min_checks = 2000;
  endfunction

  // A read is offered at the port whenever fewer than Depth are open
  task automatic stream(int port);
    bfa_axi_manager manager = env.die[DieA].axi[port];
    streams++;
    fork
      begin
        while (!stop) begin
          while (manager.outstanding() < Depth) void'(post_read(DieA, $urandom_range(127), port));
          @(negedge env.link.clk);
        end
        manager.wait_idle();
        streams--;
      end
    join_none
  endtask

  // Reads of each port that wanted an entry and have none, after the model's last cycle
  function void count_waiting(ref int waiting[4]);
    foreach (waiting[port]) waiting[port] = 0;
    foreach (env.model.reads[DieA][index]) begin
      dual_forward item = env.model.reads[DieA][index];
      if (item.entry == null && !item.no_entry && item.ar_time < env.model.now)
        waiting[item.txn.port]++;
    end
  endfunction

  // The requester's clean-up settles the waiting reads in the cycle of the fall, so each fall is
  // checked against the counts of the cycle before
  task automatic watch();
    fork
      begin
        int previous[4];
        int waiting[4];
        bit was_up = 0;
        while (!stop) begin
          @(posedge env.link.clk);
          count_waiting(waiting);
          if (was_up && !env.model.link_up_now[DieA]) begin
            falls++;
            foreach (previous[port])
            bfa_report::check(previous[port] != 0, $sformatf(
                              "link of die A down from %0d with no read waiting at port %0d",
                              env.model.now + 1,
                              port
                              ));
          end
          was_up   = env.model.link_up_now[DieA];
          previous = waiting;
        end
      end
    join_none
  endtask

  virtual task body();
    for (int port = 0; port < 4; port++) stream(port);
    watch();
    for (int round = 0; round < Rounds; round++) begin
      wait_cycles($urandom_range(80, 20));

      // Table full, then a short reset of die B
      stall_answers(DieB, 1);
      wait_cycles(2 * int'(env.link.latency) + 30);
      reset_die(DieB, $urandom_range(8, 2));
      stall_answers(DieB, 0);
      env.wait_link_up();
    end
    wait_cycles(50);
    stop = 1;
    while (streams != 0) @(posedge env.link.clk);
    bfa_report::check(falls == Rounds, $sformatf(
                      "link of die A went down %0d times for %0d resets", falls, Rounds));
  endtask
endclass

// Die B held in reset while die A reads through bit 15. A read of port 1 alone is timed from its
// AR handshake to its R handshake, and then timed again while port 0 reads in every cycle. Both
// take the same number of cycles.
class dual_down_read_alone extends dual_test;
  localparam int Depth = 12;
  localparam int ResetCycles = 3000;
  localparam int BusyCycles = 1000;

  // Members, not locals of body(), for the same reason as in dual_double_reset
  bit stop;
  bit reading;
  bit beside_done;
  longint beside;

  function new();
    min_checks = 1000;
  endfunction

  task automatic timed_read(string what, output longint cycles);
    bfa_axi_txn txn = post_read(DieA, $urandom_range(127), 1);
    env.die[DieA].axi[1].wait_done(txn);
    cycles = txn.r_cycle[0] - txn.addr_cycle;
    bfa_report::check(txn.rdata[0] == '0 && txn.rresp[0] == RespOkay, $sformatf(
                      "%s: %s returned %032h with RRESP %0d, expected zero with OKAY",
                      what,
                      txn.describe(),
                      txn.rdata[0],
                      txn.rresp[0]
                      ));
  endtask

  virtual task body();
    bfa_axi_manager busy_port = env.die[DieA].axi[0];
    longint alone;
    int unsigned busy_reads;
    int waited = 0;
    foreach (env.die[DieA].axi[port]) env.die[DieA].axi[port].r_ready_percent = 100;

    running++;
    fork
      begin
        reset_die(DieB, ResetCycles);
        running--;
      end
    join_none
    while (env.model.link_up_now[DieA]) @(negedge env.link.clk);
    wait_cycles(10);

    // Port 1 alone
    timed_read("read alone", alone);

    // Port 1 beside port 0 reading in every cycle
    reading = 1;
    fork
      begin
        while (!stop) begin
          while (busy_port.outstanding() < Depth) void'(post_read(DieA, $urandom_range(127), 0));
          @(negedge env.link.clk);
        end
        busy_port.wait_idle();
        reading = 0;
      end
    join_none
    wait_cycles(10);
    busy_reads = busy_port.finished;
    fork
      begin
        timed_read("read beside port 0", beside);
        beside_done = 1;
      end
    join_none
    wait_cycles(BusyCycles);
    busy_reads = busy_port.finished - busy_reads;
    bfa_report::check(!env.model.link_up_now[DieA], "link of die A up again while port 0 reads");
    stop = 1;
    while ((reading || !beside_done) && waited < BusyCycles) begin
      @(posedge env.link.clk);
      waited++;
    end
    bfa_report::check(beside_done, $sformatf(
                      "read of port 1 not answered %0d cycles after port 0 stopped", BusyCycles));

    bfa_report::check(busy_reads >= BusyCycles / 2, $sformatf(
                      "port 0 finished only %0d reads in %0d cycles", busy_reads, BusyCycles));
    if (beside_done)
      bfa_report::check(
          beside == alone, $sformatf(
          "read of port 1 took %0d cycles from AR to R beside port 0, %0d alone", beside, alone));
    while (running != 0) @(posedge env.link.clk);
    env.wait_link_up();
  endtask
endclass

class dual_tests;
  static function dual_test create(string name);
    case (name)
      "dual_smoke": begin
        dual_smoke test = new();
        return test;
      end
      "dual_handoff_chain": begin
        dual_handoff_chain test = new();
        return test;
      end
      "dual_peer_modes": begin
        dual_peer_modes test = new();
        return test;
      end
      "dual_timeout_peer": begin
        dual_timeout_peer test = new();
        return test;
      end
      "dual_one_wait": begin
        dual_one_wait test = new();
        return test;
      end
      "dual_arrive_refused": begin
        dual_arrive_refused test = new();
        return test;
      end
      "dual_answer_state": begin
        dual_answer_state test = new();
        return test;
      end
      "dual_requester_reset": begin
        dual_requester_reset test = new();
        return test;
      end
      "dual_short_reset": begin
        dual_short_reset test = new();
        return test;
      end
      "dual_rsp_stall": begin
        dual_rsp_stall test = new();
        return test;
      end
      "dual_revoke_broadcast": begin
        dual_revoke_broadcast test = new();
        return test;
      end
      "dual_random": begin
        dual_random test = new();
        return test;
      end
      "dual_long_reset": begin
        dual_long_reset test = new();
        return test;
      end
      "dual_table_full_both": begin
        dual_table_full_both test = new();
        return test;
      end
      "dual_busy_answer_order": begin
        dual_busy_answer_order test = new();
        return test;
      end
      "dual_cleanup_remembered_wake": begin
        dual_cleanup_remembered_wake test = new();
        return test;
      end
      "dual_peer_holds": begin
        dual_peer_holds test = new();
        return test;
      end
      "dual_thread_edges": begin
        dual_thread_edges test = new();
        return test;
      end
      "dual_cleanup_s1_edges": begin
        dual_cleanup_s1_edges test = new();
        return test;
      end
      "dual_status_read_link_change": begin
        dual_status_read_link_change test = new();
        return test;
      end
      "dual_cleanup_unlinker": begin
        dual_cleanup_unlinker test = new();
        return test;
      end
      "dual_forward_cases": begin
        dual_forward_cases test = new();
        return test;
      end
      "dual_revoke_lane": begin
        dual_revoke_lane test = new();
        return test;
      end
      "dual_double_home_reset": begin
        dual_double_reset test = new(1);
        return test;
      end
      "dual_double_requester_reset": begin
        dual_double_reset test = new(0);
        return test;
      end
      "dual_lane_capped_rotation": begin
        dual_lane_capped_rotation test = new();
        return test;
      end
      "dual_lane_stamp_wrap": begin
        dual_lane_stamp_wrap test = new();
        return test;
      end
      "dual_down_reads": begin
        dual_down_reads test = new();
        return test;
      end
      "dual_down_read_alone": begin
        dual_down_read_alone test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
