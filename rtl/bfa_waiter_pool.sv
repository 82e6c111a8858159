// Waiter nodes, one per thread, in doubly linked queues per lock.
module bfa_waiter_pool
  import bfa_pkg::*;
  import bfa_lock_pkg::*;
#(
    parameter bfa_cfg_t    Cfg      = BfaDefaultCfg,
    parameter int unsigned NumNodes = Cfg.num_threads + Cfg.peer_threads,
    parameter int unsigned NumCuts  = Cfg.num_walkers + 1
) (
    input logic clk_i,
    input logic rst_ni,

    output bfa_waiter_node_t [     NumNodes-1:0] nodes_o,
    output logic             [Cfg.num_locks-1:0] queued_o,
    input  logic             [     NumNodes-1:0] expired_i,

    // S1 lookup and insertion, matched against the lock at acceptance, or against a lock number
    // from a flop when the select (also from a flop) is set
    input  logic              [LockIdWidth-1:0] next_lock_i,
    input  logic              [LockIdWidth-1:0] second_lock_i,
    input  logic                                second_select_i,
    input  logic                                advance_i,
    input  logic                                next_local_i,     // S0's command reads this table
    input  bfa_queue_insert_t                   lookup_i,
    input  logic              [   NumNodes-1:0] lookup_hit_i,     // lookup_i.node, one-hot
    output logic              [   NumNodes-1:0] lookup_match_o,
    output logic              [   NumNodes-1:0] lookup_busy_o,    // match of a local command
    input  logic                                insert_valid_i,
    output logic                                head_valid_o,
    output logic              [   NumNodes-1:0] head_hit_o,
    output logic              [NodeIdWidth-1:0] head_o,
    output bfa_waiter_node_t                    head_node_o,
    output logic                                linked_o,
    output logic                                live_o,
    output logic              [NodeIdWidth-1:0] tail_o,

    // Where the insertion goes when no grant cuts the queue, for a walk that goes on beside it
    output logic             [NumNodes-1:0] walk_prev_hit_o,
    output logic             [NumNodes-1:0] walk_next_hit_o,
    output bfa_waiter_node_t                walk_fresh_o,

    // Grants, with those of reader runs marked
    input bfa_queue_cut_t [NumCuts-1:0] cut_i,
    input logic [NumCuts-1:0][NumNodes-1:0] cut_nodes_i,
    input logic [NumCuts-1:0] cut_run_i,
    input logic [NumCuts-1:0][NumNodes-1:0] cut_prior_hit_i,  // node before each cut, one-hot
    input bfa_waiter_node_t [NumCuts-1:0] cut_prior_i,
    // Only the visited node and the run's number are read of each visit
    /* verilator lint_off UNUSEDSIGNAL */
    input bfa_walk_t [NumCuts-1:0] cut_walk_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // A node cut by a move takes the mutex as its lock
    input logic [NumNodes-1:0] moved_i,
    input logic [LockIdWidth-1:0] moved_mutex_i,

    // Unlinker: the node of an acquire held at S0, or the lowest candidate
    input  logic                               unlink_valid_i,
    input  logic                               unlink_first_i,
    input  logic             [NodeIdWidth-1:0] unlink_first_node_i,
    input  logic             [   NumNodes-1:0] unlink_first_hit_i,
    input  logic             [   NumNodes-1:0] unlink_lowest_i,
    input  logic             [NodeIdWidth-1:0] unlink_lowest_node_i,
    input  logic             [   NumNodes-1:0] unlink_hit_i,
    output bfa_waiter_node_t                   gone_o,
    output logic             [   NumNodes-1:0] successor_hit_o,
    output bfa_waiter_node_t                   successor_o
);

  localparam int unsigned NumLocks = Cfg.num_locks;

  typedef logic [NumNodes-1:0] node_set_t;
  typedef bfa_node_sets#(NumNodes) node_sets;

  bfa_waiter_node_t [NumNodes-1:0] node_q;
  bfa_waiter_node_t [NumNodes-1:0] node_d;
  logic             [NumLocks-1:0] queued_q;
  logic             [NumLocks-1:0] queued_d;

  assign nodes_o  = node_q;
  assign queued_o = queued_q;

  function automatic logic [NodeIdWidth-1:0] encode(input node_set_t set);
    logic [NodeIdWidth-1:0] index = '0;
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if (set[n]) index |= NodeIdWidth'(n);
    end
    return index;
  endfunction

  // NODE FLAGS
  node_set_t linked;
  node_set_t first;
  node_set_t last;
  node_set_t removed;

  always_comb begin
    removed = '0;
    for (int unsigned k = 0; k < NumCuts; k++) removed |= cut_nodes_i[k];
    for (int unsigned n = 0; n < NumNodes; n++) begin
      linked[n] = node_q[n].linked;
      first[n]  = !node_q[n].prev_valid;
      last[n]   = !node_q[n].next_valid;
    end
  end

  // LOOKUP FOR S1
  // Whole nodes are selected below and only some of their fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  bfa_waiter_node_t                   head;
  bfa_waiter_node_t                   anchor;
  bfa_waiter_node_t                   lookup_prior;
  bfa_waiter_node_t                   prev_node;
  bfa_waiter_node_t                   gone;
  bfa_waiter_node_t                   gone_prev;
  /* verilator lint_on UNUSEDSIGNAL */

  node_set_t                          match;
  node_set_t                          level_last;
  node_set_t                          head_hit;
  node_set_t                          anchor_hit;
  node_set_t                          follow_hit;
  node_set_t                          prev_hit;
  node_set_t                          next_hit;
  node_set_t                          lookup_prior_hit;
  logic                               anchor_valid;
  logic             [NodeIdWidth-1:0] anchor_node;
  logic             [NodeIdWidth-1:0] head_node;
  logic                               anchor_removed;
  logic                               follow_removed;
  logic             [    NumCuts-1:0] anchor_taken;  // the cut takes the anchor
  logic             [    NumCuts-1:0] anchor_ahead;  // the anchor is the node before the cut
  logic             [    NumCuts-1:0] head_taken;
  bfa_queue_cut_t                     lookup_cut;

  // Node lock fields of linked nodes change only by insertion, so the match taken at acceptance
  // holds in S1. It is empty while S1 is, so it needs no S1 valid bit where it keeps the
  // unlinker off S1's lock.
  node_set_t                          match_q;
  node_set_t                          match_d;
  node_set_t                          second_match;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if (insert_valid_i && lookup_hit_i[n]) begin
        match_d[n] = lookup_i.lock == next_lock_i;
        second_match[n] = lookup_i.lock == second_lock_i;
      end else begin
        match_d[n] = node_q[n].lock == next_lock_i;
        second_match[n] = node_q[n].lock == second_lock_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else if (!advance_i) begin
      match_q <= '0;
    end else begin
      match_q <= second_select_i ? second_match : match_d;
    end
  end

  assign lookup_match_o = match_q;

  // The unlinker's copy of the match leaves out a bit-15 command, which works on no lock here.
  // It has a register of its own, so that the command's kind adds no gate before the unlinker.
  node_set_t busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else if (!advance_i) begin
      busy_q <= '0;
    end else begin
      busy_q <= second_select_i ? second_match : match_d & {NumNodes{next_local_i}};
    end
  end

  assign lookup_busy_o = busy_q;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      match[n] = linked[n] && match_q[n];
      level_last[n] = match[n] && node_q[n].level >= lookup_i.level &&
          (last[n] || node_q[n].next_level < lookup_i.level);
    end
    head_hit = match & first;
    head = node_sets::pick(node_q, head_hit);
    head_node = encode(head_hit);

    // A priority queue inserts after the last node at or above the new level, others at the tail
    anchor_hit = (lookup_i.mode == LockPriority) ? level_last : (match & last);
    anchor_valid = |anchor_hit;
    anchor = node_sets::pick(node_q, anchor_hit);
    anchor_node = encode(anchor_hit);

    follow_hit = anchor_valid ? (node_sets::decode(anchor.next) & {NumNodes{anchor.next_valid}}) :
        head_hit;

    // The cut on the lookup's lock is chosen by lock numbers from flops, not by its nodes, which
    // settle late. A cut that is not valid holds zeros but for its lock.
    lookup_cut = '0;
    lookup_prior = '0;
    lookup_prior_hit = '0;
    for (int unsigned k = 0; k < NumCuts; k++) begin
      if (cut_i[k].lock == lookup_i.lock) begin
        lookup_cut |= cut_i[k];
        lookup_prior |= cut_prior_i[k];
        lookup_prior_hit |= cut_prior_hit_i[k];
      end
    end
    // Whether a cut takes the anchor or the head, or the node behind the anchor, is found by
    // comparing the picked node with each visit's node or run number, rather than by reducing
    // the cuts' node sets, which settle late. A cut takes one node or one whole reader run, so
    // the node behind the anchor goes exactly when the anchor is ahead of a cut or inside a run
    // cut and not its last member.
    for (int unsigned k = 0; k < NumCuts; k++) begin
      if (cut_run_i[k]) begin
        anchor_taken[k] = anchor.reader && anchor.run == cut_walk_i[k].state.run;
        anchor_ahead[k] = anchor.next_valid && anchor.next == cut_walk_i[k].state.run;
        head_taken[k]   = head.reader && head.run == cut_walk_i[k].state.run;
      end else begin
        anchor_taken[k] = cut_i[k].valid && anchor_node == cut_walk_i[k].node;
        anchor_ahead[k] = cut_i[k].valid && anchor.next_valid && anchor.next == cut_walk_i[k].node;
        head_taken[k]   = cut_i[k].valid && head_node == cut_walk_i[k].node;
      end
    end
    anchor_removed = anchor_valid && |anchor_taken;
    follow_removed = anchor_valid ?
        |(anchor_ahead | anchor_taken & cut_run_i & {NumCuts{anchor.next_same_run}}) :
        |head_hit && |head_taken;

    // Neighbours taken by a grant in this cycle are bridged by the cut
    prev_hit = anchor_removed ? lookup_prior_hit : anchor_hit;
    next_hit = follow_removed ? (node_sets::decode(lookup_cut.following) &
                                 {NumNodes{lookup_cut.following_valid}}) : follow_hit;
    // Both candidates for the node before the new one are read in parallel, and whether the
    // anchor goes, which settles late, only selects
    prev_node = anchor_removed ? lookup_prior : anchor;
  end

  assign head_valid_o = |head_hit;
  assign head_hit_o = head_hit;
  assign head_o = head_node;
  assign head_node_o = head;
  // A grant that meets S1 on its lock is a reader run, and only while readers hold it do these
  // two count. A release that would start a hand-off never meets a grant.
  assign linked_o = |match;

  // Each run cut is taken out of the queue's live nodes apart, and the late grants only select
  // at the end. Visitors walk different locks, so at most one run cut meets S1's queue.
  node_set_t               live_nodes;
  logic      [NumCuts-1:0] live_beside;  // a live node of the queue lies outside the run cut

  always_comb begin
    live_nodes = match & ~expired_i;
    for (int unsigned k = 0; k < NumCuts; k++) begin
      live_beside[k] = !cut_run_i[k] || |(live_nodes & ~cut_nodes_i[k]);
    end
  end

  assign live_o = |live_nodes && &live_beside;
  assign tail_o = encode(match & last);

  // NEW NODE
  bfa_waiter_node_t fresh;
  logic             join_run;

  always_comb begin
    fresh = '0;
    fresh.prev_valid = anchor_removed ? lookup_cut.prior_valid : anchor_valid;
    fresh.prev = anchor_removed ? lookup_cut.prior & {NodeIdWidth{lookup_cut.prior_valid}} :
        anchor_node;
    if (follow_removed) begin
      fresh.next_valid = lookup_cut.following_valid;
      fresh.next = lookup_cut.following & {NodeIdWidth{lookup_cut.following_valid}};
    end else if (anchor_valid) begin
      fresh.next_valid = anchor.next_valid;
      fresh.next = anchor.next & {NodeIdWidth{anchor.next_valid}};
    end else begin
      fresh.next_valid = |head_hit;
      fresh.next = head_o;
    end

    join_run = lookup_i.reader && lookup_i.mode == LockReaderWriter && fresh.prev_valid &&
        prev_node.reader;

    fresh.linked = 1'b1;
    fresh.lock = lookup_i.lock;
    fresh.level = lookup_i.level;
    fresh.reader = lookup_i.reader;
    fresh.run = join_run ? prev_node.run : lookup_i.node;
    if (follow_removed) begin
      fresh.next_level  = lookup_cut.following_level;
      fresh.next_reader = lookup_cut.following_reader;
    end else if (anchor_valid) begin
      fresh.next_level  = anchor.next_level;
      fresh.next_reader = anchor.next_reader;
    end else begin
      fresh.next_level  = head.level;
      fresh.next_reader = head.reader;
    end
  end

  // A walk that goes on has cut nothing, so the queue it sees has no neighbour removed. Only a
  // priority queue puts a new node ahead of a walk, and it has no readers.
  always_comb begin
    walk_prev_hit_o = anchor_hit;
    walk_next_hit_o = follow_hit;
    walk_fresh_o = '0;
    walk_fresh_o.linked = 1'b1;
    walk_fresh_o.lock = lookup_i.lock;
    walk_fresh_o.level = lookup_i.level;
    walk_fresh_o.reader = lookup_i.reader;
    walk_fresh_o.run = lookup_i.node;
    walk_fresh_o.prev_valid = anchor_valid;
    walk_fresh_o.prev = anchor_node;
    walk_fresh_o.next_valid = |follow_hit;
    walk_fresh_o.next = encode(follow_hit);
    walk_fresh_o.next_level = anchor_valid ? anchor.next_level : head.level;
    walk_fresh_o.next_reader = anchor_valid ? anchor.next_reader : head.reader;
  end

  // UNLINKED NODE
  // Both candidates, the held acquire's node and the lowest one, are worked out in parallel, so
  // the late choice between them only selects. Neighbours are found by matching their pointers
  // against the candidate's number, not by decoding the candidate's own pointers.
  localparam int unsigned First = 0;
  localparam int unsigned Lowest = 1;

  node_set_t                                           unlink_hit;
  node_set_t                                           before_gone;
  node_set_t                                           after_gone;
  node_set_t                                           retag_hit;
  logic             [NodeIdWidth-1:0]                  retag_to;

  logic             [            1:0][NodeIdWidth-1:0] candidate;
  bfa_waiter_node_t [            1:0]                  candidate_node;
  bfa_waiter_node_t [            1:0]                  candidate_prev;
  node_set_t        [            1:0]                  candidate_before;
  node_set_t        [            1:0]                  candidate_after;
  node_set_t        [            1:0]                  candidate_retag;
  logic             [            1:0][NodeIdWidth-1:0] candidate_retag_to;
  logic             [            1:0]                  leader_moves;
  logic             [            1:0]                  runs_merge;
  logic                                                chosen;

  always_comb begin
    candidate[First] = unlink_first_node_i;
    candidate[Lowest] = unlink_lowest_node_i;
    candidate_node[First] = node_sets::pick(node_q, unlink_first_hit_i);
    candidate_node[Lowest] = node_sets::pick(node_q, unlink_lowest_i);

    for (int unsigned c = 0; c < 2; c++) begin
      for (int unsigned n = 0; n < NumNodes; n++) begin
        candidate_before[c][n] = linked[n] && node_q[n].next_valid &&
            node_q[n].next == candidate[c];
        candidate_after[c][n] = linked[n] && node_q[n].prev_valid && node_q[n].prev == candidate[c];
      end
      candidate_prev[c] = node_sets::pick(node_q, candidate_before[c]);

      // A run keeps the number of its first node: pass it on, or merge a later run into the
      // earlier one
      leader_moves[c] = candidate_node[c].reader && candidate_node[c].run == candidate[c] &&
          candidate_node[c].next_same_run;
      runs_merge[c] = !candidate_node[c].reader && candidate_node[c].prev_valid &&
          candidate_node[c].next_valid && candidate_node[c].next_reader && candidate_prev[c].reader;
      for (int unsigned n = 0; n < NumNodes; n++) begin
        candidate_retag[c][n] = node_q[n].reader &&
            (leader_moves[c] ? node_q[n].run == candidate[c] :
                               runs_merge[c] && node_q[n].run == candidate_node[c].next);
      end
      candidate_retag_to[c] = leader_moves[c] ? candidate_node[c].next : candidate_prev[c].run;
    end
  end

  always_comb begin
    chosen = unlink_first_i ? First[0] : Lowest[0];
    unlink_hit = unlink_hit_i & {NumNodes{unlink_valid_i}};
    gone = unlink_valid_i ? candidate_node[chosen] : '0;
    gone_prev = candidate_prev[chosen];
    before_gone = candidate_before[chosen] & {NumNodes{unlink_valid_i}};
    after_gone = candidate_after[chosen] & {NumNodes{unlink_valid_i}};
    retag_hit = candidate_retag[chosen] & {NumNodes{unlink_valid_i}};
    retag_to = candidate_retag_to[chosen];

    // The node behind an unlinked first node, as it will be in the next cycle: first itself,
    // and so the number of its run
    successor_hit_o = candidate_after[chosen];
    successor_o = node_sets::pick(node_q, candidate_after[chosen]);
    successor_o.prev_valid = 1'b0;
    successor_o.prev = '0;
    successor_o.run = gone.next;
  end

  assign gone_o = gone;

  // NODE UPDATE
  // Changes from grants and the unlinker never meet on one lock, and a node is beside at most
  // one cut on either side, so their pointer writes are merged by AND-OR instead of a chain of
  // selects. An insertion can meet a grant on its lock, and its pointer writes win because the
  // new node sits across the cut.
  node_set_t                     cut_ahead;  // the node is ahead of a cut
  node_set_t                     cut_behind;  // the node follows a cut
  bfa_queue_cut_t [NumNodes-1:0] ahead_cut;
  bfa_queue_cut_t [NumNodes-1:0] behind_cut;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      cut_ahead[n]  = 1'b0;
      cut_behind[n] = 1'b0;
      ahead_cut[n]  = '0;
      behind_cut[n] = '0;
      for (int unsigned k = 0; k < NumCuts; k++) begin
        if (cut_prior_hit_i[k][n]) begin
          cut_ahead[n] = 1'b1;
          ahead_cut[n] |= cut_i[k];
        end
        if (cut_i[k].valid && cut_i[k].following_valid &&
            cut_i[k].following == NodeIdWidth'(n)) begin
          cut_behind[n] = 1'b1;
          behind_cut[n] |= cut_i[k];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      node_d[n] = node_q[n];

      if (removed[n] || unlink_hit[n]) node_d[n].linked = 1'b0;

      if (cut_ahead[n] || before_gone[n]) begin
        node_d[n].next_valid = ahead_cut[n].following_valid || before_gone[n] && gone.next_valid;
        node_d[n].next = ahead_cut[n].following | gone.next & {NodeIdWidth{before_gone[n]}};
        node_d[n].next_level = ahead_cut[n].following_level |
            gone.next_level & {LevelWidth{before_gone[n]}};
        node_d[n].next_reader = ahead_cut[n].following_reader || before_gone[n] && gone.next_reader;
        node_d[n].next_same_run = before_gone[n] &&
            (gone.reader ? node_q[n].next_same_run && gone.next_same_run : runs_merge[chosen]);
      end
      if (cut_behind[n] || after_gone[n]) begin
        node_d[n].prev_valid = behind_cut[n].prior_valid || after_gone[n] && gone.prev_valid;
        node_d[n].prev = behind_cut[n].prior | gone.prev & {NodeIdWidth{after_gone[n]}};
      end

      if (retag_hit[n]) node_d[n].run = retag_to;
      if (moved_i[n]) node_d[n].lock = moved_mutex_i;

      if (insert_valid_i && prev_hit[n]) begin
        node_d[n].next_valid = 1'b1;
        node_d[n].next = lookup_i.node;
        node_d[n].next_level = lookup_i.level;
        node_d[n].next_reader = lookup_i.reader;
        node_d[n].next_same_run = join_run;
      end
      if (insert_valid_i && next_hit[n]) begin
        node_d[n].prev_valid = 1'b1;
        node_d[n].prev = lookup_i.node;
      end
      if (insert_valid_i && lookup_hit_i[n]) node_d[n] = fresh;
    end
  end

  // QUEUED LOCKS
  always_comb begin
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      logic emptied;
      emptied = unlink_valid_i && gone.lock == LockIdWidth'(lock) && !gone.prev_valid &&
          !gone.next_valid;
      for (int unsigned k = 0; k < NumCuts; k++) begin
        if (cut_i[k].valid && cut_i[k].lock == LockIdWidth'(lock) && !cut_i[k].prior_valid &&
            !cut_i[k].following_valid) begin
          emptied = 1'b1;
        end
      end
      queued_d[lock] = (insert_valid_i && lookup_i.lock == LockIdWidth'(lock)) ||
          (queued_q[lock] && !emptied);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned n = 0; n < NumNodes; n++) node_q[n] <= '0;
      queued_q <= '0;
    end else begin
      node_q   <= node_d;
      queued_q <= queued_d;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic             [NumNodes-1:0] node_sound;
  logic             [NumLocks-1:0] lock_sound;
  /* verilator lint_off UNUSEDSIGNAL */
  bfa_waiter_node_t                node;
  bfa_waiter_node_t                next;
  bfa_waiter_node_t                leader;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    int unsigned heads  [NumLocks];
    int unsigned tails  [NumLocks];
    int unsigned members[NumLocks];
    node = '0;
    next = '0;
    leader = '0;
    node_sound = '1;
    lock_sound = '1;
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      heads[lock]   = 0;
      tails[lock]   = 0;
      members[lock] = 0;
    end
    for (int unsigned n = 0; n < NumNodes; n++) begin
      node = node_q[n];
      if (node.linked) begin
        if (int'(node.lock) >= NumLocks) begin
          node_sound[n] = 1'b0;
        end else begin
          members[int'(node.lock)]++;
          if (!node.prev_valid) heads[int'(node.lock)]++;
          if (!node.next_valid) tails[int'(node.lock)]++;
        end
        if (node.next_valid) begin
          if (int'(node.next) >= NumNodes) begin
            node_sound[n] = 1'b0;
          end else begin
            next = node_q[int'(node.next)];
            if (!next.linked || !next.prev_valid || next.prev != NodeIdWidth'(n) ||
                next.lock != node.lock || next.level != node.next_level ||
                next.reader != node.next_reader ||
                node.next_same_run != (node.reader && next.reader && next.run == node.run)) begin
              node_sound[n] = 1'b0;
            end
          end
        end
        if (node.prev_valid) begin
          if (int'(node.prev) >= NumNodes) begin
            node_sound[n] = 1'b0;
          end else if (!node_q[int'(node.prev)].linked || !node_q[int'(node.prev)].next_valid ||
                       node_q[int'(node.prev)].next != NodeIdWidth'(n)) begin
            node_sound[n] = 1'b0;
          end
        end
        // A run is numbered by its first node, which is linked on the same lock
        if (node.reader) begin
          if (int'(node.run) >= NumNodes) begin
            node_sound[n] = 1'b0;
          end else begin
            leader = node_q[int'(node.run)];
            if (!leader.linked || !leader.reader || leader.run != node.run ||
                leader.lock != node.lock) begin
              node_sound[n] = 1'b0;
            end
            if ((node.run == NodeIdWidth'(n)) != (!node.prev_valid ||
                                                     !node_q[int'(node.prev)].next_same_run)) begin
              node_sound[n] = 1'b0;
            end
          end
        end
      end
    end
    // One head and one tail per queue, which with the links above rules out a node on two
    // queues and a cycle among queued nodes
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      lock_sound[lock] = queued_q[lock] == (members[lock] != 0) &&
          heads[lock] == (members[lock] != 0 ? 1 : 0) && tails[lock] == heads[lock];
    end
  end

  a_nodes_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &node_sound);

  a_locks_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &lock_sound);

  a_insert_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !insert_valid_i || !(|(node_sets::decode(
      lookup_i.node
  ) & linked)));

  a_unlink_choice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !unlink_valid_i || unlink_hit_i == (unlink_first_i ? unlink_first_hit_i : unlink_lowest_i));

  a_neighbours_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !unlink_valid_i || (after_gone == (node_sets::decode(
      gone.next
  ) & {NumNodes{gone.next_valid}}) && before_gone == (node_sets::decode(
      gone.prev
  ) & {NumNodes{gone.prev_valid}})));

  a_unlink_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !unlink_valid_i || |(unlink_hit & linked));

  a_cut_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (removed & ~linked) == '0);

  a_cut_unlink_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(removed & unlink_hit)));

  a_prior_by_pointer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prev_node == node_sets::pick(
      node_q, prev_hit
  ));

  a_fresh_by_pointer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fresh.prev_valid == |prev_hit && fresh.prev == encode(
      prev_hit
  ) && fresh.next_valid == |next_hit && fresh.next == encode(
      next_hit
  ));

  // The match of an insertion holds exactly the linked nodes of the lookup's lock, so the cut
  // chosen by its lock is the one that takes nodes of that queue
  node_set_t               lookup_lock_nodes;
  logic      [NumCuts-1:0] lookup_cut_meets;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      lookup_lock_nodes[n] = linked[n] && node_q[n].lock == lookup_i.lock;
    end
    for (int unsigned k = 0; k < NumCuts; k++) begin
      lookup_cut_meets[k] = |(cut_nodes_i[k] & match) ==
          (cut_i[k].valid && cut_i[k].lock == lookup_i.lock);
    end
  end

  a_match_on_lookup_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !insert_valid_i || (match == lookup_lock_nodes && &lookup_cut_meets));

  node_set_t removed_runs;
  node_set_t cut_prior;  // the node ahead of a cut
  node_set_t next_removed;  // the node behind goes with a cut

  always_comb begin
    removed_runs = '0;
    cut_prior = '0;
    for (int unsigned k = 0; k < NumCuts; k++) begin
      if (cut_run_i[k]) removed_runs |= cut_nodes_i[k];
      cut_prior |= cut_prior_hit_i[k];
    end
    for (int unsigned n = 0; n < NumNodes; n++) begin
      next_removed[n] = cut_prior[n] || removed_runs[n] && node_q[n].next_same_run;
    end
  end

  a_anchor_removed_by_nodes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    anchor_removed == |(anchor_hit & removed) &&
    follow_removed == (anchor_valid ? |(anchor_hit & next_removed) : |(head_hit & removed)));

  logic [NumNodes-1:0] sides_apart;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      int unsigned aheads;
      int unsigned behinds;
      aheads  = 0;
      behinds = 0;
      for (int unsigned k = 0; k < NumCuts; k++) begin
        if (cut_prior_hit_i[k][n]) aheads++;
        if (cut_i[k].valid && cut_i[k].following_valid && cut_i[k].following == NodeIdWidth'(n)) begin
          behinds++;
        end
      end
      sides_apart[n] = aheads <= 1 && behinds <= 1 && !(cut_ahead[n] && before_gone[n]) &&
          !(cut_behind[n] && after_gone[n]);
    end
  end

  a_cut_sides_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &sides_apart);

  a_live_by_runs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    live_o == |(match & ~removed_runs & ~expired_i));

  a_lookup_prior_by_pointer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_prior_hit == (node_sets::decode(
      lookup_cut.prior
  ) & {NumNodes{lookup_cut.prior_valid}}));

  a_follow_removed_by_pointer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) follow_removed == |(follow_hit & removed));

  a_busy_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q == '0 || busy_q == match_q);

  a_lookup_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !insert_valid_i || lookup_hit_i == node_sets::decode(
      lookup_i.node
  ));

  a_moved_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      moved_i
  ) && (moved_i & ~removed) == '0);

  a_insert_unlink_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(insert_valid_i && unlink_valid_i && gone.lock == lookup_i.lock));
`endif

endmodule
