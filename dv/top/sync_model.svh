typedef bit [TimeWidth-1:0] sync_time_t;

// Probe values of one cycle, sampled at the edge that ends it
typedef struct {
  sync_time_t    timebase;
  sync_time_t    reset_end;
  bit            rst_n;
  bit [127:0]    wake;
  bit            irq;
  bfa_apb_req_t  apb_req;
  bfa_apb_rsp_t  apb_rsp;
  bit            lock_valid;
  bit            lock_ready;
  bfa_sync_cmd_t lock_cmd;
  bit            barrier_valid;
  bit            barrier_ready;
  bfa_sync_cmd_t barrier_cmd;
  bit            revoke_valid;   // revoke slot of a home clean-up, dual die only
  bit            revoke_ready;
  int            revoke_lock;
  int            revoke_node;
} sync_sample_t;

typedef enum int {
  WakeGrant,
  WakeTimeout,
  WakeBarrier
} sync_wake_kind_e;

// A forward-table entry of a requester, in use from the cycle after it is taken
class sync_entry;
  sync_time_t taken;
  sync_time_t free_from = '1;
endclass

// One sync command, from its data handshake to its B
class sync_command;
  bfa_axi_txn txn;
  int port;
  int thread;
  bfa_sync_kind_e kind;
  int index;
  sync_time_t deadline;
  bit [1:0] level;
  bit sense;
  sync_time_t data_time;
  bit in_lane;
  bit accepted;
  sync_time_t accept_time;
  bit done;
  sync_time_t done_time;
  bit [1:0] expected_resp;
  string outcome = "pending";
  bit b_seen;
  bit reported;  // one lane or hold report per command
  sync_time_t presented_at = '1;  // first cycle at the acceptance point
  bfa_lock_mode_e mode;  // of its lock, read at acceptance
  int mutex = -1;  // of a WAIT, read when first presented
  bfa_lock_mode_e mutex_mode;  // read at acceptance

  // Moved node, which S1 handles as an ACQUIRE of the mutex
  bit moved;
  int from_lock;
  sync_time_t origin;  // acceptance of the SIGNAL or BROADCAST
  int visits;  // visits of the move before the one that moved it
  bit to_queue;  // a WAIT that queues its node in its second S1 cycle
  sync_time_t take_time;  // cycle in which S0 takes it

  // A bit-15 command at its requester, which S1 passes to the link
  bit forward;
  int tag = -1;
  sync_time_t s1_time;
  sync_entry entry;  // taken when the lane takes it from its port

  // Forwarded in from the peer die, with its thread as node num_threads + thread
  bit peer;
  bfa_status_t result;  // status that S1 wrote, which the home answers with
  bit revoke;  // a hold of a peer thread given up in the home's clean-up

  static function bit on_condition(bfa_sync_kind_e command_kind);
    return command_kind inside {SyncWait, SyncSignal, SyncBroadcast};
  endfunction

  function string describe();
    string target = choose(
        kind == SyncArrive, "barrier", choose(on_condition(kind), "condition variable", "lock")
    );
    if (moved)
      return $sformatf(
          "thread %0d moved from condition variable %0d to mutex %0d (visit at %0d)",
          thread,
          from_lock,
          index,
          take_time - 1
      );
    if (forward)
      return $sformatf(
          "thread %0d bit-15 %s %s %0d (port %0d, data at %0d)",
          thread,
          kind.name(),
          target,
          index,
          port,
          data_time
      );
    if (peer)
      return $sformatf(
          "node %0d %s %s %0d (from the peer die at %0d)",
          thread,
          kind.name(),
          target,
          index,
          data_time
      );
    return $sformatf(
        "thread %0d %s %s %0d (port %0d, data at %0d)",
        thread,
        kind.name(),
        target,
        index,
        port,
        data_time
    );
  endfunction
endclass

// A wake that the model predicts
class sync_wake;
  int              thread;
  sync_time_t      due;
  bfa_status_t     status;
  sync_wake_kind_e kind;
  int              lock;
  sync_time_t      origin;  // release acceptance or unlinker cycle of a hand-off
  bit              by_unlinker;
  bit              by_move;  // granted at the requeue S1 of a move
  int              skips;  // nodes visited before the granting or moving visit
  bit              remote;  // a peer wake: the line only, the status word is at the home
  int              link_delay;  // cycles added on the way from the home

  function string describe();
    return $sformatf(
        "thread %0d %s at %0d (%s %0d)",
        thread,
        kind.name(),
        due,
        choose(
            status.barrier, "barrier", "lock"
        ),
        status.index
    );
  endfunction
endclass

// A status value and the cycle from which it is visible
typedef struct {
  sync_time_t from;
  bfa_status_t value;
} sync_status_entry_t;

// One captured error, as the error registers record it
typedef struct {
  bfa_err_class_e err_class;
  bit [3:0]       code;
  bit [7:0]       source;
  bit [43:0]      addr;
  sync_time_t     earliest;          // first cycle in which it may be visible
  sync_time_t     due;               // visible at the latest from here
  int unsigned    serial;
  bit             sticky_may_clear;  // a W1C of its class may have come after it
  bit             count_may_clear;   // an ErrCount clear may have come after it
} sync_error_t;

// One value that the error record can hold, given the orders the specification allows
class sync_record_option;
  bit          valid;
  sync_error_t error;
  bit          gone[int unsigned];  // errors that were visible before the last clear

  // The record reads as zero after reset, so nothing may rely on default values here
  function new();
    valid = 0;
    error.err_class = ErrClassDecode;
    error.code = '0;
    error.source = '0;
    error.addr = '0;
    error.earliest = '0;
    error.due = '0;
    error.serial = 0;
    error.sticky_may_clear = 0;
    error.count_may_clear = 0;
  endfunction

  function sync_record_option copy();
    sync_record_option other = new();
    other.valid = valid;
    other.error = error;
    other.gone  = gone;
    return other;
  endfunction

  function bit [31:0] info();
    return {valid, 7'b0, error.source, 4'b0, error.code, 5'b0, error.err_class};
  endfunction

  // A cleared record keeps its fields, and only its valid bit drops
  function bit same(sync_record_option other);
    if (info() != other.info() || error.addr != other.error.addr || gone.size() != other.gone.size())
      return 0;
    foreach (gone[serial]) if (!other.gone.exists(serial)) return 0;
    return 1;
  endfunction
endclass

typedef enum int {
  ApbIdle,
  ApbSetup,   // the setup cycle was the last one
  ApbWaiting  // an access phase with PREADY low
} sync_apb_phase_e;

class sync_model;
  bfa_cfg_t cfg = BfaDefaultCfg;
  localparam int unsigned NumThreads = 128;
  localparam int unsigned NumNodes = 256;  // own and peer threads
  localparam int unsigned NumLocks = 256;
  localparam int unsigned NumBarriers = 64;
  localparam int unsigned NumPorts = 4;
  localparam int unsigned LinkSource = NumPorts;  // forwarded commands, after the ports
  localparam sync_time_t LaneAgeLimit = 16384;  // oldest age a source shows at the lane
  localparam int unsigned NumPageRegs = 8;
  localparam int unsigned HistoryDepth = 48;

  // TIME
  sync_time_t now;
  bit in_reset = 1;
  bit first_cycle;
  sync_time_t reset_end;  // first cycle after the last reset

  // LOCKS
  bfa_lock_mode_e lock_mode[NumLocks];
  int lock_mutex[NumLocks];  // LockMode fields, kept as written in every mode
  int lock_initial[NumLocks];
  int sem_count[NumLocks];
  int holder[NumLocks];  // holder or writer, -1 when none
  bit [NumNodes-1:0] readers[NumLocks];
  int queue[NumLocks][$];
  bit walking[NumLocks];
  bit walk_at_start[NumLocks];
  bit [NumNodes-1:0] visited[NumLocks];
  sync_time_t walk_start[NumLocks];
  sync_time_t walk_origin[NumLocks];
  bit walk_by_unlinker[NumLocks];
  int walk_skips[NumLocks];
  int walk_visits[NumLocks];
  bit walk_move[NumLocks];
  bit walk_broadcast[NumLocks];
  int walk_tail[NumLocks];  // last node linked at the S1 of a move
  int walk_mutex[NumLocks];  // mutex that the condition variable named at that S1
  bit visited_now[NumLocks];
  bit move_at_start[NumLocks];
  int walk_moved[NumLocks];
  sync_time_t requeue_s1_at[NumLocks];  // last requeue S1 on the lock, for race counts
  sync_time_t command_s1_at[NumLocks];  // last ACQUIRE, RELEASE or WAIT in S1 naming the lock as its mutex
  int active_locks[$];

  // MOVES
  sync_command requeue[$];  // moved nodes on their way to S0
  sync_command requeue_now;  // taken by S0 in this cycle
  sync_command revokes[$];  // holds of peer threads that a clean-up gives up, in S0 order
  sync_command revoke_now;  // taken by S0 in this cycle
  sync_command wait_second;  // WAIT whose second S1 cycle comes next

  // NODES
  bit linked[NumNodes];
  bit [NumNodes-1:0] linked_at_start;
  sync_time_t linked_from[NumNodes];
  int node_lock[NumNodes];
  bit node_reader[NumNodes];
  bit [1:0] node_level[NumNodes];
  sync_time_t node_deadline[NumNodes];
  int node_run[NumNodes];
  bit node_moved[NumNodes];
  bit timeout_armed[NumNodes];
  int next_run;

  // STATUS
  bfa_status_t status[NumNodes];
  sync_status_entry_t history[NumNodes][$];
  bit write_due[NumNodes];
  bfa_status_t write_value[NumNodes];
  bit write_ambiguous[NumNodes];
  bit arrive_due[NumNodes];  // ARRIVE status, visible two cycles after acceptance
  bfa_status_t arrive_value[NumNodes];
  bit waiting[NumNodes];  // from the visible WAITING to the cycle before the wake
  bit peer_busy[NumThreads];  // own threads waiting at the peer die, kept by the package model
  sync_time_t peer_set_from[NumThreads];  // a set bit reads set from here
  sync_time_t peer_clear_from[NumThreads];  // and clear again from here
  bit link_up;  // in this cycle, set by the package model
  bit [31:0] link_status;  // LinkStatus in this cycle, set by the package model
  bit link_flush;  // peer-down flag of a home clean-up: the intake is dropped
  sync_command forwarded_out[$];  // passed to the link by S1, not yet on fwd req
  sync_entry entries[$];  // forward-table entries taken and not yet known free
  bit s1_peer;  // a forwarded command in S1 in this cycle, in either WAIT cycle
  bit s1_revoke;  // a revocation in S1 in this cycle
  int s1_moved_node;  // node of a moved node in S1 in this cycle, or -1
  bit dropped[NumNodes];  // peer nodes dropped by the clean-up, expired from then on

  // WAKES
  sync_wake plan[$];
  sync_wake woken[$];  // wakes of the current cycle
  bit [NumNodes-1:0] expected_wake;

  // BARRIERS
  bit bar_enable[NumBarriers];
  bit bar_timed[NumBarriers];
  bit [7:0] bar_participants[NumBarriers];
  sync_time_t bar_release[NumBarriers];
  sync_time_t bar_release_before[NumBarriers];  // R that register reads return until
  sync_time_t bar_release_from[NumBarriers];  // this cycle, after a timed close
  sync_time_t bar_period[NumBarriers];
  bit [7:0] bar_arrived[NumBarriers];
  bit bar_sense[NumBarriers];
  bit bar_pending[NumBarriers][2];  // one release of each sense
  sync_time_t bar_due[NumBarriers][2];
  sync_time_t bar_released_at[NumBarriers];
  sync_time_t bar_accepted_at[NumBarriers];
  bit [NumThreads-1:0] bar_episode[NumBarriers];
  bit [31:0] release_staging;

  // OTHER REGISTERS
  bit [31:0] page_reg[NumPageRegs];

  // SYNC LANE
  sync_command port_cmds[NumPorts+1][$];
  sync_time_t port_ready[NumPorts+1];
  int lane_last_capped;  // source of the lane's last capped take
  sync_command lane_out;
  sync_command s1_cmd;
  int held_arrive = -1;  // barrier of an ARRIVE held at the barrier unit in this cycle
  sync_command finished[$];  // accepted, waiting for B
  sync_command accepted_log[$];  // every accepted command, for directed tests
  bit keep_log;
  bit predict_lane;  // no probe at the acceptance points, so the model's own lane stands for them

  // ERROR CAPTURE
  // Errors become visible within a window, so the model keeps every outcome the windows allow
  // and narrows them down with each register read.
  bit track_errors = 1;
  sync_error_t error_log[$];  // not yet visible for certain
  int unsigned error_serial = 0;
  int unsigned errors_applied = 0;
  bit [5:0] err_sticky;
  bit [5:0] sticky_unsure;
  bit [5:0] err_enable;
  longint unsigned count_low;
  longint unsigned count_high;
  sync_record_option record_options[$];
  int unsigned error_reads_checked = 0;

  // CYCLE RESULTS
  int visits_now;
  int move_visits_now;
  int walker_count;
  int s1_lock;  // named by S1 for the busy rule
  int s1_work_lock;  // worked on by S1, which the unlinker leaves alone
  bit s1_release;
  bit s1_move_start;  // SIGNAL or BROADCAST in S1
  bit s1_wait_first;
  bit s1_moved;  // a moved node in S1
  int s1_moved_from;  // its condition variable
  int s1_acquirer;  // thread of an ACQUIRE or ACQUIRE_SHARED in S1, or -1
  int s1_waiter;  // thread of a WAIT in either S1 cycle, or -1

  // STATISTICS AND RACES
  int unsigned races[string];
  int unsigned outcomes[string];
  int unsigned errors_seen[string];
  int unsigned commands;
  sync_coverage coverage;

  function new();
    reset_state();
  endfunction

  // HELPERS

  static function bfa_status_t make_status(bfa_status_state_e state, int index, bit shared,
                                           bit barrier, bfa_sync_error_e error = SyncErrNone);
    bfa_status_t value = '0;
    value.state   = state;
    value.index   = LockIdWidth'(index);
    value.shared  = shared;
    value.barrier = barrier;
    value.error   = error;
    return value;
  endfunction

  static function string status_text(bfa_status_t value);
    string text = $sformatf(
        "%s %s %0d", value.state.name(), choose(value.barrier, "barrier", "lock"), value.index
    );
    if (value.shared) text = {text, " shared"};
    if (value.state == StatusError) text = {text, " ", value.error.name()};
    return text;
  endfunction

  function void race(string name);
    if (races.exists(name)) races[name]++;
    else races[name] = 1;
    if (coverage != null) coverage.sample_race(name);
  endfunction

  function void trace(string message);
    if (bfa_report::verbosity > 1) $display("[%0d] %s", now, message);
  endfunction

  function void count_outcome(string name);
    if (outcomes.exists(name)) outcomes[name]++;
    else outcomes[name] = 1;
  endfunction

  function int unsigned race_count(string name);
    return races.exists(name) ? races[name] : 0;
  endfunction

  // Nodes of both dies at a home, own threads first
  function int num_nodes();
    return int'(cfg.num_threads + cfg.peer_threads);
  endfunction

  function bit is_peer_busy(int thread);
    return thread < int'(NumThreads) && peer_busy[thread] && now >= peer_set_from[thread] &&
        now < peer_clear_from[thread];
  endfunction

  function bit expired(int thread);
    return dropped[thread] || (node_deadline[thread] != NoDeadline && now >= node_deadline[thread]);
  endfunction

  function bit lock_held(int lock);
    return holder[lock] >= 0 || readers[lock] != 0;
  endfunction

  function bit lock_busy(int lock);
    return lock_held(lock) || queue[lock].size() != 0 || walking[lock] || s1_lock == lock;
  endfunction

  function bit deadline_passed(sync_time_t deadline);
    return deadline != NoDeadline && now >= deadline;
  endfunction

  function int lock_count(int lock);
    return lock_mode[lock] == LockSemaphore ? sem_count[lock] : 0;
  endfunction

  function bit [31:0] lock_config(int lock);
    return {16'(lock_initial[lock]), 8'(lock_mutex[lock]), 5'b0, lock_mode[lock]};
  endfunction

  function bit release_pending(int barrier);
    return bar_pending[barrier][0] || bar_pending[barrier][1];
  endfunction

  // Taken at the end of a cycle, so an ARRIVE accepted or held in this cycle counts
  function bit barrier_busy(int barrier);
    return bar_arrived[barrier] != 0 || release_pending(barrier) || held_arrive == barrier ||
        (bar_accepted_at[barrier] != '1 && bar_accepted_at[barrier] + 1 >= now);
  endfunction

  function void note_active(int lock);
    foreach (active_locks[index]) if (active_locks[index] == lock) return;
    active_locks.push_back(lock);
  endfunction

  // RESET

  function void reset_state();
    foreach (lock_mode[lock]) begin
      lock_mode[lock] = LockFifo;
      lock_mutex[lock] = 0;
      lock_initial[lock] = 0;
      sem_count[lock] = 0;
      walk_move[lock] = 0;
      move_at_start[lock] = 0;
      requeue_s1_at[lock] = '1;
      command_s1_at[lock] = '1;
      holder[lock] = -1;
      readers[lock] = '0;
      queue[lock].delete();
      walking[lock] = 0;
      walk_at_start[lock] = 0;
      visited[lock] = '0;
    end
    active_locks.delete();
    requeue.delete();
    requeue_now = null;
    revokes.delete();
    revoke_now = null;
    link_up = 0;
    link_status = '0;
    link_flush = 0;
    forwarded_out.delete();
    entries.delete();
    foreach (peer_busy[thread]) begin
      peer_busy[thread] = 0;
      peer_set_from[thread] = '0;
      peer_clear_from[thread] = '1;
    end
    wait_second = null;
    foreach (linked[thread]) begin
      linked[thread] = 0;
      timeout_armed[thread] = 0;
      status[thread] = '0;
      history[thread].delete();
      history[thread].push_back('{from : now, value: '0});
      write_due[thread] = 0;
      write_ambiguous[thread] = 0;
      arrive_due[thread] = 0;
      waiting[thread] = 0;
      dropped[thread] = 0;
    end
    linked_at_start = '0;
    plan.delete();
    woken.delete();
    foreach (bar_enable[barrier]) begin
      bar_enable[barrier] = 0;
      bar_timed[barrier] = 0;
      bar_participants[barrier] = '0;
      bar_release[barrier] = '0;
      bar_release_before[barrier] = '0;
      bar_release_from[barrier] = '0;
      bar_period[barrier] = '0;
      bar_arrived[barrier] = '0;
      bar_sense[barrier] = 0;
      bar_pending[barrier] = '{0, 0};
      bar_episode[barrier] = '0;
      bar_released_at[barrier] = '1;
      bar_accepted_at[barrier] = '1;
    end
    release_staging = '0;
    foreach (page_reg[index]) page_reg[index] = '0;
    foreach (port_cmds[port]) begin
      for (int index = 0; index < port_cmds[port].size(); index++)
      port_cmds[port][index].outcome = "lost in reset";
      port_cmds[port].delete();
      port_ready[port] = '0;
    end
    foreach (finished[index])
    if (!finished[index].b_seen) finished[index].outcome = "lost in reset";
    finished.delete();
    lane_out = null;
    lane_last_capped = int'(LinkSource);
    s1_cmd = null;
    error_log.delete();
    err_sticky = '0;
    sticky_unsure = '0;
    err_enable = '0;
    count_low = 0;
    count_high = 0;
    record_options.delete();
    begin
      sync_record_option empty = new();
      record_options.push_back(empty);
    end
    apb_phase = ApbIdle;
    apb_refused_at = '1;
    s1_lock = -1;
    s1_work_lock = -1;
    s1_acquirer = -1;
    s1_waiter = -1;
  endfunction

  // STATUS WORDS

  function void set_status(int thread, bfa_status_t value);
    status[thread] = value;
    history[thread].push_back('{from : now, value: value});
    if (history[thread].size() > HistoryDepth) void'(history[thread].pop_front());
  endfunction

  function void write_arrive(int thread, bfa_status_t value);
    arrive_due[thread]   = 1;
    arrive_value[thread] = value;
  endfunction

  // An immediate write becomes visible in the next cycle
  function void write_next(int thread, bfa_status_t value);
    if (write_due[thread]) write_ambiguous[thread] = 1;
    write_due[thread]   = 1;
    write_value[thread] = value;
  endfunction

  // Values that thread's status held at some cycle from first to last
  function void status_window(int thread, sync_time_t first, sync_time_t last,
                              ref bfa_status_t values[$]);
    values.delete();
    for (int index = history[thread].size() - 1; index >= 0; index--) begin
      if (history[thread][index].from > last) continue;
      values.push_back(history[thread][index].value);
      if (history[thread][index].from <= first) break;
    end
  endfunction

  // WAKES

  function void plan_wake(int thread, sync_time_t due, bfa_status_t value, sync_wake_kind_e kind,
                          int lock = 0);
    sync_wake wake = new();
    wake.thread = thread;
    wake.due = due;
    wake.status = value;
    wake.kind = kind;
    wake.lock = lock;
    plan.push_back(wake);
  endfunction

  // Statuses and wake lines of the cycle. Wakes take precedence over immediate writes.
  function void settle_statuses();
    bit [NumNodes-1:0] from_wake = '0;
    int timeouts = 0;
    woken.delete();
    expected_wake = '0;

    foreach (timeout_armed[thread]) begin
      if (timeout_armed[thread] && now == node_deadline[thread] + 2) begin
        timeouts++;
        timeout_armed[thread] = 0;
        plan_wake(thread, now, make_status(StatusTimeout, node_lock[thread], node_reader[thread], 0
                  ), WakeTimeout, node_lock[thread]);
        count_outcome("timeout");
        if (node_moved[thread]) race("moved_timeout_on_mutex");
        // Queued live at its requeue S1, so it expired on the mutex's queue
        if (node_moved[thread] && linked_from[thread] <= node_deadline[thread])
          race("moved_expired_on_mutex_queue");
      end
    end
    if (timeouts == int'(cfg.num_threads)) race("expire_all_threads");

    for (int index = 0; index < plan.size(); index++) begin
      if (plan[index].due != now) continue;
      woken.push_back(plan[index]);
      plan.delete(index);
      index--;
    end
    foreach (woken[index]) begin
      int thread = woken[index].thread;
      if (expected_wake[thread])
        bfa_report::fail($sformatf("model: two wakes for thread %0d at %0d", thread, now));
      expected_wake[thread] = 1;
      if (woken[index].remote) continue;
      from_wake[thread] = 1;
      waiting[thread]   = 0;
      set_status(thread, woken[index].status);
    end

    foreach (write_due[thread]) begin
      if (!write_due[thread]) continue;
      write_due[thread] = 0;
      if (write_ambiguous[thread]) begin
        race("two_writes_one_cycle");
        write_ambiguous[thread] = 0;
      end
      if (from_wake[thread]) begin
        race("wake_over_write");
      end else begin
        set_status(thread, write_value[thread]);
        if (write_value[thread].state == StatusWaiting) waiting[thread] = 1;
      end
    end

    // An accepted ARRIVE makes its thread wait from the next cycle, one before its status shows
    foreach (arrive_due[thread]) begin
      if (!arrive_due[thread]) continue;
      arrive_due[thread] = 0;
      write_next(thread, arrive_value[thread]);
      if (arrive_value[thread].state == StatusWaiting) waiting[thread] = 1;
    end
  endfunction

  // BARRIER RELEASES

  function void release_barriers();
    foreach (bar_pending[barrier]) begin
      for (int sense = 0; sense < 2; sense++) begin
        if (!bar_pending[barrier][sense] || bar_due[barrier][sense] != now) continue;
        bar_pending[barrier][sense] = 0;
        bar_released_at[barrier] = now;
      end
    end
  endfunction

  // HAND-OFF VISITS

  function void start_walk(int lock, sync_time_t origin, bit by_unlinker);
    walking[lock] = 1;
    visited[lock] = '0;
    walk_start[lock] = now;
    walk_origin[lock] = origin;
    walk_by_unlinker[lock] = by_unlinker;
    walk_skips[lock] = 0;
    walk_visits[lock] = 0;
    walk_move[lock] = 0;
    walk_moved[lock] = 0;
    note_active(lock);
  endfunction

  function void start_move(int lock, sync_time_t origin, bit broadcast);
    start_walk(lock, origin, 0);
    walk_move[lock] = 1;
    walk_broadcast[lock] = broadcast;
    walk_tail[lock] = queue[lock][$];
    walk_mutex[lock] = lock_mutex[lock];
  endfunction

  function int first_unvisited(int lock);
    for (int index = 0; index < queue[lock].size(); index++)
    if (!visited[lock][queue[lock][index]]) return index;
    return -1;
  endfunction

  function void plan_grant(int lock, int thread, bit shared);
    sync_wake wake = new();
    wake.thread = thread;
    wake.due = now + 2;
    wake.status = make_status(StatusGranted, lock, shared, 0);
    wake.kind = WakeGrant;
    wake.lock = lock;
    wake.origin = walk_origin[lock];
    wake.by_unlinker = walk_by_unlinker[lock];
    wake.skips = walk_visits[lock];
    plan.push_back(wake);
    timeout_armed[thread] = 0;
    if (walk_skips[lock] > 0 && linked_from[thread] > walk_start[lock] + 1)
      race("granted_after_insert_past_skips");
    count_outcome(choose(shared, "granted by hand-off (reader)", "granted by hand-off"));
    if (coverage != null)
      coverage.sample_handoff(lock_mode[lock], walk_skips[lock], walk_by_unlinker[lock]);
  endfunction

  function void remove_node(int lock, int position);
    linked[queue[lock][position]] = 0;
    queue[lock].delete(position);
  endfunction

  function void visit(int lock);
    int position = first_unvisited(lock);
    int thread;
    if (position < 0) begin
      bfa_report::fail($sformatf("model: hand-off on lock %0d with no node to visit", lock));
      walking[lock] = 0;
      return;
    end
    thread = queue[lock][position];
    visited[lock][thread] = 1;
    visits_now++;
    visited_now[lock] = 1;
    if (expired(thread)) trace($sformatf("visit lock %0d node %0d, expired", lock, thread));
    else trace($sformatf("visit lock %0d node %0d", lock, thread));

    if (walk_move[lock]) begin
      move_visit(lock, position);
      return;
    end

    if (expired(thread)) begin
      walk_skips[lock]++;
      walk_visits[lock]++;
      if (first_unvisited(lock) < 0) begin
        walking[lock] = 0;
        // A post whose walk finds no live node keeps its unit
        if (lock_mode[lock] == LockSemaphore) begin
          sem_count[lock]++;
          race("semaphore_walk_ended_without_grant");
        end
      end
      return;
    end

    walking[lock] = 0;
    if (lock_mode[lock] == LockReaderWriter && node_reader[thread]) begin
      int run = node_run[thread];
      int granted = 0;
      for (int index = 0; index < queue[lock].size(); index++) begin
        int member = queue[lock][index];
        if (node_run[member] != run) continue;
        if (!expired(member)) begin
          readers[lock][member] = 1;
          plan_grant(lock, member, 1);
          granted++;
        end else begin
          race("expired_reader_left_with_run");
        end
        remove_node(lock, index);
        index--;
      end
      if (granted > 1) race("reader_run_woken_together");
    end else if (lock_mode[lock] == LockReaderWriter && readers[lock] != 0) begin
      race("writer_blocked_by_readers");
    end else begin
      if (lock_mode[lock] == LockSemaphore) race("semaphore_granted_by_walk");
      else holder[lock] = thread;
      plan_grant(lock, thread, 0);
      remove_node(lock, position);
    end
  endfunction

  // A move skips expired nodes and passes live ones to the requeue slot
  function void move_visit(int lock, int position);
    int thread = queue[lock][position];
    bit live = !expired(thread);
    move_visits_now++;
    if (live) begin
      sync_command moved = new();
      moved.moved = 1;
      moved.port = -1;
      moved.thread = thread;
      moved.kind = SyncAcquire;
      moved.index = walk_mutex[lock];
      moved.deadline = node_deadline[thread];
      moved.level = node_level[thread];
      moved.from_lock = lock;
      moved.origin = walk_origin[lock];
      moved.visits = walk_visits[lock];
      moved.take_time = now + 1;
      remove_node(lock, position);
      node_lock[thread]  = moved.index;
      node_moved[thread] = 1;
      walk_moved[lock]++;
      requeue.push_back(moved);
      if (moved.deadline != NoDeadline && moved.deadline <= now + 2)
        race("moved_expiring_before_requeue");
    end else begin
      walk_skips[lock]++;
      race("move_skipped_expired");
      if (walk_visits[lock] == 0 && now == node_deadline[thread])
        race("signal_skipped_expiring_head");
    end
    walk_visits[lock]++;
    if (thread == walk_tail[lock] || first_unvisited(
            lock
        ) < 0 || (live && !walk_broadcast[lock])) begin
      walking[lock]   = 0;
      walk_move[lock] = 0;
      if (walk_moved[lock] > 100) race("broadcast_moved_over_100");
    end
  endfunction

  function void run_visits();
    foreach (walking[lock]) begin
      walk_at_start[lock] = walking[lock];
      move_at_start[lock] = walk_move[lock];
      visited_now[lock]   = 0;
    end
    visits_now = 0;
    move_visits_now = 0;
    foreach (active_locks[index]) begin
      int lock = active_locks[index];
      if (walking[lock] && walk_start[lock] < now) visit(lock);
    end
  endfunction

  // S1

  function void reject(sync_command command, bfa_sync_error_e error);
    bit barrier = command.kind == SyncArrive;
    command.expected_resp = RespSlverr;
    command.outcome = {"rejected ", error.name()};
    if (command.thread < cfg.num_threads && barrier)
      write_arrive(command.thread, make_status(StatusError, command.index, 0, 1, error));
    else if (command.thread < num_nodes())
      write_next(command.thread, make_status(
                 StatusError, command.index, command.kind == SyncAcquireShared, 0, error));
    log_error(ErrClassSync, 4'(error), 8'(command.thread), 44'(command.index), command.accept_time,
              command.accept_time);
    if (errors_seen.exists(error.name())) errors_seen[error.name()]++;
    else errors_seen[error.name()] = 1;
    if (coverage != null) coverage.sample_error(error, command.kind);
  endfunction

  function void queue_node(sync_command command, bit reader);
    int lock = command.index;
    int thread = command.thread;
    int position = queue[lock].size();

    if (lock_mode[lock] == LockPriority && !reader) begin
      int next_visit = walking[lock] ? first_unvisited(lock) : -1;
      position = 0;
      for (int index = 0; index < queue[lock].size(); index++)
      if (node_level[queue[lock][index]] >= command.level) position = index + 1;
      if (next_visit >= 0 && position <= next_visit) race("inserted_ahead_of_walk");
    end

    node_lock[thread] = lock;
    node_reader[thread] = reader;
    node_level[thread] = command.level;
    node_deadline[thread] = command.deadline;
    node_moved[thread] = command.moved;
    linked[thread] = 1;
    linked_from[thread] = now + 1;
    timeout_armed[thread] = !dropped[thread];
    if (reader && position > 0 && node_reader[queue[lock][position-1]]) begin
      node_run[thread] = node_run[queue[lock][position-1]];
    end else begin
      node_run[thread] = next_run++;
    end
    queue[lock].insert(position, thread);
    if (walking[lock]) race("queued_during_walk");
    if (command.deadline != NoDeadline && command.deadline <= now + 2)
      race("queued_expiring_within_two");
    note_active(lock);
  endfunction

  // Checks in the order of the error table, or SyncErrNone
  function bfa_sync_error_e lock_error(sync_command command);
    int lock = command.index;
    int thread = command.thread;
    bfa_lock_mode_e mode = command.mode;
    bit holds;
    if (thread >= num_nodes()) return SyncErrBadThread;
    if (lock >= int'(cfg.num_locks)) return SyncErrBadIndex;
    if (waiting[thread] || (!command.peer && is_peer_busy(thread))) return SyncErrThreadWaiting;
    if (command.kind inside {SyncAcquire, SyncRelease} && mode == LockCondition)
      return SyncErrWrongMode;
    if (sync_command::on_condition(command.kind) && mode != LockCondition) return SyncErrWrongMode;
    if (command.kind == SyncWait && !(command.mutex_mode inside {LockFifo, LockPriority}))
      return SyncErrWrongMode;
    if (command.kind == SyncAcquireShared && mode != LockReaderWriter)
      return SyncErrSharedExclusive;
    holds = holder[lock] == thread || readers[lock][thread];
    if (command.kind inside {SyncAcquire, SyncAcquireShared} && mode != LockSemaphore && holds)
      return SyncErrAlreadyHeld;
    if (command.kind == SyncRelease && mode != LockSemaphore && !holds) return SyncErrNotHolder;
    if (command.kind == SyncWait && holder[command.mutex] != thread) return SyncErrNotHolder;
    if (command.kind == SyncRelease && mode == LockSemaphore && sem_count[lock] == int'(SemCountMax))
      return SyncErrCountOverflow;
    return SyncErrNone;
  endfunction

  function void run_s1(sync_command command);
    int lock = command.index;
    int thread = command.thread;
    bit shared = command.kind == SyncAcquireShared;
    bfa_sync_error_e error;

    if (command.moved) begin
      run_requeue(command);
      return;
    end
    if (command.revoke) begin
      run_revoke(command);
      return;
    end
    if (command.forward) begin
      run_forward(command);
      return;
    end
    command.done = 1;
    command.done_time = now;
    command.expected_resp = RespOkay;
    commands++;
    if (command.kind == SyncWait) wait_second = command;
    begin
      int named = command.kind == SyncWait ? command.mutex : lock;
      if (command.kind inside {SyncAcquire, SyncRelease, SyncWait} && named >= 0 && named < int'(cfg.num_locks)) begin
        command_s1_at[named] = now;
        if (requeue_s1_at[named] != '1 && requeue_s1_at[named] + 1 == now)
          race("mutex_command_beside_requeue");
      end
    end
    error = lock_error(command);
    if (error != SyncErrNone) begin
      reject(command, error);
      keep_result(command);
      count_outcome("rejected");
      trace($sformatf("S1 %s: %s", command.describe(), command.outcome));
      if (coverage != null && lock < int'(cfg.num_locks))
        coverage.sample_command(command.mode, command.kind, 4);
      return;
    end
    note_active(lock);

    case (command.kind)
      SyncAcquire, SyncAcquireShared: begin
        bit live_queued = 0;
        bit free;
        for (int index = 0; index < queue[lock].size(); index++)
        if (!expired(queue[lock][index])) live_queued = 1;
        if (command.mode == LockSemaphore) free = sem_count[lock] > 0;
        else if (shared)
          free = holder[lock] < 0 && (readers[lock] != 0 ? !live_queued : !walking[lock]);
        else free = !lock_held(lock) && !walking[lock];
        if (free) begin
          if (command.mode == LockSemaphore) begin
            sem_count[lock]--;
            if (sem_count[lock] == 0) race("semaphore_count_zero");
            if (walking[lock]) race("semaphore_acquire_during_walk");
            if (walk_at_start[lock]) race("semaphore_acquire_as_walk_ended");
          end else if (shared) begin
            readers[lock][thread] = 1;
          end else begin
            holder[lock] = thread;
          end
          write_next(thread, make_status(StatusGranted, lock, shared, 0));
          command.outcome = "granted at once";
          if (queue[lock].size() != 0) race("granted_past_expired_nodes");
          if (walk_at_start[lock]) race("granted_as_walk_ended");
          if (coverage != null) coverage.sample_command(command.mode, command.kind, 0);
        end else if (command.deadline <= now) begin
          write_next(thread, make_status(StatusTimeout, lock, shared, 0));
          command.outcome = "refused (try-lock)";
          if (coverage != null) coverage.sample_command(command.mode, command.kind, 2);
        end else begin
          queue_node(command, shared);
          write_next(thread, make_status(StatusWaiting, lock, shared, 0));
          command.outcome = "queued";
          if (coverage != null) coverage.sample_command(command.mode, command.kind, 1);
        end
      end
      SyncRelease: begin
        bit reader = readers[lock][thread];
        bit walk_ended = walk_at_start[lock] && !walking[lock];
        if (walk_ended) race("release_as_walk_ended");
        if (command.mode == LockSemaphore) begin
          if (queue[lock].size() != 0) begin
            start_walk(lock, command.accept_time, 0);
            if (node_deadline[queue[lock][0]] == now + 1) race("semaphore_post_at_head_deadline");
          end else begin
            sem_count[lock]++;
            if (sem_count[lock] == int'(SemCountMax)) race("semaphore_count_max");
          end
        end else if (reader) begin
          readers[lock][thread] = 0;
          if (readers[lock] == 0 && !walking[lock] && queue[lock].size() != 0)
            start_walk(lock, command.accept_time, 0);
        end else begin
          holder[lock] = -1;
          if (queue[lock].size() != 0) start_walk(lock, command.accept_time, 0);
        end
        write_next(thread, make_status(StatusIdle, lock, reader, 0));
        command.outcome = choose(walking[lock] && walk_start[lock] == now,
                                 "released, hand-off started", "released");
        if (queue[lock].size() != 0 && node_deadline[queue[lock][0]] != NoDeadline) begin
          longint offset = longint'(command.accept_time - node_deadline[queue[lock][0]]);
          if (offset < 0 && offset >= -3)
            race($sformatf("release_at_head_deadline_minus_%0d", -offset));
          else if (offset >= 0 && offset <= 3)
            race($sformatf("release_at_head_deadline_plus_%0d", offset));
        end
        if (linked[thread]) race("release_with_own_node_linked");
        if (coverage != null) coverage.sample_command(command.mode, command.kind, 3);
      end
      SyncWait: begin
        int mutex = command.mutex;
        if (command.deadline <= now) begin
          write_next(thread, make_status(StatusTimeout, lock, 0, 0));
          command.outcome = "refused (try-lock)";
          if (coverage != null) coverage.sample_command(command.mode, command.kind, 2);
        end else begin
          holder[mutex] = -1;
          command.to_queue = 1;
          note_active(mutex);
          if (queue[mutex].size() != 0) begin
            start_walk(mutex, command.accept_time, 0);
            race("wait_released_into_handoff");
          end
          write_next(thread, make_status(StatusWaiting, lock, 0, 0));
          command.outcome = choose(walking[mutex], "waiting, hand-off started", "waiting");
          if (command.deadline <= now + 1) race("wait_expires_before_queueing");
          if (coverage != null) coverage.sample_command(command.mode, command.kind, 1);
        end
      end
      SyncSignal, SyncBroadcast: begin
        if (queue[lock].size() != 0)
          start_move(lock, command.accept_time, command.kind == SyncBroadcast);
        else race("signal_without_waiter");
        write_next(thread, make_status(StatusIdle, lock, 0, 0));
        command.outcome = choose(walking[lock], "move started", "no waiter");
        if (coverage != null) coverage.sample_command(command.mode, command.kind, 3);
      end
      default: bfa_report::fail($sformatf("model: %s at the lock engine", command.kind.name()));
    endcase
    keep_result(command);
    count_outcome(command.outcome);
    trace($sformatf("S1 %s: %s", command.describe(), command.outcome));
  endfunction

  function void keep_result(sync_command command);
    if (command.thread < num_nodes() && write_due[command.thread])
      command.result = write_value[command.thread];
  endfunction

  // BIT-15 COMMANDS AT THE REQUESTER

  // Entries in use in this cycle, before the lane and the reads take any
  function int entries_in_use();
    int used = 0;
    for (int index = 0; index < entries.size(); index++) begin
      if (entries[index].free_from <= now) begin
        entries.delete(index);
        index--;
      end else if (entries[index].taken < now) begin
        used++;
      end
    end
    return used;
  endfunction

  function int entries_free();
    int taken_now = 0;
    foreach (entries[index]) if (entries[index].taken == now) taken_now++;
    return int'(cfg.fwd_depth) - entries_in_use() - taken_now;
  endfunction

  function sync_entry take_entry();
    sync_entry entry = new();
    entry.taken = now;
    entries.push_back(entry);
    return entry;
  endfunction

  // Only the second WAIT cycle, the requeue and a revocation's acceptance hold a bit-15 command
  function int forward_hold(sync_command command, output string reason);
    reason = "";
    if (s1_wait_first) reason = "second WAIT cycle";
    else if (requeue_now != null) reason = "requeue";
    else if (revoke_now != null) reason = "revoke";
    return int'(reason != "");
  endfunction

  function void run_forward(sync_command command);
    int thread = command.thread;
    bfa_sync_error_e error = SyncErrNone;
    command.s1_time = now;
    commands++;
    if (thread >= int'(cfg.num_threads)) error = SyncErrBadThread;
    else if (waiting[thread] || is_peer_busy(thread)) error = SyncErrThreadWaiting;
    else if (!link_up) error = SyncErrPeerDown;
    if (error != SyncErrNone) begin
      command.done = 1;
      command.done_time = now;
      command.entry.free_from = now + 1;
      reject(command, error);
      count_outcome("bit-15 command rejected at the requester");
      trace($sformatf("S1 %s: %s", command.describe(), command.outcome));
      return;
    end
    command.expected_resp = RespOkay;
    command.outcome = "forwarded";
    forwarded_out.push_back(command);
    if (command.kind inside {SyncAcquire, SyncAcquireShared, SyncWait}) begin
      peer_busy[thread] = 1;
      peer_set_from[thread] = now + 1;
      peer_clear_from[thread] = '1;
    end
    count_outcome("forwarded");
    trace($sformatf("S1 %s: %s", command.describe(), command.outcome));
  endfunction

  // REVOCATIONS
  // A revocation ranks below the requeue slot and ahead of the sync lane, and waits at S0 for
  // the holds that a RELEASE obeys and for a move in progress

  // The slot's cycles are not predicted: each acceptance comes from the observation point and
  // is checked for its order and its holds
  function void take_revoke(const ref sync_sample_t sample);
    string reason = "";
    revoke_now = null;
    if (!(sample.revoke_valid && sample.revoke_ready)) return;
    if (revokes.size() == 0) begin
      bfa_report::fail($sformatf(
                       "revocation of lock %0d by node %0d at %0d, none due",
                       sample.revoke_lock,
                       sample.revoke_node,
                       now
                       ));
      return;
    end
    if (revokes[0].index != sample.revoke_lock || revokes[0].thread != sample.revoke_node)
      bfa_report::fail($sformatf(
                       "revocation of lock %0d by node %0d at %0d, expected lock %0d by node %0d",
                       sample.revoke_lock,
                       sample.revoke_node,
                       now,
                       revokes[0].index,
                       revokes[0].thread
                       ));
    if (requeue_now != null) reason = "requeue";
    else if (s1_wait_first) reason = "second WAIT cycle";
    else if (walker_count >= int'(cfg.num_walkers) - 1) reason = "walkers";
    if (reason != "")
      bfa_report::fail($sformatf(
                       "revocation of lock %0d accepted at %0d, but it must be held (%s)",
                       sample.revoke_lock,
                       now,
                       reason
                       ));
    revoke_now = revokes.pop_front();
    revoke_now.accepted = 1;
    revoke_now.accept_time = now;
    race("peer_hold_revoked");
  endfunction

  // Gives up a peer thread's hold as its RELEASE would, leaving the status word to the clean-up
  function void run_revoke(sync_command command);
    int lock = command.index;
    int thread = command.thread;
    note_active(lock);
    if (readers[lock][thread]) begin
      readers[lock][thread] = 0;
      if (readers[lock] == 0 && !walking[lock] && queue[lock].size() != 0)
        start_walk(lock, command.accept_time, 0);
    end else if (holder[lock] == thread) begin
      holder[lock] = -1;
      if (queue[lock].size() != 0) start_walk(lock, command.accept_time, 0);
    end else begin
      bfa_report::fail(
          $sformatf("model: revocation of lock %0d, which node %0d does not hold", lock, thread));
    end
    command.outcome =
        choose(walking[lock] && walk_start[lock] == now, "revoked, hand-off started", "revoked");
    count_outcome(command.outcome);
    trace($sformatf("S1 revocation of lock %0d from node %0d: %s", lock, thread, command.outcome));
  endfunction

  // Every node of the peer die counts as expired from the next cycle on, and no wake or timeout
  // writes its status word
  function void drop_peer_nodes();
    for (int node = int'(cfg.num_threads); node < num_nodes(); node++) begin
      dropped[node] = 1;
      timeout_armed[node] = 0;
      for (int index = 0; index < plan.size(); index++) begin
        if (plan[index].thread != node || plan[index].remote) continue;
        plan.delete(index);
        index--;
      end
    end
  endfunction

  // Holds of peer nodes in increasing lock order, and the readers of one lock in node order
  function void queue_revocations();
    revokes.delete();
    for (int lock = 0; lock < int'(cfg.num_locks); lock++) begin
      for (int node = int'(cfg.num_threads); node < num_nodes(); node++) begin
        if (holder[lock] != node && !readers[lock][node]) continue;
        begin
          sync_command revocation = new();
          revocation.revoke = 1;
          revocation.peer   = 1;
          revocation.port   = -1;
          revocation.thread = node;
          revocation.kind   = SyncRelease;
          revocation.index  = lock;
          revokes.push_back(revocation);
        end
      end
    end
  endfunction

  // Clean-up finished: no peer node linked and no hold of a peer thread left
  function bit peer_clean();
    if (revokes.size() != 0 || revoke_now != null || s1_revoke || (s1_cmd != null && s1_cmd.revoke))
      return 0;
    if (s1_moved_node >= int'(cfg.num_threads)) return 0;
    foreach (requeue[index]) if (requeue[index].thread >= int'(cfg.num_threads)) return 0;
    if (requeue_now != null && requeue_now.thread >= int'(cfg.num_threads)) return 0;
    if (s1_cmd != null && s1_cmd.moved && s1_cmd.thread >= int'(cfg.num_threads)) return 0;
    for (int node = int'(cfg.num_threads); node < num_nodes(); node++) if (linked[node]) return 0;
    for (int lock = 0; lock < int'(cfg.num_locks); lock++) begin
      if (holder[lock] >= int'(cfg.num_threads)) return 0;
      if ((readers[lock] >> cfg.num_threads) != 0) return 0;
    end
    return 1;
  endfunction

  // Second S1 cycle of a WAIT, which queues its node even when D has been reached since
  function void run_wait_queue(sync_command command);
    if (!command.to_queue) return;
    queue_node(command, 0);
    if (deadline_passed(command.deadline)) race("wait_expired_between_cycles");
    trace($sformatf("S1 %s: node queued", command.describe()));
  endfunction

  // A moved node at S1, an ACQUIRE of the mutex without the checks, done or B
  function void run_requeue(sync_command command);
    int mutex = command.index;
    int thread = command.thread;
    note_active(mutex);
    requeue_s1_at[mutex] = now;
    if (command_s1_at[mutex] != '1 && command_s1_at[mutex] + 1 == now)
      race("mutex_command_beside_requeue");
    // A dropped peer node is queued already expired, and its word is left to the clean-up
    if (!deadline_passed(
            command.deadline
        ) && !dropped[thread] && !lock_held(
            mutex
        ) && !walking[mutex]) begin
      sync_wake wake = new();
      holder[mutex] = thread;
      wake.thread = thread;
      wake.due = now + 2;
      wake.status = make_status(StatusGranted, mutex, 0, 0);
      wake.kind = WakeGrant;
      wake.lock = mutex;
      wake.origin = command.origin;
      wake.by_move = 1;
      wake.skips = command.visits;
      plan.push_back(wake);
      timeout_armed[thread] = 0;
      command.outcome = "moved and granted";
      race("moved_granted_at_requeue");
    end else begin
      if (deadline_passed(command.deadline)) race("moved_expired_in_requeue");
      else race("moved_queued_on_mutex");
      queue_node(command, 0);
      if (!dropped[thread]) write_next(thread, make_status(StatusWaiting, mutex, 0, 0));
      command.outcome = "moved and queued";
    end
    count_outcome(command.outcome);
    trace($sformatf("requeue %s: %s", command.describe(), command.outcome));
  endfunction

  // UNLINKER

  function bit candidate(int thread);
    int lock = node_lock[thread];
    return linked[thread] && linked_from[thread] <= now && expired(
        thread
    ) && lock != s1_work_lock && !walk_at_start[lock] && !walking[lock];
  endfunction

  function void unlink(int thread);
    int lock = node_lock[thread];
    int position = -1;
    int previous;
    int next;
    for (int index = 0; index < queue[lock].size(); index++)
    if (queue[lock][index] == thread) position = index;
    if (position < 0) begin
      bfa_report::fail($sformatf(
                       "model: node %0d linked but not in the queue of lock %0d", thread, lock));
      linked[thread] = 0;
      return;
    end
    previous = position > 0 ? queue[lock][position-1] : -1;
    next = position + 1 < queue[lock].size() ? queue[lock][position+1] : -1;
    remove_node(lock, position);

    // Runs merge only when the unlinker takes out a writer from between them
    if (lock_mode[lock] == LockReaderWriter && !node_reader[thread] && previous >= 0 && next >= 0 &&
        node_reader[previous] && node_reader[next]) begin
      int merged = node_run[next];
      for (int index = 0; index < queue[lock].size(); index++)
      if (node_run[queue[lock][index]] == merged) node_run[queue[lock][index]] = node_run[previous];
      race("runs_merged");
    end
  endfunction

  function void run_unlinker(int preferred);
    int order[$];
    // A removal can start a hand-off, so none is made while every walker may be busy
    if (walker_count >= int'(cfg.num_walkers)) begin
      for (int thread = 0; thread < num_nodes(); thread++)
      if (candidate(thread)) begin
        race("unlinker_stopped_by_walkers");
        break;
      end
      return;
    end
    // During a home clean-up peer nodes go ahead of every local one
    if (link_flush)
      for (int thread = int'(cfg.num_threads); thread < num_nodes(); thread++)
      if (candidate(thread)) order.push_back(thread);
    if (preferred >= 0 && candidate(
            preferred
        ) && !(link_flush && preferred >= int'(cfg.num_threads)))
      order.push_back(preferred);
    for (int thread = 0; thread < num_nodes(); thread++) begin
      if (thread == preferred || !candidate(thread)) continue;
      if (link_flush && thread >= int'(cfg.num_threads)) continue;
      order.push_back(thread);
    end
    if (order.size() == 0) return;

    begin
      int thread = order[0];
      int lock = node_lock[thread];
      bit opens = lock_mode[lock] == LockReaderWriter && readers[lock] != 0 && queue[lock][0] == thread &&
          queue[lock].size() > 1 && node_reader[queue[lock][1]];
      unlink(thread);
      trace($sformatf("unlinker removed node %0d of lock %0d", thread, lock));
      if (opens) begin
        start_walk(lock, now, 1);
        race("unlinker_started_handoff");
      end
      if (thread == preferred) race("unlinker_took_held_acquire_node");
      if (order.size() > 1) race("unlinker_with_several_candidates");
    end
  endfunction

  // S0 HOLDS
  // 0 no hold, 1 hold, 2 either reading of the specification

  function int lock_hold(sync_command command, output string reason);
    bfa_sync_kind_e kind = command.kind;
    if (command.forward) return forward_hold(command, reason);
    reason = "";
    if (s1_wait_first) reason = "second WAIT cycle";
    else if (requeue_now != null) reason = "requeue";
    else if (revoke_now != null) reason = "revoke";
    else if (kind == SyncWait && command.presented_at == now) reason = "mutex read";
    else if (kind != SyncAcquire && kind != SyncAcquireShared && walker_count >= int'(cfg.num_walkers) - 1)
      reason = "walkers";
    else if (sync_command::on_condition(kind) && (move_visits_now != 0 || s1_move_start))
      reason = "move";
    else if (kind == SyncRelease && command.index < int'(cfg.num_locks) && lock_mode[command.index] == LockSemaphore &&
             (visited_now[command.index] || (s1_release && s1_lock == command.index)))
      reason = "semaphore post";
    if (reason != "") return 1;
    reason = "own node";
    return own_node_hold(command);
  endfunction

  function int own_node_hold(sync_command command);
    int thread = command.thread;
    if (!(command.kind inside {SyncAcquire, SyncAcquireShared, SyncWait})) return 0;
    if (thread >= num_nodes() || linked_from[thread] > now || !expired(thread)) return 0;
    if (linked[thread]) return 1;
    // Removed by a run grant in this very cycle
    if (linked_at_start[thread]) return 2;
    return 0;
  endfunction

  // The barrier unit holds an ARRIVE while an acquire of its thread is in S1, or a WAIT of its
  // thread in either S1 cycle, and the lane hands on nothing while S0 takes a moved node
  function int arrive_hold(sync_command command, output string reason);
    reason = "";
    if (requeue_now != null) reason = "requeue";
    else if (revoke_now != null) reason = "revoke";
    else if (command.thread == s1_acquirer) reason = "own acquire in S1";
    else if (command.thread == s1_waiter) reason = "own WAIT";
    return int'(reason != "");
  endfunction

  function bfa_sync_error_e arrive_error(sync_command command);
    int barrier = command.index;
    if (command.thread >= int'(cfg.num_threads)) return SyncErrBadThread;
    if (barrier >= int'(cfg.num_barriers)) return SyncErrBadIndex;
    if (waiting[command.thread] || is_peer_busy(command.thread)) return SyncErrThreadWaiting;
    if (!bar_enable[barrier]) return SyncErrBarrierDisabled;
    if (command.sense != bar_sense[barrier] || bar_pending[barrier][command.sense])
      return SyncErrBarrierSense;
    return SyncErrNone;
  endfunction

  // BARRIER ACCEPTANCE

  function void run_arrive(sync_command command);
    int barrier = command.index;
    int thread = command.thread;
    bfa_sync_error_e error = arrive_error(command);
    command.done = 1;
    command.done_time = now + 1;
    command.expected_resp = RespOkay;
    commands++;
    if (barrier < int'(cfg.num_barriers)) bar_accepted_at[barrier] = now;
    if (error != SyncErrNone) begin
      if (error == SyncErrBarrierSense && command.sense == bar_sense[barrier])
        race("sense_release_still_pending");
      reject(command, error);
      count_outcome("rejected");
      if (coverage != null) coverage.sample_command(LockFifo, SyncArrive, 4);
      return;
    end

    write_arrive(thread, make_status(StatusWaiting, barrier, 0, 1));
    bar_arrived[barrier]++;
    bar_episode[barrier][thread] = 1;
    command.outcome = "arrived";
    if (release_pending(barrier)) race("arrived_while_release_pending");
    if (bar_arrived[barrier] == bar_participants[barrier]) begin
      sync_time_t due = now + 3;
      bit sense = bar_sense[barrier];
      if (bar_timed[barrier]) begin
        if (bar_release[barrier] > due) due = bar_release[barrier];
        race(choose(bar_release[barrier] > now + 3, "timed_release_at_r", "timed_release_at_arrival"
             ));
        bar_release_before[barrier] = bar_release[barrier];
        bar_release_from[barrier] = now + 2;
        bar_release[barrier] = bar_release[barrier] + bar_period[barrier];
      end else begin
        race("counting_release");
      end
      if (release_pending(barrier)) race("two_episodes_pending");
      if (bar_released_at[barrier] == now) race("closing_arrive_in_release_cycle");
      bar_arrived[barrier] = '0;
      bar_sense[barrier] = !sense;
      bar_pending[barrier][sense] = 1;
      bar_due[barrier][sense] = due;
      for (int member = 0; member < NumThreads; member++) begin
        if (!bar_episode[barrier][member]) continue;
        plan_wake(member, due, make_status(StatusReleased, barrier, 0, 1), WakeBarrier);
      end
      bar_episode[barrier] = '0;
      command.outcome = "closed episode";
    end
    count_outcome(command.outcome);
    trace($sformatf("barrier %s: %s", command.describe(), command.outcome));
    if (coverage != null) coverage.sample_command(LockFifo, SyncArrive, 1);
  endfunction

  // SYNC LANE

  function void add_command(sync_command command);
    port_cmds[command.port].push_back(command);
  endfunction

  // A single die has no link, whatever the peer field holds
  function bit from_link(bfa_sync_cmd_t seen);
    return cfg.peer_threads != 0 && seen.peer === 1'b1;
  endfunction

  function bit same_command(sync_command command, bfa_sync_cmd_t seen);
    bit peer = from_link(seen);
    int node = int'(seen.thread) + (peer ? int'(cfg.num_threads) : 0);
    bit forward = cfg.peer_threads != 0 && seen.forward === 1'b1;
    bit same = node == command.thread && peer == command.peer && forward == command.forward && seen.kind == command.kind && int'(seen.index) == command.index &&
        seen.stamp == StampWidth'(command.data_time + 1 - reset_end);
    if (command.kind inside {SyncAcquire, SyncAcquireShared, SyncWait})
      same &= seen.deadline == command.deadline;
    if (command.kind inside {SyncAcquire, SyncWait}) same &= seen.level == command.level;
    if (command.kind == SyncArrive) same &= seen.sense == command.sense;
    return same;
  endfunction

  function sync_command find_presented(bfa_sync_cmd_t seen);
    int port = from_link(seen) ? int'(LinkSource) : int'(seen.tag.port);
    if (from_link(seen) && link_flush) return lane_out != null && lane_out.peer ? lane_out : null;
    if (port_cmds[port].size() == 0) begin
      bfa_report::fail($sformatf(
                       "sync lane presented thread %0d %s %0d from port %0d, which has no command waiting",
                       seen.thread,
                       seen.kind.name(),
                       seen.index,
                       port
                       ));
      return null;
    end
    if (!same_command(port_cmds[port][0], seen))
      bfa_report::fail($sformatf(
                       "sync lane presented thread %0d %s %0d stamp %04h from port %0d, expected %s stamp %04h",
                       seen.thread,
                       seen.kind.name(),
                       seen.index,
                       seen.stamp,
                       port,
                       port_cmds[port][0].describe(),
                       StampWidth'(port_cmds[port][0].data_time + 1 - reset_end)
                       ));
    return port_cmds[port][0];
  endfunction

  function void arbitrate();
    sync_command best = null;
    sync_time_t  best_since;
    sync_command capped           [NumPorts+1];
    int          capped_count = 0;
    lane_out = null;
    foreach (port_cmds[port]) begin
      sync_command head = null;
      sync_time_t  present;
      for (int index = 0; index < port_cmds[port].size(); index++) begin
        if (!port_cmds[port][index].in_lane) begin
          head = port_cmds[port][index];
          break;
        end
      end
      if (head == null) continue;
      if (port == int'(LinkSource) && link_flush) continue;
      if (head.forward && entries_free() <= 0) begin
        race("bit-15 command waiting for a forward-table entry");
        continue;
      end
      present = head.data_time + 1;
      if (port_ready[port] > present) present = port_ready[port];
      if (present > now) continue;

      // On a dual die every source's age is capped at LaneAgeLimit, counted in full cycles
      if (cfg.peer_threads != 0 && now - head.data_time - 1 >= LaneAgeLimit) begin
        capped[port] = head;
        capped_count++;
        continue;
      end
      if (best == null || head.data_time < best_since) begin
        best = head;
        best_since = head.data_time;
      end
    end

    // Capped heads go first, in rotating order after the last capped take
    if (capped_count != 0) begin
      for (int step = 1; step <= int'(NumPorts) + 1; step++) begin
        int source = (lane_last_capped + step) % (int'(NumPorts) + 1);
        if (capped[source] != null) begin
          best = capped[source];
          lane_last_capped = source;
          break;
        end
      end
      race(capped_count > 1 ? "capped lane heads tied" : "capped lane head");
    end

    if (best == null) return;
    best.in_lane = 1;
    port_ready[best.port] = now + 1;
    lane_out = best;
    if (best.forward) best.entry = take_entry();
  endfunction

  function void accept(sync_command command);
    command.accepted = 1;
    command.accept_time = now;
    for (int index = 0; index < port_cmds[command.port].size(); index++) begin
      if (port_cmds[command.port][index] == command) begin
        port_cmds[command.port].delete(index);
        break;
      end
    end
    finished.push_back(command);
    if (keep_log) accepted_log.push_back(command);
    if (command.forward) begin
      s1_cmd = command;
      return;
    end
    if (command.index < int'(cfg.num_locks)) command.mode = lock_mode[command.index];
    if (command.kind == SyncWait && command.mutex >= 0)
      command.mutex_mode = lock_mode[command.mutex];
    if (command.kind == SyncArrive) run_arrive(command);
    else s1_cmd = command;
  endfunction

  function void lane_cycle(const ref sync_sample_t sample);
    sync_command presented = null;
    bit to_lock = sample.lock_valid;
    bit ready = 0;
    int hold = 0;
    int preferred = -1;
    string reason;

    if (predict_lane) begin
      presented = lane_out;
      to_lock   = presented != null && presented.kind != SyncArrive;
    end else if (sample.lock_valid) begin
      presented = find_presented(sample.lock_cmd);
      ready = sample.lock_ready;
    end else if (sample.barrier_valid) begin
      presented = find_presented(sample.barrier_cmd);
      ready = sample.barrier_ready;
    end

    // A forwarded command at S0 in the first cycle of a home clean-up is removed without acceptance
    if (link_flush && sample.lock_valid && sample.lock_ready && from_link(sample.lock_cmd))
      bfa_report::fail($sformatf(
                       "forwarded command of node %0d accepted at %0d with the peer-down flag set",
                       int'(sample.lock_cmd.thread) + int'(cfg.num_threads),
                       now
                       ));
    if (link_flush && lane_out != null && lane_out.peer) begin
      lane_out.outcome = "dropped by the peer's loss";
      lane_out.in_lane = 0;
      lane_out = null;
      if (presented != null && presented.peer) presented = null;
      race("forwarded command dropped at S0");
    end

    // Lane order
    if (presented != lane_out) begin
      if (lane_out != null && !lane_out.reported) begin
        string seen = "nothing";
        if (presented != null) seen = presented.describe();
        lane_out.reported = 1;
        bfa_report::fail($sformatf(
                         "sync lane at %0d: expected %s at the acceptance point, saw %s",
                         now,
                         lane_out.describe(),
                         seen
                         ));
      end else if (lane_out == null && !presented.reported) begin
        presented.reported = 1;
        bfa_report::fail(
            $sformatf(
            "sync lane at %0d: %s presented earlier than the lane allows", now, presented.describe()
            ));
      end
      if (lane_out != null) lane_out.in_lane = 0;
      lane_out = presented;
      if (presented != null) presented.in_lane = 1;
    end

    // Holds
    if (presented != null && presented.presented_at == '1) begin
      presented.presented_at = now;
      if (presented.kind == SyncWait && presented.index < int'(cfg.num_locks))
        presented.mutex = lock_mutex[presented.index];
    end
    if (presented != null) begin
      hold = to_lock ? lock_hold(presented, reason) : arrive_hold(presented, reason);
      if (predict_lane) begin
        // A hold that rests on a grant in this very cycle shows only at the probe
        if (hold == 2)
          bfa_report::fail(
              $sformatf("%s: hold at %0d cannot be told from the ports", presented.describe(), now
              ));
        ready = hold == 0;
      end
    end
    held_arrive = (presented != null && !to_lock && !ready) ? presented.index : -1;
    if (presented != null) begin
      if (to_lock && !presented.forward && own_node_hold(presented) != 0)
        preferred = presented.thread;
      if (hold == 1 && ready) begin
        bfa_report::fail(
            $sformatf(
            "%s accepted at %0d, but it must be held (%s)", presented.describe(), now, reason));
      end else if (hold == 0 && !ready) begin
        if (!presented.reported)
          bfa_report::fail($sformatf("%s held at %0d without a reason", presented.describe(), now));
        presented.reported = 1;
      end else if (hold == 1) begin
        race($sformatf("held at S0 (%s)", reason));
      end else if (hold == 2) begin
        race($sformatf("unsettled hold (%s)", reason));
      end
    end

    run_unlinker(preferred);

    if (presented != null && ready) begin
      accept(presented);
      lane_out = null;
    end
    if (requeue_now != null) s1_cmd = requeue_now;
    else if (revoke_now != null) s1_cmd = revoke_now;
    if (lane_out == null) arbitrate();
  endfunction

  // ERROR CAPTURE

  // An error whose failing request completed its handshake in cycle `handshake`, or whose first
  // handshake came earlier, is visible from some cycle after `first` up to `handshake` + 4
  function void log_error(bfa_err_class_e err_class, bit [3:0] code, bit [7:0] source,
                          bit [43:0] addr, sync_time_t first, sync_time_t handshake);
    log_window(err_class, code, source, addr, first + 1, handshake + 4);
  endfunction

  function void log_window(bfa_err_class_e err_class, bit [3:0] code, bit [7:0] source,
                           bit [43:0] addr, sync_time_t earliest, sync_time_t due);
    sync_error_t error;
    if (!track_errors) return;
    error.err_class = err_class;
    error.code = code;
    error.source = source;
    error.addr = addr;
    error.earliest = earliest;
    error.due = due;
    error.serial = error_serial++;
    error.sticky_may_clear = 0;
    error.count_may_clear = 0;
    error_log.push_back(error);
    trace($sformatf(
          "error %0d logged: class %0d code %0d source %0d address %011h, visible from %0d to %0d",
          error.serial,
          err_class,
          code,
          source,
          addr,
          earliest,
          due
          ));
  endfunction

  function void merge_options();
    sync_record_option kept[$];
    foreach (record_options[index]) begin
      bit duplicate = 0;
      if (record_options[index].valid) record_options[index].gone.delete();
      foreach (kept[other]) if (kept[other].same(record_options[index])) duplicate = 1;
      if (!duplicate) kept.push_back(record_options[index]);
    end
    if (kept.size() > 64) begin
      bfa_report::fail($sformatf("model: %0d possible error records at %0d", kept.size(), now));
      kept = kept[0:63];
    end
    record_options = kept;
  endfunction

  // The error is visible by now. A record that was still empty took it or another error that
  // may have shown up first.
  function void apply_error(sync_error_t error);
    sync_record_option grown[$];
    trace($sformatf("error %0d visible", error.serial));
    err_sticky[error.err_class] = 1;
    sticky_unsure[error.err_class] = error.sticky_may_clear;
    if (count_high != 64'hFFFF_FFFF) count_high++;
    if (!error.count_may_clear && count_low != 64'hFFFF_FFFF) count_low++;
    errors_applied++;
    foreach (record_options[index]) begin
      sync_record_option option = record_options[index];
      if (option.valid) begin
        grown.push_back(option);
        continue;
      end
      if (option.gone.exists(error.serial)) begin
        grown.push_back(option);
        continue;
      end
      begin
        sync_record_option taken = option.copy();
        taken.valid = 1;
        taken.error = error;
        grown.push_back(taken);
      end
      foreach (error_log[other]) begin
        sync_record_option taken;
        if (error_log[other].serial == error.serial || error_log[other].earliest > now ||
            option.gone.exists(
                error_log[other].serial
            ))
          continue;
        taken = option.copy();
        taken.valid = 1;
        taken.error = error_log[other];
        grown.push_back(taken);
        race("error_record_order_free");
      end
    end
    record_options = grown;
    merge_options();
  endfunction

  // Applies the errors whose latest visible cycle has come. Returns 1 while some error may or
  // may not show yet.
  function bit errors_settle();
    bit unsure = 0;
    for (int index = 0; index < error_log.size(); index++) begin
      if (error_log[index].due <= now) begin
        sync_error_t error = error_log[index];
        error_log.delete(index);
        index--;
        apply_error(error);
      end
    end
    foreach (error_log[index]) if (error_log[index].earliest <= now) unsure = 1;
    return unsure;
  endfunction

  // Clearing writes that take effect at the end of this cycle. Errors still on their way may
  // have arrived before or after them.
  function void clear_sticky(bit [5:0] mask);
    trace($sformatf("ErrStatus %06b cleared", mask));
    err_sticky &= ~mask;
    sticky_unsure &= ~mask;
    foreach (error_log[index])
    if (mask[error_log[index].err_class] && error_log[index].earliest <= now)
      error_log[index].sticky_may_clear = 1;
  endfunction

  function void clear_count();
    trace("ErrCount cleared");
    count_low  = 0;
    count_high = 0;
    foreach (error_log[index])
    if (error_log[index].earliest <= now) error_log[index].count_may_clear = 1;
  endfunction

  function void clear_record();
    int unsigned early[$];
    sync_record_option cleared[$];
    trace("error record cleared");
    foreach (error_log[index])
    if (error_log[index].earliest <= now) early.push_back(error_log[index].serial);
    if (early.size() > 6) begin
      bfa_report::fail(
          $sformatf("model: record cleared at %0d with %0d errors on their way", now, early.size()
          ));
      early = early[0:5];
    end
    foreach (record_options[previous]) begin
      for (int subset = 0; subset < (1 << early.size()); subset++) begin
        sync_record_option option = record_options[previous].copy();
        bit stored = 0;
        option.valid = 0;
        option.gone.delete();
        foreach (early[index]) if (subset[index]) option.gone[early[index]] = 1;

        // An empty record stores the first of the errors that came before the clear, and the
        // clear then keeps its fields
        if (!record_options[previous].valid)
          foreach (error_log[index]) begin
            sync_record_option taken;
            if (!option.gone.exists(
                    error_log[index].serial
                ) || record_options[previous].gone.exists(
                    error_log[index].serial
                ))
              continue;
            taken = option.copy();
            taken.error = error_log[index];
            cleared.push_back(taken);
            stored = 1;
          end
        if (!stored) cleared.push_back(option);
      end
    end
    if (early.size() != 0) race("error_record_clear_meets_error");
    record_options = cleared;
    merge_options();
  endfunction

  // The PEER class exists only on a dual die
  function bit [5:0] class_mask();
    return cfg.peer_threads != 0 ? 6'h3F : 6'h1F;
  endfunction

  function bit irq_known();
    return (sticky_unsure & err_enable) == 0;
  endfunction

  // A read of an error register in the cycle it was sampled, checked against every value the
  // model allows and narrowing the model down to the value seen
  function void check_error_read(bit [15:0] addr, bit [31:0] seen, string what, bit narrow);
    bit matched = 0;
    string expected = "";
    case (addr)
      RegErrStatus: begin
        matched  = (seen[5:0] & ~sticky_unsure) == (err_sticky & ~sticky_unsure) && seen[31:6] == 0;
        expected = $sformatf("%06b with %06b either way", err_sticky, sticky_unsure);
        if (matched && narrow) begin
          err_sticky = seen[5:0];
          sticky_unsure = '0;
        end
      end
      RegErrEnable: begin
        matched  = seen == {26'b0, err_enable};
        expected = $sformatf("%08h", {26'b0, err_enable});
      end
      RegErrCount: begin
        matched = longint'(seen) >= count_low && longint'(seen) <= count_high;
        expected = count_low == count_high ? $sformatf("%0d", count_low) :
            $sformatf("%0d to %0d", count_low, count_high);
        if (matched && narrow) begin
          count_low  = 64'(seen);
          count_high = 64'(seen);
        end
      end
      default: begin
        sync_record_option kept[$];
        foreach (record_options[index]) begin
          sync_record_option option = record_options[index];
          bit [31:0] value;
          case (addr)
            RegErrInfo: value = option.info();
            RegErrAddrLow: value = option.error.addr[31:0];
            default: value = {20'b0, option.error.addr[43:32]};
          endcase
          expected = {expected, choose(index == 0, "", " or "), $sformatf("%08h", value)};
          if (value == seen) kept.push_back(option);
        end
        matched = kept.size() != 0;
        if (matched && narrow) record_options = kept;
      end
    endcase
    error_reads_checked++;
    bfa_report::check(matched, $sformatf("%s: %08h, expected %s", what, seen, expected));
  endfunction

  // REGISTERS
  // A transfer is handled in its first access cycle: a read returns the value of that cycle,
  // every check that refuses a write looks at that cycle, and the write takes effect at its end.

  sync_apb_phase_e apb_phase;
  bfa_apb_req_t apb_setup_req;
  bit [31:0] apb_read_value;
  bit apb_read_known;
  bit apb_error_read;

  // Error registers as the read sampled them
  bit [5:0] snap_sticky;
  bit [5:0] snap_unsure;
  bit [5:0] snap_enable;
  longint unsigned snap_count_low;
  longint unsigned snap_count_high;
  sync_record_option snap_options[$];
  int unsigned snap_applied;
  bit [3:0] apb_refusal;  // CONFIG code, or 0
  string apb_reason;
  bit apb_lock_busy;
  bit apb_setup_busy;  // the written lock or barrier was already busy in the setup cycle
  sync_time_t apb_refused_at = '1;  // completion of the last refused transfer

  function sync_time_t shown_release(int barrier);
    return now < bar_release_from[barrier] ? bar_release_before[barrier] : bar_release[barrier];
  endfunction

  function bit [31:0] barrier_read(int barrier, int offset);
    sync_time_t release_time = shown_release(barrier);
    case (offset)
      int'(RegBarrierConfig):
      return {bar_enable[barrier], bar_timed[barrier], 22'b0, bar_participants[barrier]};
      int'(RegBarrierState):
      return {16'b0, bar_arrived[barrier], 6'b0, release_pending(barrier), bar_sense[barrier]};
      int'(RegBarrierReleaseLow): return release_time[31:0];
      int'(RegBarrierReleaseHigh): return release_time[63:32];
      int'(RegBarrierPeriodLow): return bar_period[barrier][31:0];
      default: return bar_period[barrier][63:32];
    endcase
  endfunction

  // Decodes an APB offset. kind: 0 unmapped, 1 ID, 2 error, 3 page, 4 lock mode, 5 status, 6 barrier,
  // 7 lock count, 8 link status (dual die only)
  function int decode(bit [15:0] addr, output int index, output int offset);
    index  = 0;
    offset = 0;
    if (addr[1:0] != 0) return 0;
    if (addr == RegId) return 1;
    if (cfg.peer_threads != 0 && addr == RegLinkStatus) return 8;
    if (addr inside {RegErrStatus, RegErrEnable, RegErrCount, RegErrInfo, RegErrAddrLow, RegErrAddrHigh})
      return 2;
    if (addr >= RegPageBase && addr < RegPageBase + 16'(4 * NumPageRegs)) begin
      index = (int'(addr) - int'(RegPageBase)) / 4;
      return 3;
    end
    if (addr >= RegLockModeBase && (int'(addr) - int'(RegLockModeBase)) < 4 * int'(cfg.num_locks)) begin
      index = (int'(addr) - int'(RegLockModeBase)) / 4;
      return 4;
    end
    if (addr >= RegStatusBase && (int'(addr) - int'(RegStatusBase)) < 4 * num_nodes()) begin
      index = (int'(addr) - int'(RegStatusBase)) / 4;
      return 5;
    end
    if (addr >= RegLockCountBase && (int'(addr) - int'(RegLockCountBase)) < 4 * int'(cfg.num_locks)) begin
      index = (int'(addr) - int'(RegLockCountBase)) / 4;
      return 7;
    end
    if (addr >= RegBarrierBase && (int'(addr) - int'(RegBarrierBase)) < int'(RegBarrierStride * cfg.num_barriers)) begin
      index  = (int'(addr) - int'(RegBarrierBase)) / int'(RegBarrierStride);
      offset = (int'(addr) - int'(RegBarrierBase)) % int'(RegBarrierStride);
      if (offset > int'(RegBarrierPeriodHigh)) return 0;
      return 6;
    end
    return 0;
  endfunction

  function bit read_only(int kind, bit [15:0] addr, int offset);
    return kind == 1 || kind == 5 || kind == 7 || kind == 8 || (kind == 2 && (addr == RegErrAddrLow || addr == RegErrAddrHigh)) ||
        (kind == 6 && offset == int'(RegBarrierState));
  endfunction

  // Checks a read of an error register against the state it sampled. The model narrows down
  // to the value seen unless an error has come since.
  function void error_read_done(bit [15:0] addr, bit [31:0] seen, string what);
    bit [5:0] live_sticky = err_sticky;
    bit [5:0] live_unsure = sticky_unsure;
    bit [5:0] live_enable = err_enable;
    longint unsigned live_low = count_low;
    longint unsigned live_high = count_high;
    sync_record_option live_options[$] = record_options;
    err_sticky = snap_sticky;
    sticky_unsure = snap_unsure;
    err_enable = snap_enable;
    count_low = snap_count_low;
    count_high = snap_count_high;
    record_options = snap_options;
    check_error_read(addr, seen, what, 1);
    err_enable = live_enable;
    if (errors_applied != snap_applied) begin
      err_sticky = live_sticky;
      sticky_unsure = live_unsure;
      count_low = live_low;
      count_high = live_high;
      record_options = live_options;
    end
  endfunction

  // Sampling cycle of a read, taken before this cycle's acceptances
  function void apb_take_read(bfa_apb_req_t req, bit errors_unsure);
    int index;
    int offset;
    int kind = decode(req.paddr, index, offset);
    apb_read_known = 1;
    apb_error_read = 0;
    apb_refusal = '0;
    case (kind)
      0: begin
        apb_refusal = ConfigErrUnmapped;
        apb_reason = "unmapped";
        apb_read_value = '0;
      end
      1: apb_read_value = cfg.id_value;
      2: begin
        apb_read_known = track_errors && !errors_unsure;
        apb_error_read = 1;
        snap_sticky = err_sticky;
        snap_unsure = sticky_unsure;
        snap_enable = err_enable;
        snap_count_low = count_low;
        snap_count_high = count_high;
        snap_options.delete();
        foreach (record_options[option]) snap_options.push_back(record_options[option].copy());
        snap_applied = errors_applied;
      end
      3: apb_read_value = page_reg[index];
      4: apb_read_value = lock_config(index);
      7: apb_read_value = 32'(lock_count(index));
      8: apb_read_value = link_status;
      5: apb_read_value = status[index];
      default: begin
        apb_read_value = barrier_read(index, offset);
        if (offset == int'(RegBarrierState) && bar_accepted_at[index] != '1 && bar_accepted_at[index] + 1 == now)
          race("barrier_state_read_after_arrive");
        if (offset == int'(RegBarrierState) && bar_released_at[index] == now)
          race("barrier_state_read_at_release");
      end
    endcase
    if (kind == 2 && apb_refused_at != '1 && apb_refused_at + 2 == now)
      race("error_read_after_refusal");
  endfunction

  // Busy state of a lock in a cycle of a LockMode write, taken before the unlinker
  // A condition variable and its mutex stay busy while a node moved from it is at S0 or S1
  function bit lock_busy_now(int lock, bit presented, int presented_lock);
    foreach (revokes[index]) if (revokes[index].index == lock) return 1;
    return lock_busy(
        lock
    ) || walk_at_start[lock] || (presented && presented_lock == lock) ||
        (requeue_now != null && (requeue_now.index == lock || requeue_now.from_lock == lock)) ||
        (s1_moved && s1_moved_from == lock);
  endfunction

  function void apb_lock_snapshot(bfa_apb_req_t req, bit presented, int presented_lock);
    int index;
    int offset;
    apb_lock_busy = 0;
    if (decode(req.paddr, index, offset) != 4) return;
    apb_lock_busy = lock_busy_now(index, presented, presented_lock);
    if (move_at_start[index] || (requeue_now != null && (requeue_now.index == index || requeue_now.from_lock == index)) ||
        (s1_moved && (s1_lock == index || s1_moved_from == index)))
      race("lock_mode_write_busy_move");
    if (lock_mode[index] == LockSemaphore && sem_count[index] != lock_initial[index]) begin
      if (!apb_lock_busy) race("lock_mode_write_busy_count");
      apb_lock_busy = 1;
    end
    for (int other = 0; other < int'(cfg.num_locks); other++) begin
      if (lock_mode[other] != LockCondition || lock_mutex[other] != index) continue;
      if (!lock_busy_now(other, presented, presented_lock)) continue;
      if (!apb_lock_busy) race("lock_mode_write_busy_mutex");
      apb_lock_busy = 1;
    end
  endfunction

  // Busy state of the lock or barrier that a write names, taken after the lock snapshot
  function bit apb_target_busy(bfa_apb_req_t req);
    int index;
    int offset;
    int kind = decode(req.paddr, index, offset);
    if (kind == 4) return apb_lock_busy;
    return kind == 6 && !read_only(kind, req.paddr, offset) && barrier_busy(index);
  endfunction

  // Checks of a write in its sampling cycle, taken at the end of the cycle
  function void apb_check_write(bfa_apb_req_t req);
    int index;
    int offset;
    int kind = decode(req.paddr, index, offset);
    bit [31:0] data = req.pwdata;
    apb_refusal = '0;
    apb_reason  = "";
    if (kind == 0) begin
      apb_refusal = ConfigErrUnmapped;
      apb_reason  = "unmapped";
    end else if (read_only(kind, req.paddr, offset)) begin
      apb_refusal = ConfigErrReadOnly;
      apb_reason  = "read-only";
    end else if (kind == 4 && apb_lock_busy) begin
      apb_refusal = ConfigErrBusy;
      apb_reason  = $sformatf("lock %0d busy", index);
      race("lock_mode_write_busy");
      if (!apb_setup_busy) race("lock_mode_write_busy_at_access");
    end else if (kind == 6 && barrier_busy(index)) begin
      apb_refusal = ConfigErrBusy;
      apb_reason  = $sformatf("barrier %0d busy", index);
      race("barrier_write_busy");
      if (!apb_setup_busy) race("barrier_write_busy_at_access");
      if (held_arrive == index) race("barrier_write_busy_by_held_arrive");
    end else if (req.pstrb != '1) begin
      apb_refusal = ConfigErrValue;
      apb_reason  = "partial strobes";
    end else if (kind == 4 && data[2:0] > 3'(LockCondition)) begin
      apb_refusal = ConfigErrValue;
      apb_reason  = "reserved lock mode";
    end else if (kind == 4 && data[2:0] == 3'(LockCondition) &&
                 (int'(data[15:8]) >= int'(cfg.num_locks) || int'(data[15:8]) == index)) begin
      apb_refusal = ConfigErrValue;
      apb_reason  = "mutex number";
    end else if (kind == 6 && offset == int'(RegBarrierConfig) && data[31] &&
                 (data[7:0] == 0 || int'(data[7:0]) > int'(cfg.num_threads))) begin
      apb_refusal = ConfigErrValue;
      apb_reason  = "participant count";
    end
  endfunction

  function void apply_write(bfa_apb_req_t req);
    int index;
    int offset;
    int kind = decode(req.paddr, index, offset);
    bit [31:0] data = req.pwdata;
    case (kind)
      2: begin
        case (req.paddr)
          RegErrStatus: clear_sticky(data[5:0]);
          RegErrInfo: if (data[31]) clear_record();
          RegErrEnable: err_enable = data[5:0] & class_mask();
          RegErrCount: clear_count();
          default: ;
        endcase
      end
      3: page_reg[index] = data;
      4: begin
        lock_mode[index] = bfa_lock_mode_e'(data[2:0]);
        lock_mutex[index] = int'(data[15:8]);
        lock_initial[index] = int'(data[31:16]);
        sem_count[index] = int'(data[31:16]);
      end
      6: begin
        case (offset)
          int'(RegBarrierConfig): begin
            bar_enable[index] = data[31];
            bar_timed[index] = data[30];
            bar_participants[index] = data[7:0];
          end
          int'(RegBarrierReleaseLow): release_staging = data;
          int'(RegBarrierReleaseHigh): bar_release[index] = {data, release_staging};
          int'(RegBarrierPeriodLow): bar_period[index][31:0] = data;
          int'(RegBarrierPeriodHigh): bar_period[index][63:32] = data;
          default: ;
        endcase
      end
      default: ;
    endcase
  endfunction

  // The cycle in which PREADY is high: checks the answer of the transfer handled before
  function void apb_complete(bfa_apb_req_t req, bfa_apb_rsp_t rsp);
    string what = $sformatf(
        "APB %s of %04h at %0d", choose(req.pwrite, "write", "read"), req.paddr, now
    );
    if (apb_phase == ApbIdle || apb_setup_req.paddr != req.paddr || apb_setup_req.pwrite != req.pwrite) begin
      bfa_report::fail($sformatf("%s: access phase without its setup phase", what));
      return;
    end
    bfa_report::check(
        rsp.pslverr == (apb_refusal != 0), $sformatf(
        "%s: PSLVERR %0d, expected %0d %s", what, rsp.pslverr, apb_refusal != 0, apb_reason));
    if (!req.pwrite) begin
      if (apb_read_known && apb_error_read) error_read_done(req.paddr, rsp.prdata, what);
      else if (apb_read_known && int'(req.paddr) >= int'(RegStatusBase) && int'(req.paddr) < int'(RegLockCountBase))
        bfa_report::check(
            rsp.prdata == apb_read_value, $sformatf(
            "%s: status %s, expected %s", what, status_text(rsp.prdata), status_text(apb_read_value)
            ));
      else if (apb_read_known)
        bfa_report::check(rsp.prdata == apb_read_value, $sformatf(
                          "%s: %08h, expected %08h", what, rsp.prdata, apb_read_value));
    end else begin
      bfa_report::check(rsp.prdata == 0, $sformatf("%s: PRDATA %08h on a write", what, rsp.prdata));
    end
    if (apb_refusal != 0) begin
      apb_refused_at = now;
      log_window(ErrClassConfig, apb_refusal, 8'd0, 44'(req.paddr), now + 1, now + 1);
      count_outcome({"register access refused: ", apb_reason});
    end
  endfunction

  // INVARIANTS

  function void check_invariants();
    for (int index = 0; index < active_locks.size(); index++) begin
      int lock = active_locks[index];
      if (holder[lock] >= 0 && readers[lock] != 0)
        bfa_report::fail($sformatf("model: lock %0d has writer %0d and readers", lock, holder[lock]
                         ));
      if (lock_mode[lock] != LockReaderWriter && readers[lock] != 0)
        bfa_report::fail($sformatf(
                         "model: lock %0d in mode %s has readers", lock, lock_mode[lock].name()));
      if (lock_mode[lock] inside {LockSemaphore, LockCondition} && holder[lock] >= 0)
        bfa_report::fail(
            $sformatf(
            "model: lock %0d in mode %s has holder %0d", lock, lock_mode[lock].name(), holder[lock]
            ));
      if (lock_mode[lock] == LockSemaphore && sem_count[lock] > 0)
        for (int position = 0; position < queue[lock].size(); position++)
        if (!expired(queue[lock][position]))
          bfa_report::fail($sformatf(
                           "model: semaphore %0d has count %0d beside live node %0d",
                           lock,
                           sem_count[lock],
                           queue[lock][position]
                           ));
      if (!lock_held(lock) && queue[lock].size() == 0 && !walking[lock]) begin
        active_locks.delete(index);
        index--;
      end
    end
  endfunction

  // CYCLE

  function void step(const ref sync_sample_t sample);
    bit errors_unsure;
    bit setup = sample.apb_req.psel && !sample.apb_req.penable;
    bit access = sample.apb_req.psel && sample.apb_req.penable;
    bit first_access = access && apb_phase == ApbSetup;
    bit complete = access && sample.apb_rsp.pready;
    now = sample.timebase;
    woken.delete();
    if (!sample.rst_n) begin
      if (!in_reset && threads_asleep()) race("reset_with_threads_waiting");
      if (!in_reset) reset_races();
      in_reset = 1;
      reset_state();
      expected_wake = '1;
      return;
    end
    if (in_reset) begin
      in_reset  = 0;
      reset_end = sample.reset_end;
      foreach (history[thread]) history[thread][0].from = reset_end;
    end
    first_cycle = now == reset_end;
    s1_lock = -1;
    s1_work_lock = -1;
    s1_release = 0;
    s1_move_start = 0;
    s1_wait_first = 0;
    s1_moved = 0;
    s1_acquirer = -1;
    s1_waiter = -1;
    s1_peer = 0;
    s1_revoke = 0;
    s1_moved_node = -1;
    foreach (linked[thread]) linked_at_start[thread] = linked[thread];

    settle_statuses();
    if (first_cycle) expected_wake = '1;
    release_barriers();
    errors_unsure = errors_settle();
    if (track_errors && !errors_unsure && irq_known())
      bfa_report::check(sample.irq == |(err_sticky & err_enable), $sformatf(
                        "irq_o %0d at %0d with ErrStatus %05b and ErrEnable %05b",
                        sample.irq,
                        now,
                        err_sticky,
                        err_enable
                        ));
    if (setup) apb_setup_req = sample.apb_req;
    if (first_access && !sample.apb_req.pwrite) apb_take_read(sample.apb_req, errors_unsure);

    run_visits();
    if (wait_second != null) begin
      sync_command command = wait_second;
      wait_second = null;
      s1_peer = command.peer;
      s1_lock = command.index;
      s1_work_lock = command.index;
      s1_waiter = command.thread;
      run_wait_queue(command);
    end else if (s1_cmd != null && s1_cmd.forward) begin
      sync_command command = s1_cmd;
      s1_cmd = null;
      if (command.kind inside {SyncAcquire, SyncAcquireShared, SyncWait})
        s1_acquirer = command.thread;
      run_s1(command);
    end else if (s1_cmd != null) begin
      sync_command command = s1_cmd;
      s1_cmd = null;
      s1_peer = command.peer && !command.revoke;
      s1_revoke = command.revoke;
      if (command.moved) s1_moved_node = command.thread;
      s1_lock = command.index;
      // The first S1 cycle of a WAIT works on the mutex
      s1_work_lock = command.kind == SyncWait && !command.moved ? command.mutex : command.index;
      s1_moved = command.moved;
      if (command.moved) s1_moved_from = command.from_lock;
      if (!command.moved) begin
        s1_release = command.kind == SyncRelease;
        s1_move_start = command.kind inside {SyncSignal, SyncBroadcast};
        s1_wait_first = command.kind == SyncWait;
        if (command.kind inside {SyncAcquire, SyncAcquireShared}) s1_acquirer = command.thread;
        if (command.kind == SyncWait) s1_waiter = command.thread;
      end
      run_s1(command);
    end
    walker_count = visits_now + int'(s1_release || s1_move_start || s1_wait_first);
    if (walker_count >= 3) race("three_walkers_counted");
    if (walker_count >= 3 && (s1_move_start || s1_wait_first)) race("walkers_counted_with_move");
    requeue_now = null;
    if (requeue.size() != 0 && requeue[0].take_time == now) requeue_now = requeue.pop_front();
    take_revoke(sample);
    if ((setup || first_access) && sample.apb_req.pwrite) begin
      if (predict_lane)
        apb_lock_snapshot(sample.apb_req, lane_out != null && lane_out.kind != SyncArrive,
                          lane_out != null ? lane_out.index : 0);
      else
        apb_lock_snapshot(
            sample.apb_req,
            sample.lock_valid && !(cfg.peer_threads != 0 && sample.lock_cmd.forward === 1'b1),
            int'(sample.lock_cmd.index));
    end

    lane_cycle(sample);

    // The setup cycle is not checked, but a write refused only by the state of its access cycle
    // is counted apart
    if (setup && sample.apb_req.pwrite) apb_setup_busy = apb_target_busy(sample.apb_req);

    if (first_access && sample.apb_req.pwrite) begin
      apb_check_write(sample.apb_req);
      if (apb_refusal == 0) apply_write(sample.apb_req);
    end
    if (complete) apb_complete(sample.apb_req, sample.apb_rsp);
    if (setup) apb_phase = ApbSetup;
    else if (access && !complete) apb_phase = ApbWaiting;
    else apb_phase = ApbIdle;
    check_invariants();
  endfunction

  function void reset_races();
    bit on_condition = 0;
    bit on_semaphore = 0;
    foreach (linked[thread]) begin
      if (!linked[thread]) continue;
      if (lock_mode[node_lock[thread]] == LockCondition) on_condition = 1;
      if (lock_mode[node_lock[thread]] == LockSemaphore) on_semaphore = 1;
    end
    if (on_condition) race("reset_with_threads_on_condition");
    if (on_semaphore) race("reset_with_threads_on_semaphore");
    if (requeue.size() != 0 || (s1_cmd != null && s1_cmd.moved)) race("reset_during_requeue");
  endfunction

  function bit threads_asleep();
    foreach (linked[thread]) if (linked[thread] || waiting[thread]) return 1;
    return 0;
  endfunction

  // Nothing in flight, though locks may still be held
  function bit settled();
    if (plan.size() != 0 || s1_cmd != null || lane_out != null || wait_second != null || requeue.size() != 0 ||
        revokes.size() != 0)
      return 0;
    foreach (port_cmds[port]) if (port_cmds[port].size() != 0) return 0;
    foreach (timeout_armed[thread]) if (timeout_armed[thread] || linked[thread]) return 0;
    foreach (walking[lock]) if (walking[lock]) return 0;
    foreach (bar_pending[barrier]) if (release_pending(barrier)) return 0;
    return 1;
  endfunction
endclass
