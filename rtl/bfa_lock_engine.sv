// Lock engine: the S0 to S2 command pipeline, the walkers and the requeue slot.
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

    input  bfa_lock_cfg_t [Cfg.num_locks-1:0]                    lock_cfg_i,
    output logic          [Cfg.num_locks-1:0]                    lock_busy_o,
    input  logic                                                 count_load_valid_i,
    input  logic          [  LockIdWidth-1:0]                    count_load_lock_i,
    input  logic          [SemCountWidth-1:0]                    count_load_value_i,
    output logic          [Cfg.num_locks-1:0][SemCountWidth-1:0] lock_count_o,
    output logic                                                 requeue_take_o,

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

  function automatic logic is_signal(input bfa_sync_kind_e kind);
    return kind == SyncSignal || kind == SyncBroadcast;
  endfunction

  // Commands that may start a walk in S1
  function automatic logic is_walk_start(input bfa_sync_kind_e kind);
    return kind == SyncRelease || kind == SyncWait || is_signal(kind);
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
  logic [NumVisitors-1:0] moved;
  logic [NumVisitors-1:0] posted;
  logic [NumVisitors-1:0][NumNodes-1:0] granted;
  node_set_t granted_all;
  bfa_queue_cut_t [NumVisitors-1:0] cuts;
  logic [NumVisitors-1:0][NumNodes-1:0] cut_nodes;
  bfa_waiter_node_t [NumVisitors-1:0] cut_priors;
  logic insert_valid;
  logic fresh_insert;  // a node that was not queued before
  bfa_queue_insert_t lookup;
  node_set_t walk_prev_hit;
  node_set_t walk_next_hit;
  bfa_waiter_node_t walk_fresh;
  logic fresh_close;
  logic fresh_expired;
  logic unlink_start;
  logic [NumVisitors-1:0] visiting;  // visitors on the lock being accepted
  logic [NumVisitors-1:0] readers_leave;  // S1 frees the visitor's lock of readers
  // Only a few fields of the unlinked node are read here
  /* verilator lint_off UNUSEDSIGNAL */
  bfa_waiter_node_t gone;
  /* verilator lint_on UNUSEDSIGNAL */

  // REQUEUE SLOT
  // A node that a move cuts from a condition variable is registered here, and S0 takes it in the
  // next cycle, ahead of the sync lane.
  logic requeue_valid_q;
  logic [ThreadIdWidth-1:0] requeue_node_q;
  logic [LockIdWidth-1:0] requeue_mutex_q;
  logic [LevelWidth-1:0] requeue_level_q;
  logic [LockIdWidth-1:0] requeue_source_q;  // the condition variable it left
  logic [LockIdWidth-1:0] s1_source_q;
  logic moved_any;
  logic [ThreadIdWidth-1:0] moved_node;
  logic [LockIdWidth-1:0] moved_mutex;
  logic [LevelWidth-1:0] moved_level;
  logic [LockIdWidth-1:0] moved_source;
  node_set_t moved_nodes;

  always_comb begin
    moved_any = |moved;
    moved_node = '0;
    moved_mutex = '0;
    moved_level = '0;
    moved_source = '0;
    moved_nodes = '0;
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (moved[v]) begin
        moved_node |= walks[v].node;
        moved_mutex |= walks[v].mutex;
        moved_level |= walks[v].state.level;
        moved_source |= walks[v].lock;
        moved_nodes |= cut_nodes[v];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requeue_valid_q <= 1'b0;
      requeue_node_q <= '0;
      requeue_mutex_q <= '0;
      requeue_level_q <= '0;
      requeue_source_q <= '0;
      s1_source_q <= '0;
    end else begin
      requeue_valid_q <= moved_any;
      if (moved_any) begin
        requeue_node_q   <= moved_node;
        requeue_mutex_q  <= moved_mutex;
        requeue_level_q  <= moved_level;
        requeue_source_q <= moved_source;
      end
      if (requeue_valid_q) s1_source_q <= requeue_source_q;
    end
  end

  assign requeue_take_o = requeue_valid_q;

  // S1 STATE
  // S1 takes a command from the lane, the second cycle of a WAIT (a step) or a requeue. A WAIT's
  // first cycle and a requeue work on a lock read through the second port (alt).
  logic s1_valid_q;
  logic s1_step_q;
  logic s1_requeue_q;
  logic s1_alt_q;
  bfa_sync_cmd_t s1_cmd_q;
  logic [LockIdWidth-1:0] s1_lock_q;  // the descriptor that S1 works on
  node_set_t s1_thread_q;  // thread, one-hot
  bfa_lock_mode_e s1_mode_q;
  logic s1_held_q;
  logic s1_holder_q;  // the thread holds the lock
  logic s1_readers_q;
  logic s1_reader_q;  // the thread reads the lock
  logic s1_others_q;  // other threads read it
  logic [NumVisitors-1:0] s1_visited_q;  // visitors on the lock in S1
  bfa_lock_mode_e s1_alt_mode_q;
  logic s1_alt_held_q;
  logic s1_alt_holder_q;

  logic [LockIdWidth-1:0] lock;
  logic [ThreadIdWidth-1:0] thread;
  logic acquire;
  logic shared;
  logic release_command;
  logic wait_command;
  logic signal_command;
  logic s1_active;
  logic bad_thread;
  logic bad_index;
  logic s1_changes;
  logic grant_now;
  logic release_writer;
  logic release_reader;
  logic wait_release;
  logic others_read;
  logic wait_first;

  assign lock = s1_lock_q;
  assign thread = s1_cmd_q.thread;
  assign acquire = is_acquire(s1_cmd_q.kind);
  assign shared = s1_cmd_q.kind == SyncAcquireShared;
  assign release_command = s1_cmd_q.kind == SyncRelease;
  assign wait_command = s1_cmd_q.kind == SyncWait;
  assign signal_command = is_signal(s1_cmd_q.kind);
  assign s1_active = s1_valid_q || s1_step_q || s1_requeue_q;
  assign bad_thread = 32'(thread) >= NumNodes;
  assign bad_index = 32'(s1_cmd_q.index) >= NumLocks;
  assign wait_first = s1_valid_q && wait_command;

  // Fields of the shared command that the lock engine has no use for
  logic unused_fields;
  assign unused_fields = ^{cmd_i.sense, cmd_i.stamp, s1_cmd_q.sense, s1_cmd_q.stamp};

  // WALKER BUDGET
  // Committed walkers: busy ones, plus one each for the walk in S2 and a command in S1 that may
  // start one. Such a command waits in S0 unless two would be left, one for itself and one for
  // the unlinker, so the walks of S1 and S2 always find a walker.
  logic [CountWidth-1:0] committed;

  always_comb begin
    committed = '0;
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (walks[v].valid) committed++;
    end
    if (s1_valid_q && is_walk_start(s1_cmd_q.kind)) committed++;
  end

  // S0
  // A WAIT is held in the first cycle it is presented, and its mutex is read in the next from
  // the lock number kept in index_q, so the read adds nothing to the paths from cmd_i. Commands
  // held at S0 are stable, which keeps index_q valid until acceptance.
  node_set_t                        arriving;
  logic                             own_stale;  // the thread's node is linked and expired
  logic                             wait_ready_q;  // the presented WAIT was presented before
  logic           [LockIdWidth-1:0] index_q;  // lock presented in the last cycle
  logic           [LockIdWidth-1:0] presented_mutex;  // mutex of index_q
  bfa_lock_mode_e                   read_mode;
  logic                             move_busy;
  logic                             post_walked;  // a walk or S1's RELEASE is on the lock
  logic                             hold_all;
  logic                             hold_own;
  logic                             hold_walker;
  logic                             hold_first;
  logic                             hold_move;
  logic                             hold_post;
  logic                             accept;
  logic                             take_requeue;
  logic                             advance;
  logic                             second_select;
  logic           [LockIdWidth-1:0] second_lock;

  always_comb begin
    arriving = decode(cmd_i.thread);
    own_stale = |(arriving & linked & expired);

    move_busy = s1_valid_q && signal_command;
    post_walked = s1_valid_q && release_command && s1_cmd_q.index == cmd_i.index;
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (walks[v].valid && walks[v].move) move_busy = 1'b1;
      if (walks[v].valid && walks[v].lock == cmd_i.index) post_walked = 1'b1;
    end

    presented_mutex = '0;
    for (int unsigned index = 0; index < NumLocks; index++) begin
      if (index_q == LockIdWidth'(index)) presented_mutex = lock_cfg_i[index].mutex;
    end
  end

  assign hold_all = requeue_valid_q || wait_first;
  // An acquire or WAIT waits while its thread's own timed-out node is still queued, and the
  // unlinker takes that node first.
  assign hold_own = (is_acquire(cmd_i.kind) || cmd_i.kind == SyncWait) && own_stale;
  assign hold_walker = is_walk_start(cmd_i.kind) && committed >= CountWidth'(NumWalkers - 1);
  assign hold_first = cmd_i.kind == SyncWait && !wait_ready_q;
  assign hold_move = (cmd_i.kind == SyncWait || is_signal(cmd_i.kind)) && move_busy;
  // A post waits while a walk on its semaphore could still add the unit
  assign hold_post = cmd_i.kind == SyncRelease && read_mode == LockSemaphore && post_walked;
  assign cmd_ready_o = rst_ni && !hold_all &&
      !(cmd_valid_i && (hold_own || hold_walker || hold_first || hold_move || hold_post));
  assign accept = cmd_valid_i && cmd_ready_o;

  // What enters S1 next, besides a command. A requeue and a WAIT's step never meet, because a
  // move holds WAITs at S0.
  assign take_requeue = requeue_valid_q;
  assign advance = accept || take_requeue || wait_first;
  assign second_select = take_requeue || wait_first || wait_ready_q;

  always_comb begin
    if (take_requeue) begin
      second_lock = requeue_mutex_q;
    end else if (wait_first) begin
      second_lock = s1_cmd_q.index;
    end else begin
      second_lock = presented_mutex;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_ready_q <= 1'b0;
      index_q      <= '0;
    end else begin
      wait_ready_q <= cmd_valid_i && cmd_i.kind == SyncWait && !accept;
      index_q      <= cmd_i.index;
    end
  end

  // S0 DESCRIPTOR READ
  logic                                                read_held;
  logic                                                read_holder;
  logic                                                read_readers;
  logic                                                read_reader;
  logic                                                read_others;
  logic           [SemCountWidth-1:0]                  s1_count;
  bfa_lock_mode_e                                      second_mode;
  logic                                                second_held;
  logic                                                second_holder;
  logic           [     NumNodes-1:0][LockIdWidth-1:0] node_lock;
  logic                                                s1_count_write;
  logic           [SemCountWidth-1:0]                  s1_count_new;
  logic                                                requeue_grant;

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
      .lock_cfg_i          (lock_cfg_i),
      .read_mode_o         (read_mode),
      .read_held_o         (read_held),
      .read_holder_o       (read_holder),
      .read_readers_o      (read_readers),
      .read_reader_o       (read_reader),
      .read_other_readers_o(read_others),
      .second_lock_i       (second_lock),
      .second_mode_o       (second_mode),
      .second_held_o       (second_held),
      .second_holder_o     (second_holder),
      .s1_write_i          (s1_changes),
      .s1_lock_i           (lock),
      .s1_thread_i         (thread),
      .s1_thread_hit_i     (s1_thread_q),
      .grant_writer_i      ((grant_now && !shared && s1_mode_q != LockSemaphore) || requeue_grant),
      .grant_reader_i      (grant_now && shared),
      .release_writer_i    (release_writer || wait_release),
      .release_reader_i    (release_reader),
      .readers_left_i      (others_read),
      .s1_count_write_i    (s1_count_write),
      .s1_count_i          (s1_count_new),
      .s1_count_o          (s1_count),
      .count_load_valid_i  (count_load_valid_i),
      .count_load_lock_i   (count_load_lock_i),
      .count_load_value_i  (count_load_value_i),
      .walks_i             (walks),
      .writer_grant_i      (writer_grant),
      .reader_grant_i      (reader_grant),
      .posted_i            (posted),
      .granted_i           (granted),
      .node_lock_i         (node_lock),
      .held_o              (held),
      .readers_o           (readers_held),
      .walked_o            (walked_locks),
      .count_o             (lock_count_o)
  );

  // S1 REGISTERS
  // The second read is registered in every cycle and S1 picks it by s1_alt_q, so the first
  // read's path from cmd_i meets no select.
  logic step_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q      <= 1'b0;
      s1_step_q       <= 1'b0;
      s1_requeue_q    <= 1'b0;
      s1_alt_q        <= 1'b0;
      s1_cmd_q        <= '0;
      s1_lock_q       <= '0;
      s1_thread_q     <= '0;
      s1_mode_q       <= LockFifo;
      s1_held_q       <= 1'b0;
      s1_holder_q     <= 1'b0;
      s1_readers_q    <= 1'b0;
      s1_reader_q     <= 1'b0;
      s1_others_q     <= 1'b0;
      s1_visited_q    <= '0;
      s1_alt_mode_q   <= LockFifo;
      s1_alt_held_q   <= 1'b0;
      s1_alt_holder_q <= 1'b0;
    end else begin
      s1_valid_q      <= accept;
      s1_step_q       <= step_next;
      s1_requeue_q    <= take_requeue;
      s1_alt_q        <= take_requeue || (accept && wait_ready_q);
      s1_alt_mode_q   <= second_mode;
      s1_alt_held_q   <= second_held;
      s1_alt_holder_q <= second_holder;
      if (accept) begin
        s1_cmd_q     <= cmd_i;
        s1_lock_q    <= wait_ready_q ? presented_mutex : cmd_i.index;
        s1_thread_q  <= arriving;
        s1_mode_q    <= read_mode;
        s1_held_q    <= read_held;
        s1_holder_q  <= read_holder;
        s1_readers_q <= read_readers;
        s1_reader_q  <= read_reader;
        s1_others_q  <= read_others;
        s1_visited_q <= visiting;
      end else if (take_requeue) begin
        s1_cmd_q        <= '0;
        s1_cmd_q.kind   <= SyncAcquire;
        s1_cmd_q.index  <= requeue_mutex_q;
        s1_cmd_q.thread <= requeue_node_q;
        s1_cmd_q.level  <= requeue_level_q;
        s1_lock_q       <= requeue_mutex_q;
        s1_thread_q     <= decode(requeue_node_q);
      end else if (wait_first) begin
        s1_lock_q <= s1_cmd_q.index;
      end
    end
  end

  // S1 DESCRIPTOR
  // Writes of S2 and the walkers in this cycle are forwarded, so a walk ending now is seen.
  // The checks of the command use the state before them: a thread granted now is waiting.
  // Visitors on a lock from the second read are found here by compare, from the walk flops.
  bfa_lock_mode_e                   mode;  // of the command's lock
  bfa_lock_mode_e                   lock_mode;  // of the lock S1 works on
  logic                             counting;
  logic           [NumVisitors-1:0] visited;
  logic                             held_now;
  logic                             readers_now;
  logic                             is_reader;
  logic                             walking_now;
  logic                             posted_now;

  assign mode = s1_mode_q;
  assign lock_mode = s1_alt_q ? s1_alt_mode_q : s1_mode_q;
  assign counting = s1_mode_q == LockSemaphore;

  always_comb begin
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (s1_alt_q || s1_step_q) visited[v] = walks[v].valid && walks[v].lock == lock;
      else visited[v] = s1_visited_q[v];
    end

    held_now = s1_alt_q ? s1_alt_held_q : s1_held_q;
    readers_now = !s1_alt_q && s1_readers_q;
    is_reader = !s1_alt_q && s1_reader_q;
    others_read = !s1_alt_q && s1_others_q;
    walking_now = 1'b0;
    posted_now = 1'b0;
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (visited[v]) begin
        if (writer_grant[v] && !walks[v].semaphore) held_now = 1'b1;
        if (reader_grant[v]) begin
          readers_now = 1'b1;
          others_read = 1'b1;
        end
        walking_now |= continues[v];
        posted_now |= posted[v];
      end
    end
  end

  // S1 DECISION
  logic                                 thread_waiting;
  logic                                 is_holder;
  logic                                 wrong_mode;
  bfa_sync_error_e                      error_code;
  logic                                 rejected;
  logic                                 free;
  logic                                 reached;
  logic                                 units_left;
  logic                                 count_full;
  logic                                 refuse;
  logic                                 queue_now;
  logic                                 post;
  logic                                 wait_refuse;
  logic                                 start_handoff;
  logic                                 start_move;
  logic                                 requeue_live;
  logic                                 pool_head_valid;
  node_set_t                            pool_head_hit;
  logic             [ThreadIdWidth-1:0] pool_head;
  bfa_waiter_node_t                     pool_head_node;
  logic                                 pool_linked;
  logic                                 pool_live;
  logic             [ThreadIdWidth-1:0] pool_tail;

  always_comb begin
    // A rejected command overwrites the status word of a waiting thread, so the thread counts
    // as waiting from its own queued node until its wake leaves
    thread_waiting = |(s1_thread_q & (thread_waiting_i | grant_wake_o | timeout_wake_o |
        (linked & (~expired | {NumNodes{acquire || wait_command}}))));
    is_holder = s1_alt_q ? s1_alt_holder_q : s1_holder_q;
    wrong_mode = (s1_cmd_q.kind == SyncAcquire || release_command) && mode == LockCondition ||
        (wait_command || signal_command) && mode != LockCondition ||
        wait_command && lock_mode != LockFifo && lock_mode != LockPriority;
    units_left = s1_count != '0 || posted_now;
    count_full = s1_count == SemCountMax;

    if (bad_thread) begin
      error_code = SyncErrBadThread;
    end else if (bad_index) begin
      error_code = SyncErrBadIndex;
    end else if (thread_waiting) begin
      error_code = SyncErrThreadWaiting;
    end else if (wrong_mode) begin
      error_code = SyncErrWrongMode;
    end else if (shared && mode != LockReaderWriter) begin
      error_code = SyncErrSharedExclusive;
    end else if (acquire && !counting && (is_holder || is_reader)) begin
      error_code = SyncErrAlreadyHeld;
    end else if (release_command && !counting && !is_holder && !is_reader ||
                 wait_command && !is_holder) begin
      error_code = SyncErrNotHolder;
    end else if (release_command && counting && count_full) begin
      error_code = SyncErrCountOverflow;
    end else begin
      error_code = SyncErrNone;
    end
    rejected = s1_valid_q && (bad_thread || bad_index || thread_waiting || wrong_mode ||
        shared && mode != LockReaderWriter ||
        acquire && !counting && (is_holder || is_reader) ||
        release_command && !counting && !is_holder && !is_reader || wait_command && !is_holder ||
        release_command && counting && count_full);

    // A free lock with no hand-off has no live node queued, so it is granted at once. A
    // semaphore grants while it has units, walk or not, so a node queues only at count zero.
    free = !held_now && !readers_now && !walking_now;
    if (counting) begin
      grant_now = units_left;
    end else if (shared) begin
      grant_now = !held_now && (readers_now ? !pool_live : !walking_now);
    end else begin
      grant_now = free;
    end
    grant_now = s1_valid_q && acquire && !rejected && grant_now;
    refuse = s1_valid_q && acquire && !rejected && !grant_now && reached;
    queue_now = s1_valid_q && acquire && !rejected && !grant_now && !reached;

    release_writer = s1_valid_q && release_command && !rejected && !counting && is_holder;
    release_reader = s1_valid_q && release_command && !rejected && !counting && !is_holder &&
        is_reader;
    post = s1_valid_q && release_command && !rejected && counting;
    wait_refuse = wait_first && !rejected && reached;
    wait_release = wait_first && !rejected && !reached;
    start_handoff = (release_writer || wait_release || (release_reader && !others_read)) &&
        !walking_now && pool_linked || post && pool_linked;
    start_move = s1_valid_q && signal_command && !rejected && pool_linked;

    // A moved node is granted only while live, and otherwise queued as it is
    requeue_live = !(|(s1_thread_q & expired));
    requeue_grant = s1_requeue_q && requeue_live && free;

    // Semaphore count after S1. A post never meets a walk on its lock, so it never meets a
    // walk's post either.
    s1_count_write = grant_now && counting || post && !pool_linked;
    if (post) s1_count_new = s1_count + SemCountWidth'(1);
    else if (posted_now) s1_count_new = s1_count;
    else s1_count_new = s1_count - SemCountWidth'(1);
  end

  assign step_next = wait_release;
  assign s1_changes = s1_valid_q && !rejected || requeue_grant;
  assign fresh_insert = queue_now || s1_step_q;
  assign insert_valid = fresh_insert || s1_requeue_q && !requeue_grant;
  assign readers_leave = visited & {NumVisitors{release_reader && !others_read}};

  assign lookup.node = thread;
  assign lookup.lock = lock;
  assign lookup.level = s1_cmd_q.level;
  assign lookup.reader = shared;
  assign lookup.mode = lock_mode;

  // S1 RESULTS
  bfa_status_t status;

  always_comb begin
    status = '0;
    status.error = error_code;
    status.index = s1_cmd_q.index;
    status.shared = acquire ? shared : release_reader;
    if (s1_requeue_q) begin
      status.error  = SyncErrNone;
      status.shared = 1'b0;
      status.state  = StatusWaiting;
    end else if (rejected) begin
      status.state = StatusError;
    end else if (grant_now) begin
      status.state = StatusGranted;
    end else if (refuse || wait_refuse) begin
      status.state = StatusTimeout;
    end else if (queue_now || wait_release) begin
      status.state = StatusWaiting;
    end else begin
      status.state = StatusIdle;
    end
  end

  assign done_valid_o = s1_valid_q;
  assign done_o.tag = s1_cmd_q.tag;
  assign done_o.error = rejected;

  // A requeue that is granted writes its status with the wake
  assign status_write_valid_o = s1_valid_q && !bad_thread || s1_requeue_q && !requeue_grant;
  assign status_write_thread_o = thread;
  assign status_write_o = status;

  assign error_valid_o = rejected;
  assign error_o.err_class = ErrClassSync;
  assign error_o.code = error_code;
  assign error_o.source = 8'(thread);
  assign error_o.addr = AddrWidth'(s1_cmd_q.index);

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
      .second_lock_i       (second_lock),
      .second_select_i     (second_select),
      .advance_i           (advance),
      .lookup_i            (lookup),
      .lookup_match_o      (s1_match),
      .insert_valid_i      (insert_valid),
      .head_valid_o        (pool_head_valid),
      .head_hit_o          (pool_head_hit),
      .head_o              (pool_head),
      .head_node_o         (pool_head_node),
      .linked_o            (pool_linked),
      .live_o              (pool_live),
      .tail_o              (pool_tail),
      .walk_prev_hit_o     (walk_prev_hit),
      .walk_next_hit_o     (walk_next_hit),
      .walk_fresh_o        (walk_fresh),
      .cut_i               (cuts),
      .cut_nodes_i         (cut_nodes),
      .cut_on_lookup_i     (visited & {NumVisitors{s1_active}}),
      .cut_run_i           (reader_grant),
      .cut_prior_i         (cut_priors),
      .moved_i             (moved_nodes),
      .moved_mutex_i       (moved_mutex),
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
  node_set_t node_walked_q;  // the node's lock has a walk in this cycle
  node_set_t transit;  // moved nodes in the requeue slot or its S1
  node_set_t requeue_granted;
  logic      pause_unlink;

  // The unlinker stops while every walker is committed, because its removal may start a
  // hand-off that needs one.
  assign pause_unlink = committed >= CountWidth'(NumWalkers);
  assign transit = decode(
      requeue_node_q
  ) & {NumNodes{requeue_valid_q}} | s1_thread_q & {NumNodes{s1_requeue_q}};
  assign requeue_granted = s1_thread_q & {NumNodes{requeue_grant}};

  bfa_deadline_sched #(
      .Cfg(Cfg)
  ) u_deadline_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .timebase_i          (timebase_i),
      .linked_i            (linked),
      .transit_i           (transit),
      .granted_i           (granted_all | requeue_granted),
      .next_deadline_i     (cmd_i.deadline),
      .advance_i           (accept),
      .check_deadline_i    (s1_cmd_q.deadline),
      .reached_o           (reached),
      .close_o             (fresh_close),
      .insert_valid_i      (fresh_insert),
      .insert_node_i       (thread),
      .step_i              (wait_first),
      .insert_step_i       (s1_step_q),
      .expired_o           (expired),
      .expiring_o          (expiring),
      .timeout_wake_o      (timeout_wake_o),
      .busy_nodes_i        (node_walked_q | s1_match & {NumNodes{s1_active}}),
      .pause_i             (pause_unlink),
      .first_valid_i       (cmd_valid_i && (is_acquire(cmd_i.kind) || cmd_i.kind == SyncWait)),
      .first_node_i        (cmd_i.thread),
      .first_hit_i         (arriving),
      .unlink_valid_o      (unlink_valid),
      .unlink_first_o      (unlink_first),
      .unlink_lowest_o     (unlink_lowest),
      .unlink_lowest_node_o(unlink_lowest_node),
      .unlink_hit_o        (unlink_hit)
  );

  // A requeued node carries its own expiry into the walker that meets it
  assign fresh_expired = s1_requeue_q ? |(s1_thread_q & (expired | expiring)) : fresh_close;

  // LOCKS HELD BY READERS, PER NODE
  // Each node keeps whether readers hold its lock, so the unlinker needs no 256-way read. A
  // mutex or condition variable never has readers, so a step or requeue writes zero.
  node_set_t node_readers_q;
  node_set_t node_readers_d;
  logic      readers_after;

  always_comb begin
    readers_after = readers_now;
    if (grant_now && shared) readers_after = 1'b1;
    if (release_reader) readers_after = others_read;

    for (int unsigned n = 0; n < NumNodes; n++) begin
      node_readers_d[n] = node_readers_q[n];
      for (int unsigned v = 0; v < NumVisitors; v++) begin
        if (reader_grant[v] && walks[v].lock == nodes[n].lock) node_readers_d[n] = 1'b1;
      end
      if (s1_valid_q && !s1_alt_q && (s1_match[n] || (s1_thread_q[n] && insert_valid))) begin
        node_readers_d[n] = readers_after;
      end
      if ((s1_step_q || s1_requeue_q) && s1_thread_q[n] && insert_valid) begin
        node_readers_d[n] = 1'b0;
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

  // WALK STARTS
  // Removing the first node of a lock that readers hold, with a reader behind it, starts a
  // hand-off whose first visit is in the next cycle.
  node_set_t starts_walk;
  bfa_walk_t unlink_walk;
  bfa_walk_t release_walk;
  bfa_walk_t move_walk;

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
    release_walk.semaphore = counting;

    move_walk = release_walk;
    move_walk.semaphore = 1'b0;
    move_walk.move = 1'b1;
    move_walk.broadcast = s1_cmd_q.kind == SyncBroadcast;
    move_walk.last = pool_tail;
    move_walk.mutex = presented_mutex;
  end

  bfa_lock_visitors #(
      .Cfg        (Cfg),
      .NumVisitors(NumVisitors)
  ) u_visitors (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .release_start_i  (start_handoff),
      .release_walk_i   (release_walk),
      .move_start_i     (start_move),
      .move_walk_i      (move_walk),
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
      .moved_o          (moved),
      .posted_o         (posted),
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
        node_walked_d[n] = |(visited & continues);
      end else begin
        node_walked_d[n] = ((start_handoff || start_move) && s1_match[n]) ||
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
      grant_wake_q <= granted_all | requeue_granted;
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
  // Besides the lock that S1 works on, a WAIT's condition variable and both locks of a moved
  // node at S0 or S1 count as named.
  always_comb begin
    for (int unsigned index = 0; index < NumLocks; index++) begin
      lock_busy_o[index] = held[index] || readers_held[index] || queued[index] ||
          (cmd_valid_i && cmd_i.index == LockIdWidth'(index)) ||
          (s1_active && lock == LockIdWidth'(index)) ||
          (s1_valid_q && s1_cmd_q.index == LockIdWidth'(index)) ||
          (s1_requeue_q && s1_source_q == LockIdWidth'(index)) ||
          (requeue_valid_q && (requeue_mutex_q == LockIdWidth'(index) ||
                               requeue_source_q == LockIdWidth'(index))) ||
          walked_locks[index];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumVisitors-1:0] readers_copy_sound;
  logic [NumVisitors-1:0] move_on_condition;
  logic [   NumNodes-1:0] node_readers_sound;
  logic [   NumNodes-1:0] node_walked_sound;
  logic [   NumNodes-1:0] owed_q;
  logic [   NumNodes-1:0] wakes;
  logic [NumVisitors-1:0] move_walks;

  always_comb begin
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      readers_copy_sound[v] = 1'b1;
      move_on_condition[v] = 1'b1;
      move_walks[v] = walks[v].valid && walks[v].move;
      for (int unsigned index = 0; index < NumLocks; index++) begin
        if (walks[v].valid && walks[v].lock == LockIdWidth'(index) &&
            walks[v].readers != readers_held[index]) begin
          readers_copy_sound[v] = 1'b0;
        end
        if (move_walks[v] && walks[v].lock == LockIdWidth'(index) &&
            lock_cfg_i[index].mode != LockCondition) begin
          move_on_condition[v] = 1'b0;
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

  // Every node that S1 queues is owed exactly one wake, which it keeps through a move: on the
  // condition variable, in the requeue slot and on the mutex
  assign wakes = grant_wake_o | timeout_wake_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= (owed_q & ~wakes) | (decode(thread) & {NumNodes{fresh_insert}});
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
    !(start_handoff && |(visited & (writer_grant | reader_grant))));

  a_readers_meet_no_writer_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(s1_valid_q && readers_now && |(visited & writer_grant)));

  a_handoff_has_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(start_handoff || start_move) || pool_head_valid);

  a_free_lock_no_live_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !((s1_valid_q && !s1_alt_q || s1_requeue_q) && !bad_index && free && lock_mode != LockSemaphore &&
      lock_mode != LockCondition) || !pool_live);

  a_units_no_live_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(s1_valid_q && !bad_index && counting && units_left) || !pool_live);

  a_post_meets_no_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !post || (!walking_now && !posted_now));

  a_requeue_mutex_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !requeue_grant || (!held_now && !readers_now && lock_mode != LockSemaphore));

  a_one_move :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({start_move, move_walks}));

  a_move_on_condition :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &move_on_condition);

  a_one_requeue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(moved));

  a_requeue_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(take_requeue && (accept || wait_first)) && !(s1_requeue_q && (s1_valid_q || s1_step_q)));

  a_step_follows_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_step_q |-> $past(wait_first));

  a_one_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_handoff && start_move));

  a_one_wake_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_wake_o & timeout_wake_o) == '0);

  a_wake_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wakes & ~owed_q) == '0);

  a_insert_not_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fresh_insert || (owed_q & decode(
      thread
  )) == '0);

  a_transit_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (transit & ~owed_q) == '0);

  a_leaving_node_wakes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (owed_q & ~linked & ~transit & ~wakes) == '0);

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
