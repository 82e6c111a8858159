// Lock descriptors: the writer or exclusive holder, the reader set and the semaphore count.
module bfa_lock_table
  import bfa_pkg::*;
  import bfa_lock_pkg::*;
#(
    parameter bfa_cfg_t    Cfg         = BfaDefaultCfg,
    parameter int unsigned NumNodes    = Cfg.num_threads + Cfg.peer_threads,
    parameter int unsigned NumVisitors = Cfg.num_walkers + 1,
    parameter int unsigned NumPeerBits = Cfg.peer_threads == 0 ? 1 : Cfg.peer_threads
) (
    input logic clk_i,
    input logic rst_ni,

    // Read at acceptance, with the visits of this cycle applied but not the S1 write
    input  logic           [  LockIdWidth-1:0] read_lock_i,
    input  logic           [  NodeIdWidth-1:0] read_node_i,
    input  logic           [     NumNodes-1:0] read_node_hit_i,
    input  bfa_lock_cfg_t  [Cfg.num_locks-1:0] lock_cfg_i,
    output bfa_lock_mode_e                     read_mode_o,
    output logic                               read_held_o,
    output logic                               read_holder_o,         // the node holds it
    output logic                               read_readers_o,
    output logic           [              1:0] read_reader_o,         // the node reads it
    output logic           [              1:0] read_other_readers_o,
    output logic           [              1:0] read_others_left_o,    // without the S1 node
    output logic                               read_s1_lock_o,        // S1 writes this lock
    output logic                               read_s1_node_o,        // S1 writes for this node
    output bfa_lock_mode_e                     lane_mode_o,           // of read_lock_i alone

    // The revocation in the revoke slot (lock revoke_lock_i) is read beside the lane's command,
    // and its read replaces the first one at the outputs when S0 takes it
    input logic                   slot_take_i,
    input logic [NodeIdWidth-1:0] slot_node_i,

    // Second read, of a lock number that comes from flops (a WAIT's mutex or a requeue's)
    input  logic           [LockIdWidth-1:0] second_lock_i,
    output bfa_lock_mode_e                   second_mode_o,
    output logic                             second_held_o,
    output logic                             second_holder_o,  // read_node_i holds it
    output logic                             second_s1_lock_o,

    // Writes of S1
    input  logic                     s1_write_i,
    input  logic [  LockIdWidth-1:0] s1_lock_i,
    input  logic [  NodeIdWidth-1:0] s1_node_i,
    input  logic [     NumNodes-1:0] s1_node_hit_i,
    input  logic                     grant_writer_i,
    input  logic                     grant_reader_i,
    input  logic                     release_writer_i,
    input  logic                     release_reader_i,
    input  logic                     readers_left_i,
    input  logic                     s1_count_write_i,
    input  logic [SemCountWidth-1:0] s1_count_i,
    output logic [SemCountWidth-1:0] s1_count_o,        // count of the S1 lock before this cycle

    // Count loaded by a mode write
    input logic                     count_load_valid_i,
    input logic [  LockIdWidth-1:0] count_load_lock_i,
    input logic [SemCountWidth-1:0] count_load_value_i,

    // Grants and posts of S2 and the walkers
    input bfa_walk_t [NumVisitors-1:0]                  walks_i,
    input logic      [NumVisitors-1:0]                  writer_grant_i,
    input logic      [NumVisitors-1:0]                  reader_grant_i,
    input logic      [NumVisitors-1:0]                  posted_i,
    input logic      [NumVisitors-1:0][   NumNodes-1:0] run_granted_i,   // if it grants readers
    input logic      [   NumNodes-1:0][LockIdWidth-1:0] node_lock_i,

    // Holds of peer nodes, for the home clean-up: which locks have one, and the holds of one lock
    output logic [Cfg.num_locks-1:0] peer_holds_o,
    input  logic [  LockIdWidth-1:0] revoke_lock_i,
    output logic                     revoke_holder_valid_o,
    output logic [  NodeIdWidth-1:0] revoke_holder_o,
    output logic [  NumPeerBits-1:0] revoke_readers_o,

    output logic [Cfg.num_locks-1:0]                    held_o,
    output logic [Cfg.num_locks-1:0]                    readers_o,
    output logic [Cfg.num_locks-1:0]                    walked_o,   // a visitor is on the lock
    output logic [Cfg.num_locks-1:0][SemCountWidth-1:0] count_o
);

  localparam int unsigned NumLocks = Cfg.num_locks;
  localparam int unsigned LowBits = LockIdWidth / 2;
  localparam int unsigned HighBits = LockIdWidth - LowBits;

  typedef logic [NumNodes-1:0] node_set_t;

  logic      [NumLocks-1:0]                    held_q;
  logic      [NumLocks-1:0][  NodeIdWidth-1:0] holder_q;
  logic      [NumLocks-1:0]                    readers_any_q;
  node_set_t                                   readers_q     [NumLocks];
  logic      [NumLocks-1:0][SemCountWidth-1:0] count_q;

  assign held_o    = held_q;
  assign readers_o = readers_any_q;
  assign count_o   = count_q;

  // A semaphore walk grants a unit, not the lock, so its writer grants leave the holder alone
  logic [NumVisitors-1:0] holder_grant;

  always_comb begin
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      holder_grant[v] = writer_grant_i[v] && !walks_i[v].semaphore;
    end
  end

  // VISITOR LOCKS
  // One decoder per visitor feeds every per-lock update, so a visitor's lock bits drive a few
  // predecode gates rather than 256 comparators.
  logic [NumVisitors-1:0][NumLocks-1:0] visitor_hit;

  always_comb begin
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      logic [(1<<HighBits)-1:0] high;
      logic [ (1<<LowBits)-1:0] low;
      for (int unsigned value = 0; value < (1 << HighBits); value++) begin
        high[value] = walks_i[v].valid && walks_i[v].lock[LockIdWidth-1:LowBits] ==
            HighBits'(value);
      end
      for (int unsigned value = 0; value < (1 << LowBits); value++) begin
        low[value] = walks_i[v].lock[LowBits-1:0] == LowBits'(value);
      end
      for (int unsigned index = 0; index < NumLocks; index++) begin
        visitor_hit[v][index] = high[index>>LowBits] && low[index%(1<<LowBits)];
      end
    end
    walked_o = '0;
    for (int unsigned v = 0; v < NumVisitors; v++) walked_o |= visitor_hit[v];
  end

  // Readers granted by the visitors in this cycle
  node_set_t reader_granted;

  always_comb begin
    reader_granted = '0;
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (reader_grant_i[v]) reader_granted |= run_granted_i[v];
    end
  end

  // WRITER VIEW
  // Mode, held and holder of a lock with the writer grants of this cycle's visits applied, for
  // both reads. The S1 write of this cycle settles late, so the S1 registers apply it in the
  // next cycle from the compares below.
  typedef struct packed {
    bfa_lock_mode_e mode;
    logic           held;
    logic           holder;  // the node holds it
  } writer_view_t;

  function automatic writer_view_t writer_view(input logic [LockIdWidth-1:0] lock,
                                               input logic [NodeIdWidth-1:0] node);
    writer_view_t                   view;
    logic                           base_held;
    logic         [NodeIdWidth-1:0] base_holder;
    logic                           visitor_writer;
    logic         [NodeIdWidth-1:0] visitor_holder;

    view.mode   = LockFifo;
    base_held   = 1'b0;
    base_holder = '0;
    for (int unsigned index = 0; index < NumLocks; index++) begin
      if (lock == LockIdWidth'(index)) begin
        view.mode   = lock_cfg_i[index].mode;
        base_held   = held_q[index];
        base_holder = holder_q[index];
      end
    end

    visitor_writer = 1'b0;
    visitor_holder = '0;
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      if (holder_grant[v] && walks_i[v].valid && walks_i[v].lock == lock) begin
        visitor_writer = 1'b1;
        visitor_holder = walks_i[v].node;
      end
    end

    view.held   = base_held || visitor_writer;
    view.holder = visitor_writer ? visitor_holder == node : base_held && base_holder == node;
    return view;
  endfunction

  // READER VIEW
  // Only what S1 checks leaves here: whether the node reads the lock and whether anyone else
  // does, also without the node of S1 for the case that S1 releases it now.
  // The node sets are reduced in two halves, which S1 joins, so that the last OR of each
  // reduction leaves the S0 path.
  localparam int unsigned Half = NumNodes / 2;

  typedef struct packed {
    logic       readers;
    logic [1:0] reader;
    logic [1:0] others;
    logic [1:0] others_left;
  } reader_view_t;

  function automatic reader_view_t reader_view(input logic [LockIdWidth-1:0] lock,
                                               input node_set_t node_hit);
    reader_view_t                   view;
    node_set_t                      row;
    logic                           base_readers;
    logic         [NumVisitors-1:0] visitor_here;  // a visitor grants readers of the lock
    logic         [NumVisitors-1:0] visitor_reader;
    logic         [NumVisitors-1:0] visitor_others;
    logic         [NumVisitors-1:0] visitor_others_left;

    base_readers = 1'b0;
    row = '0;
    for (int unsigned index = 0; index < NumLocks; index++) begin
      if (lock == LockIdWidth'(index)) begin
        base_readers = readers_any_q[index];
        row = readers_q[index];
      end
    end

    // Each visitor's run is reduced before its lock compare and its grant, so these select
    // single bits rather than a set of nodes.
    for (int unsigned v = 0; v < NumVisitors; v++) begin
      visitor_here[v] = reader_grant_i[v] && walks_i[v].valid && walks_i[v].lock == lock;
      visitor_reader[v] = |(run_granted_i[v] & node_hit);
      visitor_others[v] = |(run_granted_i[v] & ~node_hit);
      visitor_others_left[v] = |(run_granted_i[v] & ~node_hit & ~s1_node_hit_i);
    end

    view.readers = base_readers || |visitor_here;
    view.reader[0] = |(row[Half-1:0] & node_hit[Half-1:0]) || |(visitor_here & visitor_reader);
    view.reader[1] = |(row[NumNodes-1:Half] & node_hit[NumNodes-1:Half]);
    view.others[0] = |(row[Half-1:0] & ~node_hit[Half-1:0]) || |(visitor_here & visitor_others);
    view.others[1] = |(row[NumNodes-1:Half] & ~node_hit[NumNodes-1:Half]);
    view.others_left[0] = |(row[Half-1:0] & ~node_hit[Half-1:0] & ~s1_node_hit_i[Half-1:0]) ||
        |(visitor_here & visitor_others_left);
    view.others_left[1] = |(row[NumNodes-1:Half] & ~node_hit[NumNodes-1:Half] &
                            ~s1_node_hit_i[NumNodes-1:Half]);
    return view;
  endfunction

  // READ AT ACCEPTANCE
  // The lane's command and the revocation are read apart, and the late choice between them only
  // selects, so that the lane's lock number meets no gate before the reads.
  writer_view_t lane_writer;
  writer_view_t slot_writer;
  reader_view_t lane_readers;
  reader_view_t slot_readers;
  node_set_t    slot_hit;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) slot_hit[n] = slot_node_i == NodeIdWidth'(n);

    lane_writer  = writer_view(read_lock_i, read_node_i);
    lane_readers = reader_view(read_lock_i, read_node_hit_i);
    slot_writer  = writer_view(revoke_lock_i, slot_node_i);
    slot_readers = reader_view(revoke_lock_i, slot_hit);
    lane_mode_o  = lane_writer.mode;

    if (slot_take_i) begin
      read_mode_o          = slot_writer.mode;
      read_held_o          = slot_writer.held;
      read_holder_o        = slot_writer.holder;
      read_readers_o       = slot_readers.readers;
      read_reader_o        = slot_readers.reader;
      read_other_readers_o = slot_readers.others;
      read_others_left_o   = slot_readers.others_left;
      read_s1_lock_o       = s1_lock_i == revoke_lock_i;
      read_s1_node_o       = s1_node_i == slot_node_i;
    end else begin
      read_mode_o          = lane_writer.mode;
      read_held_o          = lane_writer.held;
      read_holder_o        = lane_writer.holder;
      read_readers_o       = lane_readers.readers;
      read_reader_o        = lane_readers.reader;
      read_other_readers_o = lane_readers.others;
      read_others_left_o   = lane_readers.others_left;
      read_s1_lock_o       = s1_lock_i == read_lock_i;
      read_s1_node_o       = s1_node_i == read_node_i;
    end
  end

  // SECOND READ
  // The lock number comes from flops, so this read runs beside the first one.
  writer_view_t second_view;

  always_comb begin
    second_view = writer_view(second_lock_i, read_node_i);
    second_mode_o = second_view.mode;
    second_held_o = second_view.held;
    second_holder_o = second_view.holder;
  end

  assign second_s1_lock_o = s1_lock_i == second_lock_i;

  // S1 COUNT READ
  // Only S1 uses a count, so it is read there from the flops and needs no forwarding. A post of
  // this cycle is added by S1 itself.
  always_comb begin
    s1_count_o = '0;
    for (int unsigned index = 0; index < NumLocks; index++) begin
      if (s1_lock_i == LockIdWidth'(index)) s1_count_o = count_q[index];
    end
  end

  // DESCRIPTOR UPDATE
  logic [NumLocks-1:0]                  held_d;
  logic [NumLocks-1:0][NodeIdWidth-1:0] holder_d;
  logic [NumLocks-1:0]                  readers_any_d;

  always_comb begin
    held_d = held_q;
    holder_d = holder_q;
    readers_any_d = readers_any_q;

    for (int unsigned index = 0; index < NumLocks; index++) begin
      for (int unsigned v = 0; v < NumVisitors; v++) begin
        if (visitor_hit[v][index]) begin
          if (holder_grant[v]) begin
            held_d[index]   = 1'b1;
            holder_d[index] = walks_i[v].node;
          end
          if (reader_grant_i[v]) readers_any_d[index] = 1'b1;
        end
      end

      if (s1_write_i && s1_lock_i == LockIdWidth'(index)) begin
        if (grant_writer_i) begin
          held_d[index]   = 1'b1;
          holder_d[index] = s1_node_i;
        end
        if (grant_reader_i) begin
          readers_any_d[index] = 1'b1;
        end
        if (release_writer_i) held_d[index] = 1'b0;
        if (release_reader_i) readers_any_d[index] = readers_left_i;
      end
    end
  end

  // COUNT UPDATE
  // A walk posts only on a lock that S1 does not write in that cycle, except an ACQUIRE that
  // took the post through forwarding, and a mode write never meets either.
  logic [NumLocks-1:0][SemCountWidth-1:0] count_d;

  always_comb begin
    for (int unsigned index = 0; index < NumLocks; index++) begin
      logic posted;
      posted = 1'b0;
      for (int unsigned v = 0; v < NumVisitors; v++) begin
        if (visitor_hit[v][index] && posted_i[v]) posted = 1'b1;
      end
      count_d[index] = posted ? count_q[index] + SemCountWidth'(1) : count_q[index];
      if (s1_count_write_i && s1_lock_i == LockIdWidth'(index)) count_d[index] = s1_count_i;
      if (count_load_valid_i && count_load_lock_i == LockIdWidth'(index)) begin
        count_d[index] = count_load_value_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // READER SET UPDATE
  // Each thread's column has at most one write per cycle, from its own grant or from S1, since
  // S1 changes nothing for a thread whose node is still linked. The rows of the S1 lock and of
  // each node's lock are decoded from flops, in two halves, so the late grants and S1 decision
  // only gate decoded lines, and each bit takes one AND of the halves.
  logic                                             s1_column;
  node_set_t                                        s1_column_hit;
  node_set_t                                        column_value;
  logic      [(1<<HighBits)-1:0]                    s1_high;
  logic      [ (1<<LowBits)-1:0]                    s1_low;
  logic      [     NumNodes-1:0][(1<<HighBits)-1:0] column_high;
  logic      [     NumNodes-1:0][ (1<<LowBits)-1:0] column_low;

  assign s1_column = s1_write_i && (grant_reader_i || release_reader_i);

  always_comb begin
    for (int unsigned high = 0; high < (1 << HighBits); high++) begin
      s1_high[high] = s1_lock_i[LockIdWidth-1:LowBits] == HighBits'(high);
    end
    for (int unsigned low = 0; low < (1 << LowBits); low++) begin
      s1_low[low] = s1_lock_i[LowBits-1:0] == LowBits'(low);
    end

    for (int unsigned n = 0; n < NumNodes; n++) begin
      s1_column_hit[n] = s1_column && s1_node_hit_i[n];
      column_value[n]  = !s1_column_hit[n] || grant_reader_i;
      for (int unsigned high = 0; high < (1 << HighBits); high++) begin
        column_high[n][high] = s1_column_hit[n] && s1_high[high] || reader_granted[n] &&
            node_lock_i[n][LockIdWidth-1:LowBits] == HighBits'(high);
      end
      for (int unsigned low = 0; low < (1 << LowBits); low++) begin
        column_low[n][low] = s1_column_hit[n] ? s1_low[low] :
            node_lock_i[n][LowBits-1:0] == LowBits'(low);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      holder_q      <= '0;
      readers_any_q <= '0;
      for (int unsigned index = 0; index < NumLocks; index++) readers_q[index] <= '0;
    end else begin
      held_q        <= held_d;
      holder_q      <= holder_d;
      readers_any_q <= readers_any_d;
      for (int unsigned index = 0; index < NumLocks; index++) begin
        for (int unsigned n = 0; n < NumNodes; n++) begin
          if (column_high[n][index>>LowBits] && column_low[n][index%(1<<LowBits)]) begin
            readers_q[index][n] <= column_value[n];
          end
        end
      end
    end
  end

  // PEER HOLDS
  // Every lock's peer readers are reduced here, so the clean-up finds its locks from these bits
  // and reads the holds of one lock at a time.
  localparam int unsigned NumThreads = Cfg.num_threads;
  localparam int unsigned PeerThreads = Cfg.peer_threads;

  if (PeerThreads != 0) begin : g_peer_holds
    logic [NumLocks-1:0] peer_holder;

    always_comb begin
      for (int unsigned index = 0; index < NumLocks; index++) begin
        peer_holder[index]  = held_q[index] && 32'(holder_q[index]) >= NumThreads;
        peer_holds_o[index] = peer_holder[index] || |readers_q[index][NumNodes-1:NumThreads];
      end

      revoke_holder_valid_o = 1'b0;
      revoke_holder_o = '0;
      revoke_readers_o = '0;
      for (int unsigned index = 0; index < NumLocks; index++) begin
        if (revoke_lock_i == LockIdWidth'(index)) begin
          revoke_holder_valid_o = peer_holder[index];
          revoke_holder_o = holder_q[index];
          revoke_readers_o = readers_q[index][NumNodes-1:NumThreads];
        end
      end
    end
  end else begin : g_no_peer_holds
    assign peer_holds_o = '0;
    assign revoke_holder_valid_o = 1'b0;
    assign revoke_holder_o = '0;
    assign revoke_readers_o = '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumLocks-1:0] descriptor_sound;
  logic [NumLocks-1:0] writer_grant_sound;

  // Never a writer with readers, and a writer is granted only a lock nobody holds, by one source
  always_comb begin
    for (int unsigned index = 0; index < NumLocks; index++) begin
      int unsigned grants;
      descriptor_sound[index] = !(held_q[index] && readers_any_q[index]) &&
          readers_any_q[index] == |readers_q[index];
      grants = (s1_write_i && grant_writer_i && s1_lock_i == LockIdWidth'(index)) ? 1 : 0;
      for (int unsigned v = 0; v < NumVisitors; v++) begin
        if (walks_i[v].valid && walks_i[v].lock == LockIdWidth'(index) && holder_grant[v]) begin
          grants++;
        end
      end
      writer_grant_sound[index] = grants == 0 ||
          (grants == 1 && !held_q[index] && !readers_any_q[index]);
    end
  end

  a_descriptors_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &descriptor_sound);

  a_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &writer_grant_sound);

  a_one_s1_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !s1_write_i || $onehot0(
      {grant_writer_i, grant_reader_i, release_writer_i, release_reader_i}
  ));

  a_one_column_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !s1_column || (reader_granted & s1_node_hit_i) == '0);

  // Counts move by one at a time and never wrap
  logic [NumLocks-1:0] count_step_sound;

  always_comb begin
    for (int unsigned index = 0; index < NumLocks; index++) begin
      count_step_sound[index] = count_load_valid_i && count_load_lock_i == LockIdWidth'(index) ||
          count_d[index] == count_q[index] ||
          count_d[index] == count_q[index] + SemCountWidth'(1) && count_q[index] != SemCountMax ||
          count_d[index] == count_q[index] - SemCountWidth'(1) && count_q[index] != '0;
    end
  end

  a_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &count_step_sound);

  a_load_meets_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(count_load_valid_i && s1_count_write_i && count_load_lock_i == s1_lock_i));

  a_semaphore_never_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(s1_write_i && grant_writer_i && 32'(s1_lock_i) < NumLocks &&
      lock_cfg_i[s1_lock_i].mode == LockSemaphore));

  logic [NumNodes-1:0] column_rows_sound;

  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      column_rows_sound[n] = $onehot0(column_high[n]) && $onehot0(column_low[n]);
    end
  end

  a_one_row_per_column :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &column_rows_sound);
`endif

endmodule
