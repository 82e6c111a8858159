// Lock engine with peer nodes between port registers, at the dual-die lock layout configuration.
module bfa_layout_lock_dual
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaLayoutLockDualCfg
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [TimeWidth-1:0] timebase_i,

    input  logic          cmd_valid_i,
    output logic          cmd_ready_o,
    input  bfa_sync_cmd_t cmd_i,

    output logic           done_valid_o,
    output bfa_sync_done_t done_o,

    output logic                          status_write_valid_o,
    output logic        [NodeIdWidth-1:0] status_write_node_o,
    output bfa_status_t                   status_write_o,

    input  logic [Cfg.num_threads+Cfg.peer_threads-1:0]                  thread_waiting_i,
    output logic [Cfg.num_threads+Cfg.peer_threads-1:0]                  grant_wake_o,
    output logic [Cfg.num_threads+Cfg.peer_threads-1:0]                  timeout_wake_o,
    output logic [Cfg.num_threads+Cfg.peer_threads-1:0][LockIdWidth-1:0] wake_lock_o,
    output logic [Cfg.num_threads+Cfg.peer_threads-1:0]                  wake_shared_o,

    input  bfa_lock_cfg_t [Cfg.num_locks-1:0]                    lock_cfg_i,
    output logic          [Cfg.num_locks-1:0]                    lock_busy_o,
    input  logic                                                 count_load_valid_i,
    input  logic          [  LockIdWidth-1:0]                    count_load_lock_i,
    input  logic          [SemCountWidth-1:0]                    count_load_value_i,
    output logic          [Cfg.num_locks-1:0][SemCountWidth-1:0] lock_count_o,
    output logic                                                 requeue_take_o,
    output logic                                                 revoke_take_o,

    // Bit-15 commands at the requester
    input  logic          [Cfg.num_threads-1:0] peer_busy_i,
    input  logic                                link_up_i,
    output logic                                fwd_send_valid_o,
    output bfa_sync_cmd_t                       fwd_send_o,
    output logic                                fwd_drop_o,

    // Home clean-up
    input  logic peer_down_i,
    output logic cleanup_start_o,
    output logic cleanup_done_o,

    output logic           error_valid_o,
    output bfa_err_event_t error_o
);

  localparam int unsigned NumNodes = Cfg.num_threads + Cfg.peer_threads;
  localparam int unsigned NumThreads = Cfg.num_threads;
  localparam int unsigned NumLocks = Cfg.num_locks;

  // PARAMETER CHECKS
  if (Cfg.peer_threads == 0) begin : g_no_peer
    $error("bfa_layout_lock_dual needs a configuration with peer threads");
  end

  // INPUT REGISTERS
  // The link unit drives the peer flags from its own registers in the top, as the sync lane does
  // the command, so these registers stand in for them.
  logic          [    TimeWidth-1:0] timebase_q;
  logic                              cmd_valid_q;
  bfa_sync_cmd_t                     cmd_q;
  logic          [     NumNodes-1:0] thread_waiting_q;
  bfa_lock_cfg_t [     NumLocks-1:0] lock_cfg_q;
  logic                              count_load_valid_q;
  logic          [  LockIdWidth-1:0] count_load_lock_q;
  logic          [SemCountWidth-1:0] count_load_value_q;
  logic          [   NumThreads-1:0] peer_busy_q;
  logic                              link_up_q;
  logic                              peer_down_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timebase_q         <= '0;
      cmd_valid_q        <= 1'b0;
      cmd_q              <= '0;
      thread_waiting_q   <= '0;
      lock_cfg_q         <= '0;
      count_load_valid_q <= 1'b0;
      count_load_lock_q  <= '0;
      count_load_value_q <= '0;
      peer_busy_q        <= '0;
      link_up_q          <= 1'b0;
      peer_down_q        <= 1'b0;
    end else begin
      timebase_q         <= timebase_i;
      cmd_valid_q        <= cmd_valid_i;
      cmd_q              <= cmd_i;
      thread_waiting_q   <= thread_waiting_i;
      lock_cfg_q         <= lock_cfg_i;
      count_load_valid_q <= count_load_valid_i;
      count_load_lock_q  <= count_load_lock_i;
      count_load_value_q <= count_load_value_i;
      peer_busy_q        <= peer_busy_i;
      link_up_q          <= link_up_i;
      peer_down_q        <= peer_down_i;
    end
  end

  // LOCK ENGINE

  bfa_lock_engine #(
      .Cfg(Cfg)
  ) u_lock_engine (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .timebase_i          (timebase_q),
      .cmd_valid_i         (cmd_valid_q),
      .cmd_ready_o         (cmd_ready_o),
      .cmd_i               (cmd_q),
      .done_valid_o        (done_valid_o),
      .done_o              (done_o),
      .status_write_valid_o(status_write_valid_o),
      .status_write_node_o (status_write_node_o),
      .status_write_o      (status_write_o),
      .thread_waiting_i    (thread_waiting_q),
      .grant_wake_o        (grant_wake_o),
      .timeout_wake_o      (timeout_wake_o),
      .wake_lock_o         (wake_lock_o),
      .wake_shared_o       (wake_shared_o),
      .lock_cfg_i          (lock_cfg_q),
      .lock_busy_o         (lock_busy_o),
      .count_load_valid_i  (count_load_valid_q),
      .count_load_lock_i   (count_load_lock_q),
      .count_load_value_i  (count_load_value_q),
      .lock_count_o        (lock_count_o),
      .requeue_take_o      (requeue_take_o),
      .revoke_take_o       (revoke_take_o),
      .peer_busy_i         (peer_busy_q),
      .link_up_i           (link_up_q),
      .fwd_send_valid_o    (fwd_send_valid_o),
      .fwd_send_o          (fwd_send_o),
      .fwd_drop_o          (fwd_drop_o),
      .peer_down_i         (peer_down_q),
      .cleanup_start_o     (cleanup_start_o),
      .cleanup_done_o      (cleanup_done_o),
      .error_valid_o       (error_valid_o),
      .error_o             (error_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        cmd_ready_o,
        done_valid_o,
        status_write_valid_o,
        grant_wake_o,
        timeout_wake_o,
        error_valid_o,
        requeue_take_o,
        revoke_take_o,
        fwd_send_valid_o,
        fwd_drop_o,
        cleanup_start_o,
        cleanup_done_o
      }
  ));
`endif

endmodule
