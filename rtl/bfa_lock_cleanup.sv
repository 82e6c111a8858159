// Home clean-up after the peer die's reset: its start and end, and the revoke slot.
module bfa_lock_cleanup
  import bfa_pkg::*;
  import bfa_lock_pkg::*;
#(
    parameter bfa_cfg_t    Cfg         = BfaDualDieCfg,
    parameter int unsigned NumNodes    = Cfg.num_threads + Cfg.peer_threads,
    parameter int unsigned NumPeerBits = Cfg.peer_threads == 0 ? 1 : Cfg.peer_threads
) (
    input logic clk_i,
    input logic rst_ni,

    input logic peer_down_i,
    input logic s1_peer_i,    // S1 holds a forwarded command, in either cycle of a WAIT
    input logic s1_revoke_i,

    // Peer nodes queued, or moved and not yet queued on the mutex
    input logic [NumPeerBits-1:0] linked_i,
    input logic [NumPeerBits-1:0] transit_i,

    // Holds of peer nodes in the lock table
    input  logic [Cfg.num_locks-1:0] peer_holds_i,
    output logic [  LockIdWidth-1:0] read_lock_o,
    input  logic                     holder_valid_i,
    input  logic [  NodeIdWidth-1:0] holder_i,
    input  logic [  NumPeerBits-1:0] readers_i,

    // Revoke slot at S0
    output logic        revoke_valid_o,
    output bfa_revoke_t revoke_o,
    input  logic        revoke_ready_i,
    input  logic        revoke_take_i,

    output logic cleanup_start_o,
    output logic cleanup_done_o
);

  localparam int unsigned NumLocks = Cfg.num_locks;
  localparam int unsigned NumThreads = Cfg.num_threads;
  localparam int unsigned PeerThreads = Cfg.peer_threads;

  typedef enum logic [2:0] {
    SlotIdle,
    SlotSettle,  // the last revocation reaches the lock table
    SlotPick,    // lowest lock with a peer hold
    SlotRead,    // its peer holds
    SlotFind,    // its first peer holder or reader
    SlotOffer
  } slot_state_e;

  // START AND END
  // The clean-up starts in the first cycle of the flag in which S1 holds no forwarded command,
  // and ends in the first cycle from then on with no peer node queued, moving or holding.
  logic started_q;
  logic running;
  logic peer_left;
  slot_state_e state_q;

  assign cleanup_start_o = peer_down_i && !started_q && !s1_peer_i;
  assign running = cleanup_start_o || started_q;
  assign peer_left = |(linked_i | transit_i) || |peer_holds_i;
  assign cleanup_done_o = running && !peer_left && !s1_revoke_i && state_q != SlotOffer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= running && !cleanup_done_o;
    end
  end

  // LOCK PICK
  // The per-lock bits are registered, and the pick waits until they show the table after the
  // last revocation's S1. From the start no peer hold is added, so the locks come in order.
  // The lowest lock is found by a tree of pairs, each keeping the lower number that is set,
  // because synthesis can build a priority loop over 256 locks as a chain of that length.
  localparam int unsigned LockSteps = NumLocks > 1 ? $clog2(NumLocks) : 1;
  localparam int unsigned LockPickWidth = 1 << LockSteps;

  logic [NumLocks-1:0] peer_holds_q;
  logic [LockIdWidth-1:0] pick_lock;
  logic pick_found;

  always_comb begin
    logic [LockPickWidth-1:0]                  valid;
    logic [LockPickWidth-1:0][LockIdWidth-1:0] index;
    valid = '0;
    index = '0;
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      valid[lock] = peer_holds_q[lock];
      index[lock] = LockIdWidth'(lock);
    end
    for (int unsigned step = 0; step < LockSteps; step++) begin
      for (int unsigned pair = 0; pair < (LockPickWidth >> (step + 1)); pair++) begin
        index[pair] = valid[2*pair] ? index[2*pair] : index[2*pair+1];
        valid[pair] = valid[2*pair] || valid[2*pair+1];
      end
    end
    pick_found = valid[0];
    pick_lock  = valid[0] ? index[0] : '0;
  end

  // NODE READ
  // A peer holder or writer goes alone, and otherwise the lowest peer reader. The lock's holds
  // are registered first, so the table read and the reader pick take a cycle each.
  logic                   holder_valid_q;
  logic [NodeIdWidth-1:0] holder_q;
  logic [NumPeerBits-1:0] readers_q;
  logic [NodeIdWidth-1:0] read_node;

  // The lowest reader is found by a tree of pairs, each keeping the lower number that is set
  localparam int unsigned PickSteps = NumPeerBits > 1 ? $clog2(NumPeerBits) : 1;
  localparam int unsigned PickWidth = 1 << PickSteps;

  always_comb begin
    logic [PickWidth-1:0]                  valid;
    logic [PickWidth-1:0][NodeIdWidth-1:0] index;
    valid = '0;
    index = '0;
    for (int unsigned t = 0; t < NumPeerBits; t++) begin
      valid[t] = readers_q[t];
      index[t] = NodeIdWidth'(NumThreads + t);
    end
    for (int unsigned step = 0; step < PickSteps; step++) begin
      for (int unsigned pair = 0; pair < (PickWidth >> (step + 1)); pair++) begin
        index[pair] = valid[2*pair] ? index[2*pair] : index[2*pair+1];
        valid[pair] = valid[2*pair] || valid[2*pair+1];
      end
    end
    read_node = holder_valid_q || !valid[0] ? holder_q : index[0];
  end

  // SLOT
  logic settle_q;
  logic [LockIdWidth-1:0] lock_q;
  logic [NodeIdWidth-1:0] node_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= SlotIdle;
      settle_q       <= 1'b0;
      lock_q         <= '0;
      node_q         <= '0;
      peer_holds_q   <= '0;
      holder_valid_q <= 1'b0;
      holder_q       <= '0;
      readers_q      <= '0;
    end else begin
      peer_holds_q <= peer_holds_i;
      if (!running || cleanup_done_o) begin
        state_q <= SlotIdle;
      end else begin
        case (state_q)
          SlotIdle: state_q <= SlotPick;
          SlotSettle: begin
            settle_q <= 1'b0;
            if (!settle_q) state_q <= SlotPick;
          end
          SlotPick: begin
            lock_q <= pick_lock;
            if (pick_found) state_q <= SlotRead;
          end
          SlotRead: begin
            holder_valid_q <= holder_valid_i;
            holder_q <= holder_i;
            readers_q <= readers_i;
            state_q <= SlotFind;
          end
          SlotFind: begin
            node_q  <= read_node;
            state_q <= SlotOffer;
          end
          SlotOffer: begin
            if (revoke_take_i) begin
              state_q  <= SlotSettle;
              settle_q <= 1'b1;
            end
          end
          default:  state_q <= SlotIdle;
        endcase
      end
    end
  end

  assign read_lock_o = lock_q;
  assign revoke_valid_o = state_q == SlotOffer;
  assign revoke_o.lock = lock_q;
  assign revoke_o.node = node_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (PeerThreads == 0 || NumNodes != NumThreads + PeerThreads) begin : g_sizes
    $error("bfa_lock_cleanup needs peer threads");
  end

  a_take_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    revoke_take_i == (revoke_valid_o && revoke_ready_i));

  a_cleanup_under_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cleanup_start_o || cleanup_done_o || state_q != SlotIdle |-> peer_down_i);

  a_revoke_peer_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !revoke_valid_o || 32'(node_q) >= NumThreads && 32'(node_q) < NumNodes);

  a_find_has_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SlotFind |-> holder_valid_q || readers_q != '0);

  logic [NumLocks-1:0] below_pick;
  logic [NumLocks-1:0] at_pick;

  always_comb begin
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      below_pick[lock] = lock < 32'(pick_lock);
      at_pick[lock] = lock == 32'(pick_lock);
    end
  end

  a_pick_lowest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_found == |peer_holds_q && (!pick_found ||
        |(peer_holds_q & at_pick) && (peer_holds_q & below_pick) == '0));

  a_read_finds_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SlotRead |-> holder_valid_i || readers_i != '0);
`endif

endmodule
