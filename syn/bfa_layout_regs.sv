// Register block with every lock and 8 of its barriers, laid out on its own.
module bfa_layout_regs
  import bfa_pkg::*;
#(
    // Default configuration with num_barriers 8
    parameter bfa_cfg_t Cfg = '{
        num_ports: 4,
        num_trackers: 32,
        num_ops: 128,
        num_lines: 64,
        num_locks: 256,
        num_threads: 128,
        peer_threads: 0,
        fwd_depth: 0,
        link_latency: 0,
        num_barriers: 8,
        num_walkers: 4,
        num_pages: 256,
        resp_slots: 64,
        write_clean_credits: 8,
        ack_queue_depth: 8,
        atomic_base: 44'h000_4000_0000,
        atomic_size: 44'h000_0010_0000,
        sync_base: 44'h000_4010_0000,
        sync_size: 44'h000_0001_0000,
        id_value: 32'hBFA0_0100
    }
) (
    input logic clk_i,
    input logic rst_ni,

    input  bfa_apb_req_t apb_req_i,
    output bfa_apb_rsp_t apb_rsp_o,

    output bfa_lock_cfg_t [Cfg.num_locks-1:0]                    lock_cfg_o,
    input  logic          [Cfg.num_locks-1:0]                    lock_busy_i,
    input  logic          [Cfg.num_locks-1:0][SemCountWidth-1:0] lock_count_i,
    output logic                                                 count_load_valid_o,
    output logic          [  LockIdWidth-1:0]                    count_load_lock_o,
    output logic          [SemCountWidth-1:0]                    count_load_value_o,
    output logic          [Cfg.num_pages-1:0]                    page_write_through_o,

    output bfa_barrier_cfg_t   [Cfg.num_barriers-1:0]                barrier_cfg_o,
    input  logic               [Cfg.num_barriers-1:0]                barrier_busy_i,
    input  bfa_barrier_state_t [Cfg.num_barriers-1:0]                barrier_state_i,
    output logic                                                     release_write_valid_o,
    output logic               [  BarrierIdWidth-1:0]                release_write_index_o,
    output logic               [       TimeWidth-1:0]                release_write_time_o,
    input  logic               [Cfg.num_barriers-1:0][TimeWidth-1:0] release_time_i,

    output logic        [ThreadIdWidth-1:0] status_read_thread_o,
    input  bfa_status_t                     status_read_word_i,

    input logic           [NumErrSources-1:0] error_valid_i,
    input bfa_err_event_t [NumErrSources-1:0] error_i,

    output logic irq_o
);

  bfa_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .apb_req_i              (apb_req_i),
      .apb_rsp_o              (apb_rsp_o),
      .lock_cfg_o             (lock_cfg_o),
      .lock_busy_i            (lock_busy_i),
      .lock_count_i           (lock_count_i),
      .count_load_valid_o     (count_load_valid_o),
      .count_load_lock_o      (count_load_lock_o),
      .count_load_value_o     (count_load_value_o),
      .page_write_through_o   (page_write_through_o),
      .barrier_cfg_o          (barrier_cfg_o),
      .barrier_busy_i         (barrier_busy_i),
      .barrier_state_i        (barrier_state_i),
      .release_write_valid_o  (release_write_valid_o),
      .release_write_index_o  (release_write_index_o),
      .release_write_time_o   (release_write_time_o),
      .release_time_i         (release_time_i),
      .status_read_thread_o   (status_read_thread_o),
      .status_read_word_i     (status_read_word_i),
      .peer_status_read_word_i('0),
      .peer_alive_i           (1'b0),
      .peer_ready_i           (1'b0),
      .ready_i                (1'b0),
      .link_up_i              (1'b0),
      .peer_down_i            (1'b0),
      .cleanup_i              (1'b0),
      .error_valid_i          (error_valid_i),
      .error_i                (error_i),
      .link_error_valid_i     (1'b0),
      .link_error_i           ('0),
      .irq_o                  (irq_o)
  );

endmodule
