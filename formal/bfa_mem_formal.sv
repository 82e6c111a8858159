// Memory pipeline with free port heads, a stand-in coherence agent and the ordering invariants.
module bfa_mem_formal
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t    Cfg          = BfaFormalCfg,
    parameter int unsigned FillDelayMax = 4,
    parameter int unsigned StallMax     = 2,
    parameter bit          ZeroData     = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Free choices
    input logic        [Cfg.num_ports-1:0]      request_valid_i,
    input bfa_mem_op_t [Cfg.num_ports-1:0]      request_op_i,
    input logic        [Cfg.num_ports-1:0][1:0] request_line_i,
    input logic        [Cfg.num_ports-1:0][2:0] request_slot_i,
    input logic        [Cfg.num_pages-1:0]      write_through_i,
    input logic                                 acquire_ready_i,
    input logic                                 write_clean_credit_i,
    input logic                                 ack_credit_i,
    input logic                                 fill_valid_i,
    input logic        [              1:0]      fill_tracker_i,
    input logic        [    LineWidth-1:0]      fill_data_i,
    input logic                                 snoop_valid_i,
    input bfa_snp_e                             snoop_kind_i,
    input logic        [              1:0]      snoop_line_i
);

  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned NumSlots = 8;
  localparam int unsigned NumWatched = 3;
  localparam int unsigned PortBits = $clog2(NumPorts);
  localparam int unsigned SequenceWidth = 5;

  // RESPONSE BOUND
  // A request reaches K within seven cycles of acceptance, because a snoop passes over each
  // head of the D queue at most once. Every operation in the op table needs at most one
  // ownership of its line, because a snoop is answered only after the fill's first operation.
  // One ownership costs at most the snoop it queues behind, the acquire, the home's delay, the
  // fill's wait at I and the execution from I to the response. A victim read or fill ahead of
  // the fill can hand the turn to a replay, which adds one cycle for each.
  localparam int unsigned SnoopCycles = 6 + 5 + (NumWatched - 1) + StallMax;
  localparam int unsigned AcquireCycles = 5 + 1 + StallMax;
  localparam int unsigned HomeCycles = FillDelayMax + 1;
  localparam int unsigned FillWaitCycles = NumWatched + 2 * NumTrackers - 1 + 2 * NumTrackers - 1;
  localparam int unsigned ExecuteCycles = 6 + StallMax;
  localparam int unsigned OwnershipCycles =
      SnoopCycles + AcquireCycles + HomeCycles + FillWaitCycles + ExecuteCycles;
  localparam int unsigned ResponseBound = 7 + Cfg.num_ops * OwnershipCycles;
  localparam int unsigned AgeWidth = $clog2(ResponseBound + 2);
  localparam int unsigned StallWidth = $clog2(StallMax + 2);
  localparam int unsigned DelayWidth = $clog2(FillDelayMax + 2);
  localparam logic [LineAddrWidth-1:0] BaseLine = LineAddrWidth'(44'h000_4000_0000 >> 6);

  typedef logic [SequenceWidth-1:0] sequence_t;

  // Lines 0 and 1 share a page, line 2 sits on the next one
  function automatic logic [LineAddrWidth-1:0] watched_line(input logic [1:0] index);
    case (index)
      2'd0: return BaseLine;
      2'd1: return BaseLine + 1'b1;
      default: return BaseLine + LineAddrWidth'(64);
    endcase
  endfunction

  function automatic logic [1:0] line_index(input logic [LineAddrWidth-1:0] line);
    if (line == BaseLine) return 2'd0;
    if (line == BaseLine + 1'b1) return 2'd1;
    if (line == BaseLine + LineAddrWidth'(64)) return 2'd2;
    return 2'd3;
  endfunction

  // Atomics get the shape that the port adapter gives them: aligned, strobes on the target
  function automatic bfa_mem_op_t shape(input bfa_mem_op_t request);
    bfa_mem_op_t op;
    op = request;
    // Zero data keeps every line at zero, and the compare value alone decides whether an
    // AtomicCompare writes, which is all the control logic sees of the data.
    if (ZeroData) begin
      op.data    = '0;
      op.compare = {DataWidth{request.compare[0]}};
    end
    if (op.kind >= MemAtomicStore) begin
      if (op.kind != MemAtomicCompare && op.size > 3'd3) op.size = 3'd3;
      op.offset = op.offset & ~((4'd1 << op.size) - 4'd1);
      for (int unsigned lane = 0; lane < StrbWidth; lane++) begin
        op.strb[lane] = lane >= 32'(op.offset) && lane < 32'(op.offset) + (32'd1 << op.size);
      end
    end
    return op;
  endfunction

  // ARRIVAL STAMP
  logic [StampWidth-1:0] stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q <= '0;
    end else begin
      stamp_q <= stamp_q + 1'b1;
    end
  end

  // PORT HEADS
  // A head stays until the dispatcher takes it. A new head takes a free response slot.
  logic         [NumPorts-1:0]               head_valid_q;
  bfa_mem_req_t [NumPorts-1:0]               head_q;
  logic         [NumPorts-1:0]               req_ready;
  logic         [NumPorts-1:0]               accept;
  logic         [NumPorts-1:0][NumSlots-1:0] outstanding_q;

  assign accept = head_valid_q & req_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      head_q       <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (!head_valid_q[port] || accept[port]) begin
          head_valid_q[port] <= request_valid_i[port] && request_line_i[port] != 2'd3 &&
              request_op_i[port].kind <= MemAtomicCompare && request_op_i[port].size <= 3'd4 &&
              !outstanding_q[port][request_slot_i[port]] &&
              !(accept[port] && head_q[port].tag.slot[2:0] == request_slot_i[port]);
          head_q[port].op <= shape(request_op_i[port]);
          head_q[port].op.line <= watched_line(request_line_i[port]);
          head_q[port].tag.port <= PortIdWidth'(port);
          head_q[port].tag.slot <= RespSlotWidth'(request_slot_i[port]);
          head_q[port].stamp <= stamp_q;
        end
      end
    end
  end

  // STAND-IN COHERENCE AGENT
  // Payloads and takes are not part of these checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  acquire_valid;
  logic                                  acquire_ready;
  bfa_acquire_t                          acquire;
  logic                                  write_clean_credit;
  logic                                  write_clean_take;
  logic                                  write_clean_valid;
  bfa_write_clean_t                      write_clean;
  logic             [   NumTrackers-1:0] fill_arrived_q;
  logic                                  fill_read_valid;
  logic             [TrackerIdWidth-1:0] fill_read_tracker;
  logic             [   NumTrackers-1:0] tracker_acquiring;
  logic                                  ack_credit;
  logic                                  ack_take;
  logic                                  comp_ack_valid;
  bfa_comp_ack_t                         comp_ack;
  logic                                  snoop_valid_q;
  bfa_coh_snp_t                          snoop_q;
  logic                                  snoop_ready;
  logic                                  snoop_rsp_valid;
  bfa_snoop_rsp_t                        snoop_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  // Ready and credits are forced high after StallMax low cycles, so progress has a bound
  logic             [    StallWidth-1:0] acquire_stall_q;
  logic             [    StallWidth-1:0] clean_stall_q;
  logic             [    StallWidth-1:0] ack_stall_q;

  assign acquire_ready = acquire_ready_i || acquire_stall_q == StallWidth'(StallMax);
  assign write_clean_credit = write_clean_credit_i || clean_stall_q == StallWidth'(StallMax);
  assign ack_credit = ack_credit_i || ack_stall_q == StallWidth'(StallMax);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquire_stall_q <= '0;
      clean_stall_q   <= '0;
      ack_stall_q     <= '0;
    end else begin
      acquire_stall_q <= acquire_ready ? '0 : acquire_stall_q + 1'b1;
      clean_stall_q   <= write_clean_credit ? '0 : clean_stall_q + 1'b1;
      ack_stall_q     <= ack_credit ? '0 : ack_stall_q + 1'b1;
    end
  end

  // Per tracker: the acquire taken and not yet answered, its line and how long it has waited.
  // The home answers after any delay up to FillDelayMax, never while a snoop of the line is open.
  logic [NumTrackers-1:0]                 asked_q;
  logic [NumTrackers-1:0][           1:0] asked_line_q;
  logic [NumTrackers-1:0][DelayWidth-1:0] asked_age_q;
  logic [ NumWatched-1:0]                 snoop_open_q;
  logic [ NumWatched-1:0]                 ack_owed_q;
  logic [NumTrackers-1:0]                 fill_legal;
  logic [NumTrackers-1:0]                 fill_now;

  always_comb begin
    for (int unsigned tracker = 0; tracker < NumTrackers; tracker++) begin
      fill_legal[tracker] = asked_q[tracker] && tracker_acquiring[tracker] &&
          !fill_arrived_q[tracker] && !snoop_open_q[asked_line_q[tracker]];
    end
    fill_now = '0;
    for (int unsigned tracker = 0; tracker < NumTrackers; tracker++) begin
      if (fill_legal[tracker] && fill_now == '0 &&
          ((fill_valid_i && fill_tracker_i == 2'(tracker)) ||
           asked_age_q[tracker] >= DelayWidth'(FillDelayMax))) begin
        fill_now[tracker] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q        <= '0;
      asked_line_q   <= '0;
      asked_age_q    <= '0;
      fill_arrived_q <= '0;
    end else begin
      for (int unsigned tracker = 0; tracker < NumTrackers; tracker++) begin
        if (asked_q[tracker] && !snoop_open_q[asked_line_q[tracker]] &&
            asked_age_q[tracker] < DelayWidth'(FillDelayMax)) begin
          asked_age_q[tracker] <= asked_age_q[tracker] + 1'b1;
        end
        if (fill_now[tracker]) begin
          asked_q[tracker]        <= 1'b0;
          fill_arrived_q[tracker] <= 1'b1;
        end else if (fill_read_valid && fill_read_tracker == TrackerIdWidth'(tracker)) begin
          fill_arrived_q[tracker] <= 1'b0;
        end
        if (acquire_valid && acquire_ready && acquire.tracker == TrackerIdWidth'(tracker)) begin
          asked_q[tracker]      <= 1'b1;
          asked_line_q[tracker] <= line_index(acquire.line);
          asked_age_q[tracker]  <= '0;
        end
      end
    end
  end

  // Snoops. The snoop number is the watched line's index. A line is not snooped between its
  // fill and its COMP_ACK, nor while a snoop of it is open.
  logic [NumWatched-1:0] fill_lines;

  always_comb begin
    fill_lines = '0;
    for (int unsigned tracker = 0; tracker < NumTrackers; tracker++) begin
      if (fill_now[tracker]) fill_lines[asked_line_q[tracker]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_valid_q <= 1'b0;
      snoop_q       <= '0;
      snoop_open_q  <= '0;
      ack_owed_q    <= '0;
    end else begin
      for (int unsigned line = 0; line < NumWatched; line++) begin
        if (fill_lines[line]) ack_owed_q[line] <= 1'b1;
        if (comp_ack_valid && line_index(comp_ack.line) == 2'(line)) ack_owed_q[line] <= 1'b0;
        if (snoop_rsp_valid && snoop_rsp.snoop == SnoopIdWidth'(line)) begin
          snoop_open_q[line] <= 1'b0;
        end
      end
      if (!snoop_valid_q || snoop_ready) begin
        snoop_valid_q <= snoop_valid_i && snoop_line_i != 2'd3 && !snoop_open_q[snoop_line_i] &&
            !ack_owed_q[snoop_line_i] && !fill_lines[snoop_line_i] &&
            !(snoop_valid_q && snoop_q.snoop == SnoopIdWidth'(snoop_line_i));
        snoop_q.kind <= snoop_kind_i;
        snoop_q.snoop <= SnoopIdWidth'(snoop_line_i);
        snoop_q.line <= watched_line(snoop_line_i);
        if (snoop_valid_i && snoop_line_i != 2'd3 && !snoop_open_q[snoop_line_i] &&
            !ack_owed_q[snoop_line_i] && !fill_lines[snoop_line_i] &&
            !(snoop_valid_q && snoop_q.snoop == SnoopIdWidth'(snoop_line_i))) begin
          snoop_open_q[snoop_line_i] <= 1'b1;
        end
      end
    end
  end

  // PIPELINE
  logic          resp_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  bfa_mem_resp_t resp;  // response data is not checked here
  /* verilator lint_on UNUSEDSIGNAL */

  bfa_mem_pipe #(
      .Cfg(Cfg)
  ) u_mem_pipe (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .req_valid_i         (head_valid_q),
      .req_ready_o         (req_ready),
      .req_i               (head_q),
      .resp_valid_o        (resp_valid),
      .resp_o              (resp),
      .page_write_through_i(write_through_i),
      .acquire_valid_o     (acquire_valid),
      .acquire_ready_i     (acquire_ready),
      .acquire_o           (acquire),
      .write_clean_credit_i(write_clean_credit),
      .write_clean_take_o  (write_clean_take),
      .write_clean_valid_o (write_clean_valid),
      .write_clean_o       (write_clean),
      .fill_arrived_i      (fill_arrived_q),
      .fill_read_valid_o   (fill_read_valid),
      .fill_read_tracker_o (fill_read_tracker),
      .fill_data_i         (ZeroData ? '0 : fill_data_i),
      .tracker_acquiring_o (tracker_acquiring),
      .ack_credit_i        (ack_credit),
      .ack_take_o          (ack_take),
      .comp_ack_valid_o    (comp_ack_valid),
      .comp_ack_o          (comp_ack),
      .snoop_valid_i       (snoop_valid_q),
      .snoop_ready_o       (snoop_ready),
      .snoop_i             (snoop_q),
      .snoop_rsp_valid_o   (snoop_rsp_valid),
      .snoop_rsp_o         (snoop_rsp)
  );

  // SCOREBOARD
  // Each accepted request keeps its line and its place in that line's acceptance order.
  logic      [  NumPorts-1:0][NumSlots-1:0][         1:0] slot_line_q;
  sequence_t [  NumPorts-1:0][NumSlots-1:0]               slot_sequence_q;
  logic      [  NumPorts-1:0][NumSlots-1:0][AgeWidth-1:0] slot_age_q;
  sequence_t [NumWatched-1:0]                             accepted_q;
  sequence_t [NumWatched-1:0]                             answered_q;
  logic      [  PortBits-1:0]                             resp_port;
  logic      [           2:0]                             resp_slot;
  logic                                                   resp_known;
  logic                                                   resp_in_order;

  logic      [  NumPorts-1:0][         1:0]               accept_line;
  logic      [  NumPorts-1:0][         2:0]               accept_slot;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      accept_line[port] = line_index(head_q[port].op.line);
      accept_slot[port] = head_q[port].tag.slot[2:0];
    end
  end

  assign resp_port = resp.tag.port[PortBits-1:0];
  assign resp_slot = resp.tag.slot[2:0];
  assign resp_known = resp.tag.port < PortIdWidth'(NumPorts) && resp.tag.slot < 6'(NumSlots) &&
      outstanding_q[resp_port][resp_slot];
  assign resp_in_order = slot_sequence_q[resp_port][resp_slot] ==
      answered_q[slot_line_q[resp_port][resp_slot]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q   <= '0;
      slot_line_q     <= '0;
      slot_sequence_q <= '0;
      slot_age_q      <= '0;
      accepted_q      <= '0;
      answered_q      <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned slot = 0; slot < NumSlots; slot++) begin
          if (outstanding_q[port][slot] && slot_age_q[port][slot] <= AgeWidth'(ResponseBound)) begin
            slot_age_q[port][slot] <= slot_age_q[port][slot] + 1'b1;
          end
        end
      end
      if (resp_valid && resp_known) begin
        outstanding_q[resp_port][resp_slot] <= 1'b0;
        answered_q[slot_line_q[resp_port][resp_slot]] <=
            answered_q[slot_line_q[resp_port][resp_slot]] + 1'b1;
      end
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (accept[port]) begin
          outstanding_q[port][accept_slot[port]]   <= 1'b1;
          slot_line_q[port][accept_slot[port]]     <= accept_line[port];
          slot_sequence_q[port][accept_slot[port]] <= accepted_q[accept_line[port]];
          slot_age_q[port][accept_slot[port]]      <= '0;
          accepted_q[accept_line[port]]            <= accepted_q[accept_line[port]] + 1'b1;
        end
      end
    end
  end

  // FAIR TURNS
  // Read inside the pipeline: the snoop and the operation that meet at T, and the replay that
  // meets a victim read or fill at I. Each flag notes one side passed over in the last cycle.
  logic t_snoop;
  logic t_head_waiting;
  logic t_head_taken;
  logic k_free;
  logic replay_ready;
  logic replay_passed;
  logic d_queue_sane;  // count and room flag agree, so the induction starts from a real queue

  assign t_snoop = u_mem_pipe.u_dispatch.t_snoop;
  assign t_head_waiting = u_mem_pipe.u_dispatch.arbiter_valid;
  assign t_head_taken = u_mem_pipe.u_dispatch.t_op_take;
  assign k_free = !u_mem_pipe.u_dispatch.k_op_valid_q || u_mem_pipe.u_dispatch.k_op_done;
  assign replay_ready = u_mem_pipe.u_issue.replay_ready;
  assign replay_passed = replay_ready &&
      (u_mem_pipe.u_issue.acquire_select || u_mem_pipe.u_issue.fill_select);
  assign d_queue_sane = u_mem_pipe.u_dispatch.d_count_q <= 2'd2 &&
      u_mem_pipe.u_dispatch.room_q == (u_mem_pipe.u_dispatch.d_count_q < 2'd2);

`ifdef FORMAL
  // The last cycle's turns, for the properties of one expression
  logic snoop_passed_q;
  logic head_passed_q;
  logic replay_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_passed_q  <= 1'b0;
      head_passed_q   <= 1'b0;
      replay_passed_q <= 1'b0;
    end else begin
      snoop_passed_q  <= t_snoop && t_head_waiting;
      head_passed_q   <= t_head_waiting && k_free && !t_head_taken;
      replay_passed_q <= replay_passed;
    end
  end

  // ENVIRONMENT
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) initial_q <= 1'b0;

  always_comb begin
    if (initial_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // CHECKS
  logic one_accept;
  logic response_known;
  logic response_in_order;
  logic response_in_time;

  assign one_accept = $countones(accept) <= 1;
  assign response_known = !resp_valid || resp_known;
  assign response_in_order = !resp_valid || !resp_known || resp_in_order;

  always_comb begin
    response_in_time = 1'b1;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (outstanding_q[port][slot] && slot_age_q[port][slot] > AgeWidth'(ResponseBound)) begin
          response_in_time = 1'b0;
        end
      end
    end
  end

  a_one_accept :
  assert property (@(posedge clk_i) !rst_ni || one_accept);

  a_response_known :
  assert property (@(posedge clk_i) !rst_ni || response_known);

  a_response_in_order :
  assert property (@(posedge clk_i) !rst_ni || response_in_order);

  a_response_in_time :
  assert property (@(posedge clk_i) !rst_ni || response_in_time);

  a_snoop_passes_once :
  assert property (@(posedge clk_i) !rst_ni || !(snoop_passed_q && t_snoop));

  a_head_waits_once :
  assert property (@(posedge clk_i) !rst_ni || !head_passed_q || t_head_taken);

  a_d_queue_sane :
  assert property (@(posedge clk_i) !rst_ni || d_queue_sane);

  a_replay_passed_once :
  assert property (@(posedge clk_i) !rst_ni || !(replay_passed_q && replay_passed));

  // Reached within the proof depth
  c_op_table_full :
  cover property (@(posedge clk_i) rst_ni && $countones(outstanding_q) == Cfg.num_ops);

  c_second_response :
  cover property (@(posedge clk_i)
    rst_ni && resp_valid && resp_known && slot_sequence_q[resp_port][resp_slot] == 5'd1);

  c_snoop_passes_head :
  cover property (@(posedge clk_i) rst_ni && snoop_passed_q && t_head_taken);
`else
  // SIMULATION
  a_one_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(accept));

  a_response_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid |-> resp_known);

  a_response_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_valid && resp_known |-> resp_in_order);

  a_snoop_passes_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t_snoop && t_head_waiting |=> !t_snoop);

  a_head_waits_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    t_head_waiting && k_free && !t_head_taken |=> t_head_taken);

  a_replay_passed_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_passed |=> !replay_passed);

  a_d_queue_sane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_queue_sane);

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_check
    for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot_check
      a_response_in_time :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        outstanding_q[port][slot] |-> slot_age_q[port][slot] <= AgeWidth'(ResponseBound));
    end
  end
`endif

endmodule
