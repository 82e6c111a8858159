// S1 checks of a lock command, its grant or queue decision and the walks it starts.
module bfa_lock_checks
  import bfa_pkg::*;
  import bfa_lock_pkg::*;
#(
    parameter bfa_cfg_t    Cfg         = BfaDefaultCfg,
    parameter int unsigned NumNodes    = Cfg.num_threads + Cfg.peer_threads,
    parameter int unsigned NumVisitors = Cfg.num_walkers + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // S1 registers
    input logic s1_valid_i,
    input logic s1_second_i,
    input logic s1_step_i,
    input logic s1_requeue_i,
    input logic s1_revoke_i,  // S1 holds a revocation, a RELEASE without checks or results
    input logic s1_alt_i,
    input bfa_sync_cmd_t s1_cmd_i,
    input logic [LockIdWidth-1:0] s1_lock_i,
    input logic [NumNodes-1:0] s1_thread_i,  // node, one-hot
    input logic [NodeIdWidth-1:0] s1_node_i,
    input bfa_lock_mode_e s1_mode_i,
    input logic s1_held_i,
    input logic s1_holder_i,
    input logic s1_readers_i,
    input logic s1_reader_i,
    input logic s1_others_i,
    input logic [NumVisitors-1:0] s1_visited_i,
    input bfa_lock_mode_e s1_alt_mode_i,
    input logic s1_alt_held_i,
    input logic s1_alt_holder_i,
    input bfa_lock_mode_e s1_lookup_mode_i,  // of the queue that S1 may insert into

    // Visits of this cycle
    input bfa_walk_t [NumVisitors-1:0] walks_i,
    input logic [NumVisitors-1:0] writer_grant_i,
    input logic [NumVisitors-1:0] reader_grant_i,
    input logic [NumVisitors-1:0] continues_i,
    input logic [NumVisitors-1:0] posted_i,

    // Threads and nodes
    input logic [NumNodes-1:0] thread_waiting_i,
    input logic [Cfg.num_threads-1:0] peer_busy_i,
    input logic link_up_i,
    input logic peer_down_i,
    input logic [NumNodes-1:0] grant_wake_i,
    input logic [NumNodes-1:0] timeout_wake_i,
    input logic [NumNodes-1:0] linked_i,
    input logic [NumNodes-1:0] expired_i,
    input logic [NumNodes-1:0] expiring_i,
    input logic [SemCountWidth-1:0] count_i,
    input logic reached_i,  // the command's deadline has passed

    // Waiter pool on S1's lock
    input logic head_valid_i,
    input logic [NumNodes-1:0] head_hit_i,
    input logic [NodeIdWidth-1:0] head_i,
    input bfa_waiter_node_t head_node_i,
    input logic linked_lock_i,  // a node is queued
    input logic live_i,  // a node is queued and not expired
    input logic [NodeIdWidth-1:0] tail_i,
    input logic [LockIdWidth-1:0] presented_mutex_i,

    // Descriptor writes
    output logic [NumVisitors-1:0] visited_o,
    output logic changes_o,
    output logic grant_writer_o,
    output logic grant_reader_o,
    output logic release_writer_o,
    output logic release_reader_o,
    output logic readers_left_o,
    output logic requeue_grant_o,
    output logic count_write_o,
    output logic [SemCountWidth-1:0] count_o,

    // Queue and walks
    output logic step_o,
    output logic fresh_insert_o,
    output logic insert_valid_o,
    output bfa_queue_insert_t lookup_o,
    output logic [NumVisitors-1:0] readers_leave_o,
    output logic readers_after_o,
    output logic start_handoff_o,
    output bfa_walk_t release_walk_o,
    output logic start_move_o,
    output bfa_walk_t move_walk_o,

    // Bit-15 command passed to the link, or rejected here
    output logic fwd_send_valid_o,
    output bfa_sync_cmd_t fwd_send_o,
    output logic fwd_drop_o,

    // Results
    output logic done_valid_o,
    output bfa_sync_done_t done_o,
    output logic status_write_valid_o,
    output logic [NodeIdWidth-1:0] status_write_node_o,
    output bfa_status_t status_write_o,
    output logic error_valid_o,
    output bfa_err_event_t error_o
);

  localparam int unsigned NumThreads = Cfg.num_threads;
  localparam int unsigned PeerThreads = Cfg.peer_threads;
  localparam int unsigned NumLocks = Cfg.num_locks;

  // A bit-15 command is checked here and otherwise left to the peer die, and a revocation is
  // not checked at all. Neither exists on a single die.
  logic forward;
  logic revoke;
  logic local_valid;  // S1 runs a command on this lock table
  logic dropped_node;  // a peer node while the peer is down

  if (PeerThreads != 0) begin : g_forward
    assign forward = s1_cmd_i.forward;
    assign revoke = s1_revoke_i;
    assign dropped_node = peer_down_i && 32'(s1_node_i) >= NumThreads;
  end else begin : g_no_forward
    logic unused_peer;
    assign unused_peer = ^{s1_cmd_i.forward, s1_revoke_i, peer_busy_i, link_up_i, peer_down_i};
    assign forward = 1'b0;
    assign revoke = 1'b0;
    assign dropped_node = 1'b0;
  end

  assign local_valid = s1_valid_i && !forward;

  // COMMAND
  logic [LockIdWidth-1:0] lock;
  logic [NodeIdWidth-1:0] node;
  logic [7:0] source;  // the thread in node numbering, also when out of range
  logic acquire;
  logic shared;
  logic release_command;
  logic wait_command;
  logic signal_command;
  logic wait_first;
  logic bad_thread;
  logic bad_index;

  assign lock = s1_lock_i;
  assign node = s1_node_i;
  assign acquire = s1_cmd_i.kind == SyncAcquire || s1_cmd_i.kind == SyncAcquireShared;
  assign shared = s1_cmd_i.kind == SyncAcquireShared;
  assign release_command = s1_cmd_i.kind == SyncRelease;
  assign wait_command = s1_cmd_i.kind == SyncWait;
  assign signal_command = s1_cmd_i.kind == SyncSignal || s1_cmd_i.kind == SyncBroadcast;
  assign wait_first = local_valid && wait_command;
  assign bad_thread = 32'(node) >= NumNodes;
  assign source = PeerThreads != 0 && s1_cmd_i.peer ? 8'(NumThreads) + 8'(s1_cmd_i.thread) :
      8'(s1_cmd_i.thread);
  assign bad_index = 32'(s1_cmd_i.index) >= NumLocks;

  // Fields not read in S1
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_fields = ^{s1_cmd_i.deadline, s1_cmd_i.sense, s1_cmd_i.stamp};


  // DESCRIPTOR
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
  logic                             others_read;
  logic                             walking_now;
  logic                             posted_now;

  assign mode = s1_mode_i;
  assign lock_mode = s1_alt_i ? s1_alt_mode_i : s1_mode_i;
  assign counting = s1_mode_i == LockSemaphore;

  always_comb begin
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (s1_alt_i || s1_second_i) visited[v] = walks_i[v].valid && walks_i[v].lock == lock;
      else visited[v] = s1_visited_i[v];
    end

    held_now = s1_alt_i ? s1_alt_held_i : s1_held_i;
    readers_now = !s1_alt_i && s1_readers_i;
    is_reader = !s1_alt_i && s1_reader_i;
    others_read = !s1_alt_i && s1_others_i;
    walking_now = 1'b0;
    posted_now = 1'b0;
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (visited[v]) begin
        if (writer_grant_i[v] && !walks_i[v].semaphore) held_now = 1'b1;
        if (reader_grant_i[v]) begin
          readers_now = 1'b1;
          others_read = 1'b1;
        end
        walking_now |= continues_i[v];
        posted_now |= posted_i[v];
      end
    end
  end

  // DECISION
  logic            thread_waiting;
  logic            is_holder;
  logic            wrong_mode;
  bfa_sync_error_e error_code;
  logic            rejected;
  logic            free;
  logic            units_left;
  logic            count_full;
  logic            grant_now;
  logic            refuse;
  logic            queue_now;
  logic            release_writer;
  logic            release_reader;
  logic            post;
  logic            wait_refuse;
  logic            wait_release;
  logic            start_handoff;
  logic            start_move;
  logic            requeue_live;
  logic            requeue_grant;
  logic            fresh_insert;

  logic            peer_busy;
  logic            forward_waiting;

  always_comb begin
    // A rejected command overwrites the status word of a waiting thread, so the thread counts
    // as waiting from its own queued node until its wake leaves. A thread that waits at the
    // peer die (peer-busy) counts as waiting for its local commands.
    peer_busy = |(s1_thread_i[Cfg.num_threads-1:0] & peer_busy_i);
    thread_waiting = |(s1_thread_i & (thread_waiting_i | grant_wake_i | timeout_wake_i |
        (linked_i & (~expired_i | {NumNodes{acquire || wait_command}})))) || peer_busy;
    forward_waiting = |(s1_thread_i & (thread_waiting_i | grant_wake_i | timeout_wake_i |
        (linked_i & ~expired_i))) || peer_busy;
    is_holder = s1_alt_i ? s1_alt_holder_i : s1_holder_i;
    wrong_mode = (s1_cmd_i.kind == SyncAcquire || release_command) && mode == LockCondition ||
        (wait_command || signal_command) && mode != LockCondition ||
        wait_command && lock_mode != LockFifo && lock_mode != LockPriority;
    units_left = count_i != '0 || posted_now;
    count_full = count_i == SemCountMax;

    if (bad_thread) begin
      error_code = SyncErrBadThread;
    end else if (revoke) begin
      error_code = SyncErrNone;
    end else if (forward) begin
      if (forward_waiting) error_code = SyncErrThreadWaiting;
      else if (!link_up_i) error_code = SyncErrPeerDown;
      else error_code = SyncErrNone;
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
    rejected = s1_valid_i && error_code != SyncErrNone;

    // A free lock with no hand-off has no live node queued, so it is granted at once. A
    // semaphore grants while it has units, walk or not, so a node queues only at count zero.
    free = !held_now && !readers_now && !walking_now;
    if (counting) begin
      grant_now = units_left;
    end else if (shared) begin
      grant_now = !held_now && (readers_now ? !live_i : !walking_now);
    end else begin
      grant_now = free;
    end
    grant_now = local_valid && acquire && !rejected && grant_now;
    refuse = local_valid && acquire && !rejected && !grant_now && reached_i;
    queue_now = local_valid && acquire && !rejected && !grant_now && !reached_i;

    release_writer = local_valid && release_command && !rejected && !counting && is_holder;
    release_reader = local_valid && release_command && !rejected && !counting && !is_holder &&
        is_reader;
    post = local_valid && release_command && !rejected && counting;
    wait_refuse = wait_first && !rejected && reached_i;
    wait_release = wait_first && !rejected && !reached_i;
    start_handoff = (release_writer || wait_release || (release_reader && !others_read)) &&
        !walking_now && linked_lock_i || post && linked_lock_i;
    start_move = local_valid && signal_command && !rejected && linked_lock_i;

    // A moved node is granted only while live, and otherwise queued as it is
    requeue_live = !(|(s1_thread_i & expired_i));
    requeue_grant = s1_requeue_i && requeue_live && free;

    // Semaphore count after S1. A post never meets a walk on its lock, so it never meets a
    // walk's post either.
    count_write_o = grant_now && counting || post && !linked_lock_i;
    if (post) count_o = count_i + SemCountWidth'(1);
    else if (posted_now) count_o = count_i;
    else count_o = count_i - SemCountWidth'(1);
  end

  assign step_o = wait_release;
  assign changes_o = local_valid && !rejected || requeue_grant;
  assign fresh_insert = queue_now || s1_step_i;
  assign fresh_insert_o = fresh_insert;
  assign insert_valid_o = fresh_insert || s1_requeue_i && !requeue_grant;
  assign readers_leave_o = visited & {NumVisitors{release_reader && !others_read}};

  assign lookup_o.node = node;
  assign lookup_o.lock = lock;
  assign lookup_o.level = s1_cmd_i.level;
  assign lookup_o.reader = shared;
  assign lookup_o.mode = s1_lookup_mode_i;

  // DESCRIPTOR WRITES
  assign visited_o = visited;
  assign grant_writer_o = (grant_now && !shared && s1_mode_i != LockSemaphore) || requeue_grant;
  assign grant_reader_o = grant_now && shared;
  assign release_writer_o = release_writer || wait_release;
  assign release_reader_o = release_reader;
  assign readers_left_o = others_read;
  assign requeue_grant_o = requeue_grant;

  // RESULTS
  bfa_status_t status;

  always_comb begin
    status = '0;
    status.error = error_code;
    status.index = s1_cmd_i.index;
    status.shared = acquire ? shared : release_reader;
    if (s1_requeue_i) begin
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

  // A bit-15 command passed to the link has its done from the link's answer, and a revocation
  // has none. A forwarded command's done carries the peer bit, so the link takes it with the
  // status word written in the same cycle. The rejection of a bit-15 command is worked out on
  // its own, because the done reaches the ports' response order late in the cycle.
  logic results;
  logic forward_rejected;

  assign forward_rejected = bad_thread || forward_waiting || !link_up_i;
  assign results = s1_valid_i && !revoke && !(forward && !forward_rejected);
  assign done_valid_o = results;
  assign done_o.tag = s1_cmd_i.tag;
  assign done_o.error = rejected;
  assign done_o.peer = PeerThreads != 0 && s1_cmd_i.peer;

  assign fwd_send_valid_o = s1_valid_i && forward && !forward_rejected;
  assign fwd_send_o = s1_cmd_i;
  assign fwd_drop_o = s1_valid_i && forward && forward_rejected;

  // A requeue that is granted writes its status with the wake, and a moved peer node writes
  // none while the peer is down
  assign status_write_valid_o = results && !bad_thread ||
      s1_requeue_i && !requeue_grant && !dropped_node;
  assign status_write_node_o = node;
  assign status_write_o = status;

  assign error_valid_o = rejected;
  assign error_o.err_class = ErrClassSync;
  assign error_o.code = error_code;
  assign error_o.source = source;
  assign error_o.addr = AddrWidth'(s1_cmd_i.index);

  // WALK STARTS
  assign start_handoff_o = start_handoff;
  assign start_move_o = start_move;

  always_comb begin
    release_walk_o = '0;
    release_walk_o.valid = 1'b1;
    release_walk_o.lock = lock;
    release_walk_o.node = head_i;
    release_walk_o.state = head_node_i;
    release_walk_o.expired = |(head_hit_i & (expired_i | expiring_i));
    release_walk_o.semaphore = counting;

    move_walk_o = release_walk_o;
    move_walk_o.semaphore = 1'b0;
    move_walk_o.move = 1'b1;
    move_walk_o.broadcast = s1_cmd_i.kind == SyncBroadcast;
    move_walk_o.last = tail_i;
    move_walk_o.mutex = presented_mutex_i;
  end

  always_comb begin
    readers_after_o = readers_now;
    if (grant_now && shared) readers_after_o = 1'b1;
    if (release_reader) readers_after_o = others_read;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The pool's counts leave out writer grants, which never meet S1 where these counts matter
  a_start_meets_no_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(start_handoff && |(visited & (writer_grant_i | reader_grant_i))));

  a_readers_meet_no_writer_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(s1_valid_i && readers_now && |(visited & writer_grant_i)));

  a_handoff_has_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(start_handoff || start_move) || head_valid_i);

  a_free_lock_no_live_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !((s1_valid_i && !s1_alt_i || s1_requeue_i) && !bad_index && free && lock_mode != LockSemaphore &&
      lock_mode != LockCondition) || !live_i);

  a_units_no_live_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(s1_valid_i && !s1_alt_i && !bad_index && counting && units_left) || !live_i);

  a_post_meets_no_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !post || (!walking_now && !posted_now));

  a_requeue_mutex_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !requeue_grant || (!held_now && !readers_now && lock_mode != LockSemaphore));

  a_one_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_handoff && start_move));

  a_revoke_releases :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(s1_valid_i && revoke) || release_writer || release_reader);

  a_forward_rejection :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(s1_valid_i && forward) || forward_rejected == rejected);

  a_forward_changes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(s1_valid_i && forward) || !(changes_o || insert_valid_o || start_handoff || start_move ||
      count_write_o));

  a_lookup_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !insert_valid_o || s1_lookup_mode_i == lock_mode);
`endif

endmodule
