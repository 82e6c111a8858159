// A two-beat AtomicCompare and a plain write meet on one line, the write arriving at every
// offset from a few cycles ahead of the compare's address to well after its second beat
class bfa_compare_write_race extends bfa_mem_test;
  function new();
    min_checks = 300;
  endfunction

  virtual task run(bfa_env env);
    int round = 0;
    env.set_backpressure(100, 0);
    env.home.latency = 16;
    for (int delta = -4; delta <= 12; delta++) begin
      for (int placement = 0; placement < 4; placement++) begin
        bit wrap = placement[0];
        bit other_half = placement[1];
        bit [AddrWidth-1:0] line_addr = atomic_address('hD_0000 + 64 * (round % 24));
        bit [AddrWidth-1:0] compare_addr = line_addr + (wrap ? 'h30 : 'h20);
        beat_data_t known[$];
        bit [1:0] resp;
        bfa_axi_txn compare;
        bfa_axi_txn write;
        round++;

        // The line holds known data, so that about half the compares succeed
        for (int beat = 0; beat < 4; beat++) known.push_back(bfa_traffic::random_beat());
        env.axi[2].write(line_addr, known, resp);
        compare = env.axi[0].make_atomic(
            AtopCompare,
            compare_addr,
            3'd4,
            '{
                $urandom_range(1) == 1 ? known[wrap?3 : 2] : bfa_traffic::random_beat(),
                bfa_traffic::random_beat()
            },
            wrap ? BurstWrap : BurstIncr
        );
        compare.data_delay = '{0, $urandom_range(3)};
        write = env.axi[1].make_write(line_addr + (other_half ? 'h0 : 'h20),
                                      '{bfa_traffic::random_beat()});

        fork
          begin
            if (delta < 0) env.wait_cycles(-delta);
            env.axi[0].send(compare);
          end
          begin
            if (delta > 0) env.wait_cycles(delta);
            env.axi[1].send(write);
          end
        join
        env.axi[0].wait_done(compare);
        env.axi[1].wait_done(write);
      end
    end
    env.finish();
  endtask
endclass

// Operations queue on a line that misses, and the home snoops the line a few cycles after the
// COMP_ACK of its fill, so the snoop lands while the tracker entry replays the rest
class bfa_snoop_between_ops extends bfa_mem_test;
  function new();
    min_checks = 300;
  endfunction

  virtual task run(bfa_env env);
    int round = 0;
    env.set_backpressure(100, 0);
    env.home.latency = 24;
    for (int delay = 0; delay < 6; delay++) begin
      for (int queued = 2; queued <= 8; queued += 2) begin
        bit [AddrWidth-1:0] line_addr = atomic_address('hE_0000 + 64 * round);
        line_addr_t line = line_addr[AddrWidth-1:LineOffsetWidth];
        bfa_axi_txn txns[$];
        bfa_home_snoop snoop;
        round++;

        snoop = env.home.snoop_after_comp_ack(line, (round % 2 == 1) ? SnpShared : SnpInvalidate,
                                              delay);
        for (int index = 0; index < queued; index++) begin
          int port = index % 4;
          bfa_axi_txn txn = env.axi[port].make_atomic(
              {
                AtopLoad, 1'b0, AtomicAdd
              },
              line_addr + AddrWidth'(8 * index),
              3'd3,
              '{bfa_traffic::random_beat()}
          );
          env.axi[port].send(txn);
          txns.push_back(txn);
        end
        foreach (txns[index]) env.axi[txns[index].port].wait_done(txns[index]);
        while (!env.home.snoop_done(snoop)) @(posedge env.unit.clk);
      end
    end
    env.finish();
  endtask
endclass

// Writes to write-through lines while the home holds req back and snoops the same lines, so
// WRITE_CLEANs wait in req while a snoop of their line is answered
class bfa_write_clean_snoop extends bfa_mem_test;
  bit stop;

  function new();
    min_checks = 400;
  endfunction

  virtual task run(bfa_env env);
    bfa_traffic traffic = new(env.model, 4, 0, 20);
    traffic.read_weight = 10;
    traffic.write_weight = 50;
    traffic.refused_weight = 0;
    env.set_backpressure(100, 0);
    env.home.latency = 12;
    env.home.req_ready_percent = 25;
    env.set_page_mode(20, 1);
    env.set_page_mode(21, 1);
    env.set_page_mode(22, 1);
    fork
      random_port(env, 0, traffic, 300, 8);
      random_port(env, 1, traffic, 300, 8);
      while (!stop) begin
        line_addr_t line = traffic.hot_lines[$urandom_range(traffic.hot_lines.size()-1)];
        bfa_home_snoop snoop = env.home.request_snoop(
            line, $urandom_range(1) == 1 ? SnpShared : SnpInvalidate
        );
        while (!env.home.snoop_done(snoop) && !stop) @(posedge env.unit.clk);
        env.wait_cycles($urandom_range(6));
      end
      begin
        while (env.axi[0].issued < 300 || env.axi[1].issued < 300) @(posedge env.unit.clk);
        env.axi[0].wait_idle();
        env.axi[1].wait_idle();
        stop = 1;
      end
    join
    env.finish();
  endtask
endclass

// Primary misses only, with COMP_ACK held back on ack, so a freed tracker number goes out in a
// new ACQUIRE_UNIQUE before the COMP_ACK of its previous use
class bfa_tracker_reuse extends bfa_mem_test;
  function new();
    min_checks = 400;
  endfunction

  virtual task run(bfa_env env);
    bfa_traffic traffic = new(env.model, 0, 256, 24);
    traffic.hot_percent = 0;
    traffic.refused_weight = 0;
    env.set_backpressure(100, 0);
    env.home.latency = 6;
    env.home.ack_ready_percent = 15;
    fork
      random_port(env, 0, traffic, 250, 16);
      random_port(env, 1, traffic, 250, 16);
      random_port(env, 2, traffic, 250, 16);
      random_port(env, 3, traffic, 250, 16);
    join
    env.finish();
  endtask
endclass

// Write bursts to lines the unit does not hold, with their W beats back to back, so two beats
// of one line reach the dispatcher in consecutive cycles. They make one primary miss and one
// join, so the home sees exactly one ACQUIRE_UNIQUE for each burst.
class bfa_burst_to_missing_line extends bfa_mem_test;
  function new();
    min_checks = 100;
  endfunction

  virtual task run(bfa_env env);
    env.set_backpressure(100, 0);
    for (int round = 0; round < 24; round++) begin
      int port = round % 4;
      int beats = 2 + round % 3;
      bit [AddrWidth-1:0] line_addr = atomic_address('hF_0000 + 64 * round);
      int word = round / 3 % (5 - beats);
      bit [AddrWidth-1:0] start = line_addr + AddrWidth'(16 * word);
      beat_data_t data[$];
      bit [1:0] resp;
      int unsigned acquires = env.home.acquires;
      bfa_axi_txn txn;
      for (int beat = 0; beat < beats; beat++) data.push_back(bfa_traffic::random_beat());
      txn = env.axi[port].make_write(start, data);
      txn.addr_delay = 0;
      txn.data_delay = '{};
      for (int beat = 0; beat < beats; beat++) txn.data_delay.push_back(0);
      env.axi[port].send(txn);
      env.axi[port].wait_done(txn);
      bfa_report::check(env.home.acquires == acquires + 1, $sformatf(
                        "burst of %0d beats to missing line %011h: %0d ACQUIRE_UNIQUE, expected 1",
                        beats,
                        line_addr,
                        env.home.acquires - acquires
                        ));
    end
    env.finish();
  endtask
endclass

// Sync cases that random work rarely reaches: commands from a thread asleep on a barrier,
// hand-offs past two or three expired nodes in every mode, acquires and releases while expired
// nodes are still linked, and a rejected command whose status write meets a TIMEOUT wake
class sync_cover_cases extends sync_test;
  function new();
    min_checks = 200;
    required_races = '{
        "release_with_own_node_linked",
        "granted_past_expired_nodes",
        "granted_as_walk_ended",
        "expired_reader_left_with_run",
        "wake_over_write"
    };
  endfunction

  virtual task body(bfa_env env);
    exact_ports();
    waiting_thread_commands();
    few_skips(LockFifo, 2);
    few_skips(LockPriority, 3);
    few_skips(LockReaderWriter, 2);
    for (int offset = 0; offset < 8; offset++) walk_end(offset);
    reader_run_with_expired();
    for (int offset = -6; offset <= 2; offset++) wake_over_write(offset);
  endtask

  task automatic arrive_async(int thread, int barrier);
    running++;
    fork
      begin
        bfa_status_t value;
        bit lost;
        sync.threads[thread].arrive(barrier, value, lost);
        running--;
      end
    join_none
  endtask

  task automatic wait_waiting(int thread);
    int waited = 0;
    while (!sync.model.waiting[thread] && waited < 1000) begin
      @(posedge sync.probe.clk);
      waited++;
    end
    bfa_report::check(sync.model.waiting[thread], $sformatf("thread %0d never waited", thread));
  endtask

  // ACQUIRE and ACQUIRE_SHARED from a thread that waits on a barrier, so no node of its own holds
  // them at S0
  task automatic waiting_thread_commands();
    sync.set_barrier(10, 1, 0, 2);
    sync.set_lock_mode(61, LockReaderWriter);
    arrive_async(40, 10);
    wait_waiting(40);
    sync.raw_command(40, SyncAcquire, 60);
    sync.raw_command(40, SyncAcquireShared, 61);
    sync.raw_command(40, SyncRelease, 60);
    arrive_async(41, 10);
    wait_running();
  endtask

  // Low-numbered nodes that expire first keep the unlinker busy, so the nodes expiring two cycles
  // later stay linked for a release to walk past
  task automatic few_skips(bfa_lock_mode_e mode, int expired_count);
    int lock = 70 + int'(mode);
    int holder = 30;
    int live = 34;
    sync_time_t deadline = now() + 300;
    if (mode != LockFifo) sync.set_lock_mode(lock, mode);
    unlinker_backlog(80, 100, 0, 24, deadline - 2);
    acquire_check(holder, lock, StatusGranted);
    for (int index = 0; index < expired_count; index++) waiter(31 + index, lock, 0, deadline, 0, 0);
    waiter(live, lock, 0, NoDeadline, 0, 2);

    // The owner of an expired node releases what it holds while that node is still linked
    acquire_check(50, 90, StatusGranted);
    waiter(51, 90, 0, NoDeadline, 0, 0);
    acquire_check(53, 92, StatusGranted);
    waiter(50, 92, 0, deadline, 0, 0);

    wait_for_cycle(deadline + 4);
    release_thread(holder);
    release_thread(50);
    wait_running();
    release_thread(53);
    sync.wait_settled();
  endtask

  // Every queued node has expired, so the walk ends with the lock free, and an acquire lands at
  // or near the cycle in which it ends
  task automatic walk_end(int offset);
    int lock = 94;
    sync_time_t deadline = now() + 300;
    unlinker_backlog(80, 100, 0, 24, deadline - 2);
    acquire_check(30, lock, StatusGranted);
    waiter(31, lock, 0, deadline, 0, 0);
    waiter(32, lock, 0, deadline, 0, 0);
    wait_for_cycle(deadline + 4);
    void'(sync.post(30, SyncRelease, lock));
    sync.threads[30].held_lock = -1;
    sync.board.unclaim(30, lock);
    if (offset > 0) wait_for_cycle(deadline + 4 + sync_time_t'(offset));
    acquire_check(33, lock, StatusGranted);
    release_thread(33);
    wait_running();
    sync.wait_settled();
  endtask

  // A reader run on a reader-writer lock holds a live and an expired member
  task automatic reader_run_with_expired();
    int lock = 96;
    sync_time_t deadline = now() + 300;
    sync.set_lock_mode(lock, LockReaderWriter);
    unlinker_backlog(80, 100, 0, 24, deadline - 2);
    acquire_check(30, lock, StatusGranted);
    waiter(31, lock, 1, NoDeadline, 0, 2);
    waiter(32, lock, 1, deadline, 0, 0);
    waiter(33, lock, 1, NoDeadline, 0, 2);
    wait_for_cycle(deadline + 4);
    release_thread(30);
    wait_running();
    sync.wait_settled();
  endtask

  // A RELEASE from a thread that waits is rejected, and its status write lands near the
  // thread's TIMEOUT wake
  task automatic wake_over_write(int offset);
    int lock = 98;
    int thread = 45;
    sync_time_t deadline = now() + 200;
    acquire_check(30, lock, StatusGranted);
    waiter(thread, lock, 0, deadline, 0, 0);
    wait_for_cycle(deadline - 1 + sync_time_t'(offset));
    void'(sync.post(thread, SyncRelease, lock));
    wait_running();
    release_thread(30);
    sync.wait_settled();
  endtask
endclass

// APB transfers at offsets that are not word aligned, and a rejected sync command whose error
// capture meets that of an unmapped APB transfer in one cycle
class sync_error_collisions extends sync_test;
  function new();
    min_checks = 50;
  endfunction

  virtual task body(bfa_env env);
    bit [31:0] data;
    bit error;
    exact_ports();
    for (int offset = 1; offset < 4; offset++) begin
      bit [15:0] address = RegErrEnable + 16'(offset);
      sync.apb_read(address, data, error);
      bfa_report::check(error, $sformatf("APB read of %04h not refused", address));
      sync.apb_write(address, 32'h7, error);
      bfa_report::check(error, $sformatf("APB write of %04h not refused", address));
    end

    for (int delay = 0; delay < 8; delay++) begin
      fork
        void'(sync.post(60 + delay, SyncRelease, 100 + delay));
        begin
          repeat (delay) @(posedge sync.probe.clk);
          sync.apb_read(16'(RegErrEnable + 2), data, error);
        end
      join
      sync.wait_settled();
    end
  endtask
endclass

// A timed barrier of one closes while APB writes its release time. The first access cycle of
// the BarrierReleaseHigh write falls from several cycles before the closing ARRIVE's acceptance
// to past its release, with the new time later than a + 3 and earlier than it. Then two episodes
// of a timed barrier of one close in consecutive cycles or a few apart, so the second uses the
// release time that the first advanced by P.
class sync_release_write_at_close extends sync_test;
  int unsigned cases[string];

  function new();
    min_checks = 120;
  endfunction

  function void count_case(string name);
    if (cases.exists(name)) cases[name]++;
    else cases[name] = 1;
  endfunction

  function sync_time_t accepted_at(int thread, bfa_sync_kind_e kind, int index);
    sync_time_t found = '1;
    foreach (sync.model.accepted_log[position]) begin
      sync_command command = sync.model.accepted_log[position];
      if (command.thread == thread && command.kind == kind && command.index == index)
        found = command.accept_time;
    end
    return found;
  endfunction

  virtual task body(bfa_env env);
    string text = "";
    exact_ports();
    sync.model.keep_log = 1;
    for (int later = 0; later < 2; later++) begin
      for (int offset = -2; offset <= 9; offset++)
      close_with_write(later * 12 + offset + 2, later, offset);
    end
    for (int ahead = 0; ahead < 2; ahead++) begin
      for (int gap = 0; gap < 4; gap++) consecutive_closes(ahead * 4 + gap, ahead, gap);
    end
    foreach (cases[name]) text = {text, $sformatf(" %s=%0d,", name, cases[name])};
    bfa_report::figure($sformatf("release writes:%s", text));
    bfa_report::check(cases.exists("written in the cycle before the closing ARRIVE"),
                      "no release time written in the cycle before the closing ARRIVE");
    bfa_report::check(cases.exists("refused by the closing ARRIVE"),
                      "no release write refused by the closing ARRIVE");
    bfa_report::check(cases.exists("closes in consecutive cycles"),
                      "no two episodes closed in consecutive cycles");
  endtask

  // Two threads arrive with senses 0 and 1 from ports 0 and 1, the second `gap` cycles later
  task automatic consecutive_closes(int round, int ahead, int gap);
    int barrier = 44 + round;
    int first = 84 + 2 * round;
    int second = 85 + 2 * round;
    sync_time_t release_time = ahead != 0 ? now() + 100 : 0;
    sync_time_t period = ahead != 0 ? sync_time_t'(round) + 3 : 0;
    sync_time_t first_arrival;
    sync_time_t second_arrival;
    sync_time_t first_due;
    sync_time_t second_due;
    bfa_axi_txn first_txn;
    bfa_axi_txn second_txn;

    sync.set_barrier(barrier, 1, 1, 1, release_time, period);
    @(negedge sync.probe.clk);
    first_txn = sync.post(first, SyncArrive, barrier, NoDeadline, 0, 0, 0);
    if (gap > 0) repeat (gap) @(negedge sync.probe.clk);
    second_txn = sync.post(second, SyncArrive, barrier, NoDeadline, 0, 1, 1);
    sync.env.axi[0].wait_done(first_txn);
    sync.env.axi[1].wait_done(second_txn);
    sync.wait_settled();

    first_arrival = accepted_at(first, SyncArrive, barrier);
    second_arrival = accepted_at(second, SyncArrive, barrier);
    first_due = release_time > first_arrival + 3 ? release_time : first_arrival + 3;
    second_due = release_time + period > second_arrival + 3 ? release_time + period : second_arrival + 3;
    bfa_report::check(sync.threads[first].last_wake == first_due, $sformatf(
                      "barrier %0d: first episode woke at %0d, expected %0d",
                      barrier,
                      sync.threads[first].last_wake,
                      first_due
                      ));
    bfa_report::check(sync.threads[second].last_wake == second_due, $sformatf(
                      "barrier %0d: second episode woke at %0d, expected %0d",
                      barrier,
                      sync.threads[second].last_wake,
                      second_due
                      ));
    if (second_arrival == first_arrival + 1) count_case("closes in consecutive cycles");
  endtask

  task automatic close_with_write(int round, int later, int offset);
    int barrier = 20 + round;
    int thread = 60 + round;
    sync_time_t old_release;
    sync_time_t new_release;
    sync_time_t setup;
    sync_time_t access;
    sync_time_t arrival;
    sync_time_t used;
    sync_time_t due;
    bfa_status_t value;
    bit lost;
    bit error;

    // The outcome tells which R the episode used: a + 3 against a time well ahead
    if (later != 0) begin
      old_release = 0;
      new_release = now() + 120;
    end else begin
      old_release = now() + 120;
      new_release = 16;
    end
    sync.set_barrier(barrier, 1, 1, 1, old_release, sync_time_t'(round) + 5);
    sync.apb_write(sync.barrier_reg(barrier, RegBarrierReleaseLow), new_release[31:0], error);
    bfa_report::check(!error, $sformatf("barrier %0d: staging write refused", barrier));

    @(negedge sync.probe.clk);
    fork
      begin
        if (offset < 0) repeat (-offset) @(negedge sync.probe.clk);
        sync.threads[thread].arrive(barrier, value, lost);
      end
      begin
        if (offset > 0) repeat (offset) @(negedge sync.probe.clk);
        setup = now();
        sync.apb_write(sync.barrier_reg(barrier, RegBarrierReleaseHigh), new_release[63:32], error);
      end
    join

    // The write takes effect at the end of its first access cycle, so an ARRIVE accepted from
    // the next cycle on uses the new R. From its acceptance to the release the barrier is busy.
    access = setup + 1;
    arrival = accepted_at(thread, SyncArrive, barrier);
    used = access < arrival ? new_release : old_release;
    due = used > arrival + 3 ? used : arrival + 3;
    bfa_report::check(
        !lost && value.state == StatusReleased, $sformatf(
        "thread %0d at barrier %0d: %s", thread, barrier, sync_model::status_text(value)));
    bfa_report::check(sync.threads[thread].last_wake == due, $sformatf(
                      "barrier %0d: wake at %0d, expected %0d (write access %0d, ARRIVE %0d)",
                      barrier,
                      sync.threads[thread].last_wake,
                      due,
                      access,
                      arrival
                      ));
    bfa_report::check(error == (access >= arrival && access < due), $sformatf(
                      "barrier %0d: release write at %0d %s, ARRIVE at %0d, release at %0d",
                      barrier,
                      access,
                      choose(
                          error, "refused", "taken"
                      ),
                      arrival,
                      due
                      ));
    if (access + 1 == arrival && !error)
      count_case("written in the cycle before the closing ARRIVE");
    if (access == arrival && error) count_case("refused by the closing ARRIVE");
    if (access < arrival && !error) count_case("written before the ARRIVE");
    if (access > arrival && error) count_case("refused while the release is pending");
    if (access >= due && !error) count_case("written from the release on");
    sync.wait_settled();
  endtask
endclass

// On a priority lock with expired nodes queued, a waiter is queued ahead of the node that a
// running hand-off visits next, from the cycle of the walk's first visit to five visits later,
// at the head or behind the expired nodes of a higher level. Then two waiters are queued ahead
// of the walk in consecutive cycles.
class sync_walk_insert extends sync_test;
  int unsigned gaps[int];

  function new();
    min_checks = 150;
    required_races = '{"inserted_ahead_of_walk", "queued_during_walk"};
  endfunction

  virtual task body(bfa_env env);
    string text = "";
    exact_ports();
    sync.model.keep_log = 1;
    for (int middle = 0; middle < 2; middle++) begin
      for (int delay = 0; delay <= 6; delay++)
      insert_during_walk(middle * 7 + delay, middle, delay);
    end
    foreach (gaps[gap]) text = {text, $sformatf(" %0d=%0d,", gap, gaps[gap])};
    bfa_report::figure($sformatf(
                       "insertions by cycles from the release's acceptance to their S1:%s", text));
    for (int gap = 2; gap <= 6; gap++)
      bfa_report::check(gaps.exists(gap), $sformatf(
                        "no insertion whose S1 came %0d cycles after the release", gap));
    for (int pattern = 0; pattern < 3; pattern++) begin
      for (int delay = 0; delay <= 4; delay++) double_insert(pattern * 5 + delay, pattern, delay);
    end
  endtask

  task automatic insert_during_walk(int round, int middle, int delay);
    int lock = 140 + round;
    int inserted = 50;
    bit [1:0] level = middle != 0 ? 2'd2 : 2'd3;
    sync_time_t deadline;
    sync_time_t release_time = '1;
    sync_time_t acquire_time = '1;
    bfa_axi_txn release_txn;

    sync.set_lock_mode(lock, LockPriority);
    acquire_check(40, lock, StatusGranted);
    deadline = now() + 300;

    // Six nodes that expire together, the first two a level above the new waiter in the middle
    // case, and a live node behind them
    for (int index = 0; index < 6; index++)
      waiter(120 + index, lock, 0, deadline, (middle != 0 && index < 2) ? 2'd3 : 2'd1, 0);
    waiter(127, lock, 0, NoDeadline, 0, 2);
    unlinker_backlog(32, 41, 10, 30, deadline - 1);
    wait_for_cycle(deadline + 2);

    sync.threads[40].held_lock = -1;
    sync.board.unclaim(40, lock);
    release_txn = sync.post(40, SyncRelease, lock);
    if (delay > 0) repeat (delay) @(negedge sync.probe.clk);
    waiter(inserted, lock, 0, NoDeadline, level, 2);
    wait_running();
    expect_order($sformatf("lock %0d, insertion %0d cycles after the release", lock, delay),
                 '{inserted, 127});

    foreach (sync.model.accepted_log[position]) begin
      sync_command command = sync.model.accepted_log[position];
      if (command.txn == release_txn) release_time = command.accept_time;
      if (command.thread == inserted && command.kind == SyncAcquire && command.index == lock)
        acquire_time = command.accept_time;
    end
    if (release_time != '1 && acquire_time != '1) begin
      int gap = int'(acquire_time + 1 - release_time);
      if (gaps.exists(gap)) gaps[gap]++;
      else gaps[gap] = 1;
    end
    sync.wait_settled();
  endtask

  // Two waiters queued ahead of a running walk by S1 in consecutive cycles, the second behind
  // the first or ahead of it
  task automatic double_insert(int round, int pattern, int delay);
    bit [1:0] first_level[3] = '{2'd3, 2'd3, 2'd2};
    bit [1:0] second_level[3] = '{2'd3, 2'd2, 2'd3};
    int lock = 160 + round;
    sync_time_t deadline;
    sync.set_lock_mode(lock, LockPriority);
    acquire_check(40, lock, StatusGranted);
    deadline = now() + 300;
    for (int index = 0; index < 6; index++) waiter(120 + index, lock, 0, deadline, 2'd1, 0);
    waiter(127, lock, 0, NoDeadline, 0, 2);
    unlinker_backlog(32, 41, 10, 30, deadline - 1);
    wait_for_cycle(deadline + 2);
    sync.threads[40].held_lock = -1;
    sync.board.unclaim(40, lock);
    void'(sync.post(40, SyncRelease, lock));
    if (delay > 0) repeat (delay) @(negedge sync.probe.clk);
    waiter_async(50, lock, 0, NoDeadline, first_level[pattern], 2);
    waiter_async(51, lock, 0, NoDeadline, second_level[pattern], 2);
    wait_running();
    sync.wait_settled();
    order.delete();
  endtask
endclass

// Waiters that join a running walk elsewhere than ahead of it: at the tail of a queue of
// expired nodes in every mode, at the tail of a walk that the unlinker started, and in random
// rounds that vary the queue, the mode, up to three joining waiters and a second walk on
// another lock
class sync_walk_join extends sync_walk_insert;
  int rounds = 8;

  function new();
    min_checks = 150;
    required_races = '{"queued_during_walk", "unlinker_started_handoff"};
  endfunction

  virtual task body(bfa_env env);
    int latency;
    exact_ports();
    sync.model.keep_log = 1;
    for (int mode = 0; mode < 4; mode++) begin
      for (int delay = 0; delay <= 5; delay++) join_at_tail(mode * 6 + delay, mode, delay);
    end
    measure_latency(5, 19, latency);
    for (int reader = 0; reader < 2; reader++) begin
      for (int offset = -2; offset <= 4; offset++)
      join_unlinker_walk(reader * 7 + offset + 2, reader, offset, latency);
    end
    void'($value$plusargs("rounds=%d", rounds));
    for (int round = 0; round < rounds; round++) random_walk(round);
  endtask

  // Reader 70 holds a reader-writer lock. In cycle D the unlinker removes expired writer 71 from
  // the head and starts a walk, whose first visit skips expired reader 72 at D + 1. A writer or
  // a reader joins at the tail with its S1 from D - 2 to D + 4.
  task automatic join_unlinker_walk(int round, int reader, int offset, int latency);
    int lock = 200 + round;
    sync_time_t deadline;
    sync.set_lock_mode(lock, LockReaderWriter);
    acquire_check(70, lock, StatusGranted, 1);
    deadline = now() + 120;
    waiter(71, lock, 0, deadline, 0, 0);
    waiter(72, lock, 1, deadline, 0, 0);
    wait_for_cycle(deadline + sync_time_t'(offset) - sync_time_t'(latency) - 1);
    waiter_async(74, lock, reader != 0, NoDeadline, 0, 2);
    wait_for_cycle(deadline + 12);
    release_thread(70);
    wait_running();
    sync.wait_settled();
    order.delete();
  endtask

  // Every queued node has expired, so the walk would end at the tail, and a waiter joins at the
  // tail (at level 0 on a priority lock) from the first visit to after the last. The fourth kind
  // joins a priority lock at the head instead.
  task automatic join_at_tail(int round, int mode_index, int delay);
    bfa_lock_mode_e modes[4] = '{LockFifo, LockPriority, LockReaderWriter, LockPriority};
    bfa_lock_mode_e mode = modes[mode_index];
    bit [1:0] level = mode_index == 3 ? 2'd3 : 2'd0;
    int lock = 120 + round;
    sync_time_t deadline;
    if (mode != LockFifo) sync.set_lock_mode(lock, mode);
    acquire_check(40, lock, StatusGranted);
    deadline = now() + 120;
    for (int index = 0; index < 3; index++) waiter(112 + index, lock, 0, deadline, 2'd1, 0);
    unlinker_backlog(32, 41, 10, 24, deadline - 1);
    wait_for_cycle(deadline + 2);
    sync.threads[40].held_lock = -1;
    sync.board.unclaim(40, lock);
    void'(sync.post(40, SyncRelease, lock));
    if (delay > 0) repeat (delay) @(negedge sync.probe.clk);
    waiter_async(50, lock, 0, NoDeadline, level, 2);
    wait_running();
    sync.wait_settled();
    order.delete();
  endtask

  // Expired nodes 112 to 119 of random levels and kinds, perhaps a live node, a release, and up
  // to three waiters queued from the release's first visit on, the order left to the model
  task automatic random_walk(int round);
    int lock = 180 + round;
    int other = 240 + round % 8;
    int expired_count = $urandom_range(8, 1);
    int joining = $urandom_range(3, 1);
    bit second_walk = $urandom_range(1) == 1;
    bfa_lock_mode_e mode;
    sync_time_t deadline;
    int pick = $urandom_range(5);
    mode = pick < 4 ? LockPriority : (pick == 4 ? LockFifo : LockReaderWriter);

    if (mode != LockFifo) sync.set_lock_mode(lock, mode);
    acquire_check(40, lock, StatusGranted);
    if (second_walk) acquire_check(42, other, StatusGranted);
    deadline = now() + 200;
    for (int index = 0; index < expired_count; index++)
      waiter(112 + index, lock, mode == LockReaderWriter && $urandom_range(1) == 1, deadline,
             2'($urandom_range(3)), 0);
    if ($urandom_range(3) != 0)
      waiter(127, lock, mode == LockReaderWriter && $urandom_range(1) == 1, NoDeadline,
             2'($urandom_range(3)), 2);
    if (second_walk)
      for (int index = 0; index < 4; index++) waiter(100 + index, other, 0, deadline, 0, 0);
    unlinker_backlog(32, 41, 10, 24, deadline - 1);
    wait_for_cycle(deadline + 2);

    sync.threads[40].held_lock = -1;
    sync.board.unclaim(40, lock);
    void'(sync.post(40, SyncRelease, lock));
    if (second_walk) begin
      sync.threads[42].held_lock = -1;
      sync.board.unclaim(42, other);
      void'(sync.post(42, SyncRelease, other));
    end
    for (int index = 0; index < joining; index++) begin
      repeat ($urandom_range(3)) @(negedge sync.probe.clk);
      waiter_async(50 + index, lock, mode == LockReaderWriter && $urandom_range(1) == 1, NoDeadline,
                   2'($urandom_range(3)), 2);
    end
    wait_running();
    sync.wait_settled();
    order.delete();
  endtask
endclass

// Waiters queued around the visit that ends a walk with a grant: at the head of a priority lock
// from three visits before the granting one to two after it, and at the tail in every mode from
// the first visit to two after the grant
class sync_walk_end extends sync_test;
  function new();
    min_checks = 150;
    required_races = '{"inserted_ahead_of_walk", "queued_during_walk"};
  endfunction

  virtual task body(bfa_env env);
    exact_ports();
    for (int delay = 4; delay <= 9; delay++) join_near_grant(delay - 4, 3, delay);
    for (int mode = 0; mode < 3; mode++) begin
      for (int delay = 1; delay <= 6; delay++) join_near_grant(6 + mode * 6 + delay, mode, delay);
    end
  endtask

  // Expired nodes 112 onwards and live node 127 behind them, so the walk grants 127 at its last
  // visit. Kind 3 joins a priority lock at the head behind six expired nodes, the others join
  // at the tail behind three.
  task automatic join_near_grant(int round, int kind, int delay);
    bfa_lock_mode_e modes[4] = '{LockFifo, LockPriority, LockReaderWriter, LockPriority};
    bfa_lock_mode_e mode = modes[kind];
    int expired_count = kind == 3 ? 6 : 3;
    int lock = 100 + round;
    sync_time_t deadline;
    if (mode != LockFifo) sync.set_lock_mode(lock, mode);
    acquire_check(40, lock, StatusGranted);
    deadline = now() + 200;
    for (int index = 0; index < expired_count; index++)
      waiter(112 + index, lock, 0, deadline, 2'd1, 0);
    waiter(127, lock, 0, NoDeadline, 2'd1, 2);
    unlinker_backlog(32, 41, 10, 24, deadline - 1);
    wait_for_cycle(deadline + 2);
    sync.threads[40].held_lock = -1;
    sync.board.unclaim(40, lock);
    void'(sync.post(40, SyncRelease, lock));
    if (delay > 0) repeat (delay) @(negedge sync.probe.clk);
    waiter_async(50, lock, 0, NoDeadline, kind == 3 ? 2'd3 : 2'd0, 2);
    wait_running();
    sync.wait_settled();
    order.delete();
  endtask
endclass

// Sync design-review cases that random work reaches rarely: a reader's RELEASE in the cycle in
// which a walk started by the unlinker stops at a writer (DR-30), BarrierState read in the cycle
// after an ARRIVE and in its release cycle (DR-36), error registers read right after a refused
// transfer (DR-37), and a barrier write whose first access cycle meets an ARRIVE held behind its
// thread's acquire (DR-35)
class sync_review_cases extends sync_test;
  function new();
    min_checks = 150;
    required_races = '{
        "release_as_walk_ended",
        "barrier_state_read_after_arrive",
        "barrier_state_read_at_release",
        "error_read_after_refusal",
        "held at S0 (own acquire in S1)",
        "barrier_write_busy_by_held_arrive"
    };
  endfunction

  virtual task body(bfa_env env);
    int latency;
    exact_ports();
    measure_latency(5, 19, latency);
    for (int offset = -2; offset <= 2; offset++) release_at_walk_end(offset, latency);
    for (int phase = 0; phase < 3; phase++) state_reads(phase);
    error_reads();
    for (int delay = 2; delay <= 8; delay++) write_at_held_arrive(delay);
  endtask

  // Reader 70 holds the lock. The unlinker removes expired writer 71 from the head in cycle D and
  // starts a walk, which skips expired reader 72 at D + 1 and stops at live writer 73 at D + 2.
  // The reader's RELEASE reaches S1 from D + 1 to D + 5.
  task automatic release_at_walk_end(int offset, int latency);
    int lock = 152 + offset;
    sync_time_t deadline;
    sync.set_lock_mode(lock, LockReaderWriter);
    acquire_check(70, lock, StatusGranted, 1);
    deadline = now() + 200;
    waiter(71, lock, 0, deadline, 0, 0);
    waiter(72, lock, 1, deadline, 0, 0);
    waiter(73, lock, 0, NoDeadline, 0, 2);
    wait_for_cycle(deadline + 1 + sync_time_t'(offset) - sync_time_t'(latency));
    sync.threads[70].held_lock = -1;
    sync.board.unclaim(70, lock);
    void'(sync.post(70, SyncRelease, lock));
    wait_running();
    sync.wait_settled();
  endtask

  // Back-to-back reads of BarrierState, one read every three cycles, started in three phases
  // against a counting barrier of one
  task automatic state_reads(int phase);
    int barrier = 50 + phase;
    int thread = 90 + phase;
    sync.set_barrier(barrier, 1, 0, 1);
    @(negedge sync.probe.clk);
    fork
      begin
        bfa_status_t value;
        bit lost;
        sync.threads[thread].arrive(barrier, value, lost);
        bfa_report::check(
            !lost && value.state == StatusReleased, $sformatf(
            "thread %0d at barrier %0d: %s", thread, barrier, sync_model::status_text(value)));
      end
      begin
        bit [31:0] data;
        bit error;
        repeat (phase) @(negedge sync.probe.clk);
        for (int read = 0; read < 4; read++)
        sync.apb_read(sync.barrier_reg(barrier, RegBarrierState), data, error);
      end
    join
    sync.wait_settled();
  endtask

  // Each error register read in the transfer right behind a refused write
  task automatic error_reads();
    bit [15:0] registers[3] = '{RegErrStatus, RegErrCount, RegErrInfo};
    foreach (registers[index]) begin
      bit [31:0] data;
      bit error;
      sync.apb_write(RegId, 32'h0, error);
      bfa_report::check(error, "write of the ID register not refused");
      sync.apb_read(registers[index], data, error);
    end
  endtask

  // ACQUIRE and ARRIVE of one thread posted in one cycle, so the ARRIVE is held for a cycle at
  // the barrier unit, and a BarrierConfig write whose first access cycle moves across the hold
  task automatic write_at_held_arrive(int delay);
    int lock = 160 + delay;
    int barrier = 54 + delay;
    int thread = 100 + delay;
    sync.set_barrier(barrier, 1, 0, 1);
    @(negedge sync.probe.clk);
    fork
      begin
        bfa_axi_txn acquire = sync.post(thread, SyncAcquire, lock, NoDeadline, 0, 0, 0);
        bfa_axi_txn arrive = sync.post(thread, SyncArrive, barrier, NoDeadline, 0, 0, 1);
        sync.env.axi[0].wait_done(acquire);
        sync.env.axi[1].wait_done(arrive);
      end
      begin
        bit error;
        repeat (delay) @(negedge sync.probe.clk);
        sync.apb_write(sync.barrier_reg(barrier, RegBarrierConfig), sync_env::barrier_config(1, 0, 1
                       ), error);
      end
    join
    sync.wait_settled();
    sync.raw_command(thread, SyncRelease, lock);
    sync.wait_settled();
  endtask
endclass

class bfa_coverage_tests;
  static function bfa_test create(string name);
    case (name)
      "top_compare_write_race": begin
        bfa_compare_write_race test = new();
        return test;
      end
      "top_snoop_between_ops": begin
        bfa_snoop_between_ops test = new();
        return test;
      end
      "top_write_clean_snoop": begin
        bfa_write_clean_snoop test = new();
        return test;
      end
      "top_tracker_reuse": begin
        bfa_tracker_reuse test = new();
        return test;
      end
      "top_burst_to_missing_line": begin
        bfa_burst_to_missing_line test = new();
        return test;
      end
      "sync_cover_cases": begin
        sync_cover_cases test = new();
        return test;
      end
      "sync_error_collisions": begin
        sync_error_collisions test = new();
        return test;
      end
      "sync_release_write_at_close": begin
        sync_release_write_at_close test = new();
        return test;
      end
      "sync_walk_insert": begin
        sync_walk_insert test = new();
        return test;
      end
      "sync_walk_join": begin
        sync_walk_join test = new();
        return test;
      end
      "sync_walk_end": begin
        sync_walk_end test = new();
        return test;
      end
      "sync_review_cases": begin
        sync_review_cases test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
