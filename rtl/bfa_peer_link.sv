// Die-to-die link unit: link levels, requester and home halves.
module bfa_peer_link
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

  localparam int unsigned NumEntries = Cfg.fwd_depth;
  localparam int unsigned CountWidth = $clog2(NumEntries + 1);

  // Alive stays low for twice the largest adapter latency after a reset, so that every level
  // and message of the peer that answered an earlier life has arrived before it rises.
  localparam int unsigned AliveHold = 2 * Cfg.link_latency + 2;
  localparam int unsigned HoldWidth = $clog2(AliveHold + 1);

  if (Cfg.peer_threads == 0 || NumEntries == 0 || NumEntries > 2 ** FwdTagWidth ||
      Cfg.num_threads > 2 ** ThreadIdWidth || Cfg.peer_threads > 2 ** ThreadIdWidth) begin : g_bad_cfg
    $error("bfa_peer_link needs peer threads and 1 to 16 forward-table entries");
  end

  // OWN LEVELS
  logic [HoldWidth-1:0] hold_count_q;
  logic                 alive_q;
  logic                 ready_q;
  logic                 takes_q;  // message readies, high from the second cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_count_q <= '0;
      alive_q      <= 1'b0;
      takes_q      <= 1'b0;
    end else begin
      if (hold_count_q != HoldWidth'(AliveHold - 1)) begin
        hold_count_q <= hold_count_q + 1'b1;
      end
      alive_q <= hold_count_q == HoldWidth'(AliveHold - 1);
      takes_q <= 1'b1;
    end
  end

  assign link_alive_o = alive_q;
  assign link_ready_o = ready_q;
  assign fwd_req_ready_o = takes_q;
  assign fwd_rsp_ready_o = takes_q;

  // PEER LEVELS
  logic peer_alive_q;
  logic peer_ready_q;
  logic peer_fell;
  logic cleanup_q;  // cycle f + 1
  logic flag_q;
  logic flag_d;
  logic capture;
  logic capture_q;
  logic seen_low_q;
  logic up_q;
  logic up_d;
  logic running_q;

  assign peer_fell = peer_alive_q && !link_alive_i;
  assign flag_d = peer_fell || (flag_q && !cleanup_done_i);
  assign capture = peer_fell && (!flag_q || cleanup_done_i);
  assign up_d = ready_q && link_ready_i && seen_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_alive_q <= 1'b0;
      peer_ready_q <= 1'b0;
      cleanup_q    <= 1'b0;
      flag_q       <= 1'b0;
      capture_q    <= 1'b0;
      ready_q      <= 1'b0;
      seen_low_q   <= 1'b0;
      up_q         <= 1'b0;
      running_q    <= 1'b0;
    end else begin
      peer_alive_q <= link_alive_i;
      peer_ready_q <= link_ready_i;
      cleanup_q    <= peer_fell;
      flag_q       <= flag_d;
      capture_q    <= capture;
      ready_q      <= alive_q && link_alive_i && !flag_q;
      seen_low_q   <= seen_low_q || (alive_q && !link_ready_i);
      up_q         <= up_d;
      running_q    <= (cleanup_start_i || running_q) && !cleanup_done_i;
    end
  end

  assign link_up_o    = up_q;
  assign peer_down_o  = flag_q;
  assign peer_down_next_o = flag_d;
  assign peer_alive_o = peer_alive_q;
  assign peer_ready_o = peer_ready_q;
  assign cleanup_o    = cleanup_start_i || running_q;

  // REQUESTER
  logic                  answer_take;
  logic [CountWidth-1:0] cleanup_count;

  assign answer_take = fwd_rsp_valid_i && takes_q && up_q;

  bfa_peer_link_requester #(
      .Cfg      (Cfg),
      .fwd_req_t(fwd_req_t),
      .fwd_rsp_t(fwd_rsp_t)
  ) u_requester (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .link_up_i        (up_q),
      .link_up_next_i   (up_d),
      .cleanup_i        (cleanup_q),
      .credit_o         (credit_o),
      .lane_take_i      (lane_take_i),
      .send_valid_i     (send_valid_i),
      .send_i           (send_i),
      .drop_i           (drop_i),
      .peer_busy_o      (peer_busy_o),
      .read_valid_i     (read_valid_i),
      .read_ready_o     (read_ready_o),
      .read_thread_i    (read_thread_i),
      .read_slot_i      (read_slot_i),
      .read_stamp_i     (read_stamp_i),
      .read_done_valid_o(read_done_valid_o),
      .read_done_o      (read_done_o),
      .done_valid_o     (done_valid_o),
      .done_o           (done_o),
      .fwd_req_valid_o  (fwd_req_valid_o),
      .fwd_req_ready_i  (fwd_req_ready_i),
      .fwd_req_o        (fwd_req_o),
      .answer_take_i    (answer_take),
      .answer_i         (fwd_rsp_i),
      .fwd_wake_i       (fwd_wake_i),
      .remote_wake_o    (remote_wake_o),
      .cleanup_count_o  (cleanup_count)
  );

  // HOME
  logic                  request_take;
  logic [CountWidth-1:0] answer_count;

  assign request_take = fwd_req_valid_i && takes_q && up_q && !flag_q;

  bfa_peer_link_home #(
      .Cfg      (Cfg),
      .fwd_req_t(fwd_req_t),
      .fwd_rsp_t(fwd_rsp_t)
  ) u_home (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .arrival_stamp_i     (arrival_stamp_i),
      .link_up_next_i      (up_d),
      .peer_down_i         (flag_q),
      .peer_down_next_i    (flag_d),
      .request_take_i      (request_take),
      .request_i           (fwd_req_i),
      .intake_valid_o      (intake_valid_o),
      .intake_ready_i      (intake_ready_i),
      .intake_cmd_o        (intake_cmd_o),
      .done_valid_i        (done_valid_i),
      .done_i              (done_i),
      .status_write_valid_i(status_write_valid_i),
      .status_write_node_i (status_write_node_i),
      .status_write_i      (status_write_i),
      .home_done_o         (home_done_o),
      .status_read_thread_o(status_read_thread_o),
      .status_read_word_i  (status_read_word_i),
      .fwd_rsp_valid_o     (fwd_rsp_valid_o),
      .fwd_rsp_ready_i     (fwd_rsp_ready_i),
      .fwd_rsp_o           (fwd_rsp_o),
      .answer_count_o      (answer_count)
  );

  // PEER CAPTURE
  // One PEER error each time the flag is set, with the requester's clean-up answers counted
  // in the address.
  logic           error_valid_q;
  bfa_err_event_t error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
      error_q       <= '0;
    end else begin
      error_valid_q <= capture_q;
      if (capture_q) begin
        error_q.err_class <= ErrClassPeer;
        error_q.code      <= 4'(SyncErrPeerReset);
        error_q.source    <= '0;
        error_q.addr      <= AddrWidth'(cleanup_count);
      end
    end
  end

  assign error_valid_o = error_valid_q;
  assign error_o = error_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The peer's ready implies its alive, as both come from its registers with one latency
  a_peer_ready_alive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_ready_i |-> link_alive_i);

  a_ready_alive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_ready_o |-> link_alive_o);

  a_cleanup_in_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cleanup_start_i || cleanup_done_i |-> flag_q);

  a_answers_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(answer_count) <= NumEntries);

  a_error_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    error_valid_o |-> error_o.err_class == ErrClassPeer && 32'(error_o.addr) <= NumEntries);

  a_levels_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        link_alive_o,
        link_ready_o,
        link_up_o,
        peer_down_o,
        fwd_req_ready_o,
        fwd_rsp_ready_o,
        error_valid_o
      }
  ));
`endif

endmodule
