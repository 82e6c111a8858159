// One walk in progress, a hand-off or a move: visits a node per cycle from the queue's head.
module bfa_lock_walker
  import bfa_pkg::*;
  import bfa_lock_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDefaultCfg,
    parameter int unsigned NumNodes = Cfg.num_threads + Cfg.peer_threads,
    parameter bit Keep = 1'b1  // the walk goes on here, else it is handed on
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             load_i,
    input  bfa_walk_t        load_walk_i,
    input  bfa_walk_insert_t load_insert_i,
    output bfa_walk_t        walk_o,

    input bfa_waiter_node_t [NumNodes-1:0] nodes_i,
    input logic             [NumNodes-1:0] expired_i,
    input logic             [NumNodes-1:0] expiring_i,
    input logic                            readers_leave_i,  // S1 frees the lock now
    input logic                            peer_down_i,      // peer nodes count as expired

    // Where an S1 insertion of this cycle would go, whether or not it happens, and the insertion
    // of the previous cycle. Each side reads only the fields it needs.
    /* verilator lint_off UNUSEDSIGNAL */
    input bfa_queue_insert_t                insert_i,
    input logic              [NumNodes-1:0] insert_prev_hit_i,
    input logic              [NumNodes-1:0] insert_next_hit_i,

    input logic              insert_valid_i,
    input bfa_queue_insert_t inserted_insert_i,
    input bfa_waiter_node_t  inserted_fresh_i,
    input logic              inserted_fresh_expired_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Result of this cycle's visit
    output logic continues_o,
    output bfa_walk_t next_walk_o,
    output bfa_walk_insert_t next_insert_o,
    output logic writer_grant_o,
    output logic reader_grant_o,
    output logic moved_o,  // the visited node leaves the condition variable
    output logic posted_o,  // a semaphore walk ends without a grant
    output logic [NumNodes-1:0] granted_o,
    output logic [NumNodes-1:0] run_granted_o,  // granted_o if the visit grants readers
    output bfa_queue_cut_t cut_o,
    output logic [NumNodes-1:0] cut_nodes_o,
    output logic [NumNodes-1:0] cut_prior_hit_o,  // node before the cut, one-hot
    output bfa_waiter_node_t cut_prior_o  // state of the node before the cut
);

  localparam int unsigned NumThreads = Cfg.num_threads;

  typedef logic [NumNodes-1:0] node_set_t;
  typedef bfa_node_sets#(NumNodes) node_sets;

  bfa_walk_t walk_q;
  bfa_walk_t walk;
  bfa_waiter_node_t visited;
  logic insert_first_q;  // the previous cycle's insertion changes this visit
  logic insert_behind_q;
  logic insert_ahead_q;

  // PEER NODE DROPPED
  // The copy was taken a cycle early, before the peer-down flag may have risen, so the flag is
  // applied at the visit.
  logic visit_dropped;

  if (NumNodes > NumThreads) begin : g_dropped
    logic [NodeIdWidth-1:0] visit_node;
    assign visit_node = insert_first_q ? inserted_insert_i.node : walk_q.node;
    assign visit_dropped = peer_down_i && 32'(visit_node) >= NumThreads;
  end else begin : g_none_dropped
    logic unused_down;
    assign unused_down   = peer_down_i;
    assign visit_dropped = 1'b0;
  end

  // LAST CYCLE'S INSERTION
  // The copy in walk_q was taken without the insertion S1 made in that cycle, because S1
  // decides late. The insertion is applied here, from flops.
  always_comb begin
    walk = walk_q;
    if (insert_first_q) begin
      walk.node = inserted_insert_i.node;
      walk.state = inserted_fresh_i;
      walk.expired = inserted_fresh_expired_i;
      walk.resume_valid = 1'b1;
    end else begin
      if (insert_behind_q) begin
        walk.state.next_valid = 1'b1;
        walk.state.next = inserted_insert_i.node;
        walk.state.next_level = inserted_insert_i.level;
        walk.state.next_reader = inserted_insert_i.reader;
        walk.state.next_same_run = inserted_insert_i.reader &&
            inserted_insert_i.mode == LockReaderWriter && walk_q.state.reader;
      end
      if (insert_ahead_q) begin
        walk.state.prev_valid = 1'b1;
        walk.state.prev = inserted_insert_i.node;
      end
    end
    if (visit_dropped) walk.expired = 1'b1;
  end

  assign walk_o  = walk;
  assign visited = walk.state;

  // Whole nodes are selected below and only some of their fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  bfa_waiter_node_t leader;
  bfa_waiter_node_t closer;
  /* verilator lint_on UNUSEDSIGNAL */

  // READERS OF THE WALKED LOCK
  // Readers hold a lock during a hand-off started by an unlink. During a walk they can only go,
  // when S1 takes the release of the last one, and from then on writers may be granted.
  logic readers_hold;

  assign readers_hold = walk.readers;

  // RUN OF A LIVE READER
  // Expired members leave with the run, and the rest wake together. The run number is taken
  // from the flops, ahead of last cycle's insertion: a node that S1 put first is on a
  // priority lock, so it is never a reader and these sets are then not read.
  node_set_t members;
  node_set_t run_last;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      members[n]  = nodes_i[n].linked && nodes_i[n].reader && nodes_i[n].run == walk_q.state.run;
      run_last[n] = members[n] && !nodes_i[n].next_same_run;
    end
    leader = node_sets::pick(nodes_i, node_sets::decode(walk_q.state.run));
    closer = node_sets::pick(nodes_i, run_last);
  end

  // VISIT
  // A live writer is left queued while readers hold the lock (a hand-off started by an unlink).
  // A move takes a live node off the condition variable without a grant, and a BROADCAST then
  // goes on until it has visited the node that was the tail at its start.
  logic                   live;
  logic                   sweep;
  logic                   at_last;
  logic                   continue_valid;
  logic [NodeIdWidth-1:0] continue_node;
  logic [ LevelWidth-1:0] continue_level;

  // Nothing is queued on a condition variable during a move, so the copy's node is the visited one
  assign at_last = walk_q.node == walk_q.last;
  assign sweep   = walk_q.move && walk_q.broadcast;

  always_comb begin
    live = walk.valid && !walk.expired;
    moved_o = live && walk_q.move;
    reader_grant_o = live && visited.reader && !walk_q.move;
    writer_grant_o = live && !visited.reader && !readers_hold && !walk_q.move;

    continue_valid = walk.resume_valid || visited.next_valid;
    continue_node = walk.resume_valid ? walk.resume : visited.next;
    continue_level = walk.resume_valid ? walk.resume_level : visited.next_level;
    continues_o = walk.valid && (walk.expired || sweep) && continue_valid && !(sweep && at_last);
  end

  // S1 adds the post to the count it reads in the same cycle, so the post is taken from flops.
  // Only a priority lock gets a node queued first, so a semaphore walk never resumes.
  assign posted_o = walk_q.valid && walk_q.semaphore && (walk_q.expired || visit_dropped) &&
      !insert_behind_q && !walk_q.state.next_valid;

  // NEXT VISIT
  // The next node's copy leaves out this cycle's insertion and records where it would go. A
  // node linked ahead of the next one in a sorted queue is visited first, and the walk then
  // resumes.
  node_set_t continue_hit;

  always_comb begin
    continue_hit = node_sets::decode(continue_node);

    next_walk_o = '0;
    next_walk_o.valid = 1'b1;
    next_walk_o.lock = walk.lock;
    next_walk_o.readers = walk.readers && !readers_leave_i;
    next_walk_o.node = continue_node;
    next_walk_o.state = node_sets::pick(nodes_i, continue_hit);
    next_walk_o.expired = |(continue_hit & (expired_i | expiring_i));
    next_walk_o.resume = continue_node;
    next_walk_o.resume_level = continue_level;
    next_walk_o.semaphore = walk_q.semaphore;
    next_walk_o.move = walk_q.move;
    next_walk_o.broadcast = walk_q.broadcast;
    next_walk_o.last = walk_q.last;
    next_walk_o.mutex = walk_q.mutex;

    // The cut of this visit bridges the queue at this edge, so the next copy takes the bridged
    // pointer as the waiter pool will hold it.
    if (moved_o) begin
      next_walk_o.state.prev_valid = visited.prev_valid;
      next_walk_o.state.prev = visited.prev;
    end

    next_insert_o.first = insert_i.lock == walk.lock && insert_i.mode == LockPriority &&
        insert_i.level > continue_level;
    next_insert_o.behind = |(insert_prev_hit_i & continue_hit);
    next_insert_o.ahead = |(insert_next_hit_i & continue_hit);
  end

  // GRANT AND CUT
  // The live members of the run are given out apart from the grant decision, so that reductions
  // of them elsewhere need not wait for it.
  assign run_granted_o = members & ~expired_i;

  always_comb begin
    granted_o = '0;
    cut_nodes_o = '0;
    cut_o = '0;
    cut_o.lock = walk.lock;
    if (reader_grant_o) begin
      granted_o = run_granted_o;
      cut_nodes_o = members;
      cut_o.valid = 1'b1;
      cut_o.prior_valid = leader.prev_valid;
      cut_o.prior = leader.prev;
      cut_o.following_valid = closer.next_valid;
      cut_o.following = closer.next;
      cut_o.following_level = closer.next_level;
      cut_o.following_reader = closer.next_reader;
    end else if (writer_grant_o || moved_o) begin
      granted_o = node_sets::decode(walk.node) & {NumNodes{writer_grant_o}};
      cut_nodes_o = node_sets::decode(walk.node);
      cut_o.valid = 1'b1;
      cut_o.prior_valid = visited.prev_valid;
      cut_o.prior = visited.prev;
      cut_o.following_valid = visited.next_valid;
      cut_o.following = visited.next;
      cut_o.following_level = visited.next_level;
      cut_o.following_reader = visited.next_reader;
    end
  end

  // NODE BEFORE THE CUT
  // Found by matching next pointers against the first node taken (the run's number for a reader
  // run). The waiter pool updates the node from this set rather than from the cut's pointer,
  // which would take the leader's pick and a decode in series.
  node_set_t run_prior;
  node_set_t node_prior;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      run_prior[n] = nodes_i[n].linked && nodes_i[n].next_valid &&
          nodes_i[n].next == walk_q.state.run;
      node_prior[n] = nodes_i[n].linked && nodes_i[n].next_valid && nodes_i[n].next == walk.node;
    end
    cut_prior_hit_o = '0;
    if (reader_grant_o) begin
      cut_prior_hit_o = run_prior;
    end else if (writer_grant_o || moved_o) begin
      cut_prior_hit_o = node_prior;
    end
    cut_prior_o = node_sets::pick(nodes_i, cut_prior_hit_o);
  end

  // WALK REGISTER
  bfa_walk_t        walk_d;
  bfa_walk_insert_t insert_d;

  always_comb begin
    walk_d   = '0;
    insert_d = '0;
    if (load_i) begin
      walk_d   = load_walk_i;
      insert_d = load_insert_i;
    end else if (Keep && continues_o) begin
      walk_d   = next_walk_o;
      insert_d = next_insert_o;
    end
  end

  // Whether S1's insertion reaches the next visit is registered here, per walker, so S1's late
  // decision meets one AND gate and the visit's selects start at flops of their own.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q          <= '0;
      insert_first_q  <= 1'b0;
      insert_behind_q <= 1'b0;
      insert_ahead_q  <= 1'b0;
    end else begin
      walk_q          <= walk_d;
      insert_first_q  <= insert_valid_i && insert_d.first;
      insert_behind_q <= insert_valid_i && insert_d.behind;
      insert_ahead_q  <= insert_valid_i && insert_d.ahead;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  node_set_t foreign;
  node_set_t visit_hit;
  node_set_t linked_nodes;

  always_comb begin
    visit_hit = node_sets::decode(walk.node);
    for (int unsigned n = 0; n < NumNodes; n++) begin
      foreign[n] = members[n] && nodes_i[n].lock != walk.lock;
      linked_nodes[n] = nodes_i[n].linked;
    end
  end

  // The copy taken a cycle early must match the node as it is now
  a_copy_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !walk_q.valid || (visited == node_sets::pick(
      nodes_i, visit_hit
  ) && walk.expired == |(visit_hit & expired_i)));

  a_visit_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !walk_q.valid || visited.linked);

  a_visit_own_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !walk_q.valid || visited.lock == walk.lock);

  a_load_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !load_i || !walk_q.valid || !Keep);

  a_run_one_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !reader_grant_o || foreign == '0);

  a_first_insert_not_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_q.valid && insert_first_q |-> !inserted_fresh_i.reader);

  a_cut_prior :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_prior_o == (cut_o.prior_valid ? node_sets::pick(
      nodes_i, node_sets::decode(cut_o.prior)
  ) : '0));

  a_cut_prior_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_prior_hit_o == (node_sets::decode(
      cut_o.prior
  ) & {NumNodes{cut_o.valid && cut_o.prior_valid}}));

  a_granted_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (granted_o & expired_i) == '0);

  a_move_never_grants :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !walk_q.move || !(writer_grant_o || reader_grant_o || |granted_o));

  a_moved_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !moved_o || (walk_q.move &&
      (visit_hit & expired_i) == '0 && |(visit_hit & linked_nodes) && visited.lock == walk.lock));

  a_posted_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    posted_o == (walk.valid && walk_q.semaphore && !continues_o && !writer_grant_o &&
        !reader_grant_o));

  a_move_not_semaphore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !walk_q.valid || !(walk_q.move && walk_q.semaphore));
`endif

endmodule
