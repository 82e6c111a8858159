// Dispatcher: arrival-order pick (D), line lookup (T) and classification (K), with snoops ordered in.
module bfa_dispatch
  import bfa_pkg::*;
  import bfa_mem_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Port heads
    input  logic         [Cfg.num_ports-1:0] req_valid_i,
    output logic         [Cfg.num_ports-1:0] req_ready_o,
    input  bfa_mem_req_t [Cfg.num_ports-1:0] req_i,

    // Snoops
    input  logic               snoop_valid_i,
    output logic               snoop_ready_o,
    input  bfa_coh_snp_t       snoop_i,
    input  logic         [2:0] answer_free_i,

    // Lookup in T
    output logic [   LineAddrWidth-1:0] lookup_line_o,
    input  logic [Cfg.num_trackers-1:0] tracker_match_i,
    input  logic [   Cfg.num_lines-1:0] slot_match_i,
    output logic [Cfg.num_trackers-1:0] hold_o,

    // Tracker and slot state
    input logic [Cfg.num_trackers-1:0]                  tracker_owned_i,
    input logic [Cfg.num_trackers-1:0][SlotIdWidth-1:0] tracker_slot_i,
    input logic [   Cfg.num_lines-1:0]                  slot_valid_i,
    input logic [   Cfg.num_lines-1:0]                  slot_unique_i,
    input logic [   Cfg.num_lines-1:0]                  slot_evicting_i,
    input logic [   Cfg.num_lines-1:0]                  slot_snoop_i,
    input logic                                         retag_valid_i,
    input logic [     SlotIdWidth-1:0]                  retag_slot_i,

    // Resources
    input logic                      tracker_free_valid_i,
    input logic [TrackerIdWidth-1:0] tracker_free_i,
    input logic                      op_free_valid_i,
    input logic                      victim_valid_i,
    input logic [   SlotIdWidth-1:0] victim_slot_i,

    // Allocation and join
    output logic                                 alloc_valid_o,
    output logic            [ LineAddrWidth-1:0] alloc_line_o,
    output logic            [   SlotIdWidth-1:0] alloc_slot_o,
    output logic                                 alloc_wait_o,
    output logic            [   SlotIdWidth-1:0] alloc_wait_slot_o,
    output logic                                 join_valid_o,
    output logic            [TrackerIdWidth-1:0] join_tracker_o,
    output logic                                 op_write_valid_o,
    output bfa_op_control_t                      op_control_o,
    output bfa_operands_t                        op_operands_o,
    output logic                                 op_writes_o,
    output logic                                 reserve_valid_o,
    output logic            [   SlotIdWidth-1:0] reserve_slot_o,
    output logic                                 victim_take_o,

    // Snoop actions
    output logic                         snoop_mark_valid_o,
    output logic     [  SlotIdWidth-1:0] snoop_mark_slot_o,
    output bfa_snp_e                     snoop_mark_kind_o,
    output logic     [ SnoopIdWidth-1:0] snoop_mark_id_o,
    output logic                         snoop_drop_valid_o,
    output logic     [  SlotIdWidth-1:0] snoop_drop_slot_o,
    output logic                         answer_valid_o,
    output bfa_ack_e                     answer_kind_o,
    output logic     [ SnoopIdWidth-1:0] answer_snoop_o,
    output logic     [Cfg.num_lines-1:0] exclude_o,

    // Hit for the issue stage
    output logic                           hit_valid_o,
    output bfa_mem_op_t                    hit_op_o,
    output bfa_mem_tag_t                   hit_tag_o,
    output logic         [SlotIdWidth-1:0] hit_slot_o,
    input  logic                           hit_issue_i
);

  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned NumLines = Cfg.num_lines;
  localparam int unsigned TrackerBits = $clog2(NumTrackers);
  localparam int unsigned SlotBits = $clog2(NumLines);

  function automatic logic [TrackerBits-1:0] tracker_index(input logic [NumTrackers-1:0] vector);
    logic [TrackerBits-1:0] index;
    index = '0;
    for (int tracker = 0; tracker < NumTrackers; tracker++) begin
      if (vector[tracker]) begin
        index |= TrackerBits'(tracker);
      end
    end
    return index;
  endfunction

  function automatic logic [SlotBits-1:0] slot_index(input logic [NumLines-1:0] vector);
    logic [SlotBits-1:0] index;
    index = '0;
    for (int slot = 0; slot < NumLines; slot++) begin
      if (vector[slot]) begin
        index |= SlotBits'(slot);
      end
    end
    return index;
  endfunction

  // D: PORT PICK
  logic [NumPorts-1:0]                 winner;
  logic [NumPorts-1:0][StampWidth-1:0] head_stamp;

  for (genvar port = 0; port < NumPorts; port++) begin : g_head_stamp
    assign head_stamp[port] = req_i[port].stamp;
  end

  bfa_age_pick #(
      .NumInputs (NumPorts),
      .StampWidth(StampWidth)
  ) u_port_pick (
      .valid_i (req_valid_i),
      .stamp_i (head_stamp),
      .winner_o(winner)
  );

  // D QUEUE
  // Two entries, so that READY depends only on the pick and a registered room flag and
  // never on K or I. The head is the operation in T. Room resets high, so a head is taken
  // in the first cycle after reset.
  localparam int unsigned DepthD = 2;

  logic                                room_q;
  logic         [$clog2(DepthD+1)-1:0] d_count_q;
  bfa_mem_req_t [          DepthD-1:0] d_queue_q;
  logic                                d_push;
  logic                                d_pop;
  logic         [$clog2(DepthD+1)-1:0] d_count_next;
  bfa_mem_req_t                        winner_req;
  logic                                arbiter_valid;
  logic                                arbiter_ready;
  bfa_mem_req_t                        arbiter_req;

  always_comb begin
    winner_req = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (winner[port]) begin
        winner_req = req_i[port];
      end
    end
  end

  assign req_ready_o   = rst_ni && room_q ? winner : '0;
  assign d_push        = |(req_valid_i & req_ready_o);
  assign d_pop         = arbiter_ready;
  assign d_count_next  = d_count_q + d_push - d_pop;
  assign arbiter_valid = d_count_q != '0;
  assign arbiter_req   = d_queue_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q    <= 1'b1;
      d_count_q <= '0;
    end else begin
      room_q    <= 32'(d_count_next) < DepthD;
      d_count_q <= d_count_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_pop) begin
      d_queue_q[0] <= d_count_q == 2'd2 ? d_queue_q[1] : winner_req;
    end else if (d_count_q == '0) begin
      d_queue_q[0] <= winner_req;
    end
    if (d_push && d_count_q == (d_pop ? 2'd2 : 2'd1)) begin
      d_queue_q[1] <= winner_req;
    end
  end

  // K REGISTERS
  typedef struct packed {
    bfa_mem_req_t           req;
    logic [NumTrackers-1:0] trackers;
    logic [NumLines-1:0]    slots;
    logic                   same_line;
  } k_op_t;

  typedef struct packed {
    bfa_coh_snp_t           snoop;
    logic [NumTrackers-1:0] trackers;
    logic [NumLines-1:0]    slots;
    logic                   same_line;
  } k_snoop_t;

  logic                           k_op_valid_q;
  k_op_t                          k_op_q;
  logic                           k_snoop_valid_q;
  k_snoop_t                       k_snoop_q;
  logic                           k_last_valid_q;  // K linked an operation in the previous cycle
  logic         [TrackerBits-1:0] k_last_tracker_q;
  logic                           k_op_done;

  // SNOOP INPUT
  // Snoops take T ahead of operations and never wait in K, so one snoop per cycle
  // can enter while the answer queue has room for every snoop in flight. A snoop in T
  // that passes over a waiting operation keeps the next one out, so T alternates.
  logic                           snoop_valid_q;
  bfa_coh_snp_t                   snoop_q;
  logic         [            2:0] snoops_in_flight;
  logic                           snoop_yield;

  assign snoops_in_flight = 3'(snoop_valid_q) + 3'(k_snoop_valid_q);
  assign snoop_yield = snoop_valid_q && d_count_q != '0;
  assign snoop_ready_o = rst_ni && !snoop_yield && answer_free_i > snoops_in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_valid_q <= 1'b0;
    end else begin
      snoop_valid_q <= snoop_valid_i && snoop_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snoop_valid_i && snoop_ready_o) begin
      snoop_q <= snoop_i;
    end
  end

  // T: LOOKUP
  logic                     t_snoop;
  logic [LineAddrWidth-1:0] t_line;
  logic                     t_same_line;
  logic                     t_op_take;
  logic [     NumLines-1:0] retag_mask;
  logic [     NumLines-1:0] t_slots;

  assign t_snoop       = snoop_valid_q;
  assign t_line        = t_snoop ? snoop_q.line : arbiter_req.op.line;
  assign lookup_line_o = t_line;
  assign t_same_line   = k_op_valid_q && k_op_q.req.op.line == t_line;
  assign t_op_take     = arbiter_valid && !t_snoop && (!k_op_valid_q || k_op_done);
  assign arbiter_ready = t_op_take;

  // A slot whose tag changes at the end of this cycle no longer matches
  always_comb begin
    retag_mask = '0;
    if (retag_valid_i) begin
      retag_mask[retag_slot_i[SlotBits-1:0]] = 1'b1;
    end
  end

  assign t_slots = slot_match_i & ~retag_mask;

  // K: OPERATION
  logic [NumTrackers-1:0] op_trackers;
  logic [TrackerBits-1:0] op_tracker;
  logic                   op_join;
  logic [   SlotBits-1:0] op_slot;
  logic                   op_held;
  logic                   op_unique;
  logic                   op_snoop;
  logic                   op_evicting;
  logic                   op_writes;
  logic                   op_hit;
  logic                   op_keep;
  logic                   op_victim;
  logic                   op_join_go;
  logic                   op_miss_go;

  always_comb begin
    op_trackers = k_op_q.trackers;
    if (k_op_q.same_line && k_last_valid_q) begin
      op_trackers[k_last_tracker_q] = 1'b1;
    end
  end

  assign op_join = |op_trackers;
  assign op_tracker = tracker_index(op_trackers);
  assign op_slot = slot_index(k_op_q.slots);
  assign op_held = |(k_op_q.slots & slot_valid_i);
  assign op_unique = |(k_op_q.slots & slot_unique_i);
  assign op_snoop = |(k_op_q.slots & slot_snoop_i);
  assign op_evicting = |(k_op_q.slots & slot_evicting_i);
  assign op_writes = kind_writes(k_op_q.req.op.kind);

  // A held line serves reads shared and writes unique, and never while a snoop is open
  assign op_hit = !op_join && op_held && !op_snoop && (!op_writes || op_unique);
  assign op_keep = !op_join && op_held && !op_hit;
  assign op_victim = !op_join && !op_held;

  assign op_join_go = op_join && op_free_valid_i;
  assign op_miss_go = (op_keep || op_victim && victim_valid_i) && op_free_valid_i
      && tracker_free_valid_i;
  assign k_op_done = k_op_valid_q && (op_join_go || op_miss_go || op_hit && hit_issue_i);

  assign op_write_valid_o = k_op_valid_q && (op_join_go || op_miss_go);
  assign op_control_o = make_control(k_op_q.req.op, k_op_q.req.tag);
  assign op_operands_o = make_operands(k_op_q.req.op);
  assign op_writes_o = op_writes;
  assign join_valid_o = k_op_valid_q && op_join_go;
  assign join_tracker_o = TrackerIdWidth'(op_tracker);
  assign alloc_valid_o = k_op_valid_q && op_miss_go;
  assign alloc_line_o = k_op_q.req.op.line;
  assign alloc_slot_o = op_keep ? SlotIdWidth'(op_slot) : victim_slot_i;
  assign alloc_wait_o = op_victim && op_evicting;
  assign alloc_wait_slot_o = SlotIdWidth'(op_slot);
  assign reserve_valid_o = alloc_valid_o && op_keep;
  assign reserve_slot_o = SlotIdWidth'(op_slot);
  assign victim_take_o = alloc_valid_o && op_victim;

  assign hit_valid_o = k_op_valid_q && op_hit;
  assign hit_op_o = k_op_q.req.op;
  assign hit_tag_o = k_op_q.req.tag;
  assign hit_slot_o = SlotIdWidth'(op_slot);

  // K: SNOOP
  logic [NumTrackers-1:0] snoop_trackers;
  logic                   snoop_tracked;
  logic                   snoop_owned;
  logic [   SlotBits-1:0] snoop_tracker_slot;
  logic [   SlotBits-1:0] snoop_slot;
  logic                   snoop_held;
  logic                   snoop_unique;
  logic                   snoop_shared;
  logic                   snoop_park;
  logic                   snoop_mark;
  logic                   snoop_drop;

  always_comb begin
    snoop_trackers = k_snoop_q.trackers;
    if (k_snoop_q.same_line && k_last_valid_q) begin
      snoop_trackers[k_last_tracker_q] = 1'b1;
    end
    snoop_tracker_slot = '0;
    for (int tracker = 0; tracker < NumTrackers; tracker++) begin
      if (snoop_trackers[tracker]) begin
        snoop_tracker_slot |= tracker_slot_i[tracker][SlotBits-1:0];
      end
    end
  end

  assign snoop_tracked = |snoop_trackers;
  assign snoop_owned   = |(snoop_trackers & tracker_owned_i);
  assign snoop_slot    = slot_index(k_snoop_q.slots);
  assign snoop_held    = |(k_snoop_q.slots & slot_valid_i);
  assign snoop_unique  = |(k_snoop_q.slots & slot_unique_i);
  assign snoop_shared  = k_snoop_q.snoop.kind == SnpShared;

  // A tracked line parks the snoop once owned and answers RSP_I while still acquiring.
  // An untracked unique line waits for its snoop read. The coherence agent drops a second
  // snoop to a line before it gets here, so a line never has two open.
  always_comb begin
    snoop_park = 1'b0;
    snoop_mark = 1'b0;
    snoop_drop = 1'b0;
    answer_kind_o = AckRspI;
    if (snoop_tracked) begin
      if (snoop_owned) begin
        snoop_park = 1'b1;
      end else begin
        snoop_drop = !snoop_shared && snoop_held && !snoop_unique;
      end
    end else if (snoop_held) begin
      if (!snoop_unique) begin
        answer_kind_o = snoop_shared ? AckRspS : AckRspI;
        snoop_drop    = !snoop_shared;
      end else begin
        snoop_mark = 1'b1;
      end
    end
  end

  assign snoop_mark_valid_o = k_snoop_valid_q && (snoop_park || snoop_mark);
  // A tracked line marks only when it parks, so the slot is chosen without waiting for
  // the open check behind the tracker slot
  assign snoop_mark_slot_o  = SlotIdWidth'(snoop_tracked ? snoop_tracker_slot : snoop_slot);
  assign snoop_mark_kind_o  = k_snoop_q.snoop.kind;
  assign snoop_mark_id_o    = k_snoop_q.snoop.snoop;
  assign snoop_drop_valid_o = k_snoop_valid_q && snoop_drop;
  assign snoop_drop_slot_o  = SlotIdWidth'(snoop_slot);
  assign answer_valid_o     = k_snoop_valid_q && !snoop_park && !snoop_mark;
  assign answer_snoop_o     = k_snoop_q.snoop.snoop;
  assign exclude_o          = k_snoop_valid_q ? k_snoop_q.slots : '0;

  // TRACKERS HELD BY T AND K
  always_comb begin
    hold_o = '0;
    if (t_snoop || arbiter_valid) begin
      hold_o |= tracker_match_i;
    end
    if (k_op_valid_q) begin
      hold_o |= op_trackers;
    end
    if (k_snoop_valid_q) begin
      hold_o |= snoop_trackers;
    end
  end

  // K UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_op_valid_q     <= 1'b0;
      k_snoop_valid_q  <= 1'b0;
      k_last_valid_q   <= 1'b0;
      k_last_tracker_q <= '0;
    end else begin
      if (t_op_take) begin
        k_op_valid_q <= 1'b1;
      end else if (k_op_done) begin
        k_op_valid_q <= 1'b0;
      end
      k_snoop_valid_q  <= t_snoop;
      k_last_valid_q   <= k_op_valid_q && (op_join_go || op_miss_go);
      k_last_tracker_q <= op_join ? op_tracker : tracker_free_i[TrackerBits-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (t_op_take) begin
      k_op_q.req       <= arbiter_req;
      k_op_q.trackers  <= tracker_match_i;
      k_op_q.slots     <= t_slots;
      k_op_q.same_line <= t_same_line;
    end else begin
      // A stalled operation keeps the entry forwarded to it, which K names only once
      k_op_q.trackers <= op_trackers;
      k_op_q.slots    <= k_op_q.slots & ~retag_mask;
    end
    if (t_snoop) begin
      k_snoop_q.snoop     <= snoop_q;
      k_snoop_q.trackers  <= tracker_match_i;
      k_snoop_q.slots     <= t_slots;
      k_snoop_q.same_line <= t_same_line;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_op_tracker_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) k_op_valid_q |-> $onehot0(op_trackers));

  a_op_slot_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) k_op_valid_q |-> $onehot0(k_op_q.slots));

  a_snoop_tracker_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) k_snoop_valid_q |-> $onehot0(
      snoop_trackers
  ));

  a_one_snoop_action :
  assert property (@(posedge clk_i) disable iff (!rst_ni) k_snoop_valid_q |-> $onehot(
      {snoop_park || snoop_mark, answer_valid_o}
  ));

  // A snoop never finds its line with a snoop still open
  logic snoop_second;

  assign snoop_second = snoop_tracked ? slot_snoop_i[snoop_tracker_slot] :
      snoop_unique && |(k_snoop_q.slots & slot_snoop_i);

  a_no_second_snoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) k_snoop_valid_q |-> !snoop_second);

  a_snoop_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !snoop_ready_o && req_ready_o == '0);

  a_indexes_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!retag_valid_i || 32'(retag_slot_i) < NumLines)
      && (!tracker_free_valid_i || 32'(tracker_free_i) < NumTrackers));

  a_hit_untracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_valid_o |-> !op_join);

  a_port_payload_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arbiter_valid && !arbiter_ready |=> arbiter_valid && $stable(
      arbiter_req
  ));

  a_one_winner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(winner));

  a_winner_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |req_valid_i |-> |winner);

  // An operation waiting at the head of the D queue is passed over by one snoop at most
  a_snoop_passes_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t_snoop && arbiter_valid |=> !t_snoop);

  // Passed over once while K is free, the head takes T in the next cycle
  a_head_waits_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arbiter_valid && (!k_op_valid_q || k_op_done) && !t_op_take |=> t_op_take);

  a_d_queue_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(d_count_q) <= DepthD && room_q == (32'(d_count_q) < DepthD));
`endif

endmodule
