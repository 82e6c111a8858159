// Status words of own and peer threads, and the registered wake lines.
module bfa_thread_status
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t    Cfg            = BfaDefaultCfg,
    parameter int unsigned NumReaders     = 5,
    parameter int unsigned NumPeerReaders = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Immediate results
    input logic                            lock_write_valid_i,
    input logic        [  NodeIdWidth-1:0] lock_write_node_i,
    input bfa_status_t                     lock_write_i,
    input logic                            barrier_write_valid_i,
    input logic        [ThreadIdWidth-1:0] barrier_write_thread_i,
    input bfa_status_t                     barrier_write_i,

    // Wakes, shown on wake_o one cycle later
    input logic [Cfg.num_threads+Cfg.peer_threads-1:0]                     grant_wake_i,
    input logic [Cfg.num_threads+Cfg.peer_threads-1:0]                     timeout_wake_i,
    input logic [Cfg.num_threads+Cfg.peer_threads-1:0][   LockIdWidth-1:0] wake_lock_i,
    input logic [Cfg.num_threads+Cfg.peer_threads-1:0]                     wake_shared_i,
    input logic [                 Cfg.num_threads-1:0]                     barrier_wake_i,
    input logic [                 Cfg.num_threads-1:0][BarrierIdWidth-1:0] wake_barrier_i,

    // Own thread wakes that came from the peer die
    input logic [Cfg.num_threads-1:0] remote_wake_i,

    // Home clean-up after the peer die's reset
    input logic peer_down_i,
    input logic peer_down_next_i,  // peer_down_i of the next cycle
    input logic peer_reset_i,

    // Status reads, each word one cycle after its thread
    input  logic        [    NumReaders-1:0][ThreadIdWidth-1:0] read_thread_i,
    output bfa_status_t [    NumReaders-1:0]                    read_word_o,
    input  logic        [NumPeerReaders-1:0][ThreadIdWidth-1:0] peer_read_thread_i,
    output bfa_status_t [NumPeerReaders-1:0]                    peer_read_word_o,

    output logic [ Cfg.num_threads+Cfg.peer_threads-1:0] thread_waiting_o,
    output logic [                  Cfg.num_threads-1:0] wake_o,
    output logic [peer_wake_width(Cfg.peer_threads)-1:0] fwd_wake_o
);

  localparam int unsigned NumThreads = Cfg.num_threads;
  localparam int unsigned PeerThreads = Cfg.peer_threads;
  localparam int unsigned NumNodes = NumThreads + PeerThreads;
  localparam bit HasPeer = PeerThreads != 0;

  // Node numbers above the own threads only exist with a peer, so on a single die the
  // write select keeps the width of a thread number.
  localparam int unsigned WriteSelectWidth = HasPeer ? NodeIdWidth : ThreadIdWidth;

  // STORED FIELDS
  // Reserved bits of the word are constant zero, so only these fields are kept.
  typedef struct packed {
    bfa_sync_error_e        error;
    logic [LockIdWidth-1:0] index;
    logic                   shared;
    logic                   barrier;
    bfa_status_state_e      state;
  } stored_status_t;

  // Reserved bits of the incoming word are dropped on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic stored_status_t pack_status(input bfa_status_t word);
    stored_status_t stored;
    stored.error   = word.error;
    stored.index   = word.index;
    stored.shared  = word.shared;
    stored.barrier = word.barrier;
    stored.state   = word.state;
    return stored;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bfa_status_t unpack_status(input stored_status_t stored);
    bfa_status_t word;
    word         = '0;
    word.error   = stored.error;
    word.index   = stored.index;
    word.shared  = stored.shared;
    word.barrier = stored.barrier;
    word.state   = stored.state;
    return word;
  endfunction

  stored_status_t [        NumNodes-1:0] status_q;
  stored_status_t [        NumNodes-1:0] status_d;
  logic           [        NumNodes-1:0] waiting_q;
  logic           [        NumNodes-1:0] waiting_d;
  logic           [        NumNodes-1:0] grant_taken;
  logic           [        NumNodes-1:0] grant_wake;
  logic           [        NumNodes-1:0] timeout_wake;
  logic           [        NumNodes-1:0] wake_any;
  logic           [      NumThreads-1:0] wake_q;
  logic           [      NumThreads-1:0] own_wake_d;

  logic           [WriteSelectWidth-1:0] lock_write_select;

  assign lock_write_select = lock_write_node_i[WriteSelectWidth-1:0];

  // GRANTS TAKEN
  // A visit in the cycle before the peer-down flag rises can still grant a peer node, and its
  // wake arrives in the flag's first cycle. It is removed here because no peer word may change
  // from then on. The lock engine grants no peer node and sends no peer timeout while the flag
  // is set, so timeouts need no mask. The waiting bits stay set until the clean-up resets the
  // peer's words.
  if (HasPeer) begin : g_peer_grant_mask
    assign grant_taken = {{PeerThreads{!peer_down_i}}, {NumThreads{1'b1}}};
  end else begin : g_all_grants
    assign grant_taken = '1;
  end

  assign grant_wake = grant_wake_i & grant_taken;
  assign timeout_wake = timeout_wake_i;

  // NEXT STATUS
  // A wake outranks an immediate write to the same thread in the same cycle.
  // The waiting bit is kept apart from the word: a rejected command shows ERROR but
  // leaves its thread asleep until the wake.
  assign wake_any = grant_wake | timeout_wake | NumNodes'(barrier_wake_i);

  always_comb begin
    for (int node = 0; node < NumNodes; node++) begin
      status_d[node]  = status_q[node];
      waiting_d[node] = waiting_q[node];

      if ((node < NumThreads && barrier_write_valid_i
           && barrier_write_thread_i == ThreadIdWidth'(node)
           && barrier_write_i.state == StatusWaiting)
          || (lock_write_valid_i && lock_write_select == WriteSelectWidth'(node)
              && lock_write_i.state == StatusWaiting)) begin
        waiting_d[node] = 1'b1;
      end
      if (wake_any[node]) begin
        waiting_d[node] = 1'b0;
      end

      if (lock_write_valid_i && lock_write_select == WriteSelectWidth'(node)) begin
        status_d[node] = pack_status(lock_write_i);
      end
      if (node < NumThreads && barrier_write_valid_i
          && barrier_write_thread_i == ThreadIdWidth'(node)) begin
        status_d[node] = pack_status(barrier_write_i);
      end

      if (node < NumThreads && barrier_wake_i[node%NumThreads]) begin
        status_d[node]         = '0;
        status_d[node].state   = StatusReleased;
        status_d[node].barrier = 1'b1;
        status_d[node].index   = LockIdWidth'(wake_barrier_i[node%NumThreads]);
      end
      if (timeout_wake[node]) begin
        status_d[node]        = '0;
        status_d[node].state  = StatusTimeout;
        status_d[node].index  = wake_lock_i[node];
        status_d[node].shared = wake_shared_i[node];
      end
      if (grant_wake[node]) begin
        status_d[node]        = '0;
        status_d[node].state  = StatusGranted;
        status_d[node].index  = wake_lock_i[node];
        status_d[node].shared = wake_shared_i[node];
      end

      // The peer's threads start a new life, as after a reset of this block
      if (node >= NumThreads && peer_reset_i) begin
        status_d[node]  = '0;
        waiting_d[node] = 1'b0;
      end
    end
  end

  // Wakes of own threads from the peer die join the local ones ahead of the same register,
  // so they reach wake_o one cycle after they arrive.
  if (HasPeer) begin : g_remote_wake
    assign own_wake_d = wake_any[NumThreads-1:0] | remote_wake_i;
  end else begin : g_local_wake
    logic unused_remote;
    assign unused_remote = ^{remote_wake_i, peer_down_i, peer_down_next_i, peer_reset_i};
    assign own_wake_d = wake_any;
  end

  // STATUS AND WAKE REGISTERS
  // Wake lines reset to ones: every thread sees a wake in the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q  <= '0;
      waiting_q <= '0;
      wake_q    <= '1;
    end else begin
      status_q  <= status_d;
      waiting_q <= waiting_d;
      wake_q    <= own_wake_d;
    end
  end

  assign wake_o = wake_q;

  assign thread_waiting_o = waiting_q;

  // PEER WAKES
  // The peer half of the wake vector is registered like the own half and then once more onto
  // the link, one cycle behind wake_o. Both reset to zero: after a reset the peer's requester
  // wakes its own threads. While the peer is down, wakes already in the two stages are
  // dropped. The last stage also looks at the next cycle's flag, so that the output is low
  // from the flag's first cycle without a gate between the register and the port.
  if (HasPeer) begin : g_peer_wake
    logic [PeerThreads-1:0] peer_wake_q;
    logic [PeerThreads-1:0] fwd_wake_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        peer_wake_q <= '0;
        fwd_wake_q  <= '0;
      end else begin
        peer_wake_q <= wake_any[NumNodes-1:NumThreads];
        fwd_wake_q  <= peer_down_i || peer_down_next_i ? '0 : peer_wake_q;
      end
    end

    assign fwd_wake_o = fwd_wake_q;
  end else begin : g_no_peer_wake
    assign fwd_wake_o = '0;
  end

  // READ PORTS
  // The thread number is registered on entry and the word is selected from the registers,
  // so a reader sees the word of the thread it showed one cycle before. The select is
  // decoded to one-hot lines from two predecoded halves, and the words are merged by an OR
  // tree, which is shallower than a tree of two-way muxes with a select of high fanout.
  // Readers of own words select among the own threads and peer readers among the peer's,
  // so no tree is wider than one thread set.
  localparam int unsigned LowBits = ThreadIdWidth / 2;
  localparam int unsigned HighBits = ThreadIdWidth - LowBits;
  localparam int unsigned NumAllReaders = NumReaders + (HasPeer ? NumPeerReaders : 0);

  logic        [NumAllReaders-1:0][ThreadIdWidth-1:0] read_thread;
  logic        [NumAllReaders-1:0][ThreadIdWidth-1:0] read_thread_q;
  bfa_status_t [NumAllReaders-1:0]                    read_word;

  if (HasPeer) begin : g_peer_readers
    assign read_thread = {peer_read_thread_i, read_thread_i};
    assign peer_read_word_o = read_word[NumAllReaders-1:NumReaders];
  end else begin : g_no_peer_readers
    logic unused_peer_read;
    assign unused_peer_read = ^peer_read_thread_i;
    assign read_thread = read_thread_i;
    assign peer_read_word_o = '0;
  end

  assign read_word_o = read_word[NumReaders-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_thread_q <= '0;
    end else begin
      read_thread_q <= read_thread;
    end
  end

  for (genvar reader = 0; reader < NumAllReaders; reader++) begin : g_reader
    localparam int unsigned FirstNode = reader < NumReaders ? 0 : NumThreads;
    localparam int unsigned SetSize = reader < NumReaders ? NumThreads : PeerThreads;

    logic           [ 2**LowBits-1:0] low_select;
    logic           [2**HighBits-1:0] high_select;
    stored_status_t                   merged;

    always_comb begin
      low_select = '0;
      high_select = '0;
      low_select[read_thread_q[reader][LowBits-1:0]] = 1'b1;
      high_select[read_thread_q[reader][ThreadIdWidth-1:LowBits]] = 1'b1;
    end

    always_comb begin
      merged = '0;
      for (int thread = 0; thread < SetSize; thread++) begin
        if (high_select[thread>>LowBits] && low_select[thread&(2**LowBits-1)]) begin
          merged = merged | status_q[FirstNode+thread];
        end
      end
    end

    assign read_word[reader] = unpack_status(merged);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_wake_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((grant_wake_i & timeout_wake_i) | (grant_wake_i & NumNodes'(barrier_wake_i))
      | (timeout_wake_i & NumNodes'(barrier_wake_i))) == '0);

  // The sync lane hands on one command per cycle, and none in a cycle in which the lock engine
  // takes a moved node. Both units write a command's status one cycle after acceptance and a
  // moved node's one cycle after it is taken, so their immediate writes never meet.
  a_one_immediate_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(lock_write_valid_i && barrier_write_valid_i));

  a_lock_write_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lock_write_valid_i |-> 32'(lock_write_node_i) < NumNodes);

  a_barrier_write_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    barrier_write_valid_i |-> 32'(barrier_write_thread_i) < NumThreads);

  if (HasPeer) begin : g_peer_checks
    // A thread waits on one thing at a time, so a wake from the peer never meets a local
    // one. Two in one cycle would show as a single pulse and lose a wake.
    a_remote_wake_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (remote_wake_i & wake_any[NumThreads-1:0]) == '0);

    a_peer_down_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        rst_ni
    ) |-> peer_down_i == $past(
        peer_down_next_i
    ));

    a_no_peer_timeout_while_down :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      peer_down_i |-> timeout_wake_i[NumNodes-1:NumThreads] == '0);
  end
`endif

endmodule
