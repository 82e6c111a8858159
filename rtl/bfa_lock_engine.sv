// Lock engine: the S0 to S2 command pipeline and the hand-off walkers.
module bfa_lock_engine
  import bfa_pkg::*;
  import bfa_lock_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDefaultCfg
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [TimeWidth-1:0] timebase_i,

    input  logic          cmd_valid_i,
    output logic          cmd_ready_o,
    input  bfa_sync_cmd_t cmd_i,

    output logic           done_valid_o,
    output bfa_sync_done_t done_o,

    output logic                            status_write_valid_o,
    output logic        [ThreadIdWidth-1:0] status_write_thread_o,
    output bfa_status_t                     status_write_o,

    input  logic [Cfg.num_threads-1:0]                  thread_waiting_i,
    output logic [Cfg.num_threads-1:0]                  grant_wake_o,
    output logic [Cfg.num_threads-1:0]                  timeout_wake_o,
    output logic [Cfg.num_threads-1:0][LockIdWidth-1:0] wake_lock_o,
    output logic [Cfg.num_threads-1:0]                  wake_shared_o,

    input  bfa_lock_mode_e [Cfg.num_locks-1:0] lock_mode_i,
    output logic           [Cfg.num_locks-1:0] lock_busy_o,

    output logic           error_valid_o,
    output bfa_err_event_t error_o
);

  localparam int unsigned NumNodes = Cfg.num_threads;
  localparam int unsigned NumLocks = Cfg.num_locks;
  localparam int unsigned NumWalkers = Cfg.num_walkers;
  localparam int unsigned NumVisitors = NumWalkers + 1;  // S2, then the walkers
  localparam int unsigned CountWidth = $clog2(NumVisitors + 2);

  typedef logic [NumNodes-1:0] node_set_t;

  // PARAMETER CHECKS
  if (NumWalkers < 2) begin : g_few_walkers
    $error("bfa_lock_engine needs at least two walkers");
  end

  if (NumNodes > 2 ** ThreadIdWidth || NumLocks > 2 ** LockIdWidth) begin : g_too_large
    $error("bfa_lock_engine sizes exceed the package index widths");
  end

  function automatic node_set_t decode(input logic [ThreadIdWidth-1:0] index);
    node_set_t set;
    for (int unsigned n = 0; n < NumNodes; n++) set[n] = index == ThreadIdWidth'(n);
    return set;
  endfunction

  function automatic logic is_acquire(input bfa_sync_kind_e kind);
    return kind == SyncAcquire || kind == SyncAcquireShared;
  endfunction

  // NODE STATE
  bfa_waiter_node_t [NumNodes-1:0] nodes;
  logic             [NumLocks-1:0] queued;
  node_set_t                       linked;
  node_set_t                       expired;
  node_set_t                       expiring;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) linked[n] = nodes[n].linked;
  end

  // DESCRIPTORS
  logic [NumLocks-1:0] held;
  logic [NumLocks-1:0] readers_held;
  logic [NumLocks-1:0] walked_locks;

  // VISITORS
  bfa_walk_t [NumVisitors-1:0] walks;
  logic [NumVisitors-1:0] continues;
  logic [NumVisitors-1:0] writer_grant;
  logic [NumVisitors-1:0] reader_grant;
  logic [NumVisitors-1:0][NumNodes-1:0] granted;
  node_set_t granted_all;
  bfa_queue_cut_t [NumVisitors-1:0] cuts;
  logic [NumVisitors-1:0][NumNodes-1:0] cut_nodes;
  bfa_waiter_node_t [NumVisitors-1:0] cut_priors;
  logic insert_valid;
  bfa_queue_insert_t lookup;
  node_set_t walk_prev_hit;
  node_set_t walk_next_hit;
  bfa_waiter_node_t walk_fresh;
  logic fresh_expired;
  logic unlink_start;
  logic [NumVisitors-1:0] visiting;  // visitors on the lock being accepted
  logic [NumVisitors-1:0] readers_leave;  // S1 frees the visitor's lock of readers
  // Only a few fields of the unlinked node are read here
  /* verilator lint_off UNUSEDSIGNAL */
  bfa_waiter_node_t gone;
  /* verilator lint_on UNUSEDSIGNAL */

  // S1 STATE
  logic s1_valid_q;
  bfa_sync_cmd_t s1_cmd_q;
  node_set_t s1_thread_q;  // thread, one-hot
  bfa_lock_mode_e s1_mode_q;
  logic s1_held_q;
  logic s1_holder_q;  // the thread holds the lock
  logic s1_readers_q;
  logic s1_reader_q;  // the thread reads the lock
  logic s1_others_q;  // other threads read it
  logic [NumVisitors-1:0] s1_visited_q;  // visitors on the lock in S1

  logic [LockIdWidth-1:0] lock;
  logic [ThreadIdWidth-1:0] thread;
  logic acquire;
  logic shared;
  logic release_command;
  logic bad_thread;
  logic bad_index;
  logic s1_changes;
  logic grant_now;
  logic release_writer;
  logic release_reader;
  logic others_read;

  assign lock = s1_cmd_q.index;
  assign thread = s1_cmd_q.thread;
  assign acquire = is_acquire(s1_cmd_q.kind);
  assign shared = s1_cmd_q.kind == SyncAcquireShared;
  assign release_command = s1_cmd_q.kind == SyncRelease;
  assign bad_thread = 32'(thread) >= NumNodes;
  assign bad_index = 32'(lock) >= NumLocks;

  // Fields of the shared command that the lock engine has no use for
  logic unused_fields;
  assign unused_fields = ^{cmd_i.sense, cmd_i.stamp, s1_cmd_q.sense, s1_cmd_q.stamp};

  // WALKER BUDGET
  // Committed walkers: busy ones, plus one each for the hand-off in S2 and a RELEASE in S1.
  // A RELEASE waits in S0 unless two would be left, one for itself and one for the unlinker,
  // so the hand-offs of S1 and S2 always find a walker.
  logic [CountWidth-1:0] committed;

  always_comb begin
    committed = '0;
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (walks[v].valid) committed++;
    end
    if (s1_valid_q && s1_cmd_q.kind == SyncRelease) committed++;
  end

  // S0
  node_set_t arriving;
  logic      own_stale;  // the thread's node is linked and expired
  logic      hold_own;
  logic      hold_walker;
  logic      accept;

  always_comb begin
    arriving  = decode(cmd_i.thread);
    own_stale = |(arriving & linked & expired);
  end

  // An acquire waits while its thread's own timed-out node is still queued, and the unlinker
  // takes that node first.
  assign hold_own = is_acquire(cmd_i.kind) && own_stale;
  assign hold_walker = cmd_i.kind == SyncRelease && committed >= CountWidth'(NumWalkers - 1);
  assign cmd_ready_o = rst_ni && !(cmd_valid_i && (hold_own || hold_walker));
  assign accept = cmd_valid_i && cmd_ready_o;

  // S0 DESCRIPTOR READ
  bfa_lock_mode_e                                 read_mode;
  logic                                           read_held;
  logic                                           read_holder;
  logic                                           read_readers;
  logic                                           read_reader;
  logic                                           read_others;
  logic           [NumNodes-1:0][LockIdWidth-1:0] node_lock;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) node_lock[n] = nodes[n].lock;
  end

  bfa_lock_table #(
      .Cfg        (Cfg),
      .NumVisitors(NumVisitors)
  ) u_lock_table (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .read_lock_i         (cmd_i.index),
      .read_thread_i       (cmd_i.thread),
      .read_thread_hit_i   (arriving),
      .lock_mode_i         (lock_mode_i),
      .read_mode_o         (read_mode),
      .read_held_o         (read_held),
      .read_holder_o       (read_holder),
      .read_readers_o      (read_readers),
      .read_reader_o       (read_reader),
      .read_other_readers_o(read_others),
      .s1_write_i          (s1_changes),
      .s1_lock_i           (lock),
      .s1_thread_i         (thread),
      .s1_thread_hit_i     (s1_thread_q),
      .grant_writer_i      (grant_now && !shared),
      .grant_reader_i      (grant_now && shared),
      .release_writer_i    (release_writer),
      .release_reader_i    (release_reader),
      .readers_left_i      (others_read),
      .walks_i             (walks),
      .writer_grant_i      (writer_grant),
      .reader_grant_i      (reader_grant),
      .granted_i           (granted),
      .node_lock_i         (node_lock),
      .held_o              (held),
      .readers_o           (readers_held),
      .walked_o            (walked_locks)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_cmd_q     <= '0;
      s1_thread_q  <= '0;
      s1_mode_q    <= LockFifo;
      s1_held_q    <= 1'b0;
      s1_holder_q  <= 1'b0;
      s1_readers_q <= 1'b0;
      s1_reader_q  <= 1'b0;
      s1_others_q  <= 1'b0;
      s1_visited_q <= '0;
    end else begin
      s1_valid_q <= accept;
      if (accept) begin
        s1_cmd_q     <= cmd_i;
        s1_thread_q  <= arriving;
        s1_mode_q    <= read_mode;
        s1_held_q    <= read_held;
        s1_holder_q  <= read_holder;
        s1_readers_q <= read_readers;
        s1_reader_q  <= read_reader;
        s1_others_q  <= read_others;
        s1_visited_q <= visiting;
      end
    end
  end

  // S1 DESCRIPTOR
  // Writes of S2 and the walkers in this cycle are forwarded, so a walk ending now is seen.
  // The checks of the command use the state before them: a thread granted now is waiting.
  bfa_lock_mode_e mode;
  logic           held_now;
  logic           readers_now;
  logic           is_reader;
  logic           walking_now;

  assign mode = s1_mode_q;

  always_comb begin
    held_now = s1_held_q;
    readers_now = s1_readers_q;
    is_reader = s1_reader_q;
    others_read = s1_others_q;
    walking_now = 1'b0;
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (s1_visited_q[v]) begin
        if (writer_grant[v]) held_now = 1'b1;
        if (reader_grant[v]) begin
          readers_now = 1'b1;
          others_read = 1'b1;
        end
        walking_now |= continues[v];
      end
    end
  end

  // S1 DECISION
  logic                                 thread_waiting;
  logic                                 is_holder;
  bfa_sync_error_e                      error_code;
  logic                                 rejected;
  logic                                 free;
  logic                                 reached;
  logic                                 refuse;
  logic                                 queue_now;
  logic                                 start_handoff;
  logic                                 pool_head_valid;
  node_set_t                            pool_head_hit;
  logic             [ThreadIdWidth-1:0] pool_head;
  bfa_waiter_node_t                     pool_head_node;
  logic                                 pool_linked;
  logic                                 pool_live;

  always_comb begin
    // A rejected command overwrites the status word of a waiting thread, so the thread counts
    // as waiting from its own queued node until its wake leaves
    thread_waiting = |(s1_thread_q & (thread_waiting_i | grant_wake_o | timeout_wake_o |
        (linked & (~expired | {NumNodes{acquire}}))));
    is_holder = s1_holder_q;

    if (bad_thread) begin
      error_code = SyncErrBadThread;
    end else if (bad_index) begin
      error_code = SyncErrBadIndex;
    end else if (thread_waiting) begin
      error_code = SyncErrThreadWaiting;
    end else if (shared && mode != LockReaderWriter) begin
      error_code = SyncErrSharedExclusive;
    end else if (acquire && (is_holder || is_reader)) begin
      error_code = SyncErrAlreadyHeld;
    end else if (release_command && !is_holder && !is_reader) begin
      error_code = SyncErrNotHolder;
    end else begin
      error_code = SyncErrNone;
    end
    rejected = error_code != SyncErrNone;

    // A free lock with no hand-off has no live node queued, so it is granted at once
    free = !held_now && !readers_now && !walking_now;
    if (shared) begin
      grant_now = !held_now && (readers_now ? !pool_live : !walking_now);
    end else begin
      grant_now = free;
    end
    grant_now = grant_now && acquire && !rejected;
    refuse = acquire && !rejected && !grant_now && reached;
    queue_now = acquire && !rejected && !grant_now && !reached;

    release_writer = release_command && !rejected && is_holder;
    release_reader = release_command && !rejected && !is_holder && is_reader;
    start_handoff = (release_writer || (release_reader && !others_read)) && !walking_now &&
        pool_linked;
  end

  assign s1_changes = s1_valid_q && !rejected;
  assign insert_valid = s1_valid_q && queue_now;
  assign readers_leave = s1_visited_q & {NumVisitors{s1_valid_q && release_reader && !others_read}};

  assign lookup.node = thread;
  assign lookup.lock = lock;
  assign lookup.level = s1_cmd_q.level;
  assign lookup.reader = shared;
  assign lookup.mode = mode;

  // S1 RESULTS
  bfa_status_t status;

  always_comb begin
    status = '0;
    status.error = error_code;
    status.index = lock;
    status.shared = acquire ? shared : release_reader;
    if (rejected) begin
      status.state = StatusError;
    end else if (grant_now) begin
      status.state = StatusGranted;
    end else if (refuse) begin
      status.state = StatusTimeout;
    end else if (queue_now) begin
      status.state = StatusWaiting;
    end else begin
      status.state = StatusIdle;
    end
  end

  assign done_valid_o = s1_valid_q;
  assign done_o.tag = s1_cmd_q.tag;
  assign done_o.error = rejected;

  assign status_write_valid_o = s1_valid_q && !bad_thread;
  assign status_write_thread_o = thread;
  assign status_write_o = status;

  assign error_valid_o = s1_valid_q && rejected;
  assign error_o.err_class = ErrClassSync;
  assign error_o.code = error_code;
  assign error_o.source = 8'(thread);
  assign error_o.addr = AddrWidth'(lock);

  // WAITER POOL
  logic                                 unlink_valid;
  logic                                 unlink_first;
  node_set_t                            unlink_lowest;
  logic             [ThreadIdWidth-1:0] unlink_lowest_node;
  node_set_t                            unlink_hit;
  node_set_t                            s1_match;
  node_set_t                            successor_hit;
  bfa_waiter_node_t                     successor;

  bfa_waiter_pool #(
      .Cfg    (Cfg),
      .NumCuts(NumVisitors)
  ) u_waiter_pool (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .nodes_o             (nodes),
      .queued_o            (queued),
      .expired_i           (expired),
      .next_lock_i         (cmd_i.index),
      .advance_i           (accept),
      .lookup_i            (lookup),
      .lookup_match_o      (s1_match),
      .insert_valid_i      (insert_valid),
      .head_valid_o        (pool_head_valid),
      .head_hit_o          (pool_head_hit),
      .head_o              (pool_head),
      .head_node_o         (pool_head_node),
      .linked_o            (pool_linked),
      .live_o              (pool_live),
      .walk_prev_hit_o     (walk_prev_hit),
      .walk_next_hit_o     (walk_next_hit),
      .walk_fresh_o        (walk_fresh),
      .cut_i               (cuts),
      .cut_nodes_i         (cut_nodes),
      .cut_on_lookup_i     (s1_visited_q & {NumVisitors{s1_valid_q}}),
      .cut_run_i           (reader_grant),
      .cut_prior_i         (cut_priors),
      .unlink_valid_i      (unlink_valid),
      .unlink_first_i      (unlink_first),
      .unlink_first_node_i (cmd_i.thread),
      .unlink_first_hit_i  (arriving),
      .unlink_lowest_i     (unlink_lowest),
      .unlink_lowest_node_i(unlink_lowest_node),
      .unlink_hit_i        (unlink_hit),
      .gone_o              (gone),
      .successor_hit_o     (successor_hit),
      .successor_o         (successor)
  );

  // DEADLINES AND UNLINKER
  node_set_t node_walked_q;  // the node's lock has a hand-off in this cycle
  logic      pause_unlink;

  // The unlinker stops while every walker is committed, because its removal may start a
  // hand-off that needs one.
  assign pause_unlink = committed >= CountWidth'(NumWalkers);

  bfa_deadline_sched #(
      .Cfg(Cfg)
  ) u_deadline_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .timebase_i          (timebase_i),
      .linked_i            (linked),
      .granted_i           (granted_all),
      .next_deadline_i     (cmd_i.deadline),
      .advance_i           (accept),
      .check_deadline_i    (s1_cmd_q.deadline),
      .reached_o           (reached),
      .close_o             (fresh_expired),
      .insert_valid_i      (insert_valid),
      .insert_node_i       (thread),
      .expired_o           (expired),
      .expiring_o          (expiring),
      .timeout_wake_o      (timeout_wake_o),
      .busy_nodes_i        (node_walked_q | s1_match),
      .pause_i             (pause_unlink),
      .first_valid_i       (cmd_valid_i && is_acquire(cmd_i.kind)),
      .first_node_i        (cmd_i.thread),
      .first_hit_i         (arriving),
      .unlink_valid_o      (unlink_valid),
      .unlink_first_o      (unlink_first),
      .unlink_lowest_o     (unlink_lowest),
      .unlink_lowest_node_o(unlink_lowest_node),
      .unlink_hit_o        (unlink_hit)
  );

  // LOCKS HELD BY READERS, PER NODE
  // Each node keeps whether readers hold its lock, so the unlinker needs no 256-way read.
  node_set_t node_readers_q;
  node_set_t node_readers_d;
  logic      readers_after;

  always_comb begin
    readers_after = readers_now;
    if (s1_changes && grant_now && shared) readers_after = 1'b1;
    if (s1_changes && release_reader) readers_after = others_read;

    for (int unsigned n = 0; n < NumNodes; n++) begin
      node_readers_d[n] = node_readers_q[n];
      for (int unsigned v = 0; v < NumVisitors; v++) begin
        if (reader_grant[v] && walks[v].lock == nodes[n].lock) node_readers_d[n] = 1'b1;
      end
      if (s1_valid_q && (s1_match[n] || (s1_thread_q[n] && insert_valid))) begin
        node_readers_d[n] = readers_after;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_readers_q <= '0;
    end else begin
      node_readers_q <= node_readers_d;
    end
  end

  // HAND-OFF STARTS
  // Removing the first node of a lock that readers hold, with a reader behind it, starts a
  // hand-off whose first visit is in the next cycle.
  node_set_t starts_walk;
  bfa_walk_t unlink_walk;
  bfa_walk_t release_walk;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      starts_walk[n] = !nodes[n].prev_valid && nodes[n].next_valid && nodes[n].next_reader &&
          node_readers_q[n];
    end
    unlink_start = unlink_valid &&
        (unlink_first ? |(arriving & starts_walk) : |(unlink_lowest & starts_walk));

    unlink_walk = '0;
    unlink_walk.valid = 1'b1;
    unlink_walk.lock = gone.lock;
    unlink_walk.node = gone.next;
    unlink_walk.state = successor;
    unlink_walk.expired = |(successor_hit & (expired | expiring));
    unlink_walk.readers = 1'b1;

    release_walk = '0;
    release_walk.valid = 1'b1;
    release_walk.lock = lock;
    release_walk.node = pool_head;
    release_walk.state = pool_head_node;
    release_walk.expired = |(pool_head_hit & (expired | expiring));
  end

  bfa_lock_visitors #(
      .Cfg        (Cfg),
      .NumVisitors(NumVisitors)
  ) u_visitors (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .release_start_i  (s1_valid_q && start_handoff),
      .release_walk_i   (release_walk),
      .unlink_start_i   (unlink_start),
      .unlink_walk_i    (unlink_walk),
      .s1_lock_i        (lock),
      .next_lock_i      (cmd_i.index),
      .nodes_i          (nodes),
      .expired_i        (expired),
      .expiring_i       (expiring),
      .readers_leave_i  (readers_leave),
      .insert_valid_i   (insert_valid),
      .insert_i         (lookup),
      .insert_prev_hit_i(walk_prev_hit),
      .insert_next_hit_i(walk_next_hit),
      .fresh_i          (walk_fresh),
      .fresh_expired_i  (fresh_expired),
      .walks_o          (walks),
      .continues_o      (continues),
      .writer_grant_o   (writer_grant),
      .reader_grant_o   (reader_grant),
      .granted_o        (granted),
      .granted_all_o    (granted_all),
      .cuts_o           (cuts),
      .cut_nodes_o      (cut_nodes),
      .cut_priors_o     (cut_priors),
      .visiting_o       (visiting)
  );

  // WALKED LOCKS, PER NODE
  // Which nodes' locks the visitors will walk in the next cycle, so the unlinker compares no
  // locks of its own. A node queued now is on the lock of S1.
  node_set_t node_walked_d;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if (insert_valid && s1_thread_q[n]) begin
        node_walked_d[n] = |(s1_visited_q & continues);
      end else begin
        node_walked_d[n] = (s1_valid_q && start_handoff && s1_match[n]) ||
            (unlink_start && gone.lock == nodes[n].lock);
        for (int unsigned v = 0; v < NumVisitors; v++) begin
          if (continues[v] && walks[v].lock == nodes[n].lock) node_walked_d[n] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_walked_q <= '0;
    end else begin
      node_walked_q <= node_walked_d;
    end
  end

  // WAKES
  logic [NumNodes-1:0] grant_wake_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_wake_q <= '0;
    end else begin
      grant_wake_q <= granted_all;
    end
  end

  assign grant_wake_o = grant_wake_q;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      wake_lock_o[n]   = nodes[n].lock;
      wake_shared_o[n] = nodes[n].reader;
    end
  end

  // BUSY LOCKS
  always_comb begin
    for (int unsigned index = 0; index < NumLocks; index++) begin
      lock_busy_o[index] = held[index] || readers_held[index] || queued[index] ||
          (cmd_valid_i && cmd_i.index == LockIdWidth'(index)) ||
          (s1_valid_q && lock == LockIdWidth'(index)) || walked_locks[index];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumVisitors-1:0] readers_copy_sound;
  logic [   NumNodes-1:0] node_readers_sound;
  logic [   NumNodes-1:0] node_walked_sound;
  logic [   NumNodes-1:0] owed_q;
  logic [   NumNodes-1:0] wakes;

  always_comb begin
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      readers_copy_sound[v] = 1'b1;
      for (int unsigned index = 0; index < NumLocks; index++) begin
        if (walks[v].valid && walks[v].lock == LockIdWidth'(index) &&
            walks[v].readers != readers_held[index]) begin
          readers_copy_sound[v] = 1'b0;
        end
      end
    end
    for (int unsigned n = 0; n < NumNodes; n++) begin
      logic walked;
      walked = 1'b0;
      for (int unsigned v = 0; v < NumVisitors; v++) begin
        if (walks[v].valid && walks[v].lock == nodes[n].lock) walked = 1'b1;
      end
      node_walked_sound[n]  = !linked[n] || node_walked_q[n] == walked;
      node_readers_sound[n] = 1'b1;
      for (int unsigned index = 0; index < NumLocks; index++) begin
        if (linked[n] && nodes[n].lock == LockIdWidth'(index) &&
            node_readers_q[n] != readers_held[index]) begin
          node_readers_sound[n] = 1'b0;
        end
      end
    end
  end

  // Every node linked by S1 is owed exactly one wake
  assign wakes = grant_wake_o | timeout_wake_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= (owed_q & ~wakes) | (decode(thread) & {NumNodes{insert_valid}});
    end
  end

  a_readers_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &readers_copy_sound);

  a_node_walked_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &node_walked_sound);

  a_node_readers_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &node_readers_sound);

  a_walkers_in_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed <= CountWidth'(NumWalkers));

  // The pool's counts leave out writer grants, which never meet S1 where these counts matter
  a_start_meets_no_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(s1_valid_q && start_handoff && |(s1_visited_q & (writer_grant | reader_grant))));

  a_readers_meet_no_writer_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(s1_valid_q && readers_now && |(s1_visited_q & writer_grant)));

  a_handoff_has_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(s1_valid_q && start_handoff) || pool_head_valid);

  a_free_lock_no_live_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(s1_valid_q && !bad_index && free) || !pool_live);

  a_one_wake_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_wake_o & timeout_wake_o) == '0);

  a_wake_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wakes & ~owed_q) == '0);

  a_insert_not_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !insert_valid || (owed_q & decode(
      thread
  )) == '0);

  a_leaving_node_wakes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (owed_q & ~linked & ~wakes) == '0);

  a_no_arrive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cmd_valid_i || cmd_i.kind != SyncArrive);

  a_command_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ));

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {cmd_ready_o, done_valid_o, status_write_valid_o, error_valid_o, grant_wake_o, timeout_wake_o}
  ));
`endif

endmodule
