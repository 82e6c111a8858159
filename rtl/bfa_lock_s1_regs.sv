// Lock engine S1 registers: the command, its descriptor reads and the requeue it takes.
module bfa_lock_s1_regs
  import bfa_pkg::*;
  import bfa_lock_pkg::*;
#(
    parameter bfa_cfg_t    Cfg         = BfaDefaultCfg,
    parameter int unsigned NumNodes    = Cfg.num_threads + Cfg.peer_threads,
    parameter int unsigned NumVisitors = Cfg.num_walkers + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Command accepted by S0
    input logic                             accept_i,
    input logic                             revoke_take_i,       // the acceptance is a revocation
    input bfa_sync_cmd_t                    cmd_i,
    input logic           [   NumNodes-1:0] arriving_i,          // node of cmd_i, one-hot
    input logic           [NodeIdWidth-1:0] node_i,              // node of cmd_i
    input logic                             wait_ready_i,
    input logic           [LockIdWidth-1:0] presented_mutex_i,
    input logic           [NumVisitors-1:0] visiting_i,
    input bfa_lock_mode_e                   read_mode_i,
    input logic                             read_held_i,
    input logic                             read_holder_i,
    input logic                             read_readers_i,
    input logic           [            1:0] read_reader_i,       // in halves
    input logic           [            1:0] read_others_i,
    input logic           [            1:0] read_others_left_i,
    input logic                             read_s1_lock_i,
    input logic                             read_s1_node_i,

    // Second descriptor read
    input bfa_lock_mode_e second_mode_i,
    input logic           second_held_i,
    input logic           second_holder_i,
    input logic           second_s1_lock_i,

    // Descriptor write of the S1 in this cycle, which the reads above leave out
    input logic s1_write_i,
    input logic grant_writer_i,
    input logic grant_reader_i,
    input logic release_writer_i,
    input logic release_reader_i,
    input logic readers_left_i,

    // Requeue slot
    input logic                   requeue_valid_i,
    input logic [NodeIdWidth-1:0] requeue_node_i,
    input logic [LockIdWidth-1:0] requeue_mutex_i,
    input logic [ LevelWidth-1:0] requeue_level_i,

    // Second cycle of a WAIT
    input logic wait_first_i,
    input logic step_i,

    output logic                             s1_valid_o,
    output logic                             s1_second_o,
    output logic                             s1_step_o,
    output logic                             s1_requeue_o,
    output logic                             s1_revoke_o,
    output logic                             s1_alt_o,
    output bfa_sync_cmd_t                    s1_cmd_o,
    output logic           [LockIdWidth-1:0] s1_lock_o,
    output logic           [   NumNodes-1:0] s1_thread_o,      // node, one-hot
    output logic           [NodeIdWidth-1:0] s1_node_o,
    output bfa_lock_mode_e                   s1_mode_o,
    output logic                             s1_held_o,
    output logic                             s1_holder_o,
    output logic                             s1_readers_o,
    output logic                             s1_reader_o,
    output logic                             s1_others_o,
    output logic           [NumVisitors-1:0] s1_visited_o,
    output bfa_lock_mode_e                   s1_alt_mode_o,
    output logic                             s1_alt_held_o,
    output logic                             s1_alt_holder_o,
    output bfa_lock_mode_e                   s1_lookup_mode_o
);

  typedef bfa_node_sets#(NumNodes) node_sets;

  logic                             s1_valid_q;
  logic                             s1_second_q;
  logic                             s1_step_q;
  logic                             s1_requeue_q;
  logic                             s1_revoke_q;
  logic                             s1_alt_q;
  bfa_sync_cmd_t                    s1_cmd_q;
  logic           [LockIdWidth-1:0] s1_lock_q;
  logic           [   NumNodes-1:0] s1_thread_q;
  logic           [NodeIdWidth-1:0] s1_node_q;
  bfa_lock_mode_e                   s1_mode_q;
  logic                             s1_held_q;
  logic                             s1_holder_q;
  logic                             s1_readers_q;
  logic           [            1:0] s1_reader_q;
  logic           [            1:0] s1_others_q;
  logic           [            1:0] s1_others_left_q;
  logic           [NumVisitors-1:0] s1_visited_q;
  bfa_lock_mode_e                   s1_alt_mode_q;
  logic                             s1_alt_held_q;
  logic                             s1_alt_holder_q;
  bfa_lock_mode_e                   s1_lookup_mode_q;

  // S1 writes of the acceptance cycle, on the lock read then
  logic                             same_node_q;
  logic                             grant_writer_q;
  logic                             grant_reader_q;
  logic                             release_writer_q;
  logic                             release_reader_q;
  logic                             readers_left_q;
  logic                             alt_same_node_q;
  logic                             alt_grant_writer_q;
  logic                             alt_release_writer_q;

  assign s1_valid_o = s1_valid_q;
  assign s1_second_o = s1_second_q;
  assign s1_step_o = s1_step_q;
  assign s1_requeue_o = s1_requeue_q;
  assign s1_revoke_o = s1_revoke_q;
  assign s1_alt_o = s1_alt_q;
  assign s1_cmd_o = s1_cmd_q;
  assign s1_lock_o = s1_lock_q;
  assign s1_thread_o = s1_thread_q;
  assign s1_node_o = s1_node_q;
  assign s1_mode_o = s1_mode_q;
  assign s1_visited_o = s1_visited_q;
  assign s1_alt_mode_o = s1_alt_mode_q;
  assign s1_lookup_mode_o = s1_lookup_mode_q;

  // COMMAND AND FIRST READ
  // The second read is registered in every cycle and S1 picks it by s1_alt_q, so the first
  // read's path from cmd_i meets no select.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q       <= 1'b0;
      s1_second_q      <= 1'b0;
      s1_step_q        <= 1'b0;
      s1_requeue_q     <= 1'b0;
      s1_revoke_q      <= 1'b0;
      s1_alt_q         <= 1'b0;
      s1_cmd_q         <= '0;
      s1_lock_q        <= '0;
      s1_thread_q      <= '0;
      s1_node_q        <= '0;
      s1_mode_q        <= LockFifo;
      s1_held_q        <= 1'b0;
      s1_holder_q      <= 1'b0;
      s1_readers_q     <= 1'b0;
      s1_reader_q      <= '0;
      s1_others_q      <= '0;
      s1_visited_q     <= '0;
      s1_alt_mode_q    <= LockFifo;
      s1_alt_held_q    <= 1'b0;
      s1_alt_holder_q  <= 1'b0;
      s1_others_left_q <= '0;
    end else begin
      s1_valid_q      <= accept_i;
      s1_second_q     <= wait_first_i;
      s1_step_q       <= step_i;
      s1_requeue_q    <= requeue_valid_i;
      s1_revoke_q     <= revoke_take_i;
      s1_alt_q        <= requeue_valid_i || (accept_i && wait_ready_i);
      s1_alt_mode_q   <= second_mode_i;
      s1_alt_held_q   <= second_held_i;
      s1_alt_holder_q <= second_holder_i;
      if (accept_i) begin
        s1_cmd_q         <= cmd_i;
        s1_lock_q        <= wait_ready_i ? presented_mutex_i : cmd_i.index;
        s1_thread_q      <= arriving_i;
        s1_node_q        <= node_i;
        s1_mode_q        <= read_mode_i;
        s1_held_q        <= read_held_i;
        s1_holder_q      <= read_holder_i;
        s1_readers_q     <= read_readers_i;
        s1_reader_q      <= read_reader_i;
        s1_others_q      <= read_others_i;
        s1_others_left_q <= read_others_left_i;
        s1_visited_q     <= visiting_i;
      end else if (requeue_valid_i) begin
        s1_cmd_q       <= '0;
        s1_cmd_q.kind  <= SyncAcquire;
        s1_cmd_q.index <= requeue_mutex_i;
        s1_cmd_q.level <= requeue_level_i;
        s1_lock_q      <= requeue_mutex_i;
        s1_thread_q    <= node_sets::decode(requeue_node_i);
        s1_node_q      <= requeue_node_i;
      end else if (wait_first_i) begin
        s1_lock_q <= s1_cmd_q.index;
      end
    end
  end

  // S1 WRITE FORWARD
  // The descriptor reads of S0 leave out the S1 write of the same cycle, which settles late. Its
  // kind is registered here beside the reads and applied at the start of the next S1.
  logic write_read_lock;
  logic write_second_lock;

  assign write_read_lock   = s1_write_i && read_s1_lock_i;
  assign write_second_lock = s1_write_i && second_s1_lock_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_node_q          <= 1'b0;
      grant_writer_q       <= 1'b0;
      grant_reader_q       <= 1'b0;
      release_writer_q     <= 1'b0;
      release_reader_q     <= 1'b0;
      readers_left_q       <= 1'b0;
      alt_same_node_q      <= 1'b0;
      alt_grant_writer_q   <= 1'b0;
      alt_release_writer_q <= 1'b0;
    end else begin
      alt_same_node_q      <= read_s1_node_i;
      alt_grant_writer_q   <= write_second_lock && grant_writer_i;
      alt_release_writer_q <= write_second_lock && release_writer_i;
      if (accept_i) begin
        same_node_q      <= read_s1_node_i;
        grant_writer_q   <= write_read_lock && grant_writer_i;
        grant_reader_q   <= write_read_lock && grant_reader_i;
        release_writer_q <= write_read_lock && release_writer_i;
        release_reader_q <= write_read_lock && release_reader_i;
        readers_left_q   <= readers_left_i;
      end
    end
  end

  always_comb begin
    s1_held_o = !release_writer_q && (grant_writer_q || s1_held_q);
    s1_holder_o = !release_writer_q && (grant_writer_q ? same_node_q : s1_holder_q);
    s1_readers_o = grant_reader_q || (release_reader_q ? readers_left_q : s1_readers_q);

    s1_reader_o = |s1_reader_q;
    s1_others_o = |s1_others_q;
    if (grant_reader_q) begin
      if (same_node_q) s1_reader_o = 1'b1;
      else s1_others_o = 1'b1;
    end
    if (release_reader_q) begin
      if (same_node_q) s1_reader_o = 1'b0;
      else s1_others_o = |s1_others_left_q;
    end

    s1_alt_held_o = !alt_release_writer_q && (alt_grant_writer_q || s1_alt_held_q);
    s1_alt_holder_o = !alt_release_writer_q &&
        (alt_grant_writer_q ? alt_same_node_q : s1_alt_holder_q);
  end

  // LOOKUP MODE
  // The mode of the queue that S1 may insert into steers the pool's anchor at every node, so it
  // has a register of its own. A WAIT's first cycle inserts nothing, and its second keeps the
  // condition variable's mode.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_lookup_mode_q <= LockFifo;
    end else if (accept_i) begin
      s1_lookup_mode_q <= read_mode_i;
    end else if (requeue_valid_i) begin
      s1_lookup_mode_q <= second_mode_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_requeue_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(s1_requeue_q && (s1_valid_q || s1_second_q)));

  a_revoke_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_revoke_q |-> s1_valid_q);

  a_one_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {grant_writer_q, grant_reader_q, release_writer_q, release_reader_q}
  ));

  a_step_follows_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_step_q |-> s1_second_q);
`endif

endmodule
