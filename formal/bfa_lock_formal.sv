// Lock engine with a free command source and the holder, wake, count and move invariants.
module bfa_lock_formal
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t BaseCfg    = BfaFormalCfg,
    parameter bit       FixedStart = 1'b0,
    parameter bit       FreeTime   = 1'b0,
    // Read only by the proofs
    /* verilator lint_off UNUSEDPARAM */
    parameter bit       MutexOnly  = 1'b0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    input logic rst_ni,

    // Free choices
    input logic                           command_valid_i,
    input bfa_sync_kind_e                 command_kind_i,
    input logic           [          2:0] command_lock_i,
    input logic           [          3:0] command_thread_i,
    input logic                           command_peer_i,
    input logic           [          1:0] command_level_i,
    input logic                           command_timed_i,
    input logic           [          5:0] command_offset_i,
    input logic                           config_write_i,
    input logic           [          1:0] config_lock_i,
    input bfa_lock_mode_e                 config_mode_i,
    input logic           [          1:0] config_count_i,
    input logic                           config_high_i,
    input logic           [          1:0] config_mutex_i,
    input logic           [          1:0] start_mutex_i,
`ifdef PEER_DOWN
    input logic                           peer_down_choice_i,
`endif
`ifdef FORWARD
    input logic                           command_forward_i,
    input logic                           link_up_choice_i,
    input logic           [          3:0] busy_clear_i,        // one per local thread
`endif
    input logic           [TimeWidth-1:0] timebase_choice_i
);

  // Half of the base configuration's nodes go to the peer die, so the node count and the proof
  // size stay as they are
  function automatic bfa_cfg_t split_nodes(input bfa_cfg_t base);
    bfa_cfg_t cfg = base;
    cfg.num_threads  = base.num_threads / 2;
    cfg.peer_threads = base.num_threads - cfg.num_threads;
    cfg.fwd_depth    = 8;
    return cfg;
  endfunction

  localparam bfa_cfg_t Cfg = split_nodes(BaseCfg);
  localparam int unsigned NumThreads = Cfg.num_threads;
  localparam int unsigned PeerThreads = Cfg.peer_threads;
  localparam int unsigned NumNodes = NumThreads + PeerThreads;
  localparam int unsigned NumLocks = Cfg.num_locks;
  localparam int unsigned NumVisitors = Cfg.num_walkers + 1;

  // Locks 0 and 1 take the first three modes, and any lock but itself can be the mutex
  localparam logic [LockIdWidth-1:0] SemaphoreLock = LockIdWidth'(2);
  localparam logic [LockIdWidth-1:0] ConditionLock = LockIdWidth'(3);

  typedef logic [NumNodes-1:0] node_set_t;

  // Read by the covers and the peer-down check
  /* verilator lint_off UNUSEDPARAM */
  localparam node_set_t PeerNodes = ~node_set_t'((1 << NumThreads) - 1);
  /* verilator lint_on UNUSEDPARAM */
  typedef logic [PeerThreads-1:0] peer_set_t;
  typedef logic [SemCountWidth-1:0] count_t;

  // The node of a command, or NumNodes for a thread number that S1 refuses
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [NodeIdWidth-1:0] node_of(input bfa_sync_cmd_t command);
    if (command.peer) begin
      return 32'(command.thread) < PeerThreads ?
          NodeIdWidth'(NumThreads) + NodeIdWidth'(command.thread) : NodeIdWidth'(NumNodes);
    end
    return 32'(command.thread) < NumThreads ? NodeIdWidth'(command.thread) : NodeIdWidth'(NumNodes);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic waits_for_answer(input bfa_sync_kind_e kind);
    return kind == SyncAcquire || kind == SyncAcquireShared || kind == SyncWait;
  endfunction

  // TIMEBASE
  // Loaded during reset and advanced by one in every other cycle. A fixed start lets the
  // bounded proof fold the 64-bit compares to a few bits. A free timebase takes a new value in
  // every cycle, which gives every node any expiry cycle and every acquire any refusal, so the
  // ownership and wake-count proofs need no deadline arithmetic.
  logic [TimeWidth-1:0] timebase_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      timebase_q <= FixedStart ? TimeWidth'(1024) : timebase_choice_i;
    end else begin
      timebase_q <= FreeTime ? timebase_choice_i : timebase_q + 1'b1;
    end
  end

`ifdef PEER_DOWN
  // PEER-DOWN FLAG
  // Set at a free time and held until the cycle after the clean-up ends, as the link sets it
  // after a fall of the peer's alive
  logic peer_down_q;
  logic peer_down_before_q;
  logic cleanup_start;
  logic cleanup_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_down_q        <= 1'b0;
      peer_down_before_q <= 1'b0;
    end else begin
      if (!peer_down_q) begin
        peer_down_q <= peer_down_choice_i;
      end else if (cleanup_done) begin
        peer_down_q <= 1'b0;
      end
      peer_down_before_q <= peer_down_q;
    end
  end
`endif

  // COMMAND SOURCE
  // A command stays on the input until the engine takes it. ARRIVE never reaches the engine and
  // kind 7 is refused at the port, so both are replaced. A forwarded command comes from a peer
  // thread below PeerThreads that is not peer-busy at its requester.
  logic          cmd_valid_q;
  bfa_sync_cmd_t cmd_q;
  logic          cmd_ready;
  bfa_sync_cmd_t next_cmd;
  logic          next_allowed;
  logic          cmd_load;
  peer_set_t     peer_busy_q;

  always_comb begin
    next_cmd = '0;
    case (command_kind_i)
      SyncArrive: next_cmd.kind = SyncRelease;
      SyncAcquire, SyncAcquireShared, SyncRelease, SyncWait, SyncSignal, SyncBroadcast:
      next_cmd.kind = command_kind_i;
      default: next_cmd.kind = SyncAcquire;
    endcase
    next_cmd.index  = LockIdWidth'(command_lock_i);
    next_cmd.thread = ThreadIdWidth'(command_thread_i);
    next_cmd.peer   = command_peer_i;
`ifdef FORWARD
    next_cmd.forward = command_forward_i && !command_peer_i;
`endif
    next_cmd.level = command_level_i;
    // Offsets from -8 to +55 put deadlines behind, at and ahead of the timebase
    next_cmd.deadline = command_timed_i ?
        timebase_q + TimeWidth'(command_offset_i) - TimeWidth'(8) : NoDeadline;

    next_allowed = !command_peer_i;
    for (int unsigned peer = 0; peer < PeerThreads; peer++) begin
      if (command_thread_i == 4'(peer) && !peer_busy_q[peer]) next_allowed = 1'b1;
    end
`ifdef PEER_DOWN
    // The intake presents nothing while the flag is set
    if (command_peer_i && peer_down_q) next_allowed = 1'b0;
`endif
  end

  assign cmd_load = !cmd_valid_q || cmd_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_q       <= '0;
    end else if (cmd_load) begin
      cmd_valid_q <= command_valid_i && next_allowed;
      cmd_q       <= next_cmd;
    end
  end

  // LOCK CONFIGURATION
  // One LockMode write per cycle, checked and committed in that cycle as the register block does
  // in its first access cycle. Lock 2 stays a semaphore and lock 3 a condition variable, so a
  // write to them loads a new initial count or names a new mutex. Locks 0 and 1 take any mode of
  // the first three. An initial count is 0 to 3, or 65,532 to 65,535 so that a post can meet a
  // full count.
  bfa_lock_cfg_t  [NumLocks-1:0] config_q;
  bfa_lock_mode_e [NumLocks-1:0] mode_q;
  logic           [NumLocks-1:0] lock_busy;
  count_t         [NumLocks-1:0] lock_count;
  logic                          config_busy;
  logic                          config_legal;
  logic                          config_take;
  bfa_lock_cfg_t                 config_next;

  always_comb begin
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      mode_q[lock] = config_q[lock].mode;
    end

    config_busy = lock_busy[config_lock_i] ||
        (config_q[config_lock_i].mode == LockSemaphore &&
         lock_count[config_lock_i] != config_q[config_lock_i].initial_count);
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      if (config_q[lock].mode == LockCondition && lock_busy[lock] &&
          config_q[lock].mutex == LockIdWidth'(config_lock_i)) begin
        config_busy = 1'b1;
      end
    end

    config_next = config_q[config_lock_i];
    config_next.initial_count = config_high_i ? SemCountMax - count_t'(3) + count_t'(config_count_i) :
        count_t'(config_count_i);
    config_legal = 1'b1;
    if (LockIdWidth'(config_lock_i) == ConditionLock) begin
      // BadValue for a mutex equal to the lock's own number
      config_next.mutex = LockIdWidth'(config_mutex_i);
      config_legal = LockIdWidth'(config_mutex_i) != ConditionLock;
    end else if (LockIdWidth'(config_lock_i) != SemaphoreLock) begin
      config_next.mode = config_mode_i;
      config_legal = config_mode_i == LockFifo || config_mode_i == LockPriority ||
          config_mode_i == LockReaderWriter;
    end
    config_take = config_write_i && config_legal && !config_busy;
  end

  // The first mutex is a free choice, loaded during reset as the timebase is
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      config_q <= '0;
      config_q[SemaphoreLock].mode <= LockSemaphore;
      config_q[ConditionLock].mode <= LockCondition;
      config_q[ConditionLock].mutex <= LockIdWidth'(start_mutex_i);
    end else if (config_take) begin
      config_q[config_lock_i] <= config_next;
    end
  end

  // ENGINE
  // Done, error capture and the unused status fields are not part of these checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                done_valid;
  bfa_sync_done_t                                      done;
  logic                                                status_valid;
  logic           [NodeIdWidth  -1:0]                  status_thread;
  bfa_status_t                                         status;
  node_set_t                                           waiting_q;
  node_set_t                                           grant_wake;
  node_set_t                                           timeout_wake;
  logic           [     NumNodes-1:0][LockIdWidth-1:0] wake_lock;
  node_set_t                                           wake_shared;
  logic                                                error_valid;
  bfa_err_event_t                                      error;
  logic                                                requeue_take;
  logic                                                revoke_take;
  logic                                                fwd_send_valid;
  bfa_sync_cmd_t                                       fwd_send;
  logic                                                fwd_drop;
`ifndef PEER_DOWN
  logic cleanup_start;
  logic cleanup_done;
`endif
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  link_up;
  logic                  peer_down;
  logic [NumThreads-1:0] forward_busy_q;

`ifdef PEER_DOWN
  assign peer_down = peer_down_q;
`else
  assign peer_down = 1'b0;
`endif
`ifdef FORWARD
  assign link_up = link_up_choice_i;
`elsif PEER_DOWN
  assign link_up = !peer_down_q;
`else
  assign link_up = 1'b0;
`endif

  bfa_lock_engine #(
      .Cfg(Cfg)
  ) u_lock_engine (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .timebase_i          (timebase_q),
      .cmd_valid_i         (cmd_valid_q),
      .cmd_ready_o         (cmd_ready),
      .cmd_i               (cmd_q),
      .done_valid_o        (done_valid),
      .done_o              (done),
      .status_write_valid_o(status_valid),
      .status_write_node_o (status_thread),
      .status_write_o      (status),
      .thread_waiting_i    (waiting_q),
      .grant_wake_o        (grant_wake),
      .timeout_wake_o      (timeout_wake),
      .wake_lock_o         (wake_lock),
      .wake_shared_o       (wake_shared),
      .lock_cfg_i          (config_q),
      .count_load_valid_i  (config_take),
      .count_load_lock_i   (LockIdWidth'(config_lock_i)),
      .count_load_value_i  (config_next.initial_count),
      .lock_count_o        (lock_count),
      .requeue_take_o      (requeue_take),
      .lock_busy_o         (lock_busy),
      .revoke_take_o       (revoke_take),
      .fwd_send_valid_o    (fwd_send_valid),
      .fwd_send_o          (fwd_send),
      .fwd_drop_o          (fwd_drop),
      .peer_busy_i         (forward_busy_q),
      .link_up_i           (link_up),
      .peer_down_i         (peer_down),
      .cleanup_start_o     (cleanup_start),
      .cleanup_done_o      (cleanup_done),
      .error_valid_o       (error_valid),
      .error_o             (error)
  );

  // S1 COPY
  /* verilator lint_off UNUSEDSIGNAL */
  bfa_sync_cmd_t s1_cmd_q;  // kind and deadline are read
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_cmd_q <= '0;
    end else if (cmd_valid_q && cmd_ready) begin
      s1_cmd_q <= cmd_q;
    end
  end

`ifdef FORWARD
  // BIT-15 COMMANDS
  // A bit-15 command has one S1 cycle, in which the requester's checks run in the order
  // BadThread, ThreadWaiting (waiting here or peer-busy), PeerDown.
  logic            s1_forward_q;
  logic            wait_second_q;
  bfa_sync_error_e forward_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_forward_q  <= 1'b0;
      wait_second_q <= 1'b0;
    end else begin
      s1_forward_q  <= cmd_valid_q && cmd_ready && cmd_q.forward;
      wait_second_q <= cmd_valid_q && cmd_ready && !cmd_q.forward && cmd_q.kind == SyncWait;
    end
  end

  always_comb begin
    forward_error = SyncErrNone;
    if (!link_up) forward_error = SyncErrPeerDown;
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (s1_cmd_q.thread == ThreadIdWidth'(thread) &&
          (waiting_q[thread] || forward_busy_q[thread])) begin
        forward_error = SyncErrThreadWaiting;
      end
    end
    if (32'(s1_cmd_q.thread) >= NumThreads) forward_error = SyncErrBadThread;
  end

  // Peer-busy bits of the local threads. A bit-15 ACQUIRE, ACQUIRE_SHARED or WAIT sent at S1 sets
  // its thread's bit from the next cycle, and the answer or the wake that clears it comes at a
  // free later time, which is all the engine may assume of the link.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_busy_q <= '0;
    end else begin
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin
        if (fwd_send_valid && waits_for_answer(
                fwd_send.kind
            ) && fwd_send.thread == ThreadIdWidth'(thread)) begin
          forward_busy_q[thread] <= 1'b1;
        end else if (busy_clear_i[thread]) begin
          forward_busy_q[thread] <= 1'b0;
        end
      end
    end
  end

  // TWIN ENGINE
  // The same commands with every bit-15 command taken out, so that each of its cycles at S0 is
  // an idle one. Every output that local commands see must match in every cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                twin_ready;
  logic                                                twin_done_valid;
  bfa_sync_done_t                                      twin_done;
  logic                                                twin_status_valid;
  logic           [NodeIdWidth  -1:0]                  twin_status_node;
  bfa_status_t                                         twin_status;
  node_set_t                                           twin_grant_wake;
  node_set_t                                           twin_timeout_wake;
  logic           [     NumNodes-1:0][LockIdWidth-1:0] twin_wake_lock;
  node_set_t                                           twin_wake_shared;
  logic           [     NumLocks-1:0]                  twin_lock_busy;
  count_t         [     NumLocks-1:0]                  twin_lock_count;
  logic                                                twin_requeue_take;
  logic                                                twin_revoke_take;
  logic                                                twin_send_valid;
  bfa_sync_cmd_t                                       twin_send;
  logic                                                twin_drop;
  logic                                                twin_cleanup_start;
  logic                                                twin_cleanup_done;
  logic                                                twin_error_valid;
  bfa_err_event_t                                      twin_error;
  /* verilator lint_on UNUSEDSIGNAL */

  // The node count is passed as well, because with two identical instances Verilator 5.052
  // reports loop variables of the waiter pool and the lock table as hidden names
  bfa_lock_engine #(
      .Cfg     (Cfg),
      .NumNodes(NumNodes)
  ) u_twin_engine (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .timebase_i          (timebase_q),
      .cmd_valid_i         (cmd_valid_q && !cmd_q.forward),
      .cmd_ready_o         (twin_ready),
      .cmd_i               (cmd_q),
      .done_valid_o        (twin_done_valid),
      .done_o              (twin_done),
      .status_write_valid_o(twin_status_valid),
      .status_write_node_o (twin_status_node),
      .status_write_o      (twin_status),
      .thread_waiting_i    (waiting_q),
      .grant_wake_o        (twin_grant_wake),
      .timeout_wake_o      (twin_timeout_wake),
      .wake_lock_o         (twin_wake_lock),
      .wake_shared_o       (twin_wake_shared),
      .lock_cfg_i          (config_q),
      .count_load_valid_i  (config_take),
      .count_load_lock_i   (LockIdWidth'(config_lock_i)),
      .count_load_value_i  (config_next.initial_count),
      .lock_count_o        (twin_lock_count),
      .requeue_take_o      (twin_requeue_take),
      .lock_busy_o         (twin_lock_busy),
      .revoke_take_o       (twin_revoke_take),
      .fwd_send_valid_o    (twin_send_valid),
      .fwd_send_o          (twin_send),
      .fwd_drop_o          (twin_drop),
      .peer_busy_i         (forward_busy_q),
      .link_up_i           (link_up),
      .peer_down_i         (peer_down),
      .cleanup_start_o     (twin_cleanup_start),
      .cleanup_done_o      (twin_cleanup_done),
      .error_valid_o       (twin_error_valid),
      .error_o             (twin_error)
  );

  // Local outputs that differ between the engine and its twin. S1 of a bit-15 command answers
  // only that command, so its done, status and error are left out here and checked below.
  logic local_differs;
  logic forward_answered;
  /* verilator lint_off UNUSEDSIGNAL */
  logic forward_sent_once;  // read by the proof only
  logic forward_not_held;  // read by the proof only
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    local_differs = grant_wake != twin_grant_wake || timeout_wake != twin_timeout_wake ||
        lock_busy != twin_lock_busy || lock_count != twin_lock_count ||
        requeue_take != twin_requeue_take || revoke_take != twin_revoke_take ||
        cleanup_start != twin_cleanup_start || cleanup_done != twin_cleanup_done;
    for (int unsigned node = 0; node < NumNodes; node++) begin
      if (grant_wake[node] &&
          (wake_lock[node] != twin_wake_lock[node] || wake_shared[node] != twin_wake_shared[node]))
      begin
        local_differs = 1'b1;
      end
    end
    if (cmd_valid_q && !cmd_q.forward && cmd_ready != twin_ready) local_differs = 1'b1;
    if (s1_forward_q) begin
      if (twin_done_valid || twin_status_valid || twin_error_valid) local_differs = 1'b1;
    end else begin
      if (done_valid != twin_done_valid || (done_valid && done != twin_done)) local_differs = 1'b1;
      if (status_valid != twin_status_valid ||
          (status_valid && (status_thread != twin_status_node || status != twin_status))) begin
        local_differs = 1'b1;
      end
      if (error_valid != twin_error_valid || (error_valid && error != twin_error)) begin
        local_differs = 1'b1;
      end
    end

    forward_sent_once = fwd_send_valid == (s1_forward_q && forward_error == SyncErrNone) &&
        fwd_drop == (s1_forward_q && forward_error != SyncErrNone) &&
        (!fwd_send_valid || fwd_send == s1_cmd_q);

    // A rejection is a rejected command of this instance, with no status word for a bad thread
    forward_answered = 1'b1;
    if (s1_forward_q) begin
      if (done_valid != (forward_error != SyncErrNone) ||
          (done_valid && (!done.error || done.peer || done.tag != s1_cmd_q.tag))) begin
        forward_answered = 1'b0;
      end
      if (status_valid != (forward_error != SyncErrNone && forward_error != SyncErrBadThread) ||
          (status_valid && (32'(status_thread) != 32'(s1_cmd_q.thread) ||
                            status.state != StatusError || status.error != forward_error ||
                            status.index != s1_cmd_q.index))) begin
        forward_answered = 1'b0;
      end
      if (error_valid != (forward_error != SyncErrNone) ||
          (error_valid && (error.err_class != ErrClassSync || error.code != 4'(forward_error) ||
                           32'(error.source) != 32'(s1_cmd_q.thread) ||
                           32'(error.addr) != 32'(s1_cmd_q.index)))) begin
        forward_answered = 1'b0;
      end
    end

    // Held only in the second cycle of a local WAIT, by a requeue or by a revocation
    forward_not_held = !cmd_valid_q || !cmd_q.forward || cmd_ready || wait_second_q ||
        requeue_take || revoke_take;
  end
`else
  assign forward_busy_q = '0;
`endif

  // STATUS WRITES
  // A write with done comes from a command's own S1 (the first S1 cycle of a WAIT). A write
  // without done comes from the S1 of a moved node, which queues it on the mutex.
  node_set_t                status_hit;
  node_set_t                queued;
  node_set_t                fresh;
  node_set_t                requeued;
  node_set_t                released;
  node_set_t                granted_now;
  logic      [NumLocks-1:0] status_on;
  logic                     wait_queued;

  always_comb begin
    for (int unsigned node = 0; node < NumNodes; node++) begin
      status_hit[node] = status_valid && status_thread == NodeIdWidth'(node);
    end
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      status_on[lock] = status.index == LockIdWidth'(lock);
    end
    queued = status_hit & {NumNodes{status.state == StatusWaiting}};
    fresh = queued & {NumNodes{done_valid}};
    requeued = queued & {NumNodes{!done_valid}};
    granted_now = status_hit & {NumNodes{status.state == StatusGranted}};
    released = status_hit & {NumNodes{status.state == StatusIdle}};
    wait_queued = done_valid && status.state == StatusWaiting && status.index == ConditionLock;
  end

  // WAITING NODES
  // A thread waits from its WAITING status until its wake. It keeps the deadline it queued with
  // through a move, and the lock it waits on becomes the mutex when the moved node queues there.
  node_set_t                                 wakes;
  node_set_t                                 timed_q;
  logic      [NumNodes-1:0][  TimeWidth-1:0] deadline_q;
  logic      [NumNodes-1:0][LockIdWidth-1:0] wait_lock_q;
  node_set_t                                 live;

  assign wakes = grant_wake | timeout_wake;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q   <= '0;
      timed_q     <= '0;
      deadline_q  <= '0;
      wait_lock_q <= '0;
    end else begin
      waiting_q <= (waiting_q | queued) & ~wakes;
`ifdef PEER_DOWN
      // The peer status words return to RESET when the clean-up starts
      if (cleanup_start) waiting_q <= (waiting_q | queued) & ~wakes & ~PeerNodes;
`endif
      for (int unsigned node = 0; node < NumNodes; node++) begin
        if (fresh[node]) begin
          timed_q[node]    <= s1_cmd_q.deadline != NoDeadline;
          deadline_q[node] <= s1_cmd_q.deadline;
        end
        if (queued[node]) wait_lock_q[node] <= status.index;
      end
    end
  end

  // Every peer node counts as expired while the peer-down flag is set
  node_set_t down_nodes;
  /* verilator lint_off UNUSEDSIGNAL */
  node_set_t down_before;  // read by the proof's checks only
  /* verilator lint_on UNUSEDSIGNAL */

`ifdef PEER_DOWN
  assign down_nodes  = peer_down_q ? PeerNodes : '0;
  assign down_before = peer_down_before_q ? PeerNodes : '0;
`else
  assign down_nodes  = '0;
  assign down_before = '0;
`endif

  always_comb begin
    for (int unsigned node = 0; node < NumNodes; node++) begin
      live[node] = (!timed_q[node] || timebase_q < deadline_q[node]) && !down_nodes[node];
    end
  end

  // PEER-BUSY THREADS
  // A forwarded ACQUIRE, ACQUIRE_SHARED or WAIT keeps its thread busy at the requester until an
  // answer other than WAITING, or until the wake of its node. The link's latency is left out, so
  // the next command of the thread can come in the cycle after either.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_busy_q <= '0;
    end else begin
      for (int unsigned peer = 0; peer < PeerThreads; peer++) begin
        if (wakes[NumThreads+peer] ||
            (done_valid && s1_cmd_q.peer && s1_cmd_q.thread == ThreadIdWidth'(peer) &&
             waits_for_answer(
                s1_cmd_q.kind
            ) && !fresh[NumThreads+peer])) begin
          peer_busy_q[peer] <= 1'b0;
        end
        if (cmd_load && command_valid_i && command_peer_i && next_allowed && waits_for_answer(
                next_cmd.kind
            ) && command_thread_i == 4'(peer)) begin
          peer_busy_q[peer] <= 1'b1;
        end
      end
`ifdef PEER_DOWN
      // The requester's clean-up clears every bit
      if (peer_down_q) peer_busy_q <= '0;
`endif
    end
  end

  // HOLDERS
  // Exclusive and reader holds per node and lock, as the outputs show them. A semaphore and a
  // condition variable have no holder. A WAIT that queues gives up the mutex.
  node_set_t [NumLocks-1:0] writer_q;
  node_set_t [NumLocks-1:0] reader_q;
  node_set_t [NumLocks-1:0] writer_d;
  node_set_t [NumLocks-1:0] reader_d;
  logic      [NumLocks-1:0] owned;
  logic                     revoke_s1_q;
  logic                     revoke_found;

  // A revocation writes no status word, so the monitor ends the hold that the clean-up order
  // names (lowest lock, then its writer or lowest peer reader) in the revocation's S1 cycle,
  // where a RELEASE would write IDLE.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      revoke_s1_q <= 1'b0;
    end else begin
      revoke_s1_q <= revoke_take;
    end
  end

  always_comb begin
    writer_d = writer_q;
    reader_d = reader_q;
    revoke_found = 1'b0;
    if (revoke_s1_q) begin
      for (int unsigned lock = 0; lock < NumLocks; lock++) begin
        if (!revoke_found && (writer_q[lock] & PeerNodes) != '0) begin
          writer_d[lock] = writer_q[lock] & ~PeerNodes;
          revoke_found   = 1'b1;
        end
        for (int unsigned node = NumThreads; node < NumNodes; node++) begin
          if (!revoke_found && reader_q[lock][node]) begin
            reader_d[lock][node] = 1'b0;
            revoke_found         = 1'b1;
          end
        end
      end
    end
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      owned[lock] = mode_q[lock] == LockFifo || mode_q[lock] == LockPriority ||
          mode_q[lock] == LockReaderWriter;
      for (int unsigned node = 0; node < NumNodes; node++) begin
        if (status_on[lock]) begin
          if (released[node]) begin
            writer_d[lock][node] = 1'b0;
            reader_d[lock][node] = 1'b0;
          end
          if (granted_now[node] && !status.shared) writer_d[lock][node] = 1'b1;
          if (granted_now[node] && status.shared) reader_d[lock][node] = 1'b1;
        end
        if (wait_queued && fresh[node] && config_q[ConditionLock].mutex == LockIdWidth'(lock)) begin
          writer_d[lock][node] = 1'b0;
        end
        if (grant_wake[node] && wake_lock[node] == LockIdWidth'(lock)) begin
          if (wake_shared[node]) begin
            reader_d[lock][node] = 1'b1;
          end else begin
            writer_d[lock][node] = 1'b1;
          end
        end
      end
      if (!owned[lock]) begin
        writer_d[lock] = '0;
        reader_d[lock] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writer_q <= '0;
      reader_q <= '0;
    end else begin
      writer_q <= writer_d;
      reader_q <= reader_d;
    end
  end

`ifdef PEER_DOWN
  // PEER HOLDS AND WAITS
  // What the clean-up must have removed by the cycle in which it ends. The start of the clean-up
  // ends every peer wait, and it can fall in the same cycle as the end.
  node_set_t peer_left;

  always_comb begin
    peer_left = cleanup_start ? '0 : waiting_q & PeerNodes;
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      peer_left |= (writer_q[lock] | reader_q[lock]) & PeerNodes;
    end
  end
`endif

  // HAND-OFF STALLS
  // Cycles in a row in which a lock has no holder while a thread waits on it. A hand-off leaves
  // the lock free for 2 + k cycles, where k is the number of expired nodes it passes, and it
  // can pass each of the other NumNodes - 1 nodes at most once. A semaphore and a condition
  // variable are left out, because their waiters wait for a post or a signal.
  localparam int unsigned HandoffBound = 2 + NumNodes - 1;
  localparam int unsigned StallWidth = $clog2(HandoffBound + 2);

  logic [NumLocks-1:0]                 free_waited;
  logic                                waited;
  logic [NumLocks-1:0][StallWidth-1:0] free_stall_q;

  always_comb begin
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      free_waited[lock] = owned[lock] && writer_q[lock] == '0 && reader_q[lock] == '0;
      waited = 1'b0;
      for (int unsigned node = 0; node < NumNodes; node++) begin
        if (waiting_q[node] && wait_lock_q[node] == LockIdWidth'(lock)) waited = 1'b1;
      end
      free_waited[lock] &= waited;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_stall_q <= '0;
    end else begin
      for (int unsigned lock = 0; lock < NumLocks; lock++) begin
        if (!free_waited[lock]) begin
          free_stall_q[lock] <= '0;
        end else if (free_stall_q[lock] <= StallWidth'(HandoffBound)) begin
          free_stall_q[lock] <= free_stall_q[lock] + 1'b1;
        end
      end
    end
  end

  // VISITS
  // Which visitor walks the semaphore, and which nodes a move takes, from the visitors' ports
  bfa_lock_pkg::bfa_walk_t [NumVisitors-1:0] visits;
  logic                    [NumVisitors-1:0] moves;
  logic                    [NumVisitors-1:0] posts;
  logic                                      semaphore_walked;
  logic                                      semaphore_posted;
  node_set_t                                 moved_now;
  node_set_t                                 broadcast_moved;

  assign visits = u_lock_engine.u_queues.u_visitors.walks_o;
  assign moves  = u_lock_engine.u_queues.u_visitors.moved_o;
  assign posts  = u_lock_engine.u_queues.u_visitors.posted_o;

  always_comb begin
    semaphore_walked = 1'b0;
    semaphore_posted = 1'b0;
    moved_now = '0;
    broadcast_moved = '0;
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (visits[v].valid && visits[v].lock == SemaphoreLock) begin
        semaphore_walked = 1'b1;
        if (posts[v]) semaphore_posted = 1'b1;
      end
      for (int unsigned node = 0; node < NumNodes; node++) begin
        if (visits[v].valid && moves[v] && visits[v].node == NodeIdWidth'(node)) begin
          moved_now[node] = 1'b1;
          if (visits[v].broadcast) broadcast_moved[node] = 1'b1;
        end
      end
    end
  end

  // SEMAPHORE COUNT
  // The shadow takes a unit for every grant, immediate or by a walk, adds one for every post,
  // and follows every count load. A post that starts a walk hands its unit to the walk, so the
  // engine's count lags the shadow by one from the first visit until the grant wake, or until
  // the visit that posts the unit.
  count_t    count_shadow_q;
  count_t    count_shadow_d;
  logic      count_in_flight;
  node_set_t semaphore_waiter;

  always_comb begin
    count_shadow_d = count_shadow_q;
    if (status_valid && done_valid && status.index == SemaphoreLock) begin
      if (status.state == StatusGranted) count_shadow_d -= 1'b1;
      if (status.state == StatusIdle) count_shadow_d += 1'b1;
    end
    for (int unsigned node = 0; node < NumNodes; node++) begin
      if (grant_wake[node] && wake_lock[node] == SemaphoreLock) count_shadow_d -= 1'b1;
    end
    if (config_take && LockIdWidth'(config_lock_i) == SemaphoreLock) begin
      count_shadow_d = config_next.initial_count;
    end

    count_in_flight = semaphore_walked;
    for (int unsigned node = 0; node < NumNodes; node++) begin
      if (grant_wake[node] && wake_lock[node] == SemaphoreLock) count_in_flight = 1'b1;
      // A live waiter on the semaphore, leaving out one whose grant wake is shown now
      semaphore_waiter[node] = waiting_q[node] && wait_lock_q[node] == SemaphoreLock &&
          live[node] && !grant_wake[node];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_shadow_q <= '0;
    end else begin
      count_shadow_q <= count_shadow_d;
    end
  end

  // A post that passes every check before the count's own, which S1 must refuse at a full count
  logic post_checked;
  logic post_full;
  logic post_refused;

  always_comb begin
    post_checked = done_valid && s1_cmd_q.kind == SyncRelease && s1_cmd_q.index == SemaphoreLock &&
        32'(node_of(s1_cmd_q)) < NumNodes && !s1_cmd_q.forward;
    for (int unsigned node = 0; node < NumNodes; node++) begin
      if (node_of(s1_cmd_q) == NodeIdWidth'(node) && waiting_q[node]) post_checked = 1'b0;
    end
    // A local thread that is peer-busy is refused as a waiting one
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      if (!s1_cmd_q.peer && s1_cmd_q.thread == ThreadIdWidth'(thread) && forward_busy_q[thread]) begin
        post_checked = 1'b0;
      end
    end
    post_full = lock_count[SemaphoreLock] == SemCountMax;
    post_refused = status_valid && status.state == StatusError &&
        status.error == SyncErrCountOverflow;
  end

  // MOVES AND REQUEUES
  // Cycles since a node was moved, up to the grant wake of a requeue that grants it. The requeue
  // S1 comes two cycles after the move.
  localparam int unsigned RequeueGrant = 3;

  logic      [NumNodes-1:0][1:0] requeue_age_q;
  // Read only by the covers of the proof, which the simulator builds leave out
  /* verilator lint_off UNUSEDSIGNAL */
  node_set_t                     by_signal_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [         1:0]      broadcast_moves_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requeue_age_q     <= '0;
      by_signal_q       <= '0;
      broadcast_moves_q <= '0;
    end else begin
      for (int unsigned node = 0; node < NumNodes; node++) begin
        if (moved_now[node]) begin
          requeue_age_q[node] <= 2'd1;
          by_signal_q[node]   <= !broadcast_moved[node];
        end else if (requeue_age_q[node] == 2'd3 || (requeue_age_q[node] == 2'd2 &&
                                                       requeued[node])) begin
          requeue_age_q[node] <= '0;
        end else if (requeue_age_q[node] != '0) begin
          requeue_age_q[node] <= requeue_age_q[node] + 1'b1;
        end
      end
      if (done_valid && s1_cmd_q.kind == SyncBroadcast) begin
        broadcast_moves_q <= '0;
      end else if (broadcast_moved != '0 && broadcast_moves_q != 2'd3) begin
        broadcast_moves_q <= broadcast_moves_q + 1'b1;
      end
    end
  end

  // MUTEX HOLDER
  // The lock table's holder of the mutex, which a moved thread must not become before its grant
  logic                        mutex_held;
  logic      [NodeIdWidth-1:0] mutex_holder;
  node_set_t                   mutex_waiter;
  node_set_t                   requeue_due;

  always_comb begin
    mutex_held   = 1'b0;
    mutex_holder = '0;
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      if (config_q[ConditionLock].mutex == LockIdWidth'(lock)) begin
        mutex_held   = u_lock_engine.u_lock_table.held_q[lock];
        mutex_holder = u_lock_engine.u_lock_table.holder_q[lock];
      end
    end
    for (int unsigned node = 0; node < NumNodes; node++) begin
      mutex_waiter[node] = waiting_q[node] && !grant_wake[node] &&
          (wait_lock_q[node] == ConditionLock ||
           wait_lock_q[node] == config_q[ConditionLock].mutex);
      requeue_due[node] = requeue_age_q[node] == 2'(RequeueGrant);
    end
  end

`ifdef LOCK_HELPERS
  // ENGINE STATE
  // The helpers read the engine's own state, and every internal name they use is taken here,
  // so a change inside the engine is mended in this block alone.
  bfa_lock_pkg::bfa_waiter_node_t [   NumNodes-1:0]                  nodes;
  node_set_t                                                         linked;
  node_set_t                                                         expired;
  logic                           [   NumLocks-1:0]                  held;
  logic                           [   NumLocks-1:0][NodeIdWidth-1:0] holder;
  logic                           [   NumLocks-1:0]                  readers_any;
  node_set_t                      [   NumLocks-1:0]                  reader_row;
  logic                           [   NumLocks-1:0]                  queued_any;
  bfa_lock_pkg::bfa_walk_t        [NumVisitors-1:0]                  walks;
  logic                                                              s1_valid;
  logic                                                              wait_ready;
  logic                           [LockIdWidth-1:0]                  requeue_source;
  logic                           [LockIdWidth-1:0]                  s1_source;
  logic                                                              s1_alt;
  bfa_lock_mode_e                                                    s1_alt_mode;
  logic                                                              s1_alt_held;
  logic                                                              s1_alt_holds;
  logic                           [LockIdWidth-1:0]                  presented_index;
  logic                           [NodeIdWidth-1:0]                  requeue_node;
  logic                           [LockIdWidth-1:0]                  requeue_mutex;
  logic                                                              s1_second;
  logic                                                              s1_step;
  logic                                                              s1_requeue;
  logic                           [LockIdWidth-1:0]                  s1_lock;
  bfa_sync_cmd_t                                                     s1_engine_cmd;
  node_set_t                                                         s1_thread_hit;
  bfa_lock_mode_e                                                    s1_mode;
  logic                                                              s1_held;
  logic                                                              s1_holds;
  logic                                                              s1_readers;
  logic                                                              s1_reads;
  logic                                                              s1_others;
  logic                           [NumVisitors-1:0]                  s1_visited;
  node_set_t                                                         s1_match;
  logic                                                              s1_reached;
  logic                                                              s1_close;
  node_set_t                                                         node_readers;
  node_set_t                                                         node_walked;
  logic                           [  TimeWidth-1:0]                  time_copy;
  logic                           [  TimeWidth-1:0]                  ahead;
  logic                           [   NumNodes-1:0][  TimeWidth-1:0] node_deadline;
  node_set_t                                                         node_timed;
  node_set_t                                                         newly_expired;

  assign nodes           = u_lock_engine.nodes;
  assign expired         = u_lock_engine.expired;
  assign held            = u_lock_engine.u_lock_table.held_q;
  assign holder          = u_lock_engine.u_lock_table.holder_q;
  assign readers_any     = u_lock_engine.u_lock_table.readers_any_q;
  assign queued_any      = u_lock_engine.queued;
  assign walks           = u_lock_engine.walks;
  assign s1_valid        = u_lock_engine.s1_valid_q;
  assign wait_ready      = u_lock_engine.u_intake.wait_ready_q;
  assign requeue_source  = u_lock_engine.requeue_source;
  assign s1_source       = u_lock_engine.s1_source;
  assign s1_alt          = u_lock_engine.s1_alt_q;
  assign s1_alt_mode     = u_lock_engine.u_s1.s1_alt_mode_q;
  assign s1_alt_held     = u_lock_engine.u_s1.s1_alt_held_q;
  assign s1_alt_holds    = u_lock_engine.u_s1.s1_alt_holder_q;
  assign presented_index = u_lock_engine.u_intake.index_q;
  assign requeue_node    = u_lock_engine.requeue_node;
  assign requeue_mutex   = u_lock_engine.requeue_mutex;
  assign s1_second       = u_lock_engine.s1_second_q;
  assign s1_step         = u_lock_engine.s1_step_q;
  assign s1_requeue      = u_lock_engine.s1_requeue_q;
  assign s1_lock         = u_lock_engine.s1_lock_q;
  assign s1_engine_cmd   = u_lock_engine.s1_cmd_q;
  assign s1_thread_hit   = u_lock_engine.s1_thread_q;
  assign s1_mode         = u_lock_engine.u_s1.s1_mode_q;
  assign s1_held         = u_lock_engine.u_s1.s1_held_q;
  assign s1_holds        = u_lock_engine.u_s1.s1_holder_q;
  assign s1_readers      = u_lock_engine.u_s1.s1_readers_q;
  assign s1_reads        = u_lock_engine.u_s1.s1_reader_q;
  assign s1_others       = u_lock_engine.u_s1.s1_others_q;
  assign s1_visited      = u_lock_engine.u_s1.s1_visited_q;
  assign s1_match        = u_lock_engine.u_queues.u_waiter_pool.match_q;
  assign s1_reached      = u_lock_engine.u_deadline_sched.reached_q;
  assign s1_close        = u_lock_engine.u_deadline_sched.close_q;
  assign node_readers    = u_lock_engine.node_readers_q;
  assign node_walked     = u_lock_engine.node_walked_q;
  assign time_copy       = u_lock_engine.u_deadline_sched.time_q;
  assign ahead           = u_lock_engine.u_deadline_sched.ahead_q;
  assign node_deadline   = u_lock_engine.u_deadline_sched.deadline_q;
  assign node_timed      = u_lock_engine.u_deadline_sched.timed_q;
  assign newly_expired   = u_lock_engine.u_deadline_sched.newly_expired_q;

  for (genvar lock = 0; lock < NumLocks; lock++) begin : g_row
    assign reader_row[lock] = u_lock_engine.u_lock_table.readers_q[lock];
  end

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) linked[n] = nodes[n].linked;
  end

  // Cycles since reset, up to two, after which the scheduler's time copies are loaded
  logic [1:0] settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else if (settled_q != 2'd2) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  // Threads without a linked node that still wait: a moved node in the requeue slot or its S1,
  // and a WAIT's node in the second S1 cycle that queues it
  node_set_t in_slot;
  node_set_t in_requeue;
  node_set_t stepping;
  node_set_t unplaced;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      in_slot[n]    = requeue_age_q[n] == 2'd1;
      in_requeue[n] = requeue_age_q[n] == 2'd2;
    end
    stepping = s1_thread_hit & {NumNodes{s1_step}};
    unplaced = in_slot | in_requeue | stepping;
  end

  // INDUCTION HELPERS
  // Pointers and lock numbers are compared against every node and lock rather than used as
  // indexes, which keeps wide multiplexers out of the proof.
  node_set_t [NumNodes-1:0] next_of;  // next_of[n][m]: n is linked to m behind it
  node_set_t [NumNodes-1:0] prev_of;
  node_set_t [NumNodes-1:0] run_of;
  logic [NumNodes-1:0][NumLocks-1:0] on_lock;
  logic [NumLocks-1:0] s1_on;
  logic [NumLocks-1:0] lock_walked;
  logic [NumVisitors-1:0][NumLocks-1:0] walk_on;
  node_set_t [NumVisitors-1:0] walk_at;
  node_set_t [NumVisitors-1:0] resume_at;
  logic [NumLocks-1:0] counting;
  logic [NumLocks-1:0] condition;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      for (int unsigned m = 0; m < NumNodes; m++) begin
        next_of[n][m] = nodes[n].next_valid && nodes[n].next == NodeIdWidth'(m);
        prev_of[n][m] = nodes[n].prev_valid && nodes[n].prev == NodeIdWidth'(m);
        run_of[n][m]  = nodes[n].reader && nodes[n].run == NodeIdWidth'(m);
      end
      for (int unsigned lock = 0; lock < NumLocks; lock++) begin
        on_lock[n][lock] = linked[n] && nodes[n].lock == LockIdWidth'(lock);
      end
    end
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      s1_on[lock] = s1_valid && s1_cmd_q.index == LockIdWidth'(lock);
      counting[lock] = mode_q[lock] == LockSemaphore;
      condition[lock] = mode_q[lock] == LockCondition;
    end
    lock_walked = '0;
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      for (int unsigned lock = 0; lock < NumLocks; lock++) begin
        walk_on[v][lock] = walks[v].valid && walks[v].lock == LockIdWidth'(lock);
      end
      lock_walked |= walk_on[v];
      for (int unsigned m = 0; m < NumNodes; m++) begin
        walk_at[v][m] = walks[v].valid && walks[v].node == NodeIdWidth'(m);
        resume_at[v][m] = walks[v].valid && walks[v].resume_valid &&
            walks[v].resume == NodeIdWidth'(m);
      end
    end
  end

  logic [ 4:0] descriptor_fault;
  logic [ 3:0] holder_fault;
  logic [ 6:0] s1_fault;
  logic [ 8:0] walk_fault;
  logic [14:0] queue_fault;
  logic [ 5:0] wait_fault;
  logic [ 6:0] deadline_fault;
  logic [ 3:0] semaphore_fault;
  logic [ 6:0] move_fault;

  // Descriptors and the holders that the outputs have shown
  always_comb begin
    descriptor_fault = '0;
    holder_fault = '0;
    descriptor_fault[4] = cmd_q.kind == SyncArrive || s1_cmd_q.kind == SyncArrive;
    if (32'(config_q[ConditionLock].mutex) >= NumLocks ||
        config_q[ConditionLock].mutex == ConditionLock) begin
      descriptor_fault[3] = 1'b1;
    end
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      if (held[lock] && readers_any[lock]) descriptor_fault[0] = 1'b1;
      if (readers_any[lock] != (reader_row[lock] != '0)) descriptor_fault[1] = 1'b1;
      if (held[lock] && 32'(holder[lock]) >= NumNodes) descriptor_fault[2] = 1'b1;
      if (readers_any[lock] && mode_q[lock] != LockReaderWriter) descriptor_fault[3] = 1'b1;
      if (32'(mode_q[lock]) > 32'(LockCondition)) descriptor_fault[3] = 1'b1;
      // The modes and the mutex that the monitor's writes allow
      if (LockIdWidth'(lock) == SemaphoreLock ? mode_q[lock] != LockSemaphore :
          LockIdWidth'(lock) == ConditionLock ? mode_q[lock] != LockCondition :
          32'(mode_q[lock]) > 32'(LockReaderWriter)) begin
        descriptor_fault[3] = 1'b1;
      end
      for (int unsigned node = 0; node < NumNodes; node++) begin
        logic pending;
        logic holds;
        pending = owned[lock] && grant_wake[node] && wake_lock[node] == LockIdWidth'(lock);
        holds   = held[lock] && holder[lock] == NodeIdWidth'(node);
        if (holds != (writer_q[lock][node] || (pending && !wake_shared[node]))) begin
          holder_fault[0] = 1'b1;
        end
        if (reader_row[lock][node] !=
            (reader_q[lock][node] || (pending && wake_shared[node]))) begin
          holder_fault[1] = 1'b1;
        end
        if (pending && (writer_q[lock][node] || reader_q[lock][node])) holder_fault[2] = 1'b1;
        // A queued thread holds nothing on its own lock
        if (on_lock[node][lock] && (reader_row[lock][node] || holds)) holder_fault[3] = 1'b1;
      end
    end
  end

  // S1 holds the descriptor as it is now, before the visitors' writes of this cycle
  logic [LockIdWidth-1:0] s1_wait_mutex;

  always_comb begin
    s1_fault = '0;
    // A requeue S1 holds the moved thread's ACQUIRE of the mutex, and a WAIT's first cycle works
    // on the mutex
    if ((s1_valid || s1_second) && s1_engine_cmd != s1_cmd_q) s1_fault[0] = 1'b1;
    if ((s1_valid || s1_second) && s1_thread_hit != node_set_t'(1 << node_of(s1_cmd_q))) begin
      s1_fault[0] = 1'b1;
    end
    s1_wait_mutex = '0;
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      if (s1_cmd_q.index == LockIdWidth'(lock)) s1_wait_mutex = config_q[lock].mutex;
    end
    if (s1_valid && s1_lock != (s1_cmd_q.kind == SyncWait ? s1_wait_mutex : s1_cmd_q.index)) begin
      s1_fault[0] = 1'b1;
    end
    if (s1_second && (s1_lock != s1_cmd_q.index || s1_cmd_q.kind != SyncWait)) s1_fault[0] = 1'b1;
    if (s1_requeue && (s1_valid || s1_second || s1_thread_hit != in_requeue || in_requeue == '0 ||
                       s1_engine_cmd.kind != SyncAcquire || s1_lock != s1_engine_cmd.index ||
                       s1_lock != config_q[ConditionLock].mutex)) begin
      s1_fault[0] = 1'b1;
    end
    if (!s1_requeue && in_requeue != '0) s1_fault[0] = 1'b1;
    if (s1_step && !s1_second || s1_second && s1_valid) s1_fault[0] = 1'b1;
    // A move holds WAITs at S0, so a WAIT in S1 meets no move and no moved node
    if ((s1_second || s1_valid && s1_cmd_q.kind == SyncWait) &&
        (in_slot != '0 || in_requeue != '0 || |(lock_walked & condition))) begin
      s1_fault[0] = 1'b1;
    end

    // S0 remembers a WAIT that was held, and the requeue slot holds the moved node
    if (wait_ready && !(cmd_valid_q && cmd_q.kind == SyncWait && presented_index == cmd_q.index)) begin
      s1_fault[6] = 1'b1;
    end
    if (requeue_take && (in_slot != node_set_t'(1 << requeue_node) ||
                         requeue_mutex != config_q[ConditionLock].mutex ||
                         requeue_source != ConditionLock)) begin
      s1_fault[6] = 1'b1;
    end
    if (s1_requeue && s1_source != ConditionLock) s1_fault[6] = 1'b1;
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      if (s1_on[lock]) begin
        if (s1_held != held[lock] || s1_readers != readers_any[lock] || s1_mode != mode_q[lock]) begin
          s1_fault[1] = 1'b1;
        end
        if (s1_holds != (held[lock] && holder[lock] == node_of(
                s1_cmd_q
            )) || s1_reads != |(reader_row[lock] & s1_thread_hit) ||
                s1_others != |(reader_row[lock] & ~s1_thread_hit)) begin
          s1_fault[2] = 1'b1;
        end
      end
    end
    // The second read, of the mutex, serves a WAIT's first cycle and a requeue. Only the copy of
    // a WAIT on the condition variable is held to the descriptor. A requeue's holder bit is read
    // for the presented thread, and a WAIT on another lock reads a mutex that may change mode.
    if (s1_alt != (s1_requeue || s1_valid && s1_cmd_q.kind == SyncWait)) s1_fault[1] = 1'b1;
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      if (s1_valid && s1_cmd_q.index == ConditionLock && s1_alt && s1_lock == LockIdWidth'(lock) &&
          (s1_alt_mode != mode_q[lock] || s1_alt_held != held[lock] ||
           s1_alt_holds != (held[lock] && holder[lock] == node_of(
              s1_engine_cmd
          )))) begin
        s1_fault[2] = 1'b1;
      end
    end
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (s1_valid && s1_visited[v] != (walks[v].valid && walks[v].lock == s1_cmd_q.index)) begin
        s1_fault[3] = 1'b1;
      end
    end
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if (linked[n] && s1_match[n] != ((s1_valid || s1_second || s1_requeue) &&
                                       nodes[n].lock == s1_lock)) begin
        s1_fault[4] = 1'b1;
      end
    end
    if (s1_valid && ((s1_reached && s1_close) ||
                     ((s1_reached || s1_close) && s1_cmd_q.deadline == NoDeadline))) begin
      s1_fault[5] = 1'b1;
    end
  end

  // A walk visits a linked node of its own free lock, with a current copy of it, one walk per
  // lock, and S2 and a RELEASE in S1 always find a walker
  node_set_t walk_reach;
  node_set_t walk_further;

  always_comb begin
    logic [3:0] committed;
    walk_fault = '0;
    committed  = {3'b000, s1_valid && s1_cmd_q.kind == SyncRelease};
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      committed += {3'b000, walks[v].valid};
      if (walks[v].valid && (32'(walks[v].lock) >= NumLocks || 32'(walks[v].node) >= NumNodes ||
                             (walks[v].resume_valid && 32'(walks[v].resume) >= NumNodes))) begin
        walk_fault[0] = 1'b1;
      end
      for (int unsigned lock = 0; lock < NumLocks; lock++) begin
        if (walk_on[v][lock] && (held[lock] || walks[v].readers != readers_any[lock])) begin
          walk_fault[1] = 1'b1;
        end
      end
      for (int unsigned m = 0; m < NumNodes; m++) begin
        if (walk_at[v][m] && (walks[v].state != nodes[m] || walks[v].expired != expired[m])) begin
          walk_fault[2] = 1'b1;
        end
        if (resume_at[v][m] && (walk_at[v][m] || !linked[m] || nodes[m].lock != walks[v].lock ||
                                nodes[m].level != walks[v].resume_level)) begin
          walk_fault[3] = 1'b1;
        end
      end
      if (walks[v].valid && (!walks[v].state.linked || walks[v].state.lock != walks[v].lock)) begin
        walk_fault[4] = 1'b1;
      end
      for (int unsigned other = v + 1; other < NumVisitors; other++) begin
        if ((walk_on[v] & walk_on[other]) != '0) walk_fault[5] = 1'b1;
      end
    end
    if (committed > 4'(Cfg.num_walkers)) walk_fault[8] = 1'b1;

    // A walk passes only expired nodes, so every node ahead of its position is expired. A
    // priority queue is left out, because S1 can link a live node ahead of the walk there.
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      walk_reach = walk_at[v];
      for (int unsigned step = 1; step < NumNodes; step++) begin
        walk_further = walk_reach;
        for (int unsigned n = 0; n < NumNodes; n++) begin
          if (walk_reach[n]) walk_further |= next_of[n];
        end
        walk_reach = walk_further;
      end
      for (int unsigned n = 0; n < NumNodes; n++) begin
        if (walks[v].valid && linked[n] && nodes[n].lock == walks[v].lock && !walk_reach[n] &&
            !expired[n] && mode_q[nodes[n].lock] != LockPriority) begin
          walk_fault[6] = 1'b1;
        end
      end
    end
  end

  // Linked nodes form one list per lock, and the per-node copies match their lock
  logic      [3:0] heads;
  logic      [3:0] tails;
  logic      [3:0] members;
  node_set_t       reached;
  node_set_t       further;

  always_comb begin
    queue_fault = '0;
    heads = '0;
    tails = '0;
    members = '0;
    reached = '0;
    further = '0;
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if (linked[n]) begin
        // Link fields behind a clear valid bit are zero, and a writer is its own run
        if ((!nodes[n].prev_valid && nodes[n].prev != '0) ||
            (!nodes[n].next_valid && (nodes[n].next != '0 || nodes[n].next_level != '0 ||
                                      nodes[n].next_reader || nodes[n].next_same_run)) ||
            (!nodes[n].reader && nodes[n].run != NodeIdWidth'(n))) begin
          queue_fault[14] = 1'b1;
        end
        if (on_lock[n] == '0) queue_fault[0] = 1'b1;
        if ((nodes[n].next_valid && 32'(nodes[n].next) >= NumNodes) ||
            (nodes[n].prev_valid && 32'(nodes[n].prev) >= NumNodes) ||
            (nodes[n].reader && 32'(nodes[n].run) >= NumNodes)) begin
          queue_fault[2] = 1'b1;
        end
        for (int unsigned lock = 0; lock < NumLocks; lock++) begin
          if (on_lock[n][lock]) begin
            if (node_walked[n] != lock_walked[lock]) queue_fault[9] = 1'b1;
            if (node_readers[n] != readers_any[lock]) queue_fault[1] = 1'b1;
            // Readers queue only on reader-writer locks, and priority queues stay sorted
            if (nodes[n].reader && mode_q[lock] != LockReaderWriter) queue_fault[12] = 1'b1;
            if (mode_q[lock] == LockPriority && nodes[n].next_valid &&
                nodes[n].next_level > nodes[n].level) begin
              queue_fault[13] = 1'b1;
            end
          end
        end
        for (int unsigned m = 0; m < NumNodes; m++) begin
          if (next_of[n][m] && (!linked[m] || !prev_of[m][n] || nodes[m].lock != nodes[n].lock ||
                                nodes[m].level != nodes[n].next_level ||
                                nodes[m].reader != nodes[n].next_reader ||
                                nodes[n].next_same_run != (nodes[n].reader && nodes[m].reader &&
                                                           nodes[m].run == nodes[n].run))) begin
            queue_fault[3] = 1'b1;
          end
          if (prev_of[n][m] && (!linked[m] || !next_of[m][n])) queue_fault[5] = 1'b1;
          // A run is named by its first node, on the same lock
          if (run_of[n][m] && (!linked[m] || !run_of[m][m] || nodes[m].lock != nodes[n].lock)) begin
            queue_fault[7] = 1'b1;
          end
          if (run_of[n][n] && prev_of[n][m] && nodes[m].next_same_run) begin
            queue_fault[8] = 1'b1;
          end
          if (nodes[n].reader && !run_of[n][n] && prev_of[n][m] && !nodes[m].next_same_run) begin
            queue_fault[8] = 1'b1;
          end
        end
        if (nodes[n].reader && !run_of[n][n] && !nodes[n].prev_valid) queue_fault[8] = 1'b1;
      end
    end

    // One head and one tail per queue, and every member is reached from the head, so no cycle
    // stands apart from the list
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      heads   = '0;
      tails   = '0;
      members = '0;
      reached = '0;
      for (int unsigned n = 0; n < NumNodes; n++) begin
        if (on_lock[n][lock]) begin
          members++;
          if (!nodes[n].prev_valid) begin
            heads++;
            reached[n] = 1'b1;
          end
          if (!nodes[n].next_valid) tails++;
        end
      end
      if (queued_any[lock] != (members != 0) || heads != 4'(members != 0) || tails != heads) begin
        queue_fault[10] = 1'b1;
      end
      for (int unsigned step = 1; step < NumNodes; step++) begin
        further = reached;
        for (int unsigned n = 0; n < NumNodes; n++) begin
          if (reached[n]) further |= next_of[n];
        end
        reached = further;
      end
      for (int unsigned n = 0; n < NumNodes; n++) begin
        if (on_lock[n][lock] && !reached[n]) queue_fault[11] = 1'b1;
      end
    end
  end

  // The semaphore and the condition variable: walk flags, the unit a walk carries, and a count
  // above zero only beside expired nodes
  logic       semaphore_held;
  logic [3:0] semaphore_wakes;
  logic       semaphore_live;

  always_comb begin
    semaphore_fault = '0;
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      if ((counting[lock] || condition[lock]) && (held[lock] || readers_any[lock])) begin
        semaphore_fault[3] = 1'b1;
      end
    end
    semaphore_held = |(lock_walked & counting);
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (walks[v].valid && walks[v].semaphore != |(walk_on[v] & counting))
        semaphore_fault[0] = 1'b1;
    end
    semaphore_wakes = '0;
    semaphore_live  = 1'b0;
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if (grant_wake[n] && wake_lock[n] == SemaphoreLock) semaphore_wakes++;
      if (linked[n] && nodes[n].lock == SemaphoreLock && !expired[n]) semaphore_live = 1'b1;
    end
    if (semaphore_wakes > 4'd1 || (semaphore_wakes != '0 && semaphore_held)) begin
      semaphore_fault[1] = 1'b1;
    end
    if (lock_count[SemaphoreLock] != '0 && semaphore_live) begin
      semaphore_fault[2] = 1'b1;
    end
  end

  // Moves take a live node of the condition variable to the requeue slot, S0 and S1 take it to
  // the mutex, and the node lands on the mutex's queue or is granted it
  logic           condition_busy;
  bfa_lock_mode_e mutex_mode;

  always_comb begin
    move_fault = '0;
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (walks[v].valid && (walks[v].move != |(walk_on[v] & condition) ||
                             (walks[v].broadcast && !walks[v].move) ||
                             (walks[v].move && walks[v].mutex != config_q[ConditionLock].mutex))) begin
        move_fault[0] = 1'b1;
      end
    end
    if (requeue_take != (in_slot != '0) || (in_slot & (in_slot - 1'b1)) != '0 ||
        (in_requeue & (in_requeue - 1'b1)) != '0 || (in_slot & in_requeue) != '0) begin
      move_fault[1] = 1'b1;
    end

    // While the condition variable has nodes, a move or a moved node, its mutex keeps the
    // exclusive mode that the WAITs read
    condition_busy = in_slot != '0 || in_requeue != '0 || |(lock_walked & condition);
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if (linked[n] && nodes[n].lock == ConditionLock) condition_busy = 1'b1;
    end
    mutex_mode = LockFifo;
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      if (config_q[ConditionLock].mutex == LockIdWidth'(lock)) mutex_mode = mode_q[lock];
    end
    if (condition_busy && ((lock_busy & condition) == '0 ||
                           mutex_mode != LockFifo && mutex_mode != LockPriority)) begin
      move_fault[6] = 1'b1;
    end
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if ((in_slot[n] || in_requeue[n]) && (linked[n] || !waiting_q[n] ||
                                            wait_lock_q[n] != ConditionLock ||
                                            nodes[n].lock != config_q[ConditionLock].mutex)) begin
        move_fault[2] = 1'b1;
      end
      if (requeue_due[n] && !(grant_wake[n] || (linked[n] && waiting_q[n] &&
                                                nodes[n].lock == config_q[ConditionLock].mutex &&
                                                wait_lock_q[n] == nodes[n].lock))) begin
        move_fault[3] = 1'b1;
      end
      if (linked[n] && waiting_q[n] && wait_lock_q[n] != nodes[n].lock) move_fault[4] = 1'b1;
      if (moved_now[n] && !(linked[n] && nodes[n].lock == ConditionLock && !expired[n])) begin
        move_fault[5] = 1'b1;
      end
    end
  end

  // A thread waits while its node is linked and live, from its expiry until its timeout wake,
  // and until its grant wake
  always_comb begin
    wait_fault = '0;
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if (waiting_q[n] != ((linked[n] && (!expired[n] || newly_expired[n])) || unplaced[n] ||
                           timeout_wake[n] || grant_wake[n])) begin
        wait_fault[0] = 1'b1;
      end
      if (grant_wake[n] && (linked[n] || expired[n])) wait_fault[1] = 1'b1;
      if (newly_expired[n] && !((linked[n] || unplaced[n]) && expired[n])) wait_fault[2] = 1'b1;
      if (timeout_wake[n] && (!expired[n] || newly_expired[n])) wait_fault[3] = 1'b1;
      if ((linked[n] || waiting_q[n] && !stepping[n]) && node_timed[n] != timed_q[n]) begin
        wait_fault[4] = 1'b1;
      end
      // An unplaced node is not linked and has no grant wake. Only a node in its requeue S1 can
      // time out, when its deadline was one cycle after its move.
      if (unplaced[n] && (linked[n] || grant_wake[n] ||
                          (stepping[n] || in_slot[n]) && timeout_wake[n])) begin
        wait_fault[5] = 1'b1;
      end
    end
  end

  // Deadlines against the timebase, which hold only while it counts. The scheduler's copies of
  // the timebase are loaded two cycles after reset, before any node links.
  always_comb begin
    deadline_fault = '0;
    if (settled_q == 2'd3 || (settled_q == 2'd0 && cmd_valid_q)) deadline_fault[0] = 1'b1;
    if (settled_q != 2'd2 && (s1_valid || linked != '0)) deadline_fault[0] = 1'b1;
    if (settled_q != 2'd0 && time_copy != timebase_q - 1'b1) deadline_fault[0] = 1'b1;
    if (settled_q == 2'd2 && ahead != timebase_q + 1'b1) deadline_fault[0] = 1'b1;
    if (s1_valid && settled_q == 2'd2 &&
        (s1_reached != (s1_cmd_q.deadline != NoDeadline && s1_cmd_q.deadline <= timebase_q) ||
         s1_close != (s1_cmd_q.deadline != NoDeadline && s1_cmd_q.deadline == timebase_q + 1'b1)))
    begin
      deadline_fault[1] = 1'b1;
    end
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if ((linked[n] || waiting_q[n] && !stepping[n]) && timed_q[n] &&
          node_deadline[n] != deadline_q[n]) begin
        deadline_fault[2] = 1'b1;
      end
      if (linked[n] && timed_q[n] && !expired[n] && deadline_q[n] <= timebase_q) begin
        deadline_fault[3] = 1'b1;
      end
      if ((newly_expired[n] && !(timed_q[n] && deadline_q[n] == timebase_q)) ||
          (timeout_wake[n] && !(timed_q[n] && deadline_q[n] + 1'b1 == timebase_q))) begin
        deadline_fault[4] = 1'b1;
      end
      if (expired[n] && linked[n] && !(timed_q[n] && deadline_q[n] <= timebase_q)) begin
        deadline_fault[5] = 1'b1;
      end
      if (grant_wake[n] && timed_q[n] && deadline_q[n] < timebase_q) deadline_fault[6] = 1'b1;
    end
  end
`endif
`ifdef FORMAL
  // ENVIRONMENT
  // The timebase never wraps inside a trace.
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) initial_q <= 1'b0;

  always_comb begin
    if (initial_q)
      assume (!rst_ni);
      else assume (rst_ni);
    if (!FreeTime) assume (timebase_q < 64'hFFFF_FFFF_FFFF_0000);
    // BadValue for a condition variable that names itself
    assume (LockIdWidth'(start_mutex_i) != ConditionLock);
    // The deeper run keeps commands on the mutex and the condition variable, with no writes. Its
    // mutex is lock 1, because a free first mutex made step 13 run past the time-out.
`ifdef FORWARD
    // The bit-15 run keeps to local commands and the locks' reset modes, which the twin leaves
    // as they are, so that its depth fits the time-out
    assume (!command_peer_i);
    assume (!config_write_i);
`endif
    if (MutexOnly) begin
      assume (start_mutex_i == 2'd1);
      assume (LockIdWidth'(command_lock_i) == config_q[ConditionLock].mutex ||
              command_lock_i == 3'(ConditionLock));
      assume (!config_write_i);
    end
  end

  // CHECKS
  logic one_writer;
  logic writer_alone;
  logic wake_owed;
  logic queue_fresh;
  logic one_wake_kind;
  logic grant_in_time;
  logic timeout_on_time;
  logic wait_bounded;
  logic handoff_bounded;
  logic count_conserved;
  logic semaphore_grants_first;
  logic semaphore_no_idle_unit;
  logic grant_not_waiting;
  logic mutex_after_grant;
  logic move_sound;
  logic requeue_on_time;
  logic requeue_lands;
  logic overflow_refused;

  always_comb begin
    one_writer   = 1'b1;
    writer_alone = 1'b1;
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      if ((writer_q[lock] & (writer_q[lock] - 1'b1)) != '0) one_writer = 1'b0;
      if (writer_q[lock] != '0 && reader_q[lock] != '0) writer_alone = 1'b0;
    end

    handoff_bounded = 1'b1;
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      if (free_stall_q[lock] > StallWidth'(HandoffBound)) handoff_bounded = 1'b0;
    end

    wake_owed = (wakes & ~waiting_q) == '0;
    queue_fresh = (fresh & waiting_q) == '0;
    one_wake_kind = (grant_wake & timeout_wake) == '0;

    // The grant visit was one cycle before grant_wake_o, and the timeout wake is shown on
    // wake_o one cycle after timeout_wake_o.
    grant_in_time = 1'b1;
    timeout_on_time = 1'b1;
    wait_bounded = 1'b1;
    for (int unsigned node = 0; node < NumNodes; node++) begin
      if (grant_wake[node] && timed_q[node] && timebase_q > deadline_q[node]) begin
        grant_in_time = 1'b0;
      end
      if (timeout_wake[node] && !(timed_q[node] && timebase_q == deadline_q[node] + 1'b1)) begin
        timeout_on_time = 1'b0;
      end
      if (waiting_q[node] && timed_q[node] && timebase_q > deadline_q[node] + 1'b1 &&
          !down_nodes[node]) begin
        wait_bounded = 1'b0;
      end
    end

    // Semaphore
    count_conserved = lock_count[SemaphoreLock] == count_shadow_q - count_t'(count_in_flight);
    semaphore_grants_first = !(status_valid && done_valid && status.index == SemaphoreLock &&
                               (status.state == StatusWaiting || status.state == StatusTimeout)) ||
        lock_count[SemaphoreLock] == '0;
    semaphore_no_idle_unit = semaphore_walked || lock_count[SemaphoreLock] == '0 ||
        semaphore_waiter == '0;
    overflow_refused = !post_checked || (post_full ? post_refused :
                                         status_valid && status.state == StatusIdle);

    // Mutex and moves
    grant_not_waiting = (granted_now & waiting_q) == '0;
    mutex_after_grant = 1'b1;
    move_sound = 1'b1;
    requeue_on_time = 1'b1;
    requeue_lands = 1'b1;
    for (int unsigned node = 0; node < NumNodes; node++) begin
      if (mutex_waiter[node] && mutex_held && mutex_holder == NodeIdWidth'(node)) begin
        mutex_after_grant = 1'b0;
      end
      if (moved_now[node] && !(waiting_q[node] && wait_lock_q[node] == ConditionLock &&
                                 live[node])) begin
        move_sound = 1'b0;
      end
      if (requeued[node] && !(requeue_age_q[node] == 2'd2 &&
                                status.index == config_q[ConditionLock].mutex)) begin
        requeue_on_time = 1'b0;
      end
      if (requeue_due[node] && !down_before[node] &&
          !(grant_wake[node] && !wake_shared[node] &&
            wake_lock[node] == config_q[ConditionLock].mutex)) begin
        requeue_lands = 1'b0;
      end
    end
  end

  a_one_writer :
  assert property (@(posedge clk_i) !rst_ni || one_writer);

  a_writer_alone :
  assert property (@(posedge clk_i) !rst_ni || writer_alone);

  a_wake_owed :
  assert property (@(posedge clk_i) !rst_ni || wake_owed);

  a_queue_fresh :
  assert property (@(posedge clk_i) !rst_ni || queue_fresh);

  a_one_wake_kind :
  assert property (@(posedge clk_i) !rst_ni || one_wake_kind);

  a_grant_in_time :
  assert property (@(posedge clk_i) !rst_ni || grant_in_time);

  a_timeout_on_time :
  assert property (@(posedge clk_i) !rst_ni || timeout_on_time);

  a_wait_bounded :
  assert property (@(posedge clk_i) !rst_ni || wait_bounded);

  a_handoff_bounded :
  assert property (@(posedge clk_i) !rst_ni || handoff_bounded);

  a_count_conserved :
  assert property (@(posedge clk_i) !rst_ni || count_conserved);

  a_semaphore_grants_first :
  assert property (@(posedge clk_i) !rst_ni || semaphore_grants_first);

  a_semaphore_no_idle_unit :
  assert property (@(posedge clk_i) !rst_ni || semaphore_no_idle_unit);

  a_grant_not_waiting :
  assert property (@(posedge clk_i) !rst_ni || grant_not_waiting);

  a_mutex_after_grant :
  assert property (@(posedge clk_i) !rst_ni || mutex_after_grant);

  a_move_sound :
  assert property (@(posedge clk_i) !rst_ni || move_sound);

  a_requeue_on_time :
  assert property (@(posedge clk_i) !rst_ni || requeue_on_time);

  a_requeue_lands :
  assert property (@(posedge clk_i) !rst_ni || requeue_lands);

  a_overflow_refused :
  assert property (@(posedge clk_i) !rst_ni || overflow_refused);

`ifdef PEER_DOWN
  a_peer_down_no_grant :
  assert property (@(posedge clk_i) !rst_ni || !peer_down_before_q ||
                   ((grant_wake | granted_now) & PeerNodes) == '0);

  a_peer_down_no_timeout :
  assert property (@(posedge clk_i) !rst_ni || !peer_down_before_q ||
                   (timeout_wake & PeerNodes) == '0);

  a_peer_down_released :
  assert property (@(posedge clk_i) !rst_ni || !cleanup_done || peer_left == '0);
`endif

`ifdef FORWARD
  a_forward_no_local_effect :
  assert property (@(posedge clk_i) !rst_ni || !local_differs);

  a_forward_sent_once :
  assert property (@(posedge clk_i) !rst_ni || forward_sent_once);

  a_forward_answered :
  assert property (@(posedge clk_i) !rst_ni || forward_answered);

  a_forward_not_held :
  assert property (@(posedge clk_i) !rst_ni || forward_not_held);
`endif

`ifdef LOCK_HELPERS
  h_descriptors_sound :
  assert property (@(posedge clk_i) !rst_ni || descriptor_fault == '0);

  h_holders_seen :
  assert property (@(posedge clk_i) !rst_ni || holder_fault == '0);

  h_s1_current :
  assert property (@(posedge clk_i) !rst_ni || s1_fault == '0);

  h_walks_sound :
  assert property (@(posedge clk_i) !rst_ni || walk_fault == '0);

  h_queues_sound :
  assert property (@(posedge clk_i) !rst_ni || queue_fault == '0);

  h_waits_sound :
  assert property (@(posedge clk_i) !rst_ni || wait_fault == '0);

  h_deadlines_sound :
  assert property (@(posedge clk_i) !rst_ni || deadline_fault == '0);

  h_semaphore_sound :
  assert property (@(posedge clk_i) !rst_ni || semaphore_fault == '0);

  h_moves_sound :
  assert property (@(posedge clk_i) !rst_ni || move_fault == '0);

  // ONE-STEP CHECKS
  // Each holds one property or helper of the free-timebase set after a cycle in which all of
  // them held. Proving each alone by one induction step proves the whole set, and each query
  // is far smaller than the step on their conjunction.
  logic untimed_ok;
  logic held_before_q;

  assign untimed_ok = one_writer && writer_alone && wake_owed && queue_fresh && one_wake_kind &&
      count_conserved && semaphore_grants_first && overflow_refused && grant_not_waiting &&
      mutex_after_grant && requeue_on_time && requeue_lands && descriptor_fault == '0 &&
      holder_fault == '0 && s1_fault == '0 && walk_fault == '0 && queue_fault == '0 &&
      wait_fault == '0 && semaphore_fault == '0 && move_fault == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_before_q <= 1'b1;
    end else begin
      held_before_q <= untimed_ok;
    end
  end

  s_one_writer :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || one_writer);

  s_writer_alone :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || writer_alone);

  s_wake_owed :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || wake_owed);

  s_queue_fresh :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || queue_fresh);

  s_one_wake_kind :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || one_wake_kind);

  s_count_conserved :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || count_conserved);

  s_semaphore_grants_first :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || semaphore_grants_first);

  s_overflow_refused :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || overflow_refused);

  s_grant_not_waiting :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || grant_not_waiting);

  s_mutex_after_grant :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || mutex_after_grant);

  s_requeue_on_time :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || requeue_on_time);

  s_requeue_lands :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || requeue_lands);

  s_descriptors :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || descriptor_fault == '0);

  s_holders :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || holder_fault == '0);

  s_stage1 :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || s1_fault == '0);

  s_walks :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || walk_fault == '0);

  s_queues :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || queue_fault == '0);

  s_waits :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || wait_fault == '0);

  s_semaphore :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || semaphore_fault == '0);

  s_moves :
  assert property (@(posedge clk_i) !rst_ni || !held_before_q || move_fault == '0);

  // The two largest helpers also one fault bit at a time, for queries that the whole helper
  // makes too large
  for (genvar index = 0; index < $bits(walk_fault); index++) begin : g_walk_step
    s_walk_bit :
    assert property (@(posedge clk_i) !rst_ni || !held_before_q || !walk_fault[index]);
  end

  for (genvar index = 0; index < $bits(queue_fault); index++) begin : g_queue_step
    s_queue_bit :
    assert property (@(posedge clk_i) !rst_ni || !held_before_q || !queue_fault[index]);
  end

  // The timing properties and deadline helpers, after a cycle in which they and the set above
  // held. These need the counting timebase.
  logic timed_ok;
  logic timed_before_q;

  assign timed_ok = untimed_ok && grant_in_time && timeout_on_time && wait_bounded &&
      deadline_fault == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timed_before_q <= 1'b1;
    end else begin
      timed_before_q <= timed_ok;
    end
  end

  s_grant_in_time :
  assert property (@(posedge clk_i) !rst_ni || !timed_before_q || grant_in_time);

  s_timeout_on_time :
  assert property (@(posedge clk_i) !rst_ni || !timed_before_q || timeout_on_time);

  s_wait_bounded :
  assert property (@(posedge clk_i) !rst_ni || !timed_before_q || wait_bounded);

  s_deadlines :
  assert property (@(posedge clk_i) !rst_ni || !timed_before_q || deadline_fault == '0);
`endif

  // Reached within the cover depth
  c_handoff :
  cover property (@(posedge clk_i) rst_ni && grant_wake != '0);

  c_timeout :
  cover property (@(posedge clk_i) rst_ni && timeout_wake != '0);

  c_semaphore_post :
  cover property (@(posedge clk_i) rst_ni && semaphore_posted);

  c_signal_requeue_grant :
  cover property (@(posedge clk_i) rst_ni && (requeue_due & by_signal_q & grant_wake) != '0);

  c_broadcast_two :
  cover property (@(posedge clk_i) rst_ni && broadcast_moves_q == 2'd1 && broadcast_moved != '0);

  c_requeue_expired :
  cover property (@(posedge clk_i) rst_ni && (requeued & ~live) != '0);

  c_count_overflow :
  cover property (@(posedge clk_i) rst_ni && post_checked && post_refused);

  c_wait_refused :
  cover property (@(posedge clk_i) rst_ni && status_valid && done_valid &&
                  s1_cmd_q.kind == SyncWait && status.state == StatusTimeout);

  c_peer_handoff :
  cover property (@(posedge clk_i) rst_ni && (grant_wake & PeerNodes) != '0);

  c_peer_timeout :
  cover property (@(posedge clk_i) rst_ni && (timeout_wake & PeerNodes) != '0);

  c_peer_signal_move :
  cover property (@(posedge clk_i) rst_ni && (moved_now & ~broadcast_moved & PeerNodes) != '0);

  c_peer_broadcast_move :
  cover property (@(posedge clk_i) rst_ni && (broadcast_moved & PeerNodes) != '0);

`ifdef FORWARD
  c_forward_sent :
  cover property (@(posedge clk_i) rst_ni && fwd_send_valid && fwd_send.kind == SyncAcquire);

  c_forward_busy_refused :
  cover property (@(posedge clk_i) rst_ni && fwd_drop && forward_error == SyncErrThreadWaiting &&
                  forward_busy_q != '0);

  c_forward_held :
  cover property (@(posedge clk_i) rst_ni && cmd_valid_q && cmd_q.forward && !cmd_ready);

  c_forward_requeue_held :
  cover property (@(posedge clk_i) rst_ni && cmd_valid_q && cmd_q.forward && requeue_take);

  c_forward_wait_held :
  cover property (@(posedge clk_i) rst_ni && cmd_valid_q && cmd_q.forward && wait_second_q);

  c_forward_beside_handoff :
  cover property (@(posedge clk_i) rst_ni && s1_forward_q && grant_wake != '0);
`endif

`ifdef PEER_DOWN
  c_peer_down_waiting :
  cover property (@(posedge clk_i) rst_ni && peer_down_before_q && (waiting_q & PeerNodes) != '0);

  c_peer_down_ended :
  cover property (@(posedge clk_i) rst_ni && peer_down_before_q && !peer_down_q);

  c_peer_down_revoke :
  cover property (@(posedge clk_i) rst_ni && revoke_take);
`endif
`else
  // SIMULATION
`ifdef LOCK_HELPERS
  h_descriptors_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) descriptor_fault == '0);

  h_holders_seen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) holder_fault == '0);

  h_s1_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_fault == '0);

  h_walks_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_fault == '0);

  h_queues_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_fault == '0);

  h_waits_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_fault == '0);

  h_deadlines_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deadline_fault == '0);

  h_semaphore_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) semaphore_fault == '0);

  h_moves_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) move_fault == '0);
`endif

  for (genvar lock = 0; lock < NumLocks; lock++) begin : g_lock_check
    a_one_writer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(writer_q[lock]));

    a_writer_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      writer_q[lock] != '0 |-> reader_q[lock] == '0);

    a_handoff_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_waited[lock] [* HandoffBound] |=> !free_waited[lock]);
  end

  for (genvar node = 0; node < NumNodes; node++) begin : g_node_check
    a_wake_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wakes[node] |-> waiting_q[node]);

    a_queue_fresh :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fresh[node] |-> !waiting_q[node]);

    a_one_wake_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(grant_wake[node] && timeout_wake[node]));

    a_grant_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_wake[node] && timed_q[node] |-> timebase_q <= deadline_q[node]);

    a_timeout_on_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      timeout_wake[node] |-> timed_q[node] && timebase_q == deadline_q[node] + 1'b1);

    a_wait_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting_q[node] && timed_q[node] && !down_nodes[node] |->
          timebase_q <= deadline_q[node] + 1'b1);

    a_grant_not_waiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni) granted_now[node] |-> !waiting_q[node]);

    a_mutex_after_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mutex_waiter[node] |-> !(mutex_held && mutex_holder == NodeIdWidth'(node)));

    a_move_sound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      moved_now[node] |-> waiting_q[node] && wait_lock_q[node] == ConditionLock &&
          live[node]);

    a_requeue_on_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni) requeued[node] |-> $past(
        moved_now[node], 2
    ) && status.index == config_q[ConditionLock].mutex);

    // The move, S0 and S1 of the requeue, then the grant wake
    a_requeue_lands :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      moved_now[node] ##2 !requeued[node] && !down_nodes[node] |=>
          grant_wake[node] && !wake_shared[node] &&
          wake_lock[node] == config_q[ConditionLock].mutex);
  end

  a_count_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lock_count[SemaphoreLock] == count_shadow_q - count_t'(count_in_flight));

  a_semaphore_grants_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_valid && done_valid && status.index == SemaphoreLock &&
        (status.state == StatusWaiting || status.state == StatusTimeout) |->
        lock_count[SemaphoreLock] == '0);

  a_semaphore_no_idle_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !semaphore_walked && lock_count[SemaphoreLock] != '0 |-> semaphore_waiter == '0);

  a_overflow_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    post_checked |-> (post_full ? post_refused : status_valid && status.state == StatusIdle));

`ifdef FORWARD
  a_forward_no_local_effect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !local_differs);

  a_forward_sent_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_forward_q |-> fwd_send_valid == (forward_error == SyncErrNone) &&
        fwd_drop == (forward_error != SyncErrNone) && (!fwd_send_valid || fwd_send == s1_cmd_q));

  a_forward_not_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !s1_forward_q |-> !fwd_send_valid && !fwd_drop);

  a_forward_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_forward_q |-> forward_answered);

  a_forward_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_q && cmd_q.forward && !cmd_ready |-> wait_second_q || requeue_take || revoke_take);
`endif

`ifdef PEER_DOWN
  for (genvar node = NumThreads; node < NumNodes; node++) begin : g_peer_check
    a_peer_down_no_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      peer_down_q |=> !grant_wake[node] && !granted_now[node]);

    a_peer_down_no_timeout :
    assert property (@(posedge clk_i) disable iff (!rst_ni) peer_down_q |=> !timeout_wake[node]);
  end

  a_peer_down_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cleanup_done |-> peer_left == '0);
`endif
`endif

endmodule
