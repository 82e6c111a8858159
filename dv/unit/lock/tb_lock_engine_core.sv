// The bench passes lock and thread numbers as int and reads only their low bits, and Verilator
// does not see class members read through a handle
/* verilator lint_off UNUSEDSIGNAL */

module tb_lock_engine_core
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t Cfg      = BfaDefaultCfg,
    parameter bit       Directed = 1'b1,
    parameter string    Name     = "full"
) (
    input  logic clk_i,
    output logic done_o,
    output logic passed_o
);

  localparam int NumLocks = Cfg.num_locks;
  localparam int OwnThreads = Cfg.num_threads;
  localparam int PeerThreads = Cfg.peer_threads;
  localparam int NumNodes = OwnThreads + PeerThreads;
  localparam int NumWalkers = Cfg.num_walkers;
  localparam int NumVisitors = NumWalkers + 1;
  localparam int MaxNodes = 2 ** NodeIdWidth;
  localparam longint unsigned TimeStart = 64'h0000_0000_ffff_f000;  // crosses bit 32 early
  localparam int ChecksMin = Directed ? 60000 : 20000;
  localparam int PartChecksMin = 20000;  // a run of one part of the sequence
  localparam int ReportsMax = 20;
  localparam int StallCycles = 2000;  // longest wait of a presented command

  `include "lock_model.svh"

  // DEVICE UNDER TEST
  // A build that the chosen part leaves out gets no clock and stops its cycle loop, so that its
  // model does no work. Verilator still evaluates its logic in every cycle.
  logic                                                  dut_clk;
  bit                                                    idle;
  logic                                                  rst_n;
  logic           [    TimeWidth-1:0]                    timebase;
  logic                                                  cmd_valid;
  logic                                                  cmd_ready;
  bfa_sync_cmd_t                                         cmd;
  logic                                                  done_valid;
  bfa_sync_done_t                                        done;
  logic                                                  status_valid;
  logic           [  NodeIdWidth-1:0]                    status_node;
  bfa_status_t                                           status;
  logic           [     NumNodes-1:0]                    thread_waiting;
  logic           [     NumNodes-1:0]                    grant_wake;
  logic           [     NumNodes-1:0]                    timeout_wake;
  logic           [     NumNodes-1:0][  LockIdWidth-1:0] wake_lock;
  logic           [     NumNodes-1:0]                    wake_shared;
  bfa_lock_mode_e [     NumLocks-1:0]                    lock_mode;
  logic           [     NumLocks-1:0][  LockIdWidth-1:0] lock_mutex;
  bfa_lock_cfg_t  [     NumLocks-1:0]                    lock_cfg;
  logic           [     NumLocks-1:0]                    lock_busy;
  logic                                                  count_load_valid;
  logic           [  LockIdWidth-1:0]                    count_load_lock;
  logic           [SemCountWidth-1:0]                    count_load_value;
  logic           [     NumLocks-1:0][SemCountWidth-1:0] counts;
  logic                                                  requeue_take;
  logic                                                  revoke_take;
  logic           [   OwnThreads-1:0]                    peer_busy;
  logic                                                  link_up;
  logic                                                  fwd_send_valid;
  bfa_sync_cmd_t                                         fwd_send;
  logic                                                  fwd_drop;
  logic                                                  peer_down;
  logic                                                  cleanup_start;
  logic                                                  cleanup_done;

  always_comb begin
    for (int lock = 0; lock < NumLocks; lock++) begin
      lock_cfg[lock] = '0;
      lock_cfg[lock].mode = lock_mode[lock];
      lock_cfg[lock].mutex = lock_mutex[lock];
    end
  end
  logic           error_valid;
  bfa_err_event_t error;

  assign dut_clk = clk_i && !idle;

  bfa_lock_engine #(
      .Cfg(Cfg)
  ) dut (
      .clk_i               (dut_clk),
      .rst_ni              (rst_n),
      .timebase_i          (timebase),
      .cmd_valid_i         (cmd_valid),
      .cmd_ready_o         (cmd_ready),
      .cmd_i               (cmd),
      .done_valid_o        (done_valid),
      .done_o              (done),
      .status_write_valid_o(status_valid),
      .status_write_node_o (status_node),
      .status_write_o      (status),
      .thread_waiting_i    (thread_waiting),
      .grant_wake_o        (grant_wake),
      .timeout_wake_o      (timeout_wake),
      .wake_lock_o         (wake_lock),
      .wake_shared_o       (wake_shared),
      .lock_cfg_i          (lock_cfg),
      .lock_busy_o         (lock_busy),
      .count_load_valid_i  (count_load_valid),
      .count_load_lock_i   (count_load_lock),
      .count_load_value_i  (count_load_value),
      .lock_count_o        (counts),
      .requeue_take_o      (requeue_take),
      .revoke_take_o       (revoke_take),
      .peer_busy_i         (peer_busy),
      .link_up_i           (link_up),
      .fwd_send_valid_o    (fwd_send_valid),
      .fwd_send_o          (fwd_send),
      .fwd_drop_o          (fwd_drop),
      .peer_down_i         (peer_down),
      .cleanup_start_o     (cleanup_start),
      .cleanup_done_o      (cleanup_done),
      .error_valid_o       (error_valid),
      .error_o             (error)
  );

  // BENCH STATE
  lock_model model;
  int cycle;
  bit reset_request;
  bfa_sync_cmd_t pending[$];
  int pending_id[$];
  int next_id;
  int accepted_at[int];
  bfa_status_t result_of[int];
  int s1_id;
  bit [NumNodes-1:0] waiting;
  int grant_cycle[MaxNodes];
  int timeout_cycle[MaxNodes];
  int checks;
  int errors;
  int latency_count[int];
  int most_timeouts;
  int largest_run;
  int stalled;
  int longest_stall;
  bit forwarded_of[int];  // bit-15 commands passed to the link
  bit dropped_of[int];  // forwarded commands removed at S0
  bit fall_request;  // the peer's alive falls, as the link sees it
  // Link inputs of the next cycle, applied with the command
  bit [OwnThreads-1:0] peer_busy_next;
  bit link_up_next;
  bit peer_down_next;
  string part = "all";

  // The run stops after the last report, so a broken design costs little time
  function automatic void fail(string message);
    errors++;
    if (errors <= ReportsMax) $error("%s cycle %0d: %s", Name, cycle, message);
    if (errors > ReportsMax) $fatal(1, "%s: stopped after %0d errors", Name, errors);
  endfunction

  // CYCLE LOOP
  // Inputs change just after the clock edge and outputs are compared just before the next.
  initial begin : cycle_loop
    model = new();
    cycle = 0;
    next_id = 0;
    s1_id = -1;
    checks = 0;
    errors = 0;
    most_timeouts = 0;
    largest_run = 0;
    stalled = 0;
    longest_stall = 0;
    waiting = '0;
    reset_request = 1'b1;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    count_load_valid = 1'b0;
    count_load_lock = '0;
    count_load_value = '0;
    thread_waiting = '0;
    peer_busy = '0;
    link_up = PeerThreads != 0;
    peer_down = 1'b0;
    peer_busy_next = '0;
    link_up_next = PeerThreads != 0;
    peer_down_next = 1'b0;
    fall_request = 1'b0;
    timebase = TimeStart;
    for (int n = 0; n < MaxNodes; n++) begin
      grant_cycle[n]   = -1;
      timeout_cycle[n] = -1;
    end
    void'($value$plusargs("part=%s", part));
    idle = !takes_part();
    while (!idle) begin
      @(posedge clk_i);
      #1;
      cycle++;
      timebase = TimeStart + longint'(cycle);
      rst_n = !reset_request;
      count_load_valid = 1'b0;
      cmd_valid = pending.size() != 0;
      cmd = cmd_valid ? pending[0] : '0;
      thread_waiting = waiting;
      peer_busy = peer_busy_next;
      link_up = link_up_next;
      peer_down = peer_down_next;
      #3;
      check_cycle();
    end
  end

  task automatic check_cycle();
    bit accepted;
    if (!rst_n) model.reset_cycle(cmd_valid, cmd);
    else
      model.step(cmd_valid, cmd, thread_waiting, lock_cfg, timebase, cycle, peer_busy, link_up,
                 peer_down, dut.revoke_valid, int'(dut.revoke.lock), int'(dut.revoke.node));
    if (model.problem != "") fail(model.problem);

    // Handshake and S1 results
    checks++;
    if (cmd_ready !== model.ready)
      fail($sformatf("cmd_ready %b, expected %b", cmd_ready, model.ready));
    if (done_valid !== model.done_valid) begin
      fail($sformatf("done_valid %b, expected %b", done_valid, model.done_valid));
    end else if (model.done_valid) begin
      checks++;
      if (done !== model.done) fail($sformatf("done %h, expected %h", done, model.done));
    end
    if (status_valid !== model.status_valid) begin
      fail($sformatf("status_write_valid %b, expected %b", status_valid, model.status_valid));
    end else if (model.status_valid) begin
      checks++;
      if (int'(status_node) != model.status_thread || status !== model.status) begin
        fail($sformatf(
             "status write node %0d %p, expected node %0d %p",
             status_node,
             status,
             model.status_thread,
             model.status
             ));
      end
    end
    if (error_valid !== model.error_valid) begin
      fail($sformatf("error_valid %b, expected %b", error_valid, model.error_valid));
    end else if (model.error_valid) begin
      checks++;
      if (error !== model.error) fail($sformatf("error %p, expected %p", error, model.error));
    end

    // Wakes
    if (grant_wake !== model.grant_wake) begin
      fail($sformatf("grant_wake %h, expected %h", grant_wake, model.grant_wake));
    end
    if (timeout_wake !== model.timeout_wake) begin
      fail($sformatf("timeout_wake %h, expected %h", timeout_wake, model.timeout_wake));
    end
    if (rst_n) begin
      int timeouts = 0;
      int grants = 0;
      for (int n = 0; n < NumNodes; n++) begin
        if (model.grant_wake[n] || model.timeout_wake[n]) begin
          checks++;
          if (int'(wake_lock[n]) != model.wake_lock[n] || wake_shared[n] !== model.wake_shared[n])
          begin
            fail($sformatf(
                 "thread %0d wake lock %0d shared %b, expected %0d %b",
                 n,
                 wake_lock[n],
                 wake_shared[n],
                 model.wake_lock[n],
                 model.wake_shared[n]
                 ));
          end
        end
        // Timeouts: the status word changes one cycle later, so timebase D + 2 at the thread
        if (timeout_wake[n]) begin
          timeouts++;
          timeout_cycle[n] = cycle;
          if (timebase != model.wake_deadline[n] + 1) begin
            fail($sformatf(
                 "thread %0d timeout wake at timebase %0d, deadline %0d",
                 n,
                 timebase,
                 model.wake_deadline[n]
                 ));
          end
        end
        // Hand-offs: the thread wakes 4 + k cycles after the release was accepted
        if (grant_wake[n]) begin
          grants++;
          grant_cycle[n] = cycle;
          if (model.grant_start[n] >= 0) begin
            int latency = cycle + 1 - model.grant_start[n];
            if (latency != 4 + model.grant_visits[n]) begin
              fail($sformatf(
                   "thread %0d woke %0d cycles after its release with k = %0d",
                   n,
                   latency,
                   model.grant_visits[n]
                   ));
            end
            if (!latency_count.exists(latency)) latency_count[latency] = 0;
            latency_count[latency]++;
          end
        end
      end
      if (timeouts > most_timeouts) most_timeouts = timeouts;
      if (grants > largest_run) largest_run = grants;
    end
    if (requeue_take !== model.requeue_take) begin
      fail($sformatf("requeue_take %b, expected %b", requeue_take, model.requeue_take));
    end

    // Bit-15 commands and the home clean-up
    checks++;
    if (fwd_send_valid !== model.fwd_send_valid) begin
      fail($sformatf("fwd_send_valid %b, expected %b", fwd_send_valid, model.fwd_send_valid));
    end else if (model.fwd_send_valid && fwd_send !== model.fwd_send) begin
      fail($sformatf("fwd_send %p, expected %p", fwd_send, model.fwd_send));
    end
    if (fwd_drop !== model.fwd_drop) begin
      fail($sformatf("fwd_drop %b, expected %b", fwd_drop, model.fwd_drop));
    end
    if (revoke_take !== model.revoke_take) begin
      fail($sformatf("revoke_take %b, expected %b", revoke_take, model.revoke_take));
    end
    if (rst_n && dut.revoke_valid && dut.revoke_ready !== model.revoke_ready) begin
      fail($sformatf("revoke_ready %b, expected %b", dut.revoke_ready, model.revoke_ready));
    end
    if (cleanup_start !== model.cleanup_start || cleanup_done !== model.cleanup_done) begin
      fail($sformatf(
           "clean-up start %b done %b, expected %b %b",
           cleanup_start,
           cleanup_done,
           model.cleanup_start,
           model.cleanup_done
           ));
    end
    checks++;
    if (lock_busy !== model.busy) begin
      fail($sformatf("lock_busy %h, expected %h", lock_busy, model.busy));
    end
    for (int lock = 0; lock < NumLocks; lock++) begin
      if (counts[lock] !== SemCountWidth'(model.count_out[lock])) begin
        fail($sformatf("lock %0d count %0d, expected %0d", lock, counts[lock], model.count_out[lock]
             ));
      end
    end

    // Bookkeeping
    if (s1_id >= 0 && model.done_valid) result_of[s1_id] = model.status;
    if (s1_id >= 0 && model.fwd_send_valid) forwarded_of[s1_id] = 1'b1;
    accepted = rst_n && cmd_valid && cmd_ready;
    s1_id = -1;

    // Stall watchdog
    stalled = rst_n && cmd_valid && !accepted ? stalled + 1 : 0;
    if (stalled > longest_stall) longest_stall = stalled;
    if (stalled >= StallCycles) begin
      $fatal(1, "%s cycle %0d: command not accepted for %0d cycles", Name, cycle, stalled);
    end
    if (accepted) begin
      accepted_at[pending_id[0]] = cycle;
      if (model.dropping) dropped_of[pending_id[0]] = 1'b1;
      else s1_id = pending_id[0];
      void'(pending.pop_front());
      void'(pending_id.pop_front());
    end

    // Thread status as the status unit keeps it: a wake beats a status write. Only a wake ends a
    // wait, because a rejected command writes ERROR while its thread stays asleep. While the peer
    // is down its nodes' wakes are dropped, and the clean-up's start ends their waits.
    for (int n = 0; n < NumNodes; n++) begin
      bit wake_taken = n < OwnThreads || !peer_down;
      if (!rst_n) begin
        waiting[n] = 1'b0;
      end else if ((model.grant_wake[n] || model.timeout_wake[n]) && wake_taken) begin
        waiting[n] = 1'b0;
      end else if (model.status_valid && model.status_thread == n &&
                   model.status.state == StatusWaiting) begin
        waiting[n] = 1'b1;
      end
      if (n >= OwnThreads && model.cleanup_start) waiting[n] = 1'b0;
    end

    // The link's peer-down flag, set in the cycle after the fall and clear after the clean-up
    if (!rst_n) peer_down_next = 1'b0;
    else if (fall_request) peer_down_next = 1'b1;
    else if (model.cleanup_done) peer_down_next = 1'b0;
    fall_request = 1'b0;
  endtask

  // STIMULUS HELPERS
  // Commands are queued at the falling edge and presented from the next cycle, in order.
  // A bit-15 command (forward) carries the own thread number as it is.
  function automatic int send(bfa_sync_kind_e kind, int lock, int thread,
                              longint unsigned deadline = NoDeadline, int level = 0,
                              bit forward = 1'b0);
    bfa_sync_cmd_t command;
    command = '0;
    command.kind = kind;
    command.index = LockIdWidth'(lock);
    command.forward = forward;
    // Nodes past the own threads are peer threads, and a single-die build has none
    if (forward) begin
      command.thread = ThreadIdWidth'(thread);
    end else if (PeerThreads != 0 && thread >= OwnThreads) begin
      command.peer   = 1'b1;
      command.thread = ThreadIdWidth'(thread - OwnThreads);
    end else begin
      command.thread = ThreadIdWidth'(thread);
    end
    command.deadline = deadline;
    command.level = 2'(level);
    command.sense = 1'($urandom());
    command.tag = bfa_mem_tag_t'(next_id);
    command.stamp = StampWidth'($urandom());
    pending.push_back(command);
    pending_id.push_back(next_id);
    next_id++;
    return next_id - 1;
  endfunction

  task automatic tick(int count = 1);
    repeat (count) @(negedge clk_i);
  endtask

  task automatic await(int id);
    while (!accepted_at.exists(id)) tick();
  endtask

  task automatic settle();
    while (pending.size() != 0) tick();
    tick(4);
  endtask

  // Timebase of a cycle, and the cycle now at the falling edge
  function automatic longint unsigned time_of(int at);
    return TimeStart + longint'(at);
  endfunction

  function automatic bit quiet();
    return pending.size() == 0 && !model.s1_valid && !model.s1_step && !model.s1_requeue &&
        !model.requeue_valid && model.walkers_busy() == 0;
  endfunction

  function automatic bit blocked(int thread);
    return waiting[thread] || (model.linked[thread] && !model.expired[thread]) ||
        model.transit[thread] || (thread < OwnThreads && peer_busy_next[thread]);
  endfunction

  // A mode write also loads the count, as the register block does
  task automatic set_mode(int lock, bfa_lock_mode_e mode, int mutex = 0, int start_count = 0);
    while (lock_busy[lock]) tick();
    lock_mode[lock] = mode;
    lock_mutex[lock] = LockIdWidth'(mutex);
    count_load_valid = 1'b1;
    count_load_lock = LockIdWidth'(lock);
    count_load_value = SemCountWidth'(start_count);
    model.unit_count[lock] = start_count;
    tick();
  endtask

  // Some thread that can send a command now, -1 when there is none
  function automatic int free_thread(int thread_count);
    int start = $urandom_range(0, thread_count - 1);
    for (int i = 0; i < thread_count; i++) begin
      int thread = (start + i) % thread_count;
      if (!blocked(thread)) return thread;
    end
    return -1;
  endfunction

  task automatic expect_state(int id, bfa_status_state_e state, string what);
    while (!result_of.exists(id)) tick();
    checks++;
    if (result_of[id].state != state) begin
      fail($sformatf("%s: status %s, expected %s", what, result_of[id].state.name(), state.name()));
    end
  endtask

  task automatic expect_error(int id, bfa_sync_error_e code, string what);
    while (!result_of.exists(id)) tick();
    checks++;
    if (result_of[id].state != StatusError || result_of[id].error != code) begin
      fail($sformatf(
           "%s: %s %s, expected error %s",
           what,
           result_of[id].state.name(),
           result_of[id].error.name(),
           code.name()
           ));
    end
  endtask

  // Waits for a grant wake after the given cycle and returns the wake_o cycle
  task automatic await_grant(int thread, int after, output int woke);
    int limit = cycle + 400;
    while (grant_cycle[thread] <= after && cycle < limit) tick();
    woke = grant_cycle[thread] > after ? grant_cycle[thread] + 1 : -1;
  endtask

  task automatic expect_handoff(int thread, int release_id, int visits, string what);
    int woke;
    await(release_id);
    await_grant(thread, accepted_at[release_id], woke);
    checks++;
    if (woke != accepted_at[release_id] + 4 + visits) begin
      fail($sformatf(
           "%s: thread %0d woke at %0d, release accepted at %0d, k = %0d",
           what,
           thread,
           woke,
           accepted_at[release_id],
           visits
           ));
    end
  endtask

  // Releases everything until no lock is held and no node is queued. Waiters on a condition
  // variable are moved by BROADCAST and waiters on a semaphore served by posts.
  task automatic release_everything();
    await_cleanup();
    for (int round = 0; round < 2000; round++) begin
      bit busy = 1'b0;
      settle();
      for (int lock = 0; lock < NumLocks; lock++) begin
        int poster;
        if (model.held[lock] || model.any_readers(lock) || model.queue[lock].size() != 0) begin
          busy = 1'b1;
        end
        if (model.held[lock] && !blocked(model.holder[lock])) begin
          void'(send(SyncRelease, lock, model.holder[lock]));
        end
        for (int n = 0; n < NumNodes; n++) begin
          if (model.readers[lock][n] && !blocked(n)) void'(send(SyncRelease, lock, n));
        end
        poster = free_thread(NumNodes);
        if (model.queue[lock].size() != 0 && poster >= 0) begin
          if (lock_mode[lock] == LockCondition) void'(send(SyncBroadcast, lock, poster));
          if (lock_mode[lock] == LockSemaphore && model.unit_count[lock] < 65535) begin
            void'(send(SyncRelease, lock, poster));
          end
        end
      end
      if (!busy && quiet()) return;
      tick();
    end
    fail("locks still held or queued after the clean-up");
  endtask

  `include "lock_scenarios.svh"

  function automatic void note(string what);
    $display("%s cycle %0d: %s", Name, cycle, what);
  endfunction

  // MAIN SEQUENCE
  // A run can take one part of the sequence (+part=NAME), so that the dual-die build fits the
  // time limit of a Verilator run. The parts run in the same order when all are taken.
  initial begin : main
    done_o   = 1'b0;
    passed_o = 1'b0;
    for (int lock = 0; lock < NumLocks; lock++) begin
      lock_mode[lock]  = LockFifo;
      lock_mutex[lock] = '0;
    end
    void'($value$plusargs("part=%s", part));
    if (!(part inside {"all", "directed", "random_a", "random_b", "burst", "nodes"} ||
          part inside {"bit15", "small"})) begin
      $fatal(1, "%s: no part named %s", Name, part);
    end
    tick(4);
    reset_request = 1'b0;

    if (!takes_part()) begin
      note($sformatf("nothing to run in part %s", part));
      done_o   = 1'b1;
      passed_o = 1'b1;
    end else begin
      run_sequence();
      release_everything();
      report();
      done_o = 1'b1;
    end
  end

  function automatic bit runs(string piece);
    return part == "all" || part == piece;
  endfunction

  function automatic bit takes_part();
    if (part == "all") return 1'b1;
    if (!Directed) return part == "small";
    return part != "small" && (PeerThreads != 0 || !(part inside {"nodes", "bit15"}));
  endfunction

  task automatic run_sequence();
    if (!Directed) begin
      for (int phase = 0; phase < 8; phase++) random_phase(phase, 3000, NumLocks, NumNodes);
      for (int phase = 8; phase < 12; phase++) begin
        random_phase(phase, 3000, NumLocks, NumNodes, 1'b1);
      end
      if (PeerThreads != 0) begin
        for (int phase = 0; phase < 4; phase++) peer_traffic(3000, NumLocks, 1'b1);
      end
      reset_while_queued();
      return;
    end

    if (runs("directed")) begin
      note("FIFO hand-off");
      fifo_handoff();
      note("expired nodes ahead");
      expired_ahead();
      note("release meeting the head's timeout");
      release_meets_timeout();
      note("try-lock");
      try_lock();
      note("deadline window");
      deadline_window();
      note("back-to-back releases");
      back_to_back_releases();
      note("re-acquire after a timeout");
      reacquire_after_timeout();
      note("reader runs");
      reader_runs();
      note("priority insertion ahead of a walk");
      priority_ahead_of_walk();
      note("walks met by new waiters");
      priority_walks();
      note("reader-writer errors");
      reader_writer_errors();
      note("writer unlinked between runs");
      unlink_between_runs();
      note("stray release at a run grant");
      stray_release_at_run_grant();
      note("release in the last visit of a walk");
      release_at_last_visit();
      note("held acquire's node unlinked first");
      held_acquire_unlinks();
      note("mass expiry");
      mass_expiry();
      note("semaphore count");
      semaphore_counts();
      note("WAIT and SIGNAL");
      wait_and_signal();
      note("BROADCAST");
      broadcast_moves();
      note("SIGNAL against a release of the mutex");
      signal_races();
      note("WAIT deadlines");
      wait_deadlines();
      note("moves with the walkers full");
      moves_with_walkers_full();
      note("checks of the new commands");
      wait_errors();
      note("reset while queued");
      reset_while_queued();
    end
    if (runs("random_a")) begin
      note("random traffic");
      for (int phase = 0; phase < 4; phase++) random_phase(phase, 4000, 4, 24);
    end
    if (runs("random_b")) begin
      note("random traffic, second half");
      for (int phase = 4; phase < 6; phase++) random_phase(phase, 4000, 4, 24);
      random_phase(6, 4000, 2, 128);
    end
    if (runs("burst")) begin
      note("random traffic with deadline bursts");
      for (int phase = 7; phase < 11; phase++) random_phase(phase, 3000, 3, 64, 1'b1);
    end
    if (runs("directed")) begin
      note("acquire queued while two locks hand off");
      acquire_beside_other_grant();
      note("rejected commands of a sleeping thread");
      waiting_after_rejection();
    end
    if (PeerThreads == 0) return;

    if (runs("directed")) begin
      note("peer nodes");
      peer_handoffs();
    end
    if (runs("nodes")) begin
      note("random traffic from both thread sets");
      for (int phase = 11; phase < 15; phase++) random_phase(phase, 3000, 3, NumNodes, phase[0]);
    end
    if (runs("directed")) begin
      note("bit-15 commands at S1");
      forward_checks();
      note("home clean-up");
      home_cleanup();
    end
    if (runs("bit15")) begin
      note("random traffic with bit-15 commands and peer falls");
      peer_traffic(4000, 4, 1'b0);
      for (int phase = 0; phase < 3; phase++) peer_traffic(4000, 3, 1'b1);
    end
  endtask

  task automatic report();
    string keys[$];
    int least = part == "all" ? ChecksMin : PartChecksMin;
    foreach (model.stat[name]) keys.push_back(name);
    $display("%s: %0d checks, %0d errors, %0d cycles", Name, checks, errors, cycle);
    foreach (keys[i]) $display("%s:   %s: %0d", Name, keys[i], model.stat[keys[i]]);
    foreach (latency_count[latency]) begin
      $display("%s:   hand-off wake %0d cycles after the release: %0d", Name, latency,
               latency_count[latency]);
    end
    $display("%s:   most timeout wakes in one cycle: %0d, most grants in one cycle: %0d", Name,
             most_timeouts, largest_run);
    $display("%s:   longest wait of a presented command: %0d cycles", Name, longest_stall);
    coverage_check();
    passed_o = errors == 0 && checks >= least;
    if (checks < least) $error("%s: only %0d checks, at least %0d needed", Name, checks, least);
  endtask

endmodule
