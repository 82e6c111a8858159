// Barrier unit with half of its barriers, laid out on its own.
module bfa_layout_barrier
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaLayoutBarrierCfg
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [TimeWidth-1:0] timebase_i,

    input  logic          cmd_valid_i,
    output logic          cmd_ready_o,
    input  bfa_sync_cmd_t cmd_i,

    output logic           done_valid_o,
    output bfa_sync_done_t done_o,

    output logic                            status_write_valid_o,
    output logic        [ThreadIdWidth-1:0] status_write_thread_o,
    output bfa_status_t                     status_write_o,

    input  logic           [Cfg.num_threads-1:0]                     thread_waiting_i,
    input  logic                                                     lock_accept_i,
    input  logic           [  ThreadIdWidth-1:0]                     lock_accept_thread_i,
    input  bfa_sync_kind_e                                           lock_accept_kind_i,
    input  logic                                                     requeue_take_i,
    output logic           [Cfg.num_threads-1:0]                     wake_o,
    output logic           [Cfg.num_threads-1:0][BarrierIdWidth-1:0] wake_barrier_o,

    input  bfa_barrier_cfg_t   [Cfg.num_barriers-1:0]                barrier_cfg_i,
    output logic               [Cfg.num_barriers-1:0]                barrier_busy_o,
    output bfa_barrier_state_t [Cfg.num_barriers-1:0]                barrier_state_o,
    input  logic                                                     release_write_valid_i,
    input  logic               [  BarrierIdWidth-1:0]                release_write_index_i,
    input  logic               [       TimeWidth-1:0]                release_write_time_i,
    output logic               [Cfg.num_barriers-1:0][TimeWidth-1:0] release_time_o,

    output logic           error_valid_o,
    output bfa_err_event_t error_o
);

  bfa_barrier #(
      .Cfg(Cfg)
  ) u_barrier (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .timebase_i           (timebase_i),
      .cmd_valid_i          (cmd_valid_i),
      .cmd_ready_o          (cmd_ready_o),
      .cmd_i                (cmd_i),
      .done_valid_o         (done_valid_o),
      .done_o               (done_o),
      .status_write_valid_o (status_write_valid_o),
      .status_write_thread_o(status_write_thread_o),
      .status_write_o       (status_write_o),
      .thread_waiting_i     (thread_waiting_i),
      .lock_accept_i        (lock_accept_i),
      .lock_accept_thread_i (lock_accept_thread_i),
      .lock_accept_kind_i   (lock_accept_kind_i),
      .lock_accept_forward_i(1'b0),
      .peer_busy_i          ('0),
      .requeue_take_i       (requeue_take_i),
      .wake_o               (wake_o),
      .wake_barrier_o       (wake_barrier_o),
      .barrier_cfg_i        (barrier_cfg_i),
      .barrier_busy_o       (barrier_busy_o),
      .barrier_state_o      (barrier_state_o),
      .release_write_valid_i(release_write_valid_i),
      .release_write_index_i(release_write_index_i),
      .release_write_time_i (release_write_time_i),
      .release_time_o       (release_time_o),
      .error_valid_o        (error_valid_o),
      .error_o              (error_o)
  );

endmodule
