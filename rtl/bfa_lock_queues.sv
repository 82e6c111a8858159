// Lock engine queues: the waiter pool, the walks over it and their grant wakes.
module bfa_lock_queues
  import bfa_pkg::*;
  import bfa_lock_pkg::*;
#(
    parameter bfa_cfg_t    Cfg         = BfaDefaultCfg,
    parameter int unsigned NumNodes    = Cfg.num_threads + Cfg.peer_threads,
    parameter int unsigned NumVisitors = Cfg.num_walkers + 1
) (
    input logic clk_i,
    input logic rst_ni,

    output bfa_waiter_node_t [     NumNodes-1:0] nodes_o,
    output logic             [Cfg.num_locks-1:0] queued_o,
    input  logic             [     NumNodes-1:0] expired_i,
    input  logic             [     NumNodes-1:0] expiring_i,
    input  logic                                 peer_down_i,

    // Lock of the next S1, as the waiter pool matches it
    input logic [LockIdWidth-1:0] next_lock_i,
    input logic                   next_local_i,
    input logic [LockIdWidth-1:0] second_lock_i,
    input logic                   second_select_i,
    input logic                   advance_i,

    // S1 lookup and insertion
    input  logic              [LockIdWidth-1:0] s1_lock_i,
    input  logic              [   NumNodes-1:0] s1_thread_i,      // node, one-hot
    input  bfa_queue_insert_t                   lookup_i,
    input  logic                                insert_valid_i,
    input  logic                                fresh_expired_i,
    output logic              [   NumNodes-1:0] s1_busy_o,
    output logic                                head_valid_o,
    output logic              [   NumNodes-1:0] head_hit_o,
    output logic              [NodeIdWidth-1:0] head_o,
    output bfa_waiter_node_t                    head_node_o,
    output logic                                linked_o,
    output logic                                live_o,
    output logic              [NodeIdWidth-1:0] tail_o,

    // S1 results that reach the node flags and the visitors
    input logic      [NumVisitors-1:0] s1_visited_i,
    input logic                        s1_refresh_i,
    input logic                        s1_readers_i,
    input logic                        s1_clear_i,
    input logic                        release_start_i,
    input bfa_walk_t                   release_walk_i,
    input logic                        move_start_i,
    input bfa_walk_t                   move_walk_i,
    input logic      [NumVisitors-1:0] readers_leave_i,

    // Moved node in the requeue slot
    input logic [   NumNodes-1:0] moved_nodes_i,
    input logic [LockIdWidth-1:0] moved_mutex_i,
    input logic [   NumNodes-1:0] requeue_granted_i,

    // Unlinker's choice
    input logic                   unlink_valid_i,
    input logic                   unlink_first_i,
    input logic [NodeIdWidth-1:0] unlink_first_node_i,
    input logic [   NumNodes-1:0] unlink_first_hit_i,
    input logic [   NumNodes-1:0] unlink_lowest_i,
    input logic [NodeIdWidth-1:0] unlink_lowest_node_i,
    input logic [   NumNodes-1:0] unlink_hit_i,

    // Visits of this cycle
    output bfa_walk_t [NumVisitors-1:0]               walks_o,
    output logic      [NumVisitors-1:0]               continues_o,
    output logic      [NumVisitors-1:0]               writer_grant_o,
    output logic      [NumVisitors-1:0]               reader_grant_o,
    output logic      [NumVisitors-1:0]               moved_o,
    output logic      [NumVisitors-1:0]               posted_o,
    output logic      [NumVisitors-1:0][NumNodes-1:0] run_granted_o,
    output logic      [   NumNodes-1:0]               granted_all_o,
    output logic      [NumVisitors-1:0][NumNodes-1:0] cut_nodes_o,
    output logic      [NumVisitors-1:0]               visiting_o,      // on next_lock_i

    output logic [NumNodes-1:0] node_readers_o,
    output logic [NumNodes-1:0] node_walked_o,
    output logic [NumNodes-1:0] grant_wake_o
);

  typedef logic [NumNodes-1:0] node_set_t;

  // VISITS
  bfa_waiter_node_t [   NumNodes-1:0]               nodes;
  bfa_walk_t        [NumVisitors-1:0]               walks;
  logic             [NumVisitors-1:0]               continues;
  logic             [NumVisitors-1:0]               reader_grant;
  logic             [NumVisitors-1:0][NumNodes-1:0] cut_nodes;
  bfa_queue_cut_t   [NumVisitors-1:0]               cuts;
  logic             [NumVisitors-1:0][NumNodes-1:0] cut_prior_hits;
  bfa_waiter_node_t [NumVisitors-1:0]               cut_priors;
  node_set_t                                        granted_all;
  node_set_t                                        s1_match;
  node_set_t                                        walk_prev_hit;
  node_set_t                                        walk_next_hit;
  bfa_waiter_node_t                                 walk_fresh;
  logic                                             unlink_start;
  bfa_walk_t                                        unlink_walk;
  node_set_t                                        successor_hit;
  bfa_waiter_node_t                                 successor;
  // Only a few fields of the unlinked node are read here
  /* verilator lint_off UNUSEDSIGNAL */
  bfa_waiter_node_t                                 gone;
  /* verilator lint_on UNUSEDSIGNAL */

  assign nodes_o        = nodes;
  assign walks_o        = walks;
  assign continues_o    = continues;
  assign reader_grant_o = reader_grant;
  assign cut_nodes_o    = cut_nodes;
  assign granted_all_o  = granted_all;

  // WAITER POOL
  bfa_waiter_pool #(
      .Cfg    (Cfg),
      .NumCuts(NumVisitors)
  ) u_waiter_pool (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .nodes_o             (nodes),
      .queued_o            (queued_o),
      .expired_i           (expired_i),
      .next_lock_i         (next_lock_i),
      .second_lock_i       (second_lock_i),
      .second_select_i     (second_select_i),
      .advance_i           (advance_i),
      .next_local_i        (next_local_i),
      .lookup_i            (lookup_i),
      .lookup_hit_i        (s1_thread_i),
      .lookup_match_o      (s1_match),
      .lookup_busy_o       (s1_busy_o),
      .insert_valid_i      (insert_valid_i),
      .head_valid_o        (head_valid_o),
      .head_hit_o          (head_hit_o),
      .head_o              (head_o),
      .head_node_o         (head_node_o),
      .linked_o            (linked_o),
      .live_o              (live_o),
      .tail_o              (tail_o),
      .walk_prev_hit_o     (walk_prev_hit),
      .walk_next_hit_o     (walk_next_hit),
      .walk_fresh_o        (walk_fresh),
      .cut_i               (cuts),
      .cut_nodes_i         (cut_nodes),
      .cut_run_i           (reader_grant),
      .cut_prior_hit_i     (cut_prior_hits),
      .cut_prior_i         (cut_priors),
      .cut_walk_i          (walks),
      .moved_i             (moved_nodes_i),
      .moved_mutex_i       (moved_mutex_i),
      .unlink_valid_i      (unlink_valid_i),
      .unlink_first_i      (unlink_first_i),
      .unlink_first_node_i (unlink_first_node_i),
      .unlink_first_hit_i  (unlink_first_hit_i),
      .unlink_lowest_i     (unlink_lowest_i),
      .unlink_lowest_node_i(unlink_lowest_node_i),
      .unlink_hit_i        (unlink_hit_i),
      .gone_o              (gone),
      .successor_hit_o     (successor_hit),
      .successor_o         (successor)
  );

  // NODE FLAGS
  bfa_lock_node_flags #(
      .Cfg        (Cfg),
      .NumVisitors(NumVisitors)
  ) u_node_flags (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .nodes_i           (nodes),
      .expired_i         (expired_i),
      .expiring_i        (expiring_i),
      .walks_i           (walks),
      .reader_grant_i    (reader_grant),
      .continues_i       (continues),
      .s1_match_i        (s1_match),
      .s1_thread_i       (s1_thread_i),
      .s1_visited_i      (s1_visited_i),
      .s1_refresh_i      (s1_refresh_i),
      .s1_readers_i      (s1_readers_i),
      .s1_clear_i        (s1_clear_i),
      .insert_valid_i    (insert_valid_i),
      .s1_walk_start_i   (release_start_i || move_start_i),
      .unlink_valid_i    (unlink_valid_i),
      .unlink_first_i    (unlink_first_i),
      .unlink_first_hit_i(unlink_first_hit_i),
      .unlink_lowest_i   (unlink_lowest_i),
      .gone_i            (gone),
      .successor_hit_i   (successor_hit),
      .successor_i       (successor),
      .unlink_start_o    (unlink_start),
      .unlink_walk_o     (unlink_walk),
      .node_readers_o    (node_readers_o),
      .node_walked_o     (node_walked_o)
  );

  // VISITORS
  bfa_lock_visitors #(
      .Cfg        (Cfg),
      .NumVisitors(NumVisitors)
  ) u_visitors (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .release_start_i  (release_start_i),
      .release_walk_i   (release_walk_i),
      .move_start_i     (move_start_i),
      .move_walk_i      (move_walk_i),
      .unlink_start_i   (unlink_start),
      .unlink_walk_i    (unlink_walk),
      .s1_lock_i        (s1_lock_i),
      .next_lock_i      (next_lock_i),
      .nodes_i          (nodes),
      .expired_i        (expired_i),
      .expiring_i       (expiring_i),
      .readers_leave_i  (readers_leave_i),
      .peer_down_i      (peer_down_i),
      .insert_valid_i   (insert_valid_i),
      .insert_i         (lookup_i),
      .insert_prev_hit_i(walk_prev_hit),
      .insert_next_hit_i(walk_next_hit),
      .fresh_i          (walk_fresh),
      .fresh_expired_i  (fresh_expired_i),
      .walks_o          (walks),
      .continues_o      (continues),
      .writer_grant_o   (writer_grant_o),
      .reader_grant_o   (reader_grant),
      .moved_o          (moved_o),
      .posted_o         (posted_o),
      .run_granted_o    (run_granted_o),
      .granted_all_o    (granted_all),
      .cuts_o           (cuts),
      .cut_nodes_o      (cut_nodes),
      .cut_prior_hits_o (cut_prior_hits),
      .cut_priors_o     (cut_priors),
      .visiting_o       (visiting_o)
  );

  // WAKES
  node_set_t grant_wake_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_wake_q <= '0;
    end else begin
      grant_wake_q <= granted_all | requeue_granted_i;
    end
  end

  assign grant_wake_o = grant_wake_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  node_set_t linked;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) linked[n] = nodes[n].linked;
  end

  a_visits_grant_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (granted_all & ~linked) == '0);

  a_wake_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(grant_wake_o));
`endif

endmodule
