// Self-checking testbench of the barrier unit against its own model of the barrier rules.

// Task arguments are plain integers, and only their low bits reach the DUT
/* verilator lint_off UNUSEDSIGNAL */
module tb_bfa_barrier
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDefaultCfg
);

  localparam bit DualDie = Cfg.peer_threads != 0;
  localparam int unsigned NumThreads = Cfg.num_threads;
  localparam int unsigned NumBarriers = Cfg.num_barriers;

  localparam int unsigned RandomCycles = 20000;
  localparam int unsigned WatchdogCycles = 40000;
  localparam int unsigned ReportsMax = 10;
  localparam logic [TimeWidth-1:0] TimeStart = 64'd1000;

  // Barriers used by the random phase
  localparam int unsigned UsedBarriers = 6;
  localparam int unsigned TimedBarrier = 4;
  localparam int unsigned DisabledBarrier = 5;
  localparam logic [TimeWidth-1:0] TimedPeriod = 64'd23;
  localparam int unsigned RandomThreads = 12;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  // DUT
  logic                                                        cmd_valid;
  logic                                                        cmd_ready;
  bfa_sync_cmd_t                                               cmd;
  logic                                                        done_valid;
  bfa_sync_done_t                                              done;
  logic                                                        status_valid;
  logic               [ ThreadIdWidth-1:0]                     status_thread;
  bfa_status_t                                                 status;
  logic               [    NumThreads-1:0]                     thread_waiting;
  logic                                                        lock_accept;
  logic               [ ThreadIdWidth-1:0]                     lock_accept_thread;
  bfa_sync_kind_e                                              lock_accept_kind;
  logic                                                        lock_accept_forward;
  logic               [    NumThreads-1:0]                     peer_busy;
  logic                                                        requeue_take;
  logic               [    NumThreads-1:0]                     wake;
  logic               [    NumThreads-1:0][BarrierIdWidth-1:0] wake_barrier;
  bfa_barrier_cfg_t   [   NumBarriers-1:0]                     barrier_cfg;
  logic               [   NumBarriers-1:0]                     barrier_busy;
  bfa_barrier_state_t [   NumBarriers-1:0]                     barrier_state;
  logic                                                        release_write_valid;
  logic               [BarrierIdWidth-1:0]                     release_write_index;
  logic               [     TimeWidth-1:0]                     release_write_time;
  logic               [   NumBarriers-1:0][     TimeWidth-1:0] release_time;
  logic                                                        error_valid;
  bfa_err_event_t                                              error;
  logic               [     TimeWidth-1:0]                     timebase;

  bfa_barrier #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .timebase_i           (timebase),
      .cmd_valid_i          (cmd_valid),
      .cmd_ready_o          (cmd_ready),
      .cmd_i                (cmd),
      .done_valid_o         (done_valid),
      .done_o               (done),
      .status_write_valid_o (status_valid),
      .status_write_thread_o(status_thread),
      .status_write_o       (status),
      .thread_waiting_i     (thread_waiting),
      .lock_accept_i        (lock_accept),
      .lock_accept_thread_i (lock_accept_thread),
      .lock_accept_kind_i   (lock_accept_kind),
      .lock_accept_forward_i(lock_accept_forward),
      .peer_busy_i          (peer_busy),
      .requeue_take_i       (requeue_take),
      .wake_o               (wake),
      .wake_barrier_o       (wake_barrier),
      .barrier_cfg_i        (barrier_cfg),
      .barrier_busy_o       (barrier_busy),
      .barrier_state_o      (barrier_state),
      .release_write_valid_i(release_write_valid),
      .release_write_index_i(release_write_index),
      .release_write_time_i (release_write_time),
      .release_time_o       (release_time),
      .error_valid_o        (error_valid),
      .error_o              (error)
  );

  // The timebase advances in every cycle, in reset too
  always @(posedge clk) begin
    timebase <= timebase + 1'b1;
  end

  // REPORTS
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= ReportsMax) begin
      $error("t=%0d: %s", timebase, text);
    end
  endfunction

  function automatic void check(logic ok, string text);
    checks++;
    if (!ok) begin
      fail(text);
    end
  endfunction

  // MODEL
  // Every array holds what the spec makes visible in the current cycle. The monitor checks
  // the DUT against it at the falling edge and then applies the cycle's events.
  logic [NumBarriers-1:0] model_sense;
  int unsigned model_count[NumBarriers];
  logic [NumBarriers-1:0][1:0] model_pending;
  logic [TimeWidth-1:0] model_fire_time[NumBarriers][2];
  logic [NumThreads-1:0] model_member[NumBarriers][2];
  logic [TimeWidth-1:0] model_release[NumBarriers];
  logic [TimeWidth-1:0] release_shown[NumBarriers][2];
  logic [NumThreads-1:0] barrier_waiting;
  logic [NumBarriers-1:0] accepted_before;

  // Lock side, as the thread-status unit would show it
  longint unsigned lock_wait_from[NumThreads];
  longint unsigned lock_wait_until[NumThreads];
  logic lock_acquire_before;
  logic [ThreadIdWidth-1:0] lock_thread_before;
  logic lock_queues_before;
  logic [1:0] lock_wait_before;  // WAIT one and two cycles ago
  logic [1:0][ThreadIdWidth-1:0] lock_wait_thread_before;
  logic lock_queues;
  int unsigned lock_hold_cycles;

  // Bit-15 lock commands: the acquires and WAITs that the peer die queues make their threads
  // peer-busy from S1 + 1, as the link would show it
  longint unsigned peer_busy_from[NumThreads];
  longint unsigned peer_busy_until[NumThreads];
  logic lock_forward_before;
  int unsigned forward_held_cycles;

  // Expected outputs of the cycle after an acceptance
  logic expect_done;
  bfa_sync_done_t expect_done_value;
  bfa_status_t expect_status;
  logic [ThreadIdWidth-1:0] expect_thread;
  logic expect_error;
  bfa_sync_error_e expect_code;

  // Result of the last acceptance, for the directed cases
  longint unsigned last_accept_time;
  bfa_sync_error_e last_code;
  int unsigned held_cycles;
  int unsigned wait_held_cycles;
  int unsigned requeue_held_cycles;
  int unsigned requeue_left;  // moved nodes still to be taken
  int unsigned wakes_seen[NumThreads];
  int unsigned closes_seen;
  int unsigned code_seen[16];

  function automatic logic lock_waiting(int unsigned thread, longint unsigned now);
    return now >= lock_wait_from[thread] && now < lock_wait_until[thread];
  endfunction

  function automatic logic peer_waiting(int unsigned thread, longint unsigned now);
    return now >= peer_busy_from[thread] && now < peer_busy_until[thread];
  endfunction

  // Driven just after the edge, like every other input
  initial begin
    forever begin
      @(posedge clk);
      #1;
      for (int thread = 0; thread < NumThreads; thread++) begin
        thread_waiting[thread] = lock_waiting(thread, timebase);
        peer_busy[thread] = peer_waiting(thread, timebase);
      end
    end
  end

  task automatic model_reset();
    model_sense     = '0;
    model_pending   = '0;
    barrier_waiting = '0;
    accepted_before = '0;
    for (int b = 0; b < NumBarriers; b++) begin
      model_count[b]      = 0;
      model_release[b]    = '0;
      release_shown[b][0] = '0;
      release_shown[b][1] = '0;
      for (int s = 0; s < 2; s++) begin
        model_fire_time[b][s] = '0;
        model_member[b][s]    = '0;
      end
    end
    for (int t = 0; t < NumThreads; t++) begin
      lock_wait_from[t]  = 0;
      lock_wait_until[t] = 0;
      peer_busy_from[t]  = 0;
      peer_busy_until[t] = 0;
    end
    lock_forward_before     = 1'b0;
    lock_acquire_before     = 1'b0;
    lock_thread_before      = '0;
    lock_queues_before      = 1'b0;
    lock_wait_before        = '0;
    lock_wait_thread_before = '0;
    expect_done             = 1'b0;
  endtask

  // MONITOR
  initial
    forever begin
      @(negedge clk);
      if (rst_n) begin
        logic            [ NumThreads-1:0] wake_expected;
        logic            [NumBarriers-1:0] busy_expected;
        logic            [NumBarriers-1:0] accepted_now;
        logic            [NumBarriers-1:0] presented_now;
        logic                              ready_expected;
        longint unsigned                   now;
        now = timebase;

        // Results of the previous acceptance
        check(done_valid == expect_done, "done valid");
        check(status_valid == expect_done, "status write valid");
        check(error_valid == (expect_done && expect_error), "error valid");
        if (expect_done) begin
          check(done == expect_done_value, "done tag or error");
          check(status_thread == expect_thread, "status thread");
          check(status == expect_status, $sformatf("status %h, expected %h", status, expect_status
                ));
          if (expect_error) begin
            check(
                error.err_class == ErrClassSync && error.code == expect_code
                && error.source == 8'(expect_thread)
                && error.addr == AddrWidth'(expect_status.index),
                "error event");
          end
        end
        expect_done   = 1'b0;

        // Wakes lead the wake lines by one cycle, because the thread-status unit registers them
        wake_expected = '0;
        for (int b = 0; b < NumBarriers; b++) begin
          for (int s = 0; s < 2; s++) begin
            if (model_pending[b][s] && model_fire_time[b][s] == now + 1) begin
              wake_expected |= model_member[b][s];
              for (int t = 0; t < NumThreads; t++) begin
                if (model_member[b][s][t] && wake[t]) begin
                  check(wake_barrier[t] == BarrierIdWidth'(b), "barrier of a wake");
                end
              end
            end
          end
        end
        check(wake == wake_expected, $sformatf("wake %h, expected %h", wake, wake_expected));
        for (int t = 0; t < NumThreads; t++) begin
          if (wake[t]) begin
            wakes_seen[t]++;
          end
        end

        // Register view
        for (int b = 0; b < NumBarriers; b++) begin
          checks += 2;
          if (barrier_state[b].sense != model_sense[b]
            || barrier_state[b].release_pending != (model_pending[b] != '0)
            || 32'(barrier_state[b].arrived) != model_count[b]) begin
            fail($sformatf("state of barrier %0d", b));
          end
          if (release_time[b] != release_shown[b][1]) begin
            fail($sformatf("release time of barrier %0d", b));
          end
        end

        // Acceptance
        ready_expected = !(lock_acquire_before && lock_thread_before == cmd.thread)
          && !(lock_wait_before[0] && lock_wait_thread_before[0] == cmd.thread)
          && !(lock_wait_before[1] && lock_wait_thread_before[1] == cmd.thread) && !requeue_take;
        accepted_now = '0;
        presented_now = '0;
        if (cmd_valid && 32'(cmd.index) < NumBarriers) begin
          presented_now[BarrierIdWidth'(cmd.index)] = 1'b1;
        end
        if (cmd_valid) begin
          check(cmd_ready == ready_expected,
                "hold behind an acquire or WAIT in S1, or at a requeue");
          if (!ready_expected) begin
            held_cycles++;
            if (requeue_take) begin
              requeue_held_cycles++;
            end else if (lock_acquire_before && lock_forward_before) begin
              forward_held_cycles++;
            end else if (!(lock_acquire_before && lock_thread_before == cmd.thread)) begin
              wait_held_cycles++;
            end
          end
        end
        if (cmd_valid && ready_expected) begin
          int unsigned     b;
          int unsigned     t;
          bfa_sync_error_e code;
          b    = int'(cmd.index);
          t    = int'(cmd.thread);
          code = SyncErrNone;
          if (b >= NumBarriers) begin
            code = SyncErrBadIndex;
          end else if (barrier_waiting[t] || lock_waiting(
                  t, now
              ) || DualDie && peer_waiting(
                  t, now
              )) begin
            code = SyncErrThreadWaiting;
          end else if (!barrier_cfg[b].enable) begin
            code = SyncErrBarrierDisabled;
          end else if (cmd.sense != model_sense[b] || model_pending[b][cmd.sense]) begin
            code = SyncErrBarrierSense;
          end
          if (b < NumBarriers) begin
            accepted_now[b] = 1'b1;
          end

          expect_done             = 1'b1;
          expect_done_value.tag   = cmd.tag;
          expect_done_value.error = code != SyncErrNone;
          expect_done_value.peer  = 1'b0;
          expect_thread           = cmd.thread;
          expect_error            = code != SyncErrNone;
          expect_code             = code;
          expect_status           = '0;
          expect_status.state     = code != SyncErrNone ? StatusError : StatusWaiting;
          expect_status.barrier   = 1'b1;
          expect_status.index     = cmd.index;
          expect_status.error     = code;
          last_accept_time        = now;
          last_code               = code;
          code_seen[code]++;

          if (code == SyncErrNone) begin
            barrier_waiting[t] = 1'b1;
            model_member[b][cmd.sense][t] = 1'b1;
            model_count[b]++;
            if (model_count[b] >= 32'(barrier_cfg[b].count)) begin
              logic [TimeWidth-1:0] fire;
              fire = now + 3;
              if (barrier_cfg[b].timed) begin
                if (model_release[b] > fire) begin
                  fire = model_release[b];
                end
                model_release[b] += barrier_cfg[b].period;
              end
              model_count[b] = 0;
              model_sense[b] = !model_sense[b];
              model_pending[b][cmd.sense] = 1'b1;
              model_fire_time[b][cmd.sense] = fire;
              closes_seen++;
            end
          end
        end

        // Busy: count, pending, an ARRIVE presented now or one accepted a cycle ago
        for (int b = 0; b < NumBarriers; b++) begin
          busy_expected[b] = model_count[b] != 0 || model_pending[b] != '0 || presented_now[b]
            || accepted_before[b];
        end
        checks++;
        if (barrier_busy != busy_expected) begin
          fail($sformatf("busy %h, expected %h", barrier_busy, busy_expected));
        end
        accepted_before = accepted_now;

        // Releases of this cycle end the waits
        for (int b = 0; b < NumBarriers; b++) begin
          for (int s = 0; s < 2; s++) begin
            if (model_pending[b][s] && model_fire_time[b][s] == now + 1) begin
              barrier_waiting &= ~model_member[b][s];
              model_member[b][s] = '0;
            end
            if (model_pending[b][s] && model_fire_time[b][s] == now) begin
              fail("release passed without its wake");
            end
          end
        end

        // A pending release stops showing in the cycle of its wake lines
        for (int b = 0; b < NumBarriers; b++) begin
          for (int s = 0; s < 2; s++) begin
            if (model_pending[b][s] && model_fire_time[b][s] == now + 1) begin
              model_pending[b][s] = 1'b0;
            end
          end
        end

        // Release times show two cycles after the close, and writes in the next cycle
        for (int b = 0; b < NumBarriers; b++) begin
          release_shown[b][1] = release_shown[b][0];
          release_shown[b][0] = model_release[b];
        end
        if (release_write_valid && !busy_expected[release_write_index]) begin
          model_release[release_write_index]    = release_write_time;
          release_shown[release_write_index][0] = release_write_time;
          release_shown[release_write_index][1] = release_write_time;
        end

        // A queued acquire or a WAIT that queues makes its thread waiting from S1 + 1, at the
        // peer die for a bit-15 command
        if ((lock_acquire_before || lock_wait_before[0]) && lock_queues_before && !lock_waiting(
                int'(lock_thread_before), now
            ) && !barrier_waiting[lock_thread_before] && !peer_waiting(
                int'(lock_thread_before), now
            )) begin
          if (lock_forward_before) begin
            peer_busy_from[lock_thread_before]  = now + 1;
            peer_busy_until[lock_thread_before] = now + 1 + longint'(lock_hold_cycles);
          end else begin
            lock_wait_from[lock_thread_before]  = now + 1;
            lock_wait_until[lock_thread_before] = now + 1 + longint'(lock_hold_cycles);
          end
        end
        lock_forward_before = DualDie && lock_accept && lock_accept_forward;
        lock_acquire_before = lock_accept
          && (lock_accept_kind == SyncAcquire || lock_accept_kind == SyncAcquireShared
              || lock_forward_before && lock_accept_kind == SyncWait);
        lock_wait_before = {
          lock_wait_before[0], lock_accept && lock_accept_kind == SyncWait && !lock_forward_before
        };
        lock_wait_thread_before = {lock_wait_thread_before[0], lock_accept_thread};
        lock_thread_before = lock_accept_thread;
        lock_queues_before = lock_queues;
      end else begin
        model_reset();
      end
    end

  // DRIVERS
  // The lock engine's S0 takes one moved node per cycle while a move has nodes left. The lock
  // engine accepts no command in those cycles.
  always @(posedge clk) begin
    requeue_take <= rst_n && requeue_left != 0;
    if (rst_n && requeue_left != 0) begin
      requeue_left <= requeue_left - 1;
    end
  end

  task automatic next_cycle();
    @(posedge clk);
    #1;
    cmd_valid           = 1'b0;
    lock_accept         = 1'b0;
    lock_accept_forward = 1'b0;
    lock_queues         = 1'b0;
    release_write_valid = 1'b0;
  endtask

  // The lock engine accepts at once in this bench
  task automatic lock_command(int unsigned thread, bfa_sync_kind_e kind, logic queues,
                              int unsigned hold = 20, logic forward = 1'b0);
    lock_accept_forward = forward;
    lock_accept         = 1'b1;
    lock_accept_thread  = ThreadIdWidth'(thread);
    lock_accept_kind    = kind;
    lock_queues         = queues;
    lock_hold_cycles    = hold;
    next_cycle();
  endtask

  // Presents one ARRIVE until it is accepted
  task automatic arrive(int unsigned thread, int unsigned barrier, logic sense);
    cmd          = '0;
    cmd.kind     = SyncArrive;
    cmd.index    = LockIdWidth'(barrier);
    cmd.thread   = ThreadIdWidth'(thread);
    cmd.sense    = sense;
    cmd.deadline = NoDeadline;
    cmd.tag      = bfa_mem_tag_t'($urandom);
    forever begin
      cmd_valid = 1'b1;
      @(negedge clk);
      if (cmd_ready) begin
        break;
      end
      @(posedge clk);
      #1;
    end
    next_cycle();
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) next_cycle();
  endtask

  task automatic configure(int unsigned barrier, logic enable, logic timed, int unsigned count,
                           logic [TimeWidth-1:0] period = '0);
    barrier_cfg[barrier].enable = enable;
    barrier_cfg[barrier].timed  = timed;
    barrier_cfg[barrier].count  = ParticipantWidth'(count);
    barrier_cfg[barrier].period = period;
  endtask

  task automatic write_release(int unsigned barrier, logic [TimeWidth-1:0] value);
    release_write_valid = 1'b1;
    release_write_index = BarrierIdWidth'(barrier);
    release_write_time  = value;
    next_cycle();
  endtask

  function automatic void expect_result(longint unsigned accept_time, bfa_sync_error_e code,
                                        string name);
    check(last_accept_time == accept_time && last_code == code, $sformatf(
          "%s: accepted at %0d with code %0d, expected %0d with code %0d",
          name,
          last_accept_time,
          last_code,
          accept_time,
          code
          ));
  endfunction

  // DIRECTED CASES
  task automatic directed();
    longint unsigned                 start;
    int unsigned                     wakes_before;
    logic            [TimeWidth-1:0] release_at;

    configure(0, 1'b1, 1'b0, 1);
    configure(1, 1'b1, 1'b0, 2);
    configure(2, 1'b1, 1'b1, 1, 64'd10);
    configure(3, 1'b1, 1'b0, 1);
    idle(2);

    // Queued ACQUIRE in S1 while the same thread's ARRIVE is presented: the ARRIVE is held
    // one cycle and then rejected as waiting, and no barrier wake follows.
    start        = timebase;
    wakes_before = wakes_seen[5];
    lock_command(5, SyncAcquire, 1'b1, 30);
    arrive(5, 0, 1'b0);
    expect_result(start + 2, SyncErrThreadWaiting, "queued acquire then ARRIVE");
    idle(8);
    check(wakes_seen[5] == wakes_before, "ARRIVE behind a queued acquire woke its thread");
    check(
        barrier_state[0].arrived == 0 && !barrier_state[0].release_pending
          && !barrier_state[0].sense,
        "rejected ARRIVE changed the barrier");
    idle(30);

    // The same with ACQUIRE_SHARED
    start = timebase;
    lock_command(6, SyncAcquireShared, 1'b1, 30);
    arrive(6, 0, 1'b0);
    expect_result(start + 2, SyncErrThreadWaiting, "queued shared acquire then ARRIVE");
    idle(40);

    // Acquire granted at once: the ARRIVE is held, then accepted and released at a + 3
    start        = timebase;
    wakes_before = wakes_seen[7];
    lock_command(7, SyncAcquire, 1'b0);
    arrive(7, 0, 1'b0);
    expect_result(start + 2, SyncErrNone, "granted acquire then ARRIVE");
    idle(6);
    check(wakes_seen[7] == wakes_before + 1, "ARRIVE behind a granted acquire did not wake");

    // No hold behind a RELEASE, or behind another thread's acquire
    start = timebase;
    lock_command(8, SyncRelease, 1'b0);
    arrive(8, 0, 1'b1);
    expect_result(start + 1, SyncErrNone, "ARRIVE after a RELEASE");
    idle(6);
    start = timebase;
    lock_command(9, SyncAcquire, 1'b1);
    arrive(10, 0, 1'b0);
    expect_result(start + 1, SyncErrNone, "ARRIVE after another thread's acquire");
    idle(30);

    // WAIT that queues, then the same thread's ARRIVE one or two cycles later: the ARRIVE is
    // held through both S1 cycles of the WAIT and then rejected as waiting
    start        = timebase;
    wakes_before = wakes_seen[12];
    lock_command(12, SyncWait, 1'b1, 30);
    arrive(12, 3, 1'b0);
    expect_result(start + 3, SyncErrThreadWaiting, "WAIT then ARRIVE one cycle later");
    idle(40);
    start = timebase;
    lock_command(13, SyncWait, 1'b1, 30);
    idle(1);
    arrive(13, 3, 1'b0);
    expect_result(start + 3, SyncErrThreadWaiting, "WAIT then ARRIVE two cycles later");
    idle(8);
    check(wakes_seen[12] == wakes_before, "ARRIVE behind a WAIT woke its thread");
    check(barrier_state[3].arrived == 0 && !barrier_state[3].release_pending,
          "ARRIVE behind a WAIT changed the barrier");
    idle(30);

    // A refused WAIT holds the ARRIVE just the same, which is then accepted
    start = timebase;
    lock_command(14, SyncWait, 1'b0);
    arrive(14, 3, model_sense[3]);
    expect_result(start + 3, SyncErrNone, "refused WAIT then ARRIVE");
    idle(6);

    // No hold behind another thread's WAIT, a SIGNAL or a BROADCAST, or three cycles after a WAIT
    start = timebase;
    lock_command(15, SyncWait, 1'b1, 30);
    arrive(16, 3, model_sense[3]);
    expect_result(start + 1, SyncErrNone, "ARRIVE after another thread's WAIT");
    idle(6);
    start = timebase;
    lock_command(17, SyncSignal, 1'b0);
    arrive(17, 3, model_sense[3]);
    expect_result(start + 1, SyncErrNone, "ARRIVE after a SIGNAL");
    idle(6);
    start = timebase;
    lock_command(17, SyncBroadcast, 1'b0);
    arrive(17, 3, model_sense[3]);
    expect_result(start + 1, SyncErrNone, "ARRIVE after a BROADCAST");
    idle(6);
    start = timebase;
    lock_command(18, SyncWait, 1'b0);
    idle(2);
    arrive(18, 3, model_sense[3]);
    expect_result(start + 3, SyncErrNone, "ARRIVE three cycles after a WAIT");
    idle(40);

    // An ARRIVE waits while the lock engine takes moved nodes, and is accepted right after
    start        = timebase;
    requeue_left = 3;
    next_cycle();
    arrive(19, 3, model_sense[3]);
    expect_result(start + 4, SyncErrNone, "ARRIVE during three requeues");
    idle(6);

    // An ARRIVE one cycle before its thread's queued acquire reaches S1 is accepted, and the
    // acquire then finds the thread waiting and does not queue
    start = timebase;
    arrive(11, 0, 1'b1);
    lock_command(11, SyncAcquire, 1'b1);
    expect_result(start, SyncErrNone, "ARRIVE then acquire");
    idle(6);

    if (DualDie) forward_cases();

    // BarrierState follows an ARRIVE from the next cycle
    start = timebase;
    arrive(20, 1, 1'b0);
    check(barrier_state[1].arrived == 1, "count one cycle after the first ARRIVE");
    arrive(21, 1, 1'b0);
    check(
        barrier_state[1].arrived == 0 && barrier_state[1].sense && barrier_state[1].release_pending,
        "state one cycle after the closing ARRIVE");
    idle(1);
    check(barrier_state[1].release_pending, "pending cleared before X");
    next_cycle();
    check(!barrier_state[1].release_pending, "pending not cleared at X");

    // Timed barrier with R ahead, then with R behind a + 3
    release_at = timebase + 40;
    write_release(2, release_at);
    arrive(22, 2, 1'b0);
    idle(2);
    check(release_time[2] == release_at + 10, "R did not advance by P");
    idle(45);
    arrive(23, 2, 1'b1);
    idle(6);
  endtask

  // BIT-15 LOCK COMMANDS
  // A bit-15 ACQUIRE, ACQUIRE_SHARED or WAIT holds its thread's ARRIVE for the one S1 cycle that
  // it has at this die, and a thread that the peer die queued is then peer-busy.
  task automatic forward_cases();
    longint unsigned start;
    bfa_sync_kind_e  kinds [3] = '{SyncAcquire, SyncAcquireShared, SyncWait};

    foreach (kinds[i]) begin
      start = timebase;
      lock_command(24, kinds[i], 1'b1, 30, 1'b1);
      arrive(24, 3, model_sense[3]);
      expect_result(start + 2, SyncErrThreadWaiting, $sformatf(
                    "bit-15 %s queued at the peer, then ARRIVE", kinds[i].name()));
      idle(40);
      start = timebase;
      lock_command(25, kinds[i], 1'b0, 30, 1'b1);
      arrive(25, 3, model_sense[3]);
      expect_result(start + 2, SyncErrNone, $sformatf(
                    "bit-15 %s not queued, then ARRIVE", kinds[i].name()));
      idle(6);
    end

    // A bit-15 WAIT holds for one cycle only
    start = timebase;
    lock_command(26, SyncWait, 1'b0, 30, 1'b1);
    idle(1);
    arrive(26, 3, model_sense[3]);
    expect_result(start + 2, SyncErrNone, "ARRIVE two cycles after a bit-15 WAIT");
    idle(6);

    // No hold behind a bit-15 RELEASE, SIGNAL or BROADCAST, or another thread's command
    foreach (kinds[i]) begin
      bfa_sync_kind_e other = i == 0 ? SyncRelease : i == 1 ? SyncSignal : SyncBroadcast;
      start = timebase;
      lock_command(27, other, 1'b0, 30, 1'b1);
      arrive(27, 3, model_sense[3]);
      expect_result(start + 1, SyncErrNone, $sformatf("ARRIVE after a bit-15 %s", other.name()));
      idle(6);
    end
    start = timebase;
    lock_command(28, SyncAcquire, 1'b1, 30, 1'b1);
    arrive(29, 3, model_sense[3]);
    expect_result(start + 1, SyncErrNone, "ARRIVE after another thread's bit-15 acquire");
    idle(40);
  endtask

  // RANDOM TRAFFIC
  // A few threads on a few barriers, with lock commands between the ARRIVEs. Senses are
  // mostly right, and some threads are still waiting when they send.
  task automatic random_traffic();
    configure(0, 1'b1, 1'b0, 1);
    configure(1, 1'b1, 1'b0, 2);
    configure(2, 1'b1, 1'b0, 3);
    configure(3, 1'b1, 1'b0, 4);
    configure(TimedBarrier, 1'b1, 1'b1, 2, TimedPeriod);
    configure(DisabledBarrier, 1'b0, 1'b0, 2);
    idle(60);
    write_release(TimedBarrier, timebase + 30);

    for (int unsigned cycle = 0; cycle < RandomCycles; cycle++) begin
      int unsigned choice;
      int unsigned thread;
      choice = $urandom_range(0, 99);
      thread = $urandom_range(0, RandomThreads - 1);
      if (choice < 30 && (requeue_take || requeue_left != 0)) begin
        next_cycle();
      end else if (choice < 30) begin
        bfa_sync_kind_e kind;
        kind = bfa_sync_kind_e'($urandom_range(0, 5));
        if (kind == SyncArrive) begin
          kind = SyncWait;
        end
        lock_command(thread, kind, $urandom_range(0, 1) == 1, $urandom_range(1, 40),
                     DualDie && $urandom_range(0, 3) == 0);
      end else if (choice < 60) begin
        int unsigned barrier;
        logic        sense;
        barrier = $urandom_range(0, UsedBarriers - 1);
        if ($urandom_range(0, 49) == 0) begin
          barrier = NumBarriers + $urandom_range(0, 3);
        end
        sense = barrier < NumBarriers ? model_sense[barrier] : 1'b0;
        if ($urandom_range(0, 9) == 0) begin
          sense = !sense;
        end
        arrive(thread, barrier, sense);
      end else if (choice < 63 && requeue_left == 0) begin
        requeue_left = $urandom_range(1, 6);
        next_cycle();
      end else begin
        next_cycle();
      end
    end
    idle(200);
  endtask

  // SEQUENCE
  initial begin
    timebase            = TimeStart;
    rst_n               = 1'b0;
    cmd_valid           = 1'b0;
    cmd                 = '0;
    lock_accept         = 1'b0;
    lock_accept_thread  = '0;
    lock_accept_kind    = SyncAcquire;
    lock_accept_forward = 1'b0;
    peer_busy           = '0;
    lock_queues         = 1'b0;
    lock_hold_cycles    = 0;
    release_write_valid = 1'b0;
    release_write_index = '0;
    release_write_time  = '0;
    barrier_cfg         = '0;
    thread_waiting      = '0;
    held_cycles         = 0;
    wait_held_cycles    = 0;
    requeue_held_cycles = 0;
    forward_held_cycles = 0;
    requeue_left        = 0;
    requeue_take        = 1'b0;
    closes_seen         = 0;
    for (int t = 0; t < NumThreads; t++) wakes_seen[t] = 0;
    for (int c = 0; c < 16; c++) code_seen[c] = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    next_cycle();

    directed();
    random_traffic();

    $display("checks %0d, held cycles %0d (after a WAIT %0d, at a requeue %0d), closes %0d",
             checks, held_cycles, wait_held_cycles, requeue_held_cycles, closes_seen);
    $display("rejected waiting %0d, sense %0d", code_seen[SyncErrThreadWaiting],
             code_seen[SyncErrBarrierSense]);
    check(
        held_cycles >= 20 && wait_held_cycles >= 20 && requeue_held_cycles >= 20
          && closes_seen >= 500 && (!DualDie || forward_held_cycles >= 20),
        "random traffic too thin");
    check(
        code_seen[SyncErrThreadWaiting] >= 50 && code_seen[SyncErrBarrierSense] >= 20
          && code_seen[SyncErrBarrierDisabled] >= 5 && code_seen[SyncErrBadIndex] >= 5,
        "some rejection codes were not reached");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d of %0d checks failed", errors, checks);
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
