// Lock engine S0: the holds before acceptance, the requeue slot and what enters S1 next.
module bfa_lock_intake
  import bfa_pkg::*;
  import bfa_lock_pkg::*;
#(
    parameter bfa_cfg_t    Cfg         = BfaDefaultCfg,
    parameter int unsigned NumNodes    = Cfg.num_threads + Cfg.peer_threads,
    parameter int unsigned NumVisitors = Cfg.num_walkers + 1,
    parameter int unsigned CountWidth  = $clog2(NumVisitors + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                               cmd_valid_i,
    output logic                               cmd_ready_o,
    input  bfa_sync_cmd_t                      cmd_i,
    output logic                               accept_o,     // the lane's command or a revocation
    output logic           [     NumNodes-1:0] arriving_o,   // node of cmd_i, one-hot
    output logic           [  NodeIdWidth-1:0] node_o,       // node of cmd_i
    input  bfa_lock_mode_e                     read_mode_i,  // mode of the lane command's lock
    input  bfa_lock_cfg_t  [Cfg.num_locks-1:0] lock_cfg_i,

    // Command that S0 takes: the lane's, or a revocation in its place
    output bfa_sync_cmd_t                   s0_cmd_o,
    output logic          [   NumNodes-1:0] s0_arriving_o,
    output logic          [NodeIdWidth-1:0] s0_node_o,

    // Home clean-up: forwarded commands are dropped at S0, and the revoke slot feeds S0
    input  logic                   peer_down_i,
    input  logic                   revoke_valid_i,
    input  logic [LockIdWidth-1:0] revoke_lock_i,
    input  logic [NodeIdWidth-1:0] revoke_node_i,
    output logic                   revoke_ready_o,
    output logic                   revoke_take_o,

    input logic [NumNodes-1:0] linked_i,
    input logic [NumNodes-1:0] expired_i,

    // Command in S1, and the visits of this cycle
    input logic                                          s1_valid_i,
    input bfa_sync_cmd_t                                 s1_cmd_i,
    input bfa_walk_t     [NumVisitors-1:0]               walks_i,
    input logic          [NumVisitors-1:0]               moved_i,
    input logic          [NumVisitors-1:0][NumNodes-1:0] cut_nodes_i,

    // Requeue slot, taken by S0 whenever it is valid
    output logic                   requeue_valid_o,
    output logic [NodeIdWidth-1:0] requeue_node_o,
    output logic [LockIdWidth-1:0] requeue_mutex_o,
    output logic [ LevelWidth-1:0] requeue_level_o,
    output logic [LockIdWidth-1:0] requeue_source_o,  // the condition variable it left
    output logic [LockIdWidth-1:0] s1_source_o,       // same, for the requeue in S1
    output logic [   NumNodes-1:0] moved_nodes_o,
    output logic [LockIdWidth-1:0] moved_mutex_o,

    // Walker budget
    output logic [CountWidth-1:0] committed_o,

    // What S1 works on next
    output logic                   wait_ready_o,       // an accepted WAIT reads its mutex now
    output logic [LockIdWidth-1:0] presented_mutex_o,  // mutex of the lock presented last cycle
    output logic                   advance_o,
    output logic                   second_select_o,
    output logic [LockIdWidth-1:0] second_lock_o
);

  localparam int unsigned NumThreads = Cfg.num_threads;
  localparam int unsigned PeerThreads = Cfg.peer_threads;
  localparam int unsigned NumLocks = Cfg.num_locks;
  localparam int unsigned NumWalkers = NumVisitors - 1;

  typedef logic [NumNodes-1:0] node_set_t;
  typedef bfa_node_sets#(NumNodes) node_sets;

  // Fields of the shared command that S0 has no use for
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_fields = ^{cmd_i.deadline, cmd_i.level, cmd_i.sense, cmd_i.tag, cmd_i.stamp,
                           s1_cmd_i.thread, s1_cmd_i.deadline, s1_cmd_i.level, s1_cmd_i.sense,
                           s1_cmd_i.peer, s1_cmd_i.tag, s1_cmd_i.stamp};

  // BIT-15 COMMANDS
  // A command for a lock of the peer die has one S1 cycle here, reads nothing of this lock
  // table and holds nothing else. A single-die build never sees one.
  logic forward;
  logic s1_forward;
  logic dropping;  // a forwarded command removed while the peer is down

  if (PeerThreads != 0) begin : g_forward
    assign forward = cmd_i.forward;
    assign s1_forward = s1_cmd_i.forward;
    assign dropping = cmd_valid_i && cmd_i.peer && peer_down_i;
  end else begin : g_no_forward
    logic unused_peer;
    assign unused_peer = ^{cmd_i.forward, s1_cmd_i.forward, peer_down_i};
    assign forward = 1'b0;
    assign s1_forward = 1'b0;
    assign dropping = 1'b0;
  end

  logic wait_first;  // S1 holds the first cycle of a WAIT
  logic s1_release;
  logic s1_signal;

  assign wait_first = s1_valid_i && s1_cmd_i.kind == SyncWait && !s1_forward;
  assign s1_release = s1_valid_i && s1_cmd_i.kind == SyncRelease && !s1_forward;
  assign s1_signal  = s1_valid_i && is_signal(s1_cmd_i.kind) && !s1_forward;

  // REQUEUE SLOT
  // A node that a move cuts from a condition variable is registered here, and S0 takes it in the
  // next cycle, ahead of the sync lane.
  logic                   requeue_valid_q;
  logic [NodeIdWidth-1:0] requeue_node_q;
  logic [LockIdWidth-1:0] requeue_mutex_q;
  logic [ LevelWidth-1:0] requeue_level_q;
  logic [LockIdWidth-1:0] requeue_source_q;
  logic [LockIdWidth-1:0] s1_source_q;
  logic                   moved_any;
  logic [NodeIdWidth-1:0] moved_node;
  logic [ LevelWidth-1:0] moved_level;
  logic [LockIdWidth-1:0] moved_source;

  always_comb begin
    moved_any = |moved_i;
    moved_node = '0;
    moved_mutex_o = '0;
    moved_level = '0;
    moved_source = '0;
    moved_nodes_o = '0;
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (moved_i[v]) begin
        moved_node |= walks_i[v].node;
        moved_mutex_o |= walks_i[v].mutex;
        moved_level |= walks_i[v].state.level;
        moved_source |= walks_i[v].lock;
        moved_nodes_o |= cut_nodes_i[v];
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
        requeue_mutex_q  <= moved_mutex_o;
        requeue_level_q  <= moved_level;
        requeue_source_q <= moved_source;
      end
      if (requeue_valid_q) s1_source_q <= requeue_source_q;
    end
  end

  assign requeue_valid_o = requeue_valid_q;
  assign requeue_node_o = requeue_node_q;
  assign requeue_mutex_o = requeue_mutex_q;
  assign requeue_level_o = requeue_level_q;
  assign requeue_source_o = requeue_source_q;
  assign s1_source_o = s1_source_q;

  // WALKER BUDGET
  // Committed walkers: busy ones, plus one each for the walk in S2 and a command in S1 that may
  // start one. Such a command waits in S0 unless two would be left, one for itself and one for
  // the unlinker, so the walks of S1 and S2 always find a walker.
  always_comb begin
    committed_o = '0;
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (walks_i[v].valid) committed_o++;
    end
    if (s1_valid_i && is_walk_start(s1_cmd_i.kind) && !s1_forward) committed_o++;
  end

  // NODE OF THE COMMAND
  // The one-hot is decoded per thread set, and a thread number out of range selects no node
  // and gives node NumNodes.
  node_set_t arriving;

  if (PeerThreads != 0) begin : g_peer_nodes
    always_comb begin
      arriving = '0;
      for (int unsigned n = 0; n < NumThreads; n++) begin
        arriving[n] = !cmd_i.peer && cmd_i.thread == ThreadIdWidth'(n);
      end
      for (int unsigned t = 0; t < PeerThreads; t++) begin
        arriving[NumThreads+t] = cmd_i.peer && cmd_i.thread == ThreadIdWidth'(t);
      end

      if (cmd_i.peer) begin
        node_o = 32'(cmd_i.thread) < PeerThreads ?
            NodeIdWidth'(NumThreads) + NodeIdWidth'(cmd_i.thread) : NodeIdWidth'(NumNodes);
      end else begin
        node_o = 32'(cmd_i.thread) < NumThreads ? NodeIdWidth'(cmd_i.thread) :
            NodeIdWidth'(NumNodes);
      end
    end
  end else begin : g_own_nodes
    // A single-die build has no peer commands and ignores the bit
    always_comb begin
      arriving = '0;
      for (int unsigned n = 0; n < NumThreads; n++) arriving[n] = cmd_i.thread == ThreadIdWidth'(n);
      node_o = 32'(cmd_i.thread) < NumThreads ? NodeIdWidth'(cmd_i.thread) : NodeIdWidth'(NumNodes);
    end
  end

  // HOLDS
  // A WAIT is held in the first cycle it is presented, and its mutex is read in the next from
  // the lock number kept in index_q, so the read adds nothing to the paths from cmd_i. Commands
  // held at S0 are stable, which keeps index_q valid until acceptance.
  logic                   own_stale;  // the thread's node is linked and expired
  logic                   wait_ready_q;  // the presented WAIT was presented before
  logic [LockIdWidth-1:0] index_q;
  logic                   move_busy;
  logic                   post_walked;  // a walk or S1's RELEASE is on the lock
  logic                   hold_all;
  logic                   hold_own;
  logic                   hold_walker;
  logic                   hold_first;
  logic                   hold_move;
  logic                   hold_post;

  always_comb begin
    own_stale   = |(arriving & linked_i & expired_i);

    move_busy   = s1_signal;
    post_walked = s1_release && s1_cmd_i.index == cmd_i.index;
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (walks_i[v].valid && walks_i[v].move) move_busy = 1'b1;
      if (walks_i[v].valid && walks_i[v].lock == cmd_i.index) post_walked = 1'b1;
    end

    presented_mutex_o = '0;
    for (int unsigned index = 0; index < NumLocks; index++) begin
      if (index_q == LockIdWidth'(index)) presented_mutex_o = lock_cfg_i[index].mutex;
    end
  end

  assign arriving_o = arriving;
  // An acquire or WAIT waits while its thread's own timed-out node is still queued, and the
  // unlinker takes that node first.
  assign hold_own = (is_acquire(cmd_i.kind) || cmd_i.kind == SyncWait) && own_stale;
  assign hold_walker = is_walk_start(cmd_i.kind) && committed_o >= CountWidth'(NumWalkers - 1);
  assign hold_first = cmd_i.kind == SyncWait && !wait_ready_q;
  assign hold_move = (cmd_i.kind == SyncWait || is_signal(cmd_i.kind)) && move_busy;
  // A post waits while a walk on its semaphore could still add the unit
  assign hold_post = cmd_i.kind == SyncRelease && read_mode_i == LockSemaphore && post_walked;

  // REVOKE SLOT
  // A revocation is a RELEASE and obeys its holds. It takes S0 only in a cycle in which none of
  // them applies, so a lane command is held only in that cycle.
  logic                   revoke_take;
  logic                   lane_accept;
  logic [NodeIdWidth-1:0] lane_node;

  assign lane_node = node_o;

  if (PeerThreads != 0) begin : g_revoke
    bfa_sync_cmd_t revoke_cmd;
    node_set_t     revoke_arriving;

    always_comb begin
      revoke_cmd = '0;
      revoke_cmd.kind = SyncRelease;
      revoke_cmd.index = revoke_lock_i;
      revoke_cmd.thread = ThreadIdWidth'(revoke_node_i - NodeIdWidth'(NumThreads));
      revoke_cmd.deadline = NoDeadline;
      revoke_cmd.peer = 1'b1;
    end

    assign revoke_arriving = node_sets::decode(revoke_node_i);
    assign revoke_ready_o = !requeue_valid_q && !wait_first &&
        committed_o < CountWidth'(NumWalkers - 1);
    assign revoke_take = revoke_valid_i && revoke_ready_o;
    assign s0_cmd_o = revoke_take ? revoke_cmd : cmd_i;
    assign s0_arriving_o = revoke_take ? revoke_arriving : arriving;
    assign s0_node_o = revoke_take ? revoke_node_i : lane_node;
  end else begin : g_no_revoke
    logic unused_revoke;
    assign unused_revoke = ^{revoke_valid_i, revoke_lock_i, revoke_node_i};
    assign revoke_ready_o = 1'b0;
    assign revoke_take = 1'b0;
    assign s0_cmd_o = cmd_i;
    assign s0_arriving_o = arriving;
    assign s0_node_o = lane_node;
  end

  assign revoke_take_o = revoke_take;

  // HANDSHAKE
  // A bit-15 command is held only by the second WAIT cycle, a requeue and a revocation.
  assign hold_all = requeue_valid_q || wait_first || revoke_take;
  assign cmd_ready_o = rst_ni && (dropping || !hold_all && !(cmd_valid_i && !forward &&
      (hold_own || hold_walker || hold_first || hold_move || hold_post)));
  assign lane_accept = cmd_valid_i && cmd_ready_o && !dropping;
  assign accept_o = lane_accept || revoke_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_ready_q <= 1'b0;
      index_q      <= '0;
    end else begin
      wait_ready_q <= cmd_valid_i && cmd_i.kind == SyncWait && !forward && !lane_accept &&
          !dropping;
      index_q <= cmd_i.index;
    end
  end

  // A revocation in place of a WAIT whose mutex was read leaves the read for the next cycle
  assign wait_ready_o = wait_ready_q && !revoke_take;

  // NEXT S1
  // A requeue and a WAIT's second cycle never meet, because a move holds WAITs at S0.
  assign advance_o = accept_o || requeue_valid_q || wait_first;
  assign second_select_o = requeue_valid_q || wait_first || wait_ready_q && !revoke_take;

  always_comb begin
    if (requeue_valid_q) begin
      second_lock_o = requeue_mutex_q;
    end else if (wait_first) begin
      second_lock_o = s1_cmd_i.index;
    end else begin
      second_lock_o = presented_mutex_o;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_walkers_in_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed_o <= CountWidth'(NumWalkers));

  a_one_requeue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(moved_i));

  a_requeue_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(requeue_valid_q && (accept_o || wait_first)));

  a_no_arrive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cmd_valid_i || cmd_i.kind != SyncArrive);

  a_revoke_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(revoke_take && lane_accept));

  a_revoke_ready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !revoke_valid_i || !$isunknown(
      revoke_ready_o
  ));

  a_forward_not_peer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(cmd_valid_i && cmd_i.forward && cmd_i.peer));

  a_command_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ));
`endif

endmodule
