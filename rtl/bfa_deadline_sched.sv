// Deadline comparators, timeout wakes and the background unlinker.
module bfa_deadline_sched
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDefaultCfg,
    parameter int unsigned NumNodes = Cfg.num_threads + Cfg.peer_threads
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [TimeWidth-1:0] timebase_i,

    input logic [NumNodes-1:0] linked_i,
    input logic [NumNodes-1:0] transit_i,  // moved, not yet on the mutex
    input logic [NumNodes-1:0] granted_i,

    // Home clean-up: every peer node counts as expired and makes no timeout wake
    input logic peer_down_i,

    // Deadline check at acceptance, for S1, and insertion at S1
    input  logic [  TimeWidth-1:0] next_deadline_i,
    input  logic                   advance_i,
    input  logic [  TimeWidth-1:0] check_deadline_i,
    output logic                   reached_o,
    output logic                   close_o,
    input  logic                   insert_valid_i,
    input  logic [NodeIdWidth-1:0] insert_node_i,

    // Second S1 cycle of a WAIT, which queues whatever the deadline
    input logic step_i,
    input logic insert_step_i,

    output logic [NumNodes-1:0] expired_o,
    output logic [NumNodes-1:0] expiring_o,
    output logic [NumNodes-1:0] timeout_wake_o,

    // Unlinker, kept off the locks that S1, S2 and the walkers change in this cycle
    input  logic [   NumNodes-1:0] busy_nodes_i,
    input  logic                   pause_i,
    input  logic                   first_valid_i,
    input  logic [NodeIdWidth-1:0] first_node_i,
    input  logic [   NumNodes-1:0] first_hit_i,
    output logic                   unlink_valid_o,
    output logic                   unlink_first_o,
    output logic [   NumNodes-1:0] unlink_lowest_o,
    output logic [NodeIdWidth-1:0] unlink_lowest_node_o,
    output logic [   NumNodes-1:0] unlink_hit_o
);

  localparam int unsigned NumThreads = Cfg.num_threads;
  localparam int unsigned PeerThreads = NumNodes - NumThreads;

  typedef logic [NumNodes-1:0] node_set_t;

  // PEER NODES DROPPED
  node_set_t dropped;

  if (PeerThreads != 0) begin : g_dropped
    assign dropped = {{PeerThreads{peer_down_i}}, {NumThreads{1'b0}}};
  end else begin : g_none_dropped
    logic unused_down;
    assign unused_down = peer_down_i;
    assign dropped = '0;
  end

  // LOOK-AHEAD TIMEBASE
  // The timebase is registered on entry. time_q lags it by one cycle, so time_q + 3 is the
  // timebase of the next cycle plus one and stands for the S1 check made at acceptance. Its
  // registered copy leads the timebase by one, so an equal compare registered this cycle marks a
  // node expired in the cycle in which the timebase reaches its deadline.
  logic [TimeWidth-1:0] time_q;
  logic [TimeWidth-1:0] reference;
  logic [TimeWidth-1:0] ahead_q;

  assign reference = time_q + TimeWidth'(3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q  <= '0;
      ahead_q <= '0;
    end else begin
      time_q  <= timebase_i;
      ahead_q <= reference;
    end
  end

  // S1 CHECK
  // Compared at acceptance against the timebase of S1, reached means the deadline is not after
  // it. A deadline one cycle after S1 would miss its comparator, so such a node is written
  // expired.
  logic timed;
  logic reached_q;
  logic close_q;
  logic close;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reached_q <= 1'b0;
      close_q   <= 1'b0;
    end else if (advance_i) begin
      reached_q <= next_deadline_i != NoDeadline && next_deadline_i < reference;
      close_q   <= next_deadline_i != NoDeadline && next_deadline_i == reference;
    end
  end

  // A WAIT's second cycle comes one cycle after the check made at acceptance. A deadline that
  // the timebase reaches in that cycle is queued expired and wakes in the next cycle, because its
  // comparator has already passed.
  logic step_reached_q;
  logic step_close_q;
  logic late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_reached_q <= 1'b0;
      step_close_q   <= 1'b0;
    end else if (step_i) begin
      step_reached_q <= close_q;
      step_close_q   <= timed && check_deadline_i == reference;
    end
  end

  assign timed = check_deadline_i != NoDeadline;
  assign reached_o = reached_q;
  assign close = insert_step_i ? step_close_q || step_reached_q : close_q;
  assign late = insert_step_i && step_reached_q;

  // COMPARATORS
  logic      [NumNodes-1:0][TimeWidth-1:0] deadline_q;
  node_set_t                               timed_q;
  node_set_t                               expired_q;
  node_set_t                               newly_expired_q;
  node_set_t                               wake_q;
  node_set_t                               insert_hit;
  node_set_t                               due;
  node_set_t                               hit;

  // A node granted in the cycle before its deadline is not expired
  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      insert_hit[n] = insert_valid_i && insert_node_i == NodeIdWidth'(n);
      due[n] = (linked_i[n] || transit_i[n]) && timed_q[n] && !expired_q[n] &&
          deadline_q[n] == ahead_q;
      hit[n] = due[n] && !granted_i[n];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if (insert_hit[n]) deadline_q[n] <= check_deadline_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timed_q         <= '0;
      expired_q       <= '0;
      newly_expired_q <= '0;
      wake_q          <= '0;
    end else begin
      for (int unsigned n = 0; n < NumNodes; n++) begin
        if (insert_hit[n]) begin
          timed_q[n]    <= timed;
          expired_q[n]  <= close;
          newly_expired_q[n] <= close && !late && !dropped[n];
          wake_q[n] <= (newly_expired_q[n] || late) && !dropped[n];
        end else begin
          expired_q[n] <= expired_q[n] || hit[n];
          newly_expired_q[n] <= hit[n] && !dropped[n];
          wake_q[n] <= newly_expired_q[n] && !dropped[n];
        end
      end
    end
  end

  assign expired_o = expired_q | dropped;
  assign expiring_o = due;
  assign close_o = close;
  assign timeout_wake_o = wake_q & ~dropped;

  // UNLINKER
  // The lowest candidate comes from flops alone. The node of an acquire held at S0 is chosen
  // late, so its one-hot select arrives from the lock engine already decoded.
  node_set_t                   eligible;
  node_set_t                   lowest;
  logic      [NodeIdWidth-1:0] lowest_node;
  logic                        first_hit;
  logic      [NodeIdWidth-1:0] unlink_node;

  // The lowest candidate is found through a prefix OR of log depth, because a ripple through
  // 128 nodes does not fit the cycle ahead of the pointer updates that depend on it.
  localparam int unsigned PrefixSteps = $clog2(NumNodes);

  node_set_t below;  // a lower node is a candidate
  node_set_t prefix                                                       [PrefixSteps+1];
  node_set_t lowest_any;
  logic      peer_first;  // a peer candidate goes first during a clean-up

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      eligible[n] = linked_i[n] && (expired_q[n] || dropped[n]) && !busy_nodes_i[n];
    end

    prefix[0] = eligible;
    for (int unsigned step = 0; step < PrefixSteps; step++) begin
      for (int unsigned n = 0; n < NumNodes; n++) begin
        prefix[step+1][n] = prefix[step][n];
        if (n >= (1 << step)) prefix[step+1][n] = prefix[step][n] || prefix[step][n-(1<<step)];
      end
    end
    below = prefix[PrefixSteps] << 1;
    lowest_any = eligible & ~below;
  end

  // The peer half has a prefix of its own, so the choice between the halves comes after both
  if (PeerThreads != 0) begin : g_peer_first
    localparam int unsigned PeerSteps = $clog2(PeerThreads);

    logic [PeerThreads-1:0] peer_eligible;
    logic [PeerThreads-1:0] peer_prefix[PeerSteps+1];
    logic [PeerThreads-1:0] peer_lowest;

    always_comb begin
      peer_eligible  = eligible[NumNodes-1:NumThreads];
      peer_prefix[0] = peer_eligible;
      for (int unsigned step = 0; step < PeerSteps; step++) begin
        for (int unsigned t = 0; t < PeerThreads; t++) begin
          peer_prefix[step+1][t] = peer_prefix[step][t];
          if (t >= (1 << step)) begin
            peer_prefix[step+1][t] = peer_prefix[step][t] || peer_prefix[step][t-(1<<step)];
          end
        end
      end
      peer_lowest = peer_eligible & ~(peer_prefix[PeerSteps] << 1);
    end

    assign peer_first = peer_down_i && |peer_eligible;
    assign lowest = peer_first ? {peer_lowest, {NumThreads{1'b0}}} : lowest_any;
  end else begin : g_lowest
    assign peer_first = 1'b0;
    assign lowest = lowest_any;
  end

  // LOWEST NUMBER
  // The number of the lowest candidate comes from a tree of its own beside the prefix, so the
  // pointer compares in the waiter pool need not wait for the one-hot to be encoded.
  localparam int unsigned LocalSteps = NumThreads > 1 ? $clog2(NumThreads) : 1;
  localparam int unsigned LocalWidth = 1 << LocalSteps;

  logic                   local_any;
  logic [NodeIdWidth-1:0] local_node;

  always_comb begin
    logic [LocalWidth-1:0]                  valid;
    logic [LocalWidth-1:0][NodeIdWidth-1:0] index;
    valid = '0;
    index = '0;
    for (int unsigned n = 0; n < NumThreads; n++) begin
      valid[n] = eligible[n];
      index[n] = NodeIdWidth'(n);
    end
    for (int unsigned step = 0; step < LocalSteps; step++) begin
      for (int unsigned pair = 0; pair < (LocalWidth >> (step + 1)); pair++) begin
        index[pair] = valid[2*pair] ? index[2*pair] : index[2*pair+1];
        valid[pair] = valid[2*pair] || valid[2*pair+1];
      end
    end
    local_any  = valid[0];
    local_node = index[0];
  end

  if (PeerThreads != 0) begin : g_peer_number
    localparam int unsigned PeerSteps = PeerThreads > 1 ? $clog2(PeerThreads) : 1;
    localparam int unsigned PeerWidth = 1 << PeerSteps;

    logic                   peer_any;
    logic [NodeIdWidth-1:0] peer_node;

    always_comb begin
      logic [PeerWidth-1:0]                  valid;
      logic [PeerWidth-1:0][NodeIdWidth-1:0] index;
      valid = '0;
      index = '0;
      for (int unsigned t = 0; t < PeerThreads; t++) begin
        valid[t] = eligible[NumThreads+t];
        index[t] = NodeIdWidth'(NumThreads + t);
      end
      for (int unsigned step = 0; step < PeerSteps; step++) begin
        for (int unsigned pair = 0; pair < (PeerWidth >> (step + 1)); pair++) begin
          index[pair] = valid[2*pair] ? index[2*pair] : index[2*pair+1];
          valid[pair] = valid[2*pair] || valid[2*pair+1];
        end
      end
      peer_any  = valid[0];
      peer_node = index[0];
    end

    always_comb begin
      if (peer_first || !local_any) begin
        lowest_node = peer_any ? peer_node : '0;
      end else begin
        lowest_node = local_node;
      end
    end
  end else begin : g_local_number
    assign lowest_node = local_any ? local_node : '0;
  end

  assign first_hit = first_valid_i && |(first_hit_i & eligible) && !peer_first;

  assign unlink_valid_o = !pause_i && |eligible;
  assign unlink_first_o = first_hit;
  assign unlink_lowest_o = lowest;
  assign unlink_lowest_node_o = lowest_node;
  assign unlink_node = first_hit ? first_node_i : lowest_node;
  assign unlink_hit_o = first_hit ? first_hit_i : lowest;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_granted_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (granted_i & expired_q) == '0);

  a_granted_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (granted_i & ~linked_i & ~transit_i) == '0);

  a_insert_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (insert_hit & (linked_i | transit_i)) == '0);

  a_transit_unlinked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (transit_i & linked_i) == '0);

  a_wake_after_expiry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wake_q & ~expired_q) == '0);

  a_first_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !first_valid_i || first_hit_i == node_set_t'(1) << first_node_i);

  logic [NodeIdWidth-1:0] lowest_encoded;

  always_comb begin
    lowest_encoded = '0;
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if (lowest[n]) lowest_encoded |= NodeIdWidth'(n);
    end
  end

  a_lowest_number :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lowest_node == lowest_encoded);

  a_lowest_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      lowest
  ) && (lowest != '0) == (eligible != '0) && (peer_first || ((lowest - 1'b1) & eligible) == '0));

  a_peer_candidate_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(peer_down_i && |(eligible & dropped)) || (unlink_hit_o & ~dropped) == '0);

  a_no_peer_timeout_while_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (timeout_wake_o & dropped) == '0);

  a_unlink_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !unlink_valid_o || |(eligible & (node_set_t'(1) << unlink_node)));

  a_ahead_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(ahead_q));

  // The look-ahead copies hold only while the timebase counts by one and does not wrap, since
  // the compares are unsigned. The check starts once time_q has been loaded, because a reset
  // pulse that falls between two edges clears time_q without being sampled.
  logic time_loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) time_loaded_q <= 1'b0;
    else time_loaded_q <= 1'b1;
  end

  a_timebase_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    time_loaded_q |-> timebase_i == time_q + TimeWidth'(1) && timebase_i != '0);
`endif

endmodule
