// Link unit at full size, with the inputs of the ports' peer reads registered.
module bfa_layout_link
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDualDieCfg,
    parameter type fwd_req_t = bfa_fwd_req_t,
    parameter type fwd_rsp_t = bfa_fwd_rsp_t
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [StampWidth-1:0] arrival_stamp_i,

    // Die-to-die link
    output logic                           fwd_req_valid_o,
    input  logic                           fwd_req_ready_i,
    output fwd_req_t                       fwd_req_o,
    input  logic                           fwd_req_valid_i,
    output logic                           fwd_req_ready_o,
    input  fwd_req_t                       fwd_req_i,
    output logic                           fwd_rsp_valid_o,
    input  logic                           fwd_rsp_ready_i,
    output fwd_rsp_t                       fwd_rsp_o,
    input  logic                           fwd_rsp_valid_i,
    output logic                           fwd_rsp_ready_o,
    input  fwd_rsp_t                       fwd_rsp_i,
    input  logic     [Cfg.num_threads-1:0] fwd_wake_i,
    output logic                           link_alive_o,
    input  logic                           link_alive_i,
    output logic                           link_ready_o,
    input  logic                           link_ready_i,

    // Sync lane
    output logic          credit_o,
    input  logic          lane_take_i,
    output logic          intake_valid_o,
    input  logic          intake_ready_i,
    output bfa_sync_cmd_t intake_cmd_o,

    // Lock engine
    input  logic                                 send_valid_i,
    input  bfa_sync_cmd_t                        send_i,
    input  logic                                 drop_i,
    input  logic                                 cleanup_start_i,
    input  logic                                 cleanup_done_i,
    input  logic                                 done_valid_i,
    input  bfa_sync_done_t                       done_i,
    input  logic                                 status_write_valid_i,
    input  logic           [    NodeIdWidth-1:0] status_write_node_i,
    input  bfa_status_t                          status_write_i,
    output logic           [Cfg.num_threads-1:0] peer_busy_o,
    output logic                                 link_up_o,
    output logic                                 peer_down_o,
    output logic                                 peer_down_next_o,
    output logic                                 home_done_o,

    // Ports
    input  logic               [Cfg.num_ports-1:0]                    read_valid_i,
    output logic               [Cfg.num_ports-1:0]                    read_ready_o,
    input  logic               [Cfg.num_ports-1:0][ThreadIdWidth-1:0] read_thread_i,
    input  logic               [Cfg.num_ports-1:0][RespSlotWidth-1:0] read_slot_i,
    input  logic               [Cfg.num_ports-1:0][   StampWidth-1:0] read_stamp_i,
    output logic                                                      read_done_valid_o,
    output bfa_fwd_read_done_t                                        read_done_o,
    output logic                                                      done_valid_o,
    output bfa_sync_done_t                                            done_o,

    // Thread status
    output logic        [Cfg.num_threads-1:0] remote_wake_o,
    output logic        [  ThreadIdWidth-1:0] status_read_thread_o,
    input  bfa_status_t                       status_read_word_i,

    // Registers
    output logic           peer_alive_o,
    output logic           peer_ready_o,
    output logic           cleanup_o,
    output logic           error_valid_o,
    output bfa_err_event_t error_o
);

  localparam int unsigned NumPorts = Cfg.num_ports;

  // PEER READ REGISTERS
  // The ports drive their peer reads from the read path's queue registers in the top. Taken
  // straight from the unit's ports, a read's stamp would reach read_ready_o through the age
  // ranks within the 333 ps that the constraints leave between two ports.
  logic [NumPorts-1:0]                    read_valid_q;
  logic [NumPorts-1:0][ThreadIdWidth-1:0] read_thread_q;
  logic [NumPorts-1:0][RespSlotWidth-1:0] read_slot_q;
  logic [NumPorts-1:0][   StampWidth-1:0] read_stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q  <= '0;
      read_thread_q <= '0;
      read_slot_q   <= '0;
      read_stamp_q  <= '0;
    end else begin
      read_valid_q  <= read_valid_i;
      read_thread_q <= read_thread_i;
      read_slot_q   <= read_slot_i;
      read_stamp_q  <= read_stamp_i;
    end
  end

  // LINK UNIT

  bfa_peer_link #(
      .Cfg      (Cfg),
      .fwd_req_t(fwd_req_t),
      .fwd_rsp_t(fwd_rsp_t)
  ) u_peer_link (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .arrival_stamp_i     (arrival_stamp_i),
      .fwd_req_valid_o     (fwd_req_valid_o),
      .fwd_req_ready_i     (fwd_req_ready_i),
      .fwd_req_o           (fwd_req_o),
      .fwd_req_valid_i     (fwd_req_valid_i),
      .fwd_req_ready_o     (fwd_req_ready_o),
      .fwd_req_i           (fwd_req_i),
      .fwd_rsp_valid_o     (fwd_rsp_valid_o),
      .fwd_rsp_ready_i     (fwd_rsp_ready_i),
      .fwd_rsp_o           (fwd_rsp_o),
      .fwd_rsp_valid_i     (fwd_rsp_valid_i),
      .fwd_rsp_ready_o     (fwd_rsp_ready_o),
      .fwd_rsp_i           (fwd_rsp_i),
      .fwd_wake_i          (fwd_wake_i),
      .link_alive_o        (link_alive_o),
      .link_alive_i        (link_alive_i),
      .link_ready_o        (link_ready_o),
      .link_ready_i        (link_ready_i),
      .credit_o            (credit_o),
      .lane_take_i         (lane_take_i),
      .intake_valid_o      (intake_valid_o),
      .intake_ready_i      (intake_ready_i),
      .intake_cmd_o        (intake_cmd_o),
      .send_valid_i        (send_valid_i),
      .send_i              (send_i),
      .drop_i              (drop_i),
      .cleanup_start_i     (cleanup_start_i),
      .cleanup_done_i      (cleanup_done_i),
      .done_valid_i        (done_valid_i),
      .done_i              (done_i),
      .status_write_valid_i(status_write_valid_i),
      .status_write_node_i (status_write_node_i),
      .status_write_i      (status_write_i),
      .peer_busy_o         (peer_busy_o),
      .link_up_o           (link_up_o),
      .peer_down_o         (peer_down_o),
      .peer_down_next_o    (peer_down_next_o),
      .home_done_o         (home_done_o),
      .read_valid_i        (read_valid_q),
      .read_ready_o        (read_ready_o),
      .read_thread_i       (read_thread_q),
      .read_slot_i         (read_slot_q),
      .read_stamp_i        (read_stamp_q),
      .read_done_valid_o   (read_done_valid_o),
      .read_done_o         (read_done_o),
      .done_valid_o        (done_valid_o),
      .done_o              (done_o),
      .remote_wake_o       (remote_wake_o),
      .status_read_thread_o(status_read_thread_o),
      .status_read_word_i  (status_read_word_i),
      .peer_alive_o        (peer_alive_o),
      .peer_ready_o        (peer_ready_o),
      .cleanup_o           (cleanup_o),
      .error_valid_o       (error_valid_o),
      .error_o             (error_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(read_valid_q));
`endif

endmodule
