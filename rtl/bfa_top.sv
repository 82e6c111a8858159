// Baitfish-AMU top level: four AXI5 ports, memory pipeline, coherence agent and sync units.
module bfa_top
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDefaultCfg,
    parameter type axi_req_t = bfa_axi_req_t,
    parameter type axi_rsp_t = bfa_axi_rsp_t,
    parameter type apb_req_t = bfa_apb_req_t,
    parameter type apb_rsp_t = bfa_apb_rsp_t,
    parameter type coh_req_t = bfa_coh_req_t,
    parameter type coh_rsp_t = bfa_coh_rsp_t,
    parameter type coh_snp_t = bfa_coh_snp_t,
    parameter type coh_ack_t = bfa_coh_ack_t,
    parameter type fwd_req_t = bfa_fwd_req_t,
    parameter type fwd_rsp_t = bfa_fwd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI5 subordinate ports
    input  axi_req_t [Cfg.num_ports-1:0] axi_req_i,
    output axi_rsp_t [Cfg.num_ports-1:0] axi_rsp_o,

    // Coherence port
    output logic     coh_req_valid_o,
    input  logic     coh_req_ready_i,
    output coh_req_t coh_req_o,
    input  logic     coh_rsp_valid_i,
    output logic     coh_rsp_ready_o,
    input  coh_rsp_t coh_rsp_i,
    input  logic     coh_snp_valid_i,
    output logic     coh_snp_ready_o,
    input  coh_snp_t coh_snp_i,
    output logic     coh_ack_valid_o,
    input  logic     coh_ack_ready_i,
    output coh_ack_t coh_ack_o,

    // Die-to-die link
    output logic                                             fwd_req_valid_o,
    input  logic                                             fwd_req_ready_i,
    output fwd_req_t                                         fwd_req_o,
    input  logic                                             fwd_req_valid_i,
    output logic                                             fwd_req_ready_o,
    input  fwd_req_t                                         fwd_req_i,
    output logic                                             fwd_rsp_valid_o,
    input  logic                                             fwd_rsp_ready_i,
    output fwd_rsp_t                                         fwd_rsp_o,
    input  logic                                             fwd_rsp_valid_i,
    output logic                                             fwd_rsp_ready_o,
    input  fwd_rsp_t                                         fwd_rsp_i,
    output logic     [peer_wake_width(Cfg.peer_threads)-1:0] fwd_wake_o,
    input  logic     [                  Cfg.num_threads-1:0] fwd_wake_i,
    output logic                                             link_alive_o,
    input  logic                                             link_alive_i,
    output logic                                             link_ready_o,
    input  logic                                             link_ready_i,

    // Configuration
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    input  logic [      TimeWidth-1:0] timebase_i,
    output logic [Cfg.num_threads-1:0] wake_o,
    output logic                       irq_o
);

  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned NumThreads = Cfg.num_threads;
  localparam int unsigned NumNodes = Cfg.num_threads + Cfg.peer_threads;  // own and peer threads
  localparam int unsigned NumLocks = Cfg.num_locks;
  localparam int unsigned NumBarriers = Cfg.num_barriers;
  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned NumPages = Cfg.num_pages;
  localparam int unsigned NumStatusReaders = NumPorts + 1;
  localparam int unsigned NumPeerStatusReaders = 2;  // registers, then the link
  localparam int unsigned NumSyncDone = SyncDoneSources;

  // ARRIVAL STAMP
  logic [StampWidth-1:0] arrival_stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_stamp_q <= '0;
    end else begin
      arrival_stamp_q <= arrival_stamp_q + 1'b1;
    end
  end

  // PORT ADAPTERS
  logic               [        NumPorts-1:0]                    mem_valid;
  logic               [        NumPorts-1:0]                    mem_ready;
  bfa_mem_req_t       [        NumPorts-1:0]                    mem_req;
  logic                                                         mem_resp_valid;
  bfa_mem_resp_t                                                mem_resp;

  logic               [        NumPorts-1:0]                    sync_valid;
  logic               [        NumPorts-1:0]                    sync_ready;
  bfa_sync_cmd_t      [        NumPorts-1:0]                    sync_cmd;
  logic               [        NumPorts-1:0][   StampWidth-1:0] sync_stamp;

  logic               [     NumSyncDone-1:0]                    sync_done_valid;
  bfa_sync_done_t     [     NumSyncDone-1:0]                    sync_done;

  logic               [NumStatusReaders-1:0][ThreadIdWidth-1:0] status_read_thread;
  bfa_status_t        [NumStatusReaders-1:0]                    status_read_word;

  logic               [        NumPorts-1:0]                    fwd_read_valid;
  logic               [        NumPorts-1:0]                    fwd_read_ready;
  logic               [        NumPorts-1:0][ThreadIdWidth-1:0] fwd_read_thread;
  logic               [        NumPorts-1:0][RespSlotWidth-1:0] fwd_read_slot;
  logic               [        NumPorts-1:0][   StampWidth-1:0] fwd_read_stamp;
  logic                                                         fwd_read_done_valid;
  bfa_fwd_read_done_t                                           fwd_read_done;
  logic                                                         fwd_link_up;

  logic               [   NumErrSources-1:0]                    error_valid;
  bfa_err_event_t     [   NumErrSources-1:0]                    error_event;

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    bfa_axi_port #(
        .Cfg      (Cfg),
        .PortIndex(port),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t)
    ) u_port (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .arrival_stamp_i      (arrival_stamp_q),
        .axi_req_i            (axi_req_i[port]),
        .axi_rsp_o            (axi_rsp_o[port]),
        .mem_valid_o          (mem_valid[port]),
        .mem_ready_i          (mem_ready[port]),
        .mem_req_o            (mem_req[port]),
        .mem_resp_valid_i     (mem_resp_valid),
        .mem_resp_i           (mem_resp),
        .sync_valid_o         (sync_valid[port]),
        .sync_ready_i         (sync_ready[port]),
        .sync_cmd_o           (sync_cmd[port]),
        .sync_done_valid_i    (sync_done_valid),
        .sync_done_i          (sync_done),
        .status_thread_o      (status_read_thread[port]),
        .status_word_i        (status_read_word[port]),
        .fwd_read_valid_o     (fwd_read_valid[port]),
        .fwd_read_ready_i     (fwd_read_ready[port]),
        .fwd_read_thread_o    (fwd_read_thread[port]),
        .fwd_read_slot_o      (fwd_read_slot[port]),
        .fwd_read_stamp_o     (fwd_read_stamp[port]),
        .fwd_read_done_valid_i(fwd_read_done_valid),
        .fwd_read_done_i      (fwd_read_done),
        .link_up_i            (fwd_link_up),
        .error_valid_o        (error_valid[port]),
        .error_o              (error_event[port])
    );

    assign sync_stamp[port] = sync_cmd[port].stamp;
  end


  for (genvar source = NumPorts; source < ErrSourceSnoop; source++) begin : g_no_port
    assign error_valid[source] = 1'b0;
    assign error_event[source] = '0;
  end

  // SYNC LANE
  logic          lane_valid;
  logic          lane_ready;
  bfa_sync_cmd_t lane_cmd;

  // Link side of the lane on a dual die
  logic          peer_down;
  logic          peer_down_next;
  logic          fwd_credit;
  logic          fwd_take;
  logic          intake_valid;
  logic          intake_ready;
  bfa_sync_cmd_t intake_cmd;

  if (Cfg.peer_threads == 0) begin : g_single_lane
    bfa_arrival_arbiter #(
        .NumInputs (NumPorts),
        .payload_t (bfa_sync_cmd_t),
        .StampWidth(StampWidth)
    ) u_sync_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .in_valid_i   (sync_valid),
        .in_ready_o   (sync_ready),
        .in_payload_i (sync_cmd),
        .in_stamp_i   (sync_stamp),
        .out_valid_o  (lane_valid),
        .out_ready_i  (lane_ready),
        .out_payload_o(lane_cmd)
    );

    logic unused_lane_link;
    assign unused_lane_link = ^{fwd_credit, intake_valid, intake_cmd};
    assign fwd_take = 1'b0;
    assign intake_ready = 1'b0;
  end else begin : g_dual_lane
    localparam int unsigned NumLaneInputs = NumPorts + 1;
    localparam int unsigned SourceWidth = $clog2(NumLaneInputs);
    localparam int unsigned IntakeSource = NumPorts;

    logic [NumLaneInputs-1:0] source_valid;
    bfa_sync_cmd_t [NumLaneInputs-1:0] source_cmd;
    logic [NumLaneInputs-1:0][StampWidth-1:0] source_stamp;
    logic [NumLaneInputs-1:0] lane_in_valid;
    logic [NumLaneInputs-1:0] lane_in_ready;
    bfa_sync_cmd_t [NumLaneInputs-1:0] lane_in_cmd;
    logic [NumLaneInputs-1:0][StampWidth-1:0] lane_in_stamp;
    logic [NumPorts-1:0] port_forward;
    logic lane_out_valid;
    logic lane_drop;
    logic [NumLaneInputs-1:0][StampWidth-1:0] head_age;
    logic [NumLaneInputs-1:0] aged_q;
    logic [NumLaneInputs-1:0] capped;
    logic [NumLaneInputs-1:0] candidate;
    logic [NumLaneInputs-1:0] capped_candidate;
    logic [SourceWidth-1:0] last_capped_q;  // source of the last capped take
    logic [SourceWidth-1:0] rotate_pointer;
    logic rotate_found;
    logic [SourceWidth-1:0] rotate_source;
    logic [NumLaneInputs-1:0] rotate_winner;

    // A head AgeLimit cycles old is capped, and the flag keeps it capped after its 16-bit age
    // wraps. A port head is presented from age zero, so its flag is exact. An intake head can
    // reach the front already old, and its 16-bit age is taken at face value then, which is
    // exact while no intake command waits 65,536 cycles.
    localparam int unsigned AgeLimit = 2 ** (StampWidth - 2);

    for (genvar port = 0; port < NumPorts; port++) begin : g_lane_port
      assign source_valid[port] = sync_valid[port];
      assign source_cmd[port]   = sync_cmd[port];
      assign source_stamp[port] = sync_stamp[port];
      assign port_forward[port] = sync_cmd[port].forward;
    end

    assign source_valid[IntakeSource] = intake_valid;
    assign source_cmd[IntakeSource]   = intake_cmd;
    assign source_stamp[IntakeSource] = intake_cmd.stamp;

    // AGE CAP
    for (genvar source = 0; source < NumLaneInputs; source++) begin : g_lane_age
      assign head_age[source] = arrival_stamp_q - source_stamp[source];
      assign capped[source]   = aged_q[source] || head_age[source] >= StampWidth'(AgeLimit);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        aged_q <= '0;
      end else begin
        for (int source = 0; source < NumLaneInputs; source++) begin
          aged_q[source] <= source_valid[source] && !lane_in_ready[source] &&
                            (capped[source] || head_age[source] == StampWidth'(AgeLimit - 1));
        end
      end
    end

    // CANDIDATES
    // A port whose head is a bit-15 command is no candidate while no forward-table entry is
    // free, so the other sources pass it and the home's intake always drains.
    assign candidate[IntakeSource] = intake_valid;
    for (genvar port = 0; port < NumPorts; port++) begin : g_lane_candidate
      assign candidate[port] = sync_valid[port] && (!port_forward[port] || fwd_credit);
    end

    assign capped_candidate = candidate & capped;

    // ROTATING TIE AMONG CAPPED
    // Capped candidates all count as stamped AgeLimit cycles ago, older than any other, so
    // the arbiter is shown only the one picked here.
    assign rotate_pointer = (last_capped_q == SourceWidth'(NumLaneInputs - 1)) ?
        '0 : last_capped_q + 1'b1;

    bfa_rotate_pick #(
        .Width(NumLaneInputs)
    ) u_capped_pick (
        .request_i(capped_candidate),
        .pointer_i(rotate_pointer),
        .found_o  (rotate_found),
        .index_o  (rotate_source)
    );

    always_comb begin
      rotate_winner = '0;
      rotate_winner[rotate_source] = 1'b1;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_capped_q <= SourceWidth'(NumLaneInputs - 1);
      end else if (|(lane_in_ready & capped)) begin
        last_capped_q <= rotate_source;
      end
    end

    for (genvar source = 0; source < NumLaneInputs; source++) begin : g_lane_input
      assign lane_in_valid[source] = rotate_found ? rotate_winner[source] : candidate[source];
      assign lane_in_cmd[source]   = source_cmd[source];
      assign lane_in_stamp[source] = source_stamp[source];
    end

    assign sync_ready = lane_in_ready[NumPorts-1:0];
    assign intake_ready = lane_in_ready[IntakeSource];
    assign fwd_take = |(lane_in_ready[NumPorts-1:0] & port_forward);

    bfa_arrival_arbiter #(
        .NumInputs (NumLaneInputs),
        .payload_t (bfa_sync_cmd_t),
        .StampWidth(StampWidth)
    ) u_sync_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .in_valid_i   (lane_in_valid),
        .in_ready_o   (lane_in_ready),
        .in_payload_i (lane_in_cmd),
        .in_stamp_i   (lane_in_stamp),
        .out_valid_o  (lane_out_valid),
        .out_ready_i  (lane_ready || lane_drop),
        .out_payload_o(lane_cmd)
    );

    // A forwarded command presented at S0 while the peer-down flag is set is removed there
    // without acceptance, and the lane moves on as after an acceptance.
    assign lane_drop  = lane_out_valid && lane_cmd.peer && peer_down;
    assign lane_valid = lane_out_valid && !lane_drop;
  end

  logic lane_to_barrier;
  logic lock_cmd_ready;
  logic barrier_cmd_ready;

  assign lane_to_barrier = lane_cmd.kind == SyncArrive;
  assign lane_ready = lane_to_barrier ? barrier_cmd_ready : lock_cmd_ready;

  // MEMORY PIPELINE
  logic             [      NumPages-1:0] page_write_through;

  logic                                  acquire_valid;
  logic                                  acquire_ready;
  bfa_acquire_t                          acquire;
  logic                                  write_clean_credit;
  logic                                  write_clean_take;
  logic                                  write_clean_valid;
  bfa_write_clean_t                      write_clean;

  logic             [   NumTrackers-1:0] fill_arrived;
  logic                                  fill_read_valid;
  logic             [TrackerIdWidth-1:0] fill_read_tracker;
  logic             [     LineWidth-1:0] fill_data;
  logic             [   NumTrackers-1:0] tracker_acquiring;

  logic                                  ack_credit;
  logic                                  ack_take;
  logic                                  comp_ack_valid;
  bfa_comp_ack_t                         comp_ack;

  logic                                  snoop_valid;
  logic                                  snoop_ready;
  bfa_coh_snp_t                          snoop;
  logic                                  snoop_rsp_valid;
  bfa_snoop_rsp_t                        snoop_rsp;

  bfa_mem_pipe #(
      .Cfg(Cfg)
  ) u_mem_pipe (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .req_valid_i         (mem_valid),
      .req_ready_o         (mem_ready),
      .req_i               (mem_req),
      .resp_valid_o        (mem_resp_valid),
      .resp_o              (mem_resp),
      .page_write_through_i(page_write_through),
      .acquire_valid_o     (acquire_valid),
      .acquire_ready_i     (acquire_ready),
      .acquire_o           (acquire),
      .write_clean_credit_i(write_clean_credit),
      .write_clean_take_o  (write_clean_take),
      .write_clean_valid_o (write_clean_valid),
      .write_clean_o       (write_clean),
      .fill_arrived_i      (fill_arrived),
      .fill_read_valid_o   (fill_read_valid),
      .fill_read_tracker_o (fill_read_tracker),
      .fill_data_i         (fill_data),
      .tracker_acquiring_o (tracker_acquiring),
      .ack_credit_i        (ack_credit),
      .ack_take_o          (ack_take),
      .comp_ack_valid_o    (comp_ack_valid),
      .comp_ack_o          (comp_ack),
      .snoop_valid_i       (snoop_valid),
      .snoop_ready_o       (snoop_ready),
      .snoop_i             (snoop),
      .snoop_rsp_valid_o   (snoop_rsp_valid),
      .snoop_rsp_o         (snoop_rsp)
  );

  // COHERENCE AGENT
  bfa_coh_agent #(
      .Cfg      (Cfg),
      .coh_req_t(coh_req_t),
      .coh_rsp_t(coh_rsp_t),
      .coh_snp_t(coh_snp_t),
      .coh_ack_t(coh_ack_t)
  ) u_coh_agent (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .coh_req_valid_o     (coh_req_valid_o),
      .coh_req_ready_i     (coh_req_ready_i),
      .coh_req_o           (coh_req_o),
      .coh_rsp_valid_i     (coh_rsp_valid_i),
      .coh_rsp_ready_o     (coh_rsp_ready_o),
      .coh_rsp_i           (coh_rsp_i),
      .coh_snp_valid_i     (coh_snp_valid_i),
      .coh_snp_ready_o     (coh_snp_ready_o),
      .coh_snp_i           (coh_snp_i),
      .coh_ack_valid_o     (coh_ack_valid_o),
      .coh_ack_ready_i     (coh_ack_ready_i),
      .coh_ack_o           (coh_ack_o),
      .acquire_valid_i     (acquire_valid),
      .acquire_ready_o     (acquire_ready),
      .acquire_i           (acquire),
      .write_clean_credit_o(write_clean_credit),
      .write_clean_take_i  (write_clean_take),
      .write_clean_valid_i (write_clean_valid),
      .write_clean_i       (write_clean),
      .fill_arrived_o      (fill_arrived),
      .fill_read_valid_i   (fill_read_valid),
      .fill_read_tracker_i (fill_read_tracker),
      .fill_data_o         (fill_data),
      .tracker_acquiring_i (tracker_acquiring),
      .ack_credit_o        (ack_credit),
      .ack_take_i          (ack_take),
      .comp_ack_valid_i    (comp_ack_valid),
      .comp_ack_i          (comp_ack),
      .snoop_valid_o       (snoop_valid),
      .snoop_ready_i       (snoop_ready),
      .snoop_o             (snoop),
      .snoop_rsp_valid_i   (snoop_rsp_valid),
      .snoop_rsp_i         (snoop_rsp),
      .error_valid_o       (error_valid[ErrSourceCoh]),
      .error_o             (error_event[ErrSourceCoh]),
      .snoop_error_valid_o (error_valid[ErrSourceSnoop]),
      .snoop_error_o       (error_event[ErrSourceSnoop])
  );

  // LOCK ENGINE
  bfa_lock_cfg_t [NumLocks-1:0] lock_cfg;
  logic [NumLocks-1:0] lock_busy;
  logic [NumLocks-1:0][SemCountWidth-1:0] lock_count;
  logic count_load_valid;
  logic requeue_take;
  logic revoke_take;
  logic [LockIdWidth-1:0] count_load_lock;
  logic [SemCountWidth-1:0] count_load_value;

  logic lock_done_valid;
  logic lock_status_valid;
  logic [NodeIdWidth-1:0] lock_status_node;
  bfa_status_t lock_status;

  logic [NumNodes-1:0] thread_waiting;
  logic [NumNodes-1:0] grant_wake;
  logic [NumNodes-1:0] timeout_wake;
  logic [NumNodes-1:0][LockIdWidth-1:0] wake_lock;
  logic [NumNodes-1:0] wake_shared;

  // Bit-15 commands and the home clean-up, joined to the link on a dual die
  logic [NumThreads-1:0] fwd_peer_busy;
  logic fwd_peer_down;
  logic fwd_send_valid;
  bfa_sync_cmd_t fwd_send;
  logic fwd_drop;
  logic cleanup_start;
  logic cleanup_done;

  bfa_lock_engine #(
      .Cfg(Cfg)
  ) u_lock_engine (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .timebase_i          (timebase_i),
      .cmd_valid_i         (lane_valid && !lane_to_barrier),
      .cmd_ready_o         (lock_cmd_ready),
      .cmd_i               (lane_cmd),
      .done_valid_o        (lock_done_valid),
      .done_o              (sync_done[0]),
      .status_write_valid_o(lock_status_valid),
      .status_write_node_o (lock_status_node),
      .status_write_o      (lock_status),
      .thread_waiting_i    (thread_waiting),
      .grant_wake_o        (grant_wake),
      .timeout_wake_o      (timeout_wake),
      .wake_lock_o         (wake_lock),
      .wake_shared_o       (wake_shared),
      .lock_cfg_i          (lock_cfg),
      .lock_busy_o         (lock_busy),
      .count_load_valid_i  (count_load_valid),
      .count_load_lock_i   (count_load_lock),
      .count_load_value_i  (count_load_value),
      .lock_count_o        (lock_count),
      .requeue_take_o      (requeue_take),
      .revoke_take_o       (revoke_take),
      .peer_busy_i         (fwd_peer_busy),
      .link_up_i           (fwd_link_up),
      .fwd_send_valid_o    (fwd_send_valid),
      .fwd_send_o          (fwd_send),
      .fwd_drop_o          (fwd_drop),
      .peer_down_i         (fwd_peer_down),
      .cleanup_start_o     (cleanup_start),
      .cleanup_done_o      (cleanup_done),
      .error_valid_o       (error_valid[ErrSourceLock]),
      .error_o             (error_event[ErrSourceLock])
  );

  // BARRIER UNIT
  bfa_barrier_cfg_t   [   NumBarriers-1:0]                     barrier_cfg;
  logic               [   NumBarriers-1:0]                     barrier_busy;
  bfa_barrier_state_t [   NumBarriers-1:0]                     barrier_state;
  logic                                                        release_write_valid;
  logic               [BarrierIdWidth-1:0]                     release_write_index;
  logic               [     TimeWidth-1:0]                     release_write_time;
  logic               [   NumBarriers-1:0][     TimeWidth-1:0] release_time;

  logic                                                        barrier_status_valid;
  logic               [ ThreadIdWidth-1:0]                     barrier_status_thread;
  bfa_status_t                                                 barrier_status;

  logic               [    NumThreads-1:0]                     barrier_wake;
  logic               [    NumThreads-1:0][BarrierIdWidth-1:0] wake_barrier;

  bfa_barrier #(
      .Cfg(Cfg)
  ) u_barrier (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .timebase_i           (timebase_i),
      .cmd_valid_i          (lane_valid && lane_to_barrier),
      .cmd_ready_o          (barrier_cmd_ready),
      .cmd_i                (lane_cmd),
      .done_valid_o         (sync_done_valid[1]),
      .done_o               (sync_done[1]),
      .status_write_valid_o (barrier_status_valid),
      .status_write_thread_o(barrier_status_thread),
      .status_write_o       (barrier_status),
      .thread_waiting_i     (thread_waiting[NumThreads-1:0]),
      .lock_accept_i        (lane_valid && !lane_to_barrier && lock_cmd_ready && !lane_cmd.peer),
      .lock_accept_thread_i (lane_cmd.thread),
      .lock_accept_kind_i   (lane_cmd.kind),
      .lock_accept_forward_i(lane_cmd.forward),
      .peer_busy_i          (fwd_peer_busy),
      .requeue_take_i       (requeue_take || revoke_take),
      .wake_o               (barrier_wake),
      .wake_barrier_o       (wake_barrier),
      .barrier_cfg_i        (barrier_cfg),
      .barrier_busy_o       (barrier_busy),
      .barrier_state_o      (barrier_state),
      .release_write_valid_i(release_write_valid),
      .release_write_index_i(release_write_index),
      .release_write_time_i (release_write_time),
      .release_time_o       (release_time),
      .error_valid_o        (error_valid[ErrSourceBarrier]),
      .error_o              (error_event[ErrSourceBarrier])
  );

  // THREAD STATUS
  logic        [          NumThreads-1:0]                    remote_wake;
  logic                                                      peer_reset;
  logic        [NumPeerStatusReaders-1:0][ThreadIdWidth-1:0] peer_status_read_thread;
  bfa_status_t [NumPeerStatusReaders-1:0]                    peer_status_read_word;

  bfa_thread_status #(
      .Cfg           (Cfg),
      .NumReaders    (NumStatusReaders),
      .NumPeerReaders(NumPeerStatusReaders)
  ) u_thread_status (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .lock_write_valid_i    (lock_status_valid),
      .lock_write_node_i     (lock_status_node),
      .lock_write_i          (lock_status),
      .barrier_write_valid_i (barrier_status_valid),
      .barrier_write_thread_i(barrier_status_thread),
      .barrier_write_i       (barrier_status),
      .grant_wake_i          (grant_wake),
      .timeout_wake_i        (timeout_wake),
      .wake_lock_i           (wake_lock),
      .wake_shared_i         (wake_shared),
      .barrier_wake_i        (barrier_wake),
      .wake_barrier_i        (wake_barrier),
      .remote_wake_i         (remote_wake),
      .peer_down_i           (peer_down),
      .peer_down_next_i      (peer_down_next),
      .peer_reset_i          (peer_reset),
      .read_thread_i         (status_read_thread),
      .read_word_o           (status_read_word),
      .peer_read_thread_i    (peer_status_read_thread),
      .peer_read_word_o      (peer_status_read_word),
      .thread_waiting_o      (thread_waiting),
      .wake_o                (wake_o),
      .fwd_wake_o            (fwd_wake_o)
  );

  assign peer_status_read_thread[0] = status_read_thread[NumPorts];

  // REGISTERS
  logic           peer_alive;
  logic           peer_ready;
  logic           link_up;
  logic           link_cleanup;
  logic           link_error_valid;
  bfa_err_event_t link_error;

  bfa_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .apb_req_i              (apb_req_i),
      .apb_rsp_o              (apb_rsp_o),
      .lock_cfg_o             (lock_cfg),
      .lock_busy_i            (lock_busy),
      .lock_count_i           (lock_count),
      .count_load_valid_o     (count_load_valid),
      .count_load_lock_o      (count_load_lock),
      .count_load_value_o     (count_load_value),
      .page_write_through_o   (page_write_through),
      .barrier_cfg_o          (barrier_cfg),
      .barrier_busy_i         (barrier_busy),
      .barrier_state_i        (barrier_state),
      .release_write_valid_o  (release_write_valid),
      .release_write_index_o  (release_write_index),
      .release_write_time_o   (release_write_time),
      .release_time_i         (release_time),
      .status_read_thread_o   (status_read_thread[NumPorts]),
      .status_read_word_i     (status_read_word[NumPorts]),
      .peer_status_read_word_i(peer_status_read_word[0]),
      .peer_alive_i           (peer_alive),
      .peer_ready_i           (peer_ready),
      .ready_i                (link_ready_o),
      .link_up_i              (link_up),
      .peer_down_i            (peer_down),
      .cleanup_i              (link_cleanup),
      .error_valid_i          (error_valid),
      .error_i                (error_event),
      .link_error_valid_i     (link_error_valid),
      .link_error_i           (link_error),
      .irq_o                  (irq_o)
  );

  // DIE-TO-DIE LINK
  if (Cfg.peer_threads == 0) begin : g_single_die
    logic unused_link;
    assign unused_link = ^{fwd_req_ready_i, fwd_req_valid_i, fwd_req_i, fwd_rsp_ready_i,
                           fwd_rsp_valid_i, fwd_rsp_i, fwd_wake_i, link_alive_i, link_ready_i,
                           peer_status_read_word[1], intake_ready, fwd_take};

    assign fwd_req_valid_o = 1'b0;
    assign fwd_req_o = '0;
    assign fwd_req_ready_o = 1'b0;
    assign fwd_rsp_valid_o = 1'b0;
    assign fwd_rsp_o = '0;
    assign fwd_rsp_ready_o = 1'b0;
    assign link_alive_o = 1'b0;
    assign link_ready_o = 1'b0;

    assign remote_wake = '0;
    assign peer_reset = 1'b0;
    assign peer_status_read_thread[1] = '0;
    assign peer_alive = 1'b0;
    assign peer_ready = 1'b0;
    assign link_up = 1'b0;
    assign peer_down = 1'b0;
    assign peer_down_next = 1'b0;
    assign link_cleanup = 1'b0;
    assign link_error_valid = 1'b0;
    assign link_error = '0;
    assign fwd_credit = 1'b0;
    assign intake_valid = 1'b0;
    assign intake_cmd = '0;
    assign sync_done_valid[0] = lock_done_valid;

    logic unused_fwd_read;
    assign unused_fwd_read = ^{fwd_read_valid, fwd_read_thread, fwd_read_slot, fwd_read_stamp};
    assign fwd_read_ready = '0;
    assign fwd_read_done_valid = 1'b0;
    assign fwd_read_done = '0;
    assign sync_done_valid[2] = 1'b0;
    assign sync_done[2] = '0;

    logic unused_forwarding;
    assign unused_forwarding = ^{fwd_send_valid, fwd_send, fwd_drop, cleanup_start, cleanup_done};
    assign fwd_peer_busy = '0;
    assign fwd_link_up = 1'b0;
    assign fwd_peer_down = 1'b0;
  end else begin : g_dual_die
    logic home_done;

    assign fwd_link_up = link_up;
    assign fwd_peer_down = peer_down;

    // The lock engine's done of a forwarded command is the home's answer, never a port's B
    assign sync_done_valid[0] = lock_done_valid && !home_done;

    bfa_peer_link #(
        .Cfg      (Cfg),
        .fwd_req_t(fwd_req_t),
        .fwd_rsp_t(fwd_rsp_t)
    ) u_peer_link (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .arrival_stamp_i     (arrival_stamp_q),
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
        .credit_o            (fwd_credit),
        .lane_take_i         (fwd_take),
        .intake_valid_o      (intake_valid),
        .intake_ready_i      (intake_ready),
        .intake_cmd_o        (intake_cmd),
        .send_valid_i        (fwd_send_valid),
        .send_i              (fwd_send),
        .drop_i              (fwd_drop),
        .cleanup_start_i     (cleanup_start),
        .cleanup_done_i      (cleanup_done),
        .done_valid_i        (lock_done_valid),
        .done_i              (sync_done[0]),
        .status_write_valid_i(lock_status_valid),
        .status_write_node_i (lock_status_node),
        .status_write_i      (lock_status),
        .peer_busy_o         (fwd_peer_busy),
        .link_up_o           (link_up),
        .peer_down_o         (peer_down),
        .peer_down_next_o    (peer_down_next),
        .home_done_o         (home_done),
        .read_valid_i        (fwd_read_valid),
        .read_ready_o        (fwd_read_ready),
        .read_thread_i       (fwd_read_thread),
        .read_slot_i         (fwd_read_slot),
        .read_stamp_i        (fwd_read_stamp),
        .read_done_valid_o   (fwd_read_done_valid),
        .read_done_o         (fwd_read_done),
        .done_valid_o        (sync_done_valid[2]),
        .done_o              (sync_done[2]),
        .remote_wake_o       (remote_wake),
        .status_read_thread_o(peer_status_read_thread[1]),
        .status_read_word_i  (peer_status_read_word[1]),
        .peer_alive_o        (peer_alive),
        .peer_ready_o        (peer_ready),
        .cleanup_o           (link_cleanup),
        .error_valid_o       (link_error_valid),
        .error_o             (link_error)
    );

    assign peer_reset = cleanup_start;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lane_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_valid && !lane_ready |=> lane_valid && $stable(
      lane_cmd
  ));

  a_stamp_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(arrival_stamp_q));

  // LANE AGE
  if (Cfg.peer_threads != 0) begin : g_lane_age_checks
    for (genvar source = 0; source <= NumPorts; source++) begin : g_source
      a_aged_stable :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_dual_lane.aged_q[source] && !g_dual_lane.lane_in_ready[source] |=>
          g_dual_lane.aged_q[source] &&
          (!g_dual_lane.source_valid[source] || $stable(
          g_dual_lane.source_stamp[source]
      )));
    end

    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      a_aged_presented :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_dual_lane.aged_q[port] |-> sync_valid[port]);

      a_young_head :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        sync_valid[port] && !g_dual_lane.aged_q[port] |->
          32'(g_dual_lane.head_age[port]) < g_dual_lane.AgeLimit);
    end

    // An intake head can arrive old, but one that has waited unflagged must still be young
    a_young_intake :
    assert property (@(posedge clk_i) disable iff (!rst_ni) intake_valid && $past(
        intake_valid && !intake_ready
    ) && !g_dual_lane.aged_q[NumPorts] |-> 32'(arrival_stamp_q - intake_cmd.stamp) <
        g_dual_lane.AgeLimit);

    a_capped_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      |(g_dual_lane.lane_in_ready & ~g_dual_lane.capped) |->
        !(|g_dual_lane.capped_candidate));
  end
`endif

endmodule
