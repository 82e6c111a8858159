// Lock engine: the S0 to S2 command pipeline, the walkers, the requeue and revoke slots.
module bfa_lock_engine
  import bfa_pkg::*;
  import bfa_lock_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDefaultCfg,
    parameter int unsigned NumNodes = Cfg.num_threads + Cfg.peer_threads
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [TimeWidth-1:0] timebase_i,

    input  logic          cmd_valid_i,
    output logic          cmd_ready_o,
    input  bfa_sync_cmd_t cmd_i,

    output logic           done_valid_o,
    output bfa_sync_done_t done_o,

    output logic                          status_write_valid_o,
    output logic        [NodeIdWidth-1:0] status_write_node_o,
    output bfa_status_t                   status_write_o,

    input  logic [NumNodes-1:0]                  thread_waiting_i,
    output logic [NumNodes-1:0]                  grant_wake_o,
    output logic [NumNodes-1:0]                  timeout_wake_o,
    output logic [NumNodes-1:0][LockIdWidth-1:0] wake_lock_o,
    output logic [NumNodes-1:0]                  wake_shared_o,

    input  bfa_lock_cfg_t [Cfg.num_locks-1:0]                    lock_cfg_i,
    output logic          [Cfg.num_locks-1:0]                    lock_busy_o,
    input  logic                                                 count_load_valid_i,
    input  logic          [  LockIdWidth-1:0]                    count_load_lock_i,
    input  logic          [SemCountWidth-1:0]                    count_load_value_i,
    output logic          [Cfg.num_locks-1:0][SemCountWidth-1:0] lock_count_o,
    output logic                                                 requeue_take_o,
    output logic                                                 revoke_take_o,

    // Bit-15 commands at the requester
    input  logic          [Cfg.num_threads-1:0] peer_busy_i,
    input  logic                                link_up_i,
    output logic                                fwd_send_valid_o,
    output bfa_sync_cmd_t                       fwd_send_o,
    output logic                                fwd_drop_o,

    // Home clean-up after the peer die's reset
    input  logic peer_down_i,
    output logic cleanup_start_o,
    output logic cleanup_done_o,

    output logic           error_valid_o,
    output bfa_err_event_t error_o
);

  localparam int unsigned NumLocks = Cfg.num_locks;
  localparam int unsigned NumThreads = Cfg.num_threads;
  localparam int unsigned PeerThreads = Cfg.peer_threads;
  localparam int unsigned NumPeerBits = PeerThreads == 0 ? 1 : PeerThreads;
  localparam int unsigned NumWalkers = Cfg.num_walkers;
  localparam int unsigned NumVisitors = NumWalkers + 1;  // S2, then the walkers
  localparam int unsigned CountWidth = $clog2(NumVisitors + 2);

  typedef logic [NumNodes-1:0] node_set_t;
  typedef bfa_node_sets#(NumNodes) node_sets;

  // PARAMETER CHECKS
  if (NumWalkers < 2) begin : g_few_walkers
    $error("bfa_lock_engine needs at least two walkers");
  end

  if (NumNodes > 2 ** NodeIdWidth || Cfg.num_threads > 2 ** ThreadIdWidth ||
      Cfg.peer_threads > 2 ** ThreadIdWidth || NumLocks > 2 ** LockIdWidth) begin : g_too_large
    $error("bfa_lock_engine sizes exceed the package index widths");
  end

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
  logic [NumVisitors-1:0][NumNodes-1:0] run_granted;  // live members of each visited run
  node_set_t granted_all;
  logic [NumVisitors-1:0][NumNodes-1:0] cut_nodes;
  logic insert_valid;
  logic fresh_insert;  // a node that was not queued before
  bfa_queue_insert_t lookup;
  logic fresh_close;
  logic fresh_expired;
  logic [NumVisitors-1:0] visiting;  // visitors on the lock being accepted
  logic [NumVisitors-1:0] readers_leave;  // S1 frees the visitor's lock of readers

  // S1 STATE
  // S1 takes a command from the lane, the second cycle of a WAIT or a requeue. The second cycle
  // of a WAIT works on its condition variable whatever the first decided, and queues the node
  // (a step) only if the WAIT went through. A WAIT's first cycle and a requeue work on a lock
  // read through the second port (alt).
  logic s1_valid_q;
  logic s1_second_q;
  logic s1_step_q;
  logic s1_requeue_q;
  logic s1_revoke_q;
  logic s1_alt_q;
  bfa_sync_cmd_t s1_cmd_q;
  logic [LockIdWidth-1:0] s1_lock_q;  // the descriptor that S1 works on
  node_set_t s1_thread_q;  // node, one-hot
  logic [NodeIdWidth-1:0] s1_node_q;

  logic [LockIdWidth-1:0] lock;
  logic [NodeIdWidth-1:0] node;
  logic s1_forward;  // S1 holds a bit-15 command, which only passes through
  logic s1_local;
  logic s1_active;
  logic wait_first;
  logic s1_changes;
  logic grant_writer;
  logic grant_reader;
  logic release_writer;
  logic release_reader;
  logic readers_left;

  assign lock = s1_lock_q;
  assign node = s1_node_q;
  assign s1_forward = PeerThreads != 0 && s1_cmd_q.forward;
  assign s1_local = s1_valid_q && !s1_forward;
  assign s1_active = s1_local || s1_second_q || s1_requeue_q;
  assign wait_first = s1_local && s1_cmd_q.kind == SyncWait;

  // Fields of the shared command that the lock engine has no use for
  logic unused_fields;
  assign unused_fields = ^{cmd_i.sense, cmd_i.stamp, s1_cmd_q.sense, s1_cmd_q.stamp};

  // S0
  logic                             accept;
  node_set_t                        arriving;
  logic           [NodeIdWidth-1:0] arriving_node;
  bfa_sync_cmd_t                    s0_cmd;  // the lane's command, or a revocation
  node_set_t                        s0_arriving;
  logic           [NodeIdWidth-1:0] s0_node;
  logic                             revoke_valid;
  logic                             revoke_ready;
  bfa_revoke_t                      revoke;
  logic                             revoke_take;
  bfa_lock_mode_e                   read_mode;
  bfa_lock_mode_e                   lane_mode;  // of the lane's command, for its holds
  logic                             requeue_valid;
  logic           [NodeIdWidth-1:0] requeue_node;
  logic           [LockIdWidth-1:0] requeue_mutex;
  logic           [ LevelWidth-1:0] requeue_level;
  logic           [LockIdWidth-1:0] requeue_source;
  logic           [LockIdWidth-1:0] s1_source;
  node_set_t                        moved_nodes;
  logic           [LockIdWidth-1:0] moved_mutex;
  logic           [ CountWidth-1:0] committed;
  logic                             wait_ready;
  logic           [LockIdWidth-1:0] presented_mutex;
  logic                             advance;
  logic                             second_select;
  logic           [LockIdWidth-1:0] second_lock;

  bfa_lock_intake #(
      .Cfg        (Cfg),
      .NumVisitors(NumVisitors),
      .CountWidth (CountWidth)
  ) u_intake (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready_o),
      .cmd_i            (cmd_i),
      .accept_o         (accept),
      .arriving_o       (arriving),
      .node_o           (arriving_node),
      .read_mode_i      (lane_mode),
      .lock_cfg_i       (lock_cfg_i),
      .s0_cmd_o         (s0_cmd),
      .s0_arriving_o    (s0_arriving),
      .s0_node_o        (s0_node),
      .peer_down_i      (peer_down_i),
      .revoke_valid_i   (revoke_valid),
      .revoke_lock_i    (revoke.lock),
      .revoke_node_i    (revoke.node),
      .revoke_ready_o   (revoke_ready),
      .revoke_take_o    (revoke_take),
      .linked_i         (linked),
      .expired_i        (expired),
      .s1_valid_i       (s1_valid_q),
      .s1_cmd_i         (s1_cmd_q),
      .walks_i          (walks),
      .moved_i          (moved),
      .cut_nodes_i      (cut_nodes),
      .requeue_valid_o  (requeue_valid),
      .requeue_node_o   (requeue_node),
      .requeue_mutex_o  (requeue_mutex),
      .requeue_level_o  (requeue_level),
      .requeue_source_o (requeue_source),
      .s1_source_o      (s1_source),
      .moved_nodes_o    (moved_nodes),
      .moved_mutex_o    (moved_mutex),
      .committed_o      (committed),
      .wait_ready_o     (wait_ready),
      .presented_mutex_o(presented_mutex),
      .advance_o        (advance),
      .second_select_o  (second_select),
      .second_lock_o    (second_lock)
  );

  assign requeue_take_o = requeue_valid;
  assign revoke_take_o  = revoke_take;

  // S0 DESCRIPTOR READ
  logic                                                read_held;
  logic                                                read_holder;
  logic                                                read_readers;
  logic           [              1:0]                  read_reader;
  logic           [              1:0]                  read_others;
  logic           [              1:0]                  read_others_left;
  logic                                                read_s1_lock;
  logic                                                read_s1_node;
  logic                                                second_s1_lock;
  logic           [SemCountWidth-1:0]                  s1_count;
  bfa_lock_mode_e                                      second_mode;
  logic                                                second_held;
  logic                                                second_holder;
  logic           [     NumNodes-1:0][LockIdWidth-1:0] node_lock;
  logic                                                s1_count_write;
  logic           [SemCountWidth-1:0]                  s1_count_new;
  logic                                                requeue_grant;
  logic           [     NumLocks-1:0]                  peer_holds;
  logic           [  LockIdWidth-1:0]                  revoke_read_lock;
  logic                                                revoke_holder_valid;
  logic           [  NodeIdWidth-1:0]                  revoke_holder;
  logic           [  NumPeerBits-1:0]                  revoke_readers;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) node_lock[n] = nodes[n].lock;
  end

  bfa_lock_table #(
      .Cfg        (Cfg),
      .NumVisitors(NumVisitors)
  ) u_lock_table (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .read_lock_i          (cmd_i.index),
      .read_node_i          (arriving_node),
      .read_node_hit_i      (arriving),
      .lock_cfg_i           (lock_cfg_i),
      .read_mode_o          (read_mode),
      .read_held_o          (read_held),
      .read_holder_o        (read_holder),
      .read_readers_o       (read_readers),
      .read_reader_o        (read_reader),
      .read_other_readers_o (read_others),
      .read_others_left_o   (read_others_left),
      .read_s1_lock_o       (read_s1_lock),
      .read_s1_node_o       (read_s1_node),
      .lane_mode_o          (lane_mode),
      .slot_take_i          (revoke_take),
      .slot_node_i          (revoke.node),
      .second_lock_i        (second_lock),
      .second_mode_o        (second_mode),
      .second_held_o        (second_held),
      .second_holder_o      (second_holder),
      .second_s1_lock_o     (second_s1_lock),
      .s1_write_i           (s1_changes),
      .s1_lock_i            (lock),
      .s1_node_i            (node),
      .s1_node_hit_i        (s1_thread_q),
      .grant_writer_i       (grant_writer),
      .grant_reader_i       (grant_reader),
      .release_writer_i     (release_writer),
      .release_reader_i     (release_reader),
      .readers_left_i       (readers_left),
      .s1_count_write_i     (s1_count_write),
      .s1_count_i           (s1_count_new),
      .s1_count_o           (s1_count),
      .count_load_valid_i   (count_load_valid_i),
      .count_load_lock_i    (count_load_lock_i),
      .count_load_value_i   (count_load_value_i),
      .walks_i              (walks),
      .writer_grant_i       (writer_grant),
      .reader_grant_i       (reader_grant),
      .posted_i             (posted),
      .run_granted_i        (run_granted),
      .node_lock_i          (node_lock),
      .peer_holds_o         (peer_holds),
      .revoke_lock_i        (revoke_read_lock),
      .revoke_holder_valid_o(revoke_holder_valid),
      .revoke_holder_o      (revoke_holder),
      .revoke_readers_o     (revoke_readers),
      .held_o               (held),
      .readers_o            (readers_held),
      .walked_o             (walked_locks),
      .count_o              (lock_count_o)
  );

  // S1
  logic             [NumVisitors-1:0] visited;
  logic                               reached;
  logic                               pool_head_valid;
  node_set_t                          pool_head_hit;
  logic             [NodeIdWidth-1:0] pool_head;
  bfa_waiter_node_t                   pool_head_node;
  logic                               pool_linked;
  logic                               pool_live;
  logic             [NodeIdWidth-1:0] pool_tail;
  logic                               readers_after;
  logic                               start_handoff;
  logic                               start_move;
  bfa_walk_t                          release_walk;
  bfa_walk_t                          move_walk;

  bfa_lock_s1 #(
      .Cfg        (Cfg),
      .NumVisitors(NumVisitors)
  ) u_s1 (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .accept_i            (accept),
      .revoke_take_i       (revoke_take),
      .cmd_i               (s0_cmd),
      .arriving_i          (s0_arriving),
      .node_i              (s0_node),
      .wait_ready_i        (wait_ready),
      .presented_mutex_i   (presented_mutex),
      .visiting_i          (visiting),
      .read_mode_i         (read_mode),
      .read_held_i         (read_held),
      .read_holder_i       (read_holder),
      .read_readers_i      (read_readers),
      .read_reader_i       (read_reader),
      .read_others_i       (read_others),
      .read_others_left_i  (read_others_left),
      .read_s1_lock_i      (read_s1_lock),
      .read_s1_node_i      (read_s1_node),
      .second_mode_i       (second_mode),
      .second_held_i       (second_held),
      .second_holder_i     (second_holder),
      .second_s1_lock_i    (second_s1_lock),
      .count_i             (s1_count),
      .requeue_valid_i     (requeue_valid),
      .requeue_node_i      (requeue_node),
      .requeue_mutex_i     (requeue_mutex),
      .requeue_level_i     (requeue_level),
      .wait_first_i        (wait_first),
      .walks_i             (walks),
      .writer_grant_i      (writer_grant),
      .reader_grant_i      (reader_grant),
      .continues_i         (continues),
      .posted_i            (posted),
      .thread_waiting_i    (thread_waiting_i),
      .peer_busy_i         (peer_busy_i),
      .link_up_i           (link_up_i),
      .peer_down_i         (peer_down_i),
      .grant_wake_i        (grant_wake_o),
      .timeout_wake_i      (timeout_wake_o),
      .linked_i            (linked),
      .expired_i           (expired),
      .expiring_i          (expiring),
      .reached_i           (reached),
      .head_valid_i        (pool_head_valid),
      .head_hit_i          (pool_head_hit),
      .head_i              (pool_head),
      .head_node_i         (pool_head_node),
      .linked_lock_i       (pool_linked),
      .live_i              (pool_live),
      .tail_i              (pool_tail),
      .s1_valid_o          (s1_valid_q),
      .s1_second_o         (s1_second_q),
      .s1_step_o           (s1_step_q),
      .s1_requeue_o        (s1_requeue_q),
      .s1_revoke_o         (s1_revoke_q),
      .s1_alt_o            (s1_alt_q),
      .s1_cmd_o            (s1_cmd_q),
      .s1_lock_o           (s1_lock_q),
      .s1_thread_o         (s1_thread_q),
      .s1_node_o           (s1_node_q),
      .visited_o           (visited),
      .changes_o           (s1_changes),
      .grant_writer_o      (grant_writer),
      .grant_reader_o      (grant_reader),
      .release_writer_o    (release_writer),
      .release_reader_o    (release_reader),
      .readers_left_o      (readers_left),
      .requeue_grant_o     (requeue_grant),
      .count_write_o       (s1_count_write),
      .count_o             (s1_count_new),
      .fresh_insert_o      (fresh_insert),
      .insert_valid_o      (insert_valid),
      .lookup_o            (lookup),
      .readers_leave_o     (readers_leave),
      .readers_after_o     (readers_after),
      .start_handoff_o     (start_handoff),
      .release_walk_o      (release_walk),
      .start_move_o        (start_move),
      .move_walk_o         (move_walk),
      .fwd_send_valid_o    (fwd_send_valid_o),
      .fwd_send_o          (fwd_send_o),
      .fwd_drop_o          (fwd_drop_o),
      .done_valid_o        (done_valid_o),
      .done_o              (done_o),
      .status_write_valid_o(status_write_valid_o),
      .status_write_node_o (status_write_node_o),
      .status_write_o      (status_write_o),
      .error_valid_o       (error_valid_o),
      .error_o             (error_o)
  );

  // DEADLINES AND UNLINKER
  logic                        unlink_valid;
  logic                        unlink_first;
  node_set_t                   unlink_lowest;
  logic      [NodeIdWidth-1:0] unlink_lowest_node;
  node_set_t                   unlink_hit;
  node_set_t                   s1_busy;
  node_set_t                   node_walked_q;  // the node's lock has a walk in this cycle
  node_set_t                   transit;  // moved nodes in the requeue slot or its S1
  node_set_t                   requeue_granted;
  logic                        pause_unlink;

  // The unlinker stops while every walker is committed, because its removal may start a
  // hand-off that needs one.
  assign pause_unlink = committed >= CountWidth'(NumWalkers);
  assign transit = node_sets::decode(
      requeue_node
  ) & {NumNodes{requeue_valid}} | s1_thread_q & {NumNodes{s1_requeue_q}};
  assign requeue_granted = s1_thread_q & {NumNodes{requeue_grant}};

  // An acquire or WAIT held by its own expired node has that node unlinked first. A bit-15
  // command has no such hold, and a revocation takes S0 in place of the lane.
  logic own_first;

  assign own_first = cmd_valid_i && (is_acquire(
      cmd_i.kind
  ) || cmd_i.kind == SyncWait) && !(PeerThreads != 0 && cmd_i.forward) && !revoke_take;

  bfa_deadline_sched #(
      .Cfg(Cfg)
  ) u_deadline_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .timebase_i          (timebase_i),
      .linked_i            (linked),
      .transit_i           (transit),
      .granted_i           (granted_all | requeue_granted),
      .peer_down_i         (peer_down_i),
      .next_deadline_i     (s0_cmd.deadline),
      .advance_i           (accept),
      .check_deadline_i    (s1_cmd_q.deadline),
      .reached_o           (reached),
      .close_o             (fresh_close),
      .insert_valid_i      (fresh_insert),
      .insert_node_i       (node),
      .step_i              (wait_first),
      .insert_step_i       (s1_step_q),
      .expired_o           (expired),
      .expiring_o          (expiring),
      .timeout_wake_o      (timeout_wake_o),
      .busy_nodes_i        (node_walked_q | s1_busy),
      .pause_i             (pause_unlink),
      .first_valid_i       (own_first),
      .first_node_i        (arriving_node),
      .first_hit_i         (arriving),
      .unlink_valid_o      (unlink_valid),
      .unlink_first_o      (unlink_first),
      .unlink_lowest_o     (unlink_lowest),
      .unlink_lowest_node_o(unlink_lowest_node),
      .unlink_hit_o        (unlink_hit)
  );

  // A requeued node carries its own expiry into the walker that meets it
  assign fresh_expired = s1_requeue_q ? |(s1_thread_q & (expired | expiring)) : fresh_close;

  // QUEUES AND WALKS
  node_set_t node_readers_q;
  logic      s0_local;

  assign s0_local = !(PeerThreads != 0 && s0_cmd.forward);

  bfa_lock_queues #(
      .Cfg        (Cfg),
      .NumVisitors(NumVisitors)
  ) u_queues (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .nodes_o             (nodes),
      .queued_o            (queued),
      .expired_i           (expired),
      .expiring_i          (expiring),
      .peer_down_i         (peer_down_i),
      .next_lock_i         (s0_cmd.index),
      .next_local_i        (s0_local),
      .second_lock_i       (second_lock),
      .second_select_i     (second_select),
      .advance_i           (advance),
      .s1_lock_i           (lock),
      .s1_thread_i         (s1_thread_q),
      .lookup_i            (lookup),
      .insert_valid_i      (insert_valid),
      .fresh_expired_i     (fresh_expired),
      .s1_busy_o           (s1_busy),
      .head_valid_o        (pool_head_valid),
      .head_hit_o          (pool_head_hit),
      .head_o              (pool_head),
      .head_node_o         (pool_head_node),
      .linked_o            (pool_linked),
      .live_o              (pool_live),
      .tail_o              (pool_tail),
      .s1_visited_i        (visited),
      .s1_refresh_i        (s1_local && !s1_alt_q),
      .s1_readers_i        (readers_after),
      .s1_clear_i          (s1_step_q || s1_requeue_q),
      .release_start_i     (start_handoff),
      .release_walk_i      (release_walk),
      .move_start_i        (start_move),
      .move_walk_i         (move_walk),
      .readers_leave_i     (readers_leave),
      .moved_nodes_i       (moved_nodes),
      .moved_mutex_i       (moved_mutex),
      .requeue_granted_i   (requeue_granted),
      .unlink_valid_i      (unlink_valid),
      .unlink_first_i      (unlink_first),
      .unlink_first_node_i (arriving_node),
      .unlink_first_hit_i  (arriving),
      .unlink_lowest_i     (unlink_lowest),
      .unlink_lowest_node_i(unlink_lowest_node),
      .unlink_hit_i        (unlink_hit),
      .walks_o             (walks),
      .continues_o         (continues),
      .writer_grant_o      (writer_grant),
      .reader_grant_o      (reader_grant),
      .moved_o             (moved),
      .posted_o            (posted),
      .run_granted_o       (run_granted),
      .granted_all_o       (granted_all),
      .cut_nodes_o         (cut_nodes),
      .visiting_o          (visiting),
      .node_readers_o      (node_readers_q),
      .node_walked_o       (node_walked_q),
      .grant_wake_o        (grant_wake_o)
  );

  // WAKES
  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      wake_lock_o[n]   = nodes[n].lock;
      wake_shared_o[n] = nodes[n].reader;
    end
  end

  // HOME CLEAN-UP
  // Peer nodes, and where the clean-up starts and ends. A revocation's lock is busy anyway,
  // because a peer node holds it until the revocation's S1.
  node_set_t dropped;

  if (PeerThreads != 0) begin : g_cleanup
    logic s1_peer;

    assign dropped = {{PeerThreads{peer_down_i}}, {NumThreads{1'b0}}};
    assign s1_peer = (s1_valid_q && !s1_revoke_q || s1_second_q) && s1_cmd_q.peer;

    bfa_lock_cleanup #(
        .Cfg(Cfg)
    ) u_cleanup (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .peer_down_i    (peer_down_i),
        .s1_peer_i      (s1_peer),
        .s1_revoke_i    (s1_revoke_q),
        .linked_i       (linked[NumNodes-1:NumThreads]),
        .transit_i      (transit[NumNodes-1:NumThreads]),
        .peer_holds_i   (peer_holds),
        .read_lock_o    (revoke_read_lock),
        .holder_valid_i (revoke_holder_valid),
        .holder_i       (revoke_holder),
        .readers_i      (revoke_readers),
        .revoke_valid_o (revoke_valid),
        .revoke_o       (revoke),
        .revoke_ready_i (revoke_ready),
        .revoke_take_i  (revoke_take),
        .cleanup_start_o(cleanup_start_o),
        .cleanup_done_o (cleanup_done_o)
    );
  end else begin : g_no_cleanup
    logic unused_cleanup;
    assign unused_cleanup = ^{peer_holds, revoke_holder_valid, revoke_holder, revoke_readers,
                              revoke_ready, s1_revoke_q};
    assign dropped = '0;
    assign revoke_read_lock = '0;
    assign revoke_valid = 1'b0;
    assign revoke = '0;
    assign cleanup_start_o = 1'b0;
    assign cleanup_done_o = 1'b0;
  end

  // BUSY LOCKS
  // A WAIT names its condition variable in both S1 cycles, and not the mutex that its first
  // cycle works on (a busy condition variable makes its mutex busy in the register block). A
  // moved node at S0 or S1 names both its locks. A bit-15 command names no lock here.
  logic lane_names_lock;

  assign lane_names_lock = cmd_valid_i && !(PeerThreads != 0 &&
      (cmd_i.forward || cmd_i.peer && peer_down_i));

  always_comb begin
    for (int unsigned index = 0; index < NumLocks; index++) begin
      lock_busy_o[index] = held[index] || readers_held[index] || queued[index] ||
          (lane_names_lock && cmd_i.index == LockIdWidth'(index)) ||
          (s1_active && !wait_first && lock == LockIdWidth'(index)) ||
          (s1_local && s1_cmd_q.index == LockIdWidth'(index)) ||
          (s1_requeue_q && s1_source == LockIdWidth'(index)) ||
          (requeue_valid && (requeue_mutex == LockIdWidth'(index) ||
                               requeue_source == LockIdWidth'(index))) ||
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
      owed_q <=
          ((owed_q & ~wakes) | (node_sets::decode(node) & {NumNodes{fresh_insert}})) & ~dropped;
    end
  end

  a_readers_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &readers_copy_sound);

  a_node_walked_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &node_walked_sound);

  a_node_readers_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &node_readers_sound);

  a_one_move :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({start_move, move_walks}));

  a_move_on_condition :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &move_on_condition);

  a_one_wake_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_wake_o & timeout_wake_o) == '0);

  a_wake_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wakes & ~owed_q) == '0);

  a_insert_not_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fresh_insert || (owed_q & node_sets::decode(
      node
  )) == '0);

  // A peer node owes no wake once the peer is down, since its thread is woken by its own die
  a_transit_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (transit & ~owed_q & ~dropped) == '0);

  a_leaving_node_wakes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (owed_q & ~linked & ~transit & ~wakes & ~dropped) == '0);

  // No visit and no requeue grants a peer node while the peer is down
  a_no_peer_grant_while_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((granted_all | requeue_granted) & dropped) == '0);

  a_forward_results :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(fwd_send_valid_o && (done_valid_o || status_write_valid_o || error_valid_o || fwd_drop_o)));

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        cmd_ready_o,
        done_valid_o,
        status_write_valid_o,
        error_valid_o,
        grant_wake_o,
        timeout_wake_o,
        fwd_send_valid_o,
        fwd_drop_o,
        cleanup_start_o,
        cleanup_done_o,
        revoke_take_o
      }
  ));
`endif

endmodule
