// Walk visitors: S2 and the walkers, and the choice of a free walker for each new walk.
module bfa_lock_visitors
  import bfa_pkg::*;
  import bfa_lock_pkg::*;
#(
    parameter bfa_cfg_t    Cfg         = BfaDefaultCfg,
    parameter int unsigned NumNodes    = Cfg.num_threads + Cfg.peer_threads,
    parameter int unsigned NumVisitors = Cfg.num_walkers + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // New walks: a release or a move in S1, or an unlink that lets readers in
    input logic                        release_start_i,
    input bfa_walk_t                   release_walk_i,
    input logic                        move_start_i,
    input bfa_walk_t                   move_walk_i,
    input logic                        unlink_start_i,
    input bfa_walk_t                   unlink_walk_i,
    input logic      [LockIdWidth-1:0] s1_lock_i,
    input logic      [LockIdWidth-1:0] next_lock_i,

    input bfa_waiter_node_t [   NumNodes-1:0] nodes_i,
    input logic             [   NumNodes-1:0] expired_i,
    input logic             [   NumNodes-1:0] expiring_i,
    input logic             [NumVisitors-1:0] readers_leave_i,
    input logic                               peer_down_i,

    // S1 insertion in this cycle
    input logic                             insert_valid_i,
    input bfa_queue_insert_t                insert_i,
    input logic              [NumNodes-1:0] insert_prev_hit_i,
    input logic              [NumNodes-1:0] insert_next_hit_i,
    input bfa_waiter_node_t                 fresh_i,
    input logic                             fresh_expired_i,

    // Visits of this cycle
    output bfa_walk_t [NumVisitors-1:0] walks_o,
    output logic [NumVisitors-1:0] continues_o,
    output logic [NumVisitors-1:0] writer_grant_o,
    output logic [NumVisitors-1:0] reader_grant_o,
    output logic [NumVisitors-1:0] moved_o,
    output logic [NumVisitors-1:0] posted_o,
    output logic [NumVisitors-1:0][NumNodes-1:0] run_granted_o,
    output logic [NumNodes-1:0] granted_all_o,
    output bfa_queue_cut_t [NumVisitors-1:0] cuts_o,
    output logic [NumVisitors-1:0][NumNodes-1:0] cut_nodes_o,
    output logic [NumVisitors-1:0][NumNodes-1:0] cut_prior_hits_o,
    output bfa_waiter_node_t [NumVisitors-1:0] cut_priors_o,
    output logic [NumVisitors-1:0] visiting_o  // on next_lock_i
);

  localparam int unsigned NumWalkers = NumVisitors - 1;

  logic              [NumVisitors-1:0]               load_visitor;
  bfa_walk_t         [NumVisitors-1:0]               load_walk;
  bfa_walk_insert_t  [NumVisitors-1:0]               load_insert;
  bfa_walk_t         [NumVisitors-1:0]               walks;
  logic              [NumVisitors-1:0]               continues;
  logic              [NumVisitors-1:0][NumNodes-1:0] granted;
  // Only S2's next position is read here, as walkers keep their own
  /* verilator lint_off UNUSEDSIGNAL */
  bfa_walk_t         [NumVisitors-1:0]               next_walks;
  bfa_walk_insert_t  [NumVisitors-1:0]               next_inserts;
  /* verilator lint_on UNUSEDSIGNAL */

  // LAST CYCLE'S INSERTION
  // The walkers apply S1's insertion a cycle late, from these flops, so S1's decision reaches
  // none of the walk registers.
  bfa_queue_insert_t                                 inserted_insert_q;
  bfa_waiter_node_t                                  inserted_fresh_q;
  logic                                              inserted_fresh_expired_q;

  always_ff @(posedge clk_i) begin
    inserted_insert_q        <= insert_i;
    inserted_fresh_q         <= fresh_i;
    inserted_fresh_expired_q <= fresh_expired_i;
  end

  for (genvar v = 0; v < NumVisitors; v++) begin : g_visitor
    bfa_lock_walker #(
        .Cfg (Cfg),
        .Keep(v != 0)
    ) u_walker (
        .clk_i                   (clk_i),
        .rst_ni                  (rst_ni),
        .load_i                  (load_visitor[v]),
        .load_walk_i             (load_walk[v]),
        .load_insert_i           (load_insert[v]),
        .walk_o                  (walks[v]),
        .nodes_i                 (nodes_i),
        .expired_i               (expired_i),
        .expiring_i              (expiring_i),
        .readers_leave_i         (readers_leave_i[v]),
        .peer_down_i             (peer_down_i),
        .insert_i                (insert_i),
        .insert_prev_hit_i       (insert_prev_hit_i),
        .insert_next_hit_i       (insert_next_hit_i),
        .insert_valid_i          (insert_valid_i),
        .inserted_insert_i       (inserted_insert_q),
        .inserted_fresh_i        (inserted_fresh_q),
        .inserted_fresh_expired_i(inserted_fresh_expired_q),
        .continues_o             (continues[v]),
        .next_walk_o             (next_walks[v]),
        .next_insert_o           (next_inserts[v]),
        .writer_grant_o          (writer_grant_o[v]),
        .reader_grant_o          (reader_grant_o[v]),
        .moved_o                 (moved_o[v]),
        .posted_o                (posted_o[v]),
        .granted_o               (granted[v]),
        .run_granted_o           (run_granted_o[v]),
        .cut_o                   (cuts_o[v]),
        .cut_nodes_o             (cut_nodes_o[v]),
        .cut_prior_hit_o         (cut_prior_hits_o[v]),
        .cut_prior_o             (cut_priors_o[v])
    );
  end

  assign walks_o = walks;
  assign continues_o = continues;

  always_comb begin
    granted_all_o = '0;
    for (int unsigned v = 0; v < NumVisitors; v++) granted_all_o |= granted[v];
  end

  // WALKER ALLOCATION
  // A walk leaving S2 takes the lowest free walker, an unlink start the highest.
  logic [NumWalkers-1:0] walker_free;
  logic [NumWalkers-1:0] pass_pick;
  logic [NumWalkers-1:0] start_pick;

  always_comb begin
    logic seen_low;
    logic seen_high;
    for (int unsigned w = 0; w < NumWalkers; w++) walker_free[w] = !walks[w+1].valid;
    seen_low  = 1'b0;
    seen_high = 1'b0;
    for (int unsigned w = 0; w < NumWalkers; w++) begin
      pass_pick[w] = walker_free[w] && !seen_low;
      seen_low = seen_low || walker_free[w];
      start_pick[NumWalkers-1-w] = walker_free[NumWalkers-1-w] && !seen_high;
      seen_high = seen_high || walker_free[NumWalkers-1-w];
    end

    // A new walk has no insertion to apply, because S1 is releasing or signalling that lock or,
    // for an unlink, works on another lock. S2 loads in every cycle and its start is an AND-OR
    // of the two walks, so the late starts of S1 meet one gate before the walk register.
    load_visitor[0] = 1'b1;
    load_walk[0] = (release_walk_i & {$bits(bfa_walk_t) {release_start_i}}) |
        (move_walk_i & {$bits(bfa_walk_t) {move_start_i}});
    load_insert[0] = '0;
    for (int unsigned w = 0; w < NumWalkers; w++) begin
      load_visitor[w+1] = (continues[0] && pass_pick[w]) || (unlink_start_i && start_pick[w]);
      load_walk[w+1] = (continues[0] && pass_pick[w]) ? next_walks[0] : unlink_walk_i;
      load_insert[w+1] = (continues[0] && pass_pick[w]) ? next_inserts[0] : '0;
    end
  end

  // Which visitors will walk the next lock in the next cycle. The lock compares come first and
  // the late choices of S1 and the allocation last, which keeps them out of S1.
  always_comb begin
    visiting_o[0] = (release_start_i || move_start_i) && s1_lock_i == next_lock_i;
    for (int unsigned w = 0; w < NumWalkers; w++) begin
      if (continues[0] && pass_pick[w]) begin
        visiting_o[w+1] = walks[0].lock == next_lock_i;
      end else if (unlink_start_i && start_pick[w]) begin
        visiting_o[w+1] = unlink_walk_i.lock == next_lock_i;
      end else begin
        visiting_o[w+1] = continues[w+1] && walks[w+1].lock == next_lock_i;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic                   visitors_apart;
  logic [NumVisitors-1:0] move_walks;
  logic [   NumNodes-1:0] moved_nodes;

  always_comb begin
    moved_nodes = '0;
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      move_walks[v] = walks[v].valid && walks[v].move;
      if (moved_o[v]) moved_nodes |= cut_nodes_o[v];
    end
  end

  always_comb begin
    visitors_apart = 1'b1;
    for (int unsigned first = 0; first < NumVisitors; first++) begin
      for (int unsigned second = first + 1; second < NumVisitors; second++) begin
        if (walks[first].valid && walks[second].valid && walks[first].lock == walks[second].lock)
        begin
          visitors_apart = 1'b0;
        end
      end
    end
  end

  a_one_visitor_per_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) visitors_apart);

  a_walker_for_s2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !continues[0] || |walker_free);

  // A move is in progress from its start in S1 through its last visit
  a_one_move :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({move_start_i, move_walks}));

  a_one_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(release_start_i && move_start_i));

  a_start_kinds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!release_start_i || !release_walk_i.move) && (!move_start_i || move_walk_i.move));

  a_moved_not_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (moved_nodes & granted_all_o) == '0);

  a_walker_for_unlink :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !unlink_start_i || (continues[0] ? $countones(
      walker_free
  ) >= 2 : |walker_free));
`endif

endmodule
