// Per-node copies of lock state for the unlinker, and the walks that an unlink starts.
module bfa_lock_node_flags
  import bfa_pkg::*;
  import bfa_lock_pkg::*;
#(
    parameter bfa_cfg_t    Cfg         = BfaDefaultCfg,
    parameter int unsigned NumNodes    = Cfg.num_threads + Cfg.peer_threads,
    parameter int unsigned NumVisitors = Cfg.num_walkers + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input bfa_waiter_node_t [NumNodes-1:0] nodes_i,
    input logic             [NumNodes-1:0] expired_i,
    input logic             [NumNodes-1:0] expiring_i,

    // Visits of this cycle
    input bfa_walk_t [NumVisitors-1:0] walks_i,
    input logic      [NumVisitors-1:0] reader_grant_i,
    input logic      [NumVisitors-1:0] continues_i,

    // S1: its lock's nodes, its thread and what it leaves behind
    input logic [   NumNodes-1:0] s1_match_i,
    input logic [   NumNodes-1:0] s1_thread_i,
    input logic [NumVisitors-1:0] s1_visited_i,    // visitors on S1's lock
    input logic                   s1_refresh_i,    // S1 read its own lock's readers
    input logic                   s1_readers_i,    // readers hold that lock after S1
    input logic                   s1_clear_i,      // a step or requeue queues the thread
    input logic                   insert_valid_i,
    input logic                   s1_walk_start_i, // S1 starts a hand-off or a move

    // Unlinker
    input logic unlink_valid_i,
    input logic unlink_first_i,
    input logic [NumNodes-1:0] unlink_first_hit_i,
    input logic [NumNodes-1:0] unlink_lowest_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input bfa_waiter_node_t gone_i,  // only its lock and next are read
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumNodes-1:0] successor_hit_i,
    input bfa_waiter_node_t successor_i,
    output logic unlink_start_o,
    output bfa_walk_t unlink_walk_o,

    output logic [NumNodes-1:0] node_readers_o,  // readers hold the node's lock
    output logic [NumNodes-1:0] node_walked_o    // the node's lock has a walk
);

  typedef logic [NumNodes-1:0] node_set_t;

  // LOCKS HELD BY READERS, PER NODE
  // Each node keeps whether readers hold its lock, so the unlinker needs no 256-way read. A
  // mutex or condition variable never has readers, so a step or requeue writes zero.
  node_set_t node_readers_q;
  node_set_t node_readers_d;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      node_readers_d[n] = node_readers_q[n];
      for (int unsigned v = 0; v < NumVisitors; v++) begin
        if (reader_grant_i[v] && walks_i[v].lock == nodes_i[n].lock) node_readers_d[n] = 1'b1;
      end
      if (s1_refresh_i && (s1_match_i[n] || (s1_thread_i[n] && insert_valid_i))) begin
        node_readers_d[n] = s1_readers_i;
      end
      if (s1_clear_i && s1_thread_i[n] && insert_valid_i) node_readers_d[n] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_readers_q <= '0;
    end else begin
      node_readers_q <= node_readers_d;
    end
  end

  assign node_readers_o = node_readers_q;

  // UNLINK STARTS
  // Removing the first node of a lock that readers hold, with a reader behind it, starts a
  // hand-off whose first visit is in the next cycle.
  node_set_t starts_walk;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      starts_walk[n] = !nodes_i[n].prev_valid && nodes_i[n].next_valid &&
          nodes_i[n].next_reader && node_readers_q[n];
    end
    unlink_start_o = unlink_valid_i &&
        (unlink_first_i ? |(unlink_first_hit_i & starts_walk) : |(unlink_lowest_i & starts_walk));

    unlink_walk_o = '0;
    unlink_walk_o.valid = 1'b1;
    unlink_walk_o.lock = gone_i.lock;
    unlink_walk_o.node = gone_i.next;
    unlink_walk_o.state = successor_i;
    unlink_walk_o.expired = |(successor_hit_i & (expired_i | expiring_i));
    unlink_walk_o.readers = 1'b1;
  end

  // WALKED LOCKS, PER NODE
  // Which nodes' locks the visitors will walk in the next cycle, so the unlinker compares no
  // locks of its own. A node queued now is on the lock of S1.
  node_set_t node_walked_q;
  node_set_t node_walked_d;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if (insert_valid_i && s1_thread_i[n]) begin
        node_walked_d[n] = |(s1_visited_i & continues_i);
      end else begin
        node_walked_d[n] = (s1_walk_start_i && s1_match_i[n]) ||
            (unlink_start_o && gone_i.lock == nodes_i[n].lock);
        for (int unsigned v = 0; v < NumVisitors; v++) begin
          if (continues_i[v] && walks_i[v].lock == nodes_i[n].lock) node_walked_d[n] = 1'b1;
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

  assign node_walked_o = node_walked_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_unlink_start_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !unlink_start_o || $onehot(
      unlink_first_i ? unlink_first_hit_i : unlink_lowest_i
  ));

  a_refresh_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s1_refresh_i && s1_clear_i));
`endif

endmodule
