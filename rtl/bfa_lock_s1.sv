// Lock engine S1: its registers, the checks of its command and the changes it makes.
module bfa_lock_s1
  import bfa_pkg::*;
  import bfa_lock_pkg::*;
#(
    parameter bfa_cfg_t    Cfg         = BfaDefaultCfg,
    parameter int unsigned NumNodes    = Cfg.num_threads + Cfg.peer_threads,
    parameter int unsigned NumVisitors = Cfg.num_walkers + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Command accepted by S0, and its descriptor reads
    input logic                               accept_i,
    input logic                               revoke_take_i,
    input bfa_sync_cmd_t                      cmd_i,
    input logic           [     NumNodes-1:0] arriving_i,
    input logic           [  NodeIdWidth-1:0] node_i,
    input logic                               wait_ready_i,
    input logic           [  LockIdWidth-1:0] presented_mutex_i,
    input logic           [  NumVisitors-1:0] visiting_i,
    input bfa_lock_mode_e                     read_mode_i,
    input logic                               read_held_i,
    input logic                               read_holder_i,
    input logic                               read_readers_i,
    input logic           [              1:0] read_reader_i,
    input logic           [              1:0] read_others_i,
    input logic           [              1:0] read_others_left_i,
    input logic                               read_s1_lock_i,
    input logic                               read_s1_node_i,
    input bfa_lock_mode_e                     second_mode_i,
    input logic                               second_held_i,
    input logic                               second_holder_i,
    input logic                               second_s1_lock_i,
    input logic           [SemCountWidth-1:0] count_i,

    // Requeue slot and the second cycle of a WAIT
    input logic                   requeue_valid_i,
    input logic [NodeIdWidth-1:0] requeue_node_i,
    input logic [LockIdWidth-1:0] requeue_mutex_i,
    input logic [ LevelWidth-1:0] requeue_level_i,
    input logic                   wait_first_i,

    // Visits of this cycle
    input bfa_walk_t [NumVisitors-1:0] walks_i,
    input logic      [NumVisitors-1:0] writer_grant_i,
    input logic      [NumVisitors-1:0] reader_grant_i,
    input logic      [NumVisitors-1:0] continues_i,
    input logic      [NumVisitors-1:0] posted_i,

    // Threads, nodes and the waiter pool on S1's lock
    input logic             [       NumNodes-1:0] thread_waiting_i,
    input logic             [Cfg.num_threads-1:0] peer_busy_i,
    input logic                                   link_up_i,
    input logic                                   peer_down_i,
    input logic             [       NumNodes-1:0] grant_wake_i,
    input logic             [       NumNodes-1:0] timeout_wake_i,
    input logic             [       NumNodes-1:0] linked_i,
    input logic             [       NumNodes-1:0] expired_i,
    input logic             [       NumNodes-1:0] expiring_i,
    input logic                                   reached_i,
    input logic                                   head_valid_i,
    input logic             [       NumNodes-1:0] head_hit_i,
    input logic             [    NodeIdWidth-1:0] head_i,
    input bfa_waiter_node_t                       head_node_i,
    input logic                                   linked_lock_i,
    input logic                                   live_i,
    input logic             [    NodeIdWidth-1:0] tail_i,

    // S1 state
    output logic                            s1_valid_o,
    output logic                            s1_second_o,
    output logic                            s1_step_o,
    output logic                            s1_requeue_o,
    output logic                            s1_revoke_o,
    output logic                            s1_alt_o,
    output bfa_sync_cmd_t                   s1_cmd_o,
    output logic          [LockIdWidth-1:0] s1_lock_o,
    output logic          [   NumNodes-1:0] s1_thread_o,
    output logic          [NodeIdWidth-1:0] s1_node_o,

    // Descriptor writes
    output logic [  NumVisitors-1:0] visited_o,
    output logic                     changes_o,
    output logic                     grant_writer_o,
    output logic                     grant_reader_o,
    output logic                     release_writer_o,
    output logic                     release_reader_o,
    output logic                     readers_left_o,
    output logic                     requeue_grant_o,
    output logic                     count_write_o,
    output logic [SemCountWidth-1:0] count_o,

    // Queue and walks
    output logic                                fresh_insert_o,
    output logic                                insert_valid_o,
    output bfa_queue_insert_t                   lookup_o,
    output logic              [NumVisitors-1:0] readers_leave_o,
    output logic                                readers_after_o,
    output logic                                start_handoff_o,
    output bfa_walk_t                           release_walk_o,
    output logic                                start_move_o,
    output bfa_walk_t                           move_walk_o,

    // Bit-15 command and results
    output logic                             fwd_send_valid_o,
    output bfa_sync_cmd_t                    fwd_send_o,
    output logic                             fwd_drop_o,
    output logic                             done_valid_o,
    output bfa_sync_done_t                   done_o,
    output logic                             status_write_valid_o,
    output logic           [NodeIdWidth-1:0] status_write_node_o,
    output bfa_status_t                      status_write_o,
    output logic                             error_valid_o,
    output bfa_err_event_t                   error_o
);

  // DESCRIPTOR COPIES
  // S1's copies of the reads, with the previous S1 write applied, pass from the registers to
  // the checks only.
  bfa_lock_mode_e                   s1_mode_q;
  logic                             s1_held_q;
  logic                             s1_holder_q;  // the thread holds the lock
  logic                             s1_readers_q;
  logic                             s1_reader_q;  // the thread reads the lock
  logic                             s1_others_q;  // other threads read it
  logic           [NumVisitors-1:0] s1_visited_q;  // visitors on the lock in S1
  bfa_lock_mode_e                   s1_alt_mode_q;
  logic                             s1_alt_held_q;
  logic                             s1_alt_holder_q;
  bfa_lock_mode_e                   s1_lookup_mode_q;  // of the queue that S1 may insert into
  logic                             step_next;

  // S1 REGISTERS
  bfa_lock_s1_regs #(
      .Cfg        (Cfg),
      .NumVisitors(NumVisitors)
  ) u_s1_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .accept_i          (accept_i),
      .revoke_take_i     (revoke_take_i),
      .cmd_i             (cmd_i),
      .arriving_i        (arriving_i),
      .node_i            (node_i),
      .wait_ready_i      (wait_ready_i),
      .presented_mutex_i (presented_mutex_i),
      .visiting_i        (visiting_i),
      .read_mode_i       (read_mode_i),
      .read_held_i       (read_held_i),
      .read_holder_i     (read_holder_i),
      .read_readers_i    (read_readers_i),
      .read_reader_i     (read_reader_i),
      .read_others_i     (read_others_i),
      .read_others_left_i(read_others_left_i),
      .read_s1_lock_i    (read_s1_lock_i),
      .read_s1_node_i    (read_s1_node_i),
      .second_mode_i     (second_mode_i),
      .second_held_i     (second_held_i),
      .second_holder_i   (second_holder_i),
      .second_s1_lock_i  (second_s1_lock_i),
      .s1_write_i        (changes_o),
      .grant_writer_i    (grant_writer_o),
      .grant_reader_i    (grant_reader_o),
      .release_writer_i  (release_writer_o),
      .release_reader_i  (release_reader_o),
      .readers_left_i    (readers_left_o),
      .requeue_valid_i   (requeue_valid_i),
      .requeue_node_i    (requeue_node_i),
      .requeue_mutex_i   (requeue_mutex_i),
      .requeue_level_i   (requeue_level_i),
      .wait_first_i      (wait_first_i),
      .step_i            (step_next),
      .s1_valid_o        (s1_valid_o),
      .s1_second_o       (s1_second_o),
      .s1_step_o         (s1_step_o),
      .s1_requeue_o      (s1_requeue_o),
      .s1_revoke_o       (s1_revoke_o),
      .s1_alt_o          (s1_alt_o),
      .s1_cmd_o          (s1_cmd_o),
      .s1_lock_o         (s1_lock_o),
      .s1_thread_o       (s1_thread_o),
      .s1_node_o         (s1_node_o),
      .s1_mode_o         (s1_mode_q),
      .s1_held_o         (s1_held_q),
      .s1_holder_o       (s1_holder_q),
      .s1_readers_o      (s1_readers_q),
      .s1_reader_o       (s1_reader_q),
      .s1_others_o       (s1_others_q),
      .s1_visited_o      (s1_visited_q),
      .s1_alt_mode_o     (s1_alt_mode_q),
      .s1_alt_held_o     (s1_alt_held_q),
      .s1_alt_holder_o   (s1_alt_holder_q),
      .s1_lookup_mode_o  (s1_lookup_mode_q)
  );

  // CHECKS
  bfa_lock_checks #(
      .Cfg        (Cfg),
      .NumVisitors(NumVisitors)
  ) u_checks (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .s1_valid_i          (s1_valid_o),
      .s1_second_i         (s1_second_o),
      .s1_step_i           (s1_step_o),
      .s1_requeue_i        (s1_requeue_o),
      .s1_revoke_i         (s1_revoke_o),
      .s1_alt_i            (s1_alt_o),
      .s1_cmd_i            (s1_cmd_o),
      .s1_lock_i           (s1_lock_o),
      .s1_thread_i         (s1_thread_o),
      .s1_node_i           (s1_node_o),
      .s1_mode_i           (s1_mode_q),
      .s1_held_i           (s1_held_q),
      .s1_holder_i         (s1_holder_q),
      .s1_readers_i        (s1_readers_q),
      .s1_reader_i         (s1_reader_q),
      .s1_others_i         (s1_others_q),
      .s1_visited_i        (s1_visited_q),
      .s1_alt_mode_i       (s1_alt_mode_q),
      .s1_alt_held_i       (s1_alt_held_q),
      .s1_alt_holder_i     (s1_alt_holder_q),
      .s1_lookup_mode_i    (s1_lookup_mode_q),
      .walks_i             (walks_i),
      .writer_grant_i      (writer_grant_i),
      .reader_grant_i      (reader_grant_i),
      .continues_i         (continues_i),
      .posted_i            (posted_i),
      .thread_waiting_i    (thread_waiting_i),
      .peer_busy_i         (peer_busy_i),
      .link_up_i           (link_up_i),
      .peer_down_i         (peer_down_i),
      .grant_wake_i        (grant_wake_i),
      .timeout_wake_i      (timeout_wake_i),
      .linked_i            (linked_i),
      .expired_i           (expired_i),
      .expiring_i          (expiring_i),
      .count_i             (count_i),
      .reached_i           (reached_i),
      .head_valid_i        (head_valid_i),
      .head_hit_i          (head_hit_i),
      .head_i              (head_i),
      .head_node_i         (head_node_i),
      .linked_lock_i       (linked_lock_i),
      .live_i              (live_i),
      .tail_i              (tail_i),
      .presented_mutex_i   (presented_mutex_i),
      .visited_o           (visited_o),
      .changes_o           (changes_o),
      .grant_writer_o      (grant_writer_o),
      .grant_reader_o      (grant_reader_o),
      .release_writer_o    (release_writer_o),
      .release_reader_o    (release_reader_o),
      .readers_left_o      (readers_left_o),
      .requeue_grant_o     (requeue_grant_o),
      .count_write_o       (count_write_o),
      .count_o             (count_o),
      .step_o              (step_next),
      .fresh_insert_o      (fresh_insert_o),
      .insert_valid_o      (insert_valid_o),
      .lookup_o            (lookup_o),
      .readers_leave_o     (readers_leave_o),
      .readers_after_o     (readers_after_o),
      .start_handoff_o     (start_handoff_o),
      .release_walk_o      (release_walk_o),
      .start_move_o        (start_move_o),
      .move_walk_o         (move_walk_o),
      .fwd_send_valid_o    (fwd_send_valid_o),
      .fwd_send_o          (fwd_send_o),
      .fwd_drop_o          (fwd_drop_o),
      .done_valid_o        (done_valid_o),
      .done_o              (done_o),
      .status_write_valid_o(status_write_valid_o),
      .status_write_node_o (status_write_node_o),
      .status_write_o      (status_write_o),
      .error_valid_o       (error_valid_o),
      .error_o             (error_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_changes_local :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !changes_o || s1_valid_o || s1_requeue_o);

  a_insert_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !insert_valid_o || fresh_insert_o != s1_requeue_o);
`endif

endmodule
