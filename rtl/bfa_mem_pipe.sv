// Memory pipeline: dispatcher, line tracker, operation table, issue stage and line store.
module bfa_mem_pipe
  import bfa_pkg::*;
  import bfa_mem_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Port heads and responses
    input  logic          [Cfg.num_ports-1:0] req_valid_i,
    output logic          [Cfg.num_ports-1:0] req_ready_o,
    input  bfa_mem_req_t  [Cfg.num_ports-1:0] req_i,
    output logic                              resp_valid_o,
    output bfa_mem_resp_t                     resp_o,

    input logic [Cfg.num_pages-1:0] page_write_through_i,

    // Coherence agent
    output logic                                    acquire_valid_o,
    input  logic                                    acquire_ready_i,
    output bfa_acquire_t                            acquire_o,
    input  logic                                    write_clean_credit_i,
    output logic                                    write_clean_take_o,
    output logic                                    write_clean_valid_o,
    output bfa_write_clean_t                        write_clean_o,
    input  logic             [Cfg.num_trackers-1:0] fill_arrived_i,
    output logic                                    fill_read_valid_o,
    output logic             [  TrackerIdWidth-1:0] fill_read_tracker_o,
    input  logic             [       LineWidth-1:0] fill_data_i,
    output logic             [Cfg.num_trackers-1:0] tracker_acquiring_o,
    input  logic                                    ack_credit_i,
    output logic                                    ack_take_o,
    output logic                                    comp_ack_valid_o,
    output bfa_comp_ack_t                           comp_ack_o,
    input  logic                                    snoop_valid_i,
    output logic                                    snoop_ready_o,
    input  bfa_coh_snp_t                            snoop_i,
    output logic                                    snoop_rsp_valid_o,
    output bfa_snoop_rsp_t                          snoop_rsp_o
);

  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned NumOps = Cfg.num_ops;
  localparam int unsigned NumLines = Cfg.num_lines;
  localparam int unsigned TrackerBits = $clog2(NumTrackers);

  // LOOKUP
  logic            [ LineAddrWidth-1:0]                     lookup_line;
  logic            [   NumTrackers-1:0]                     tracker_match;
  logic            [      NumLines-1:0]                     slot_match;
  logic            [   NumTrackers-1:0]                     hold;

  // TRACKER STATE
  logic            [   NumTrackers-1:0]                     tracker_valid;
  logic            [   NumTrackers-1:0]                     tracker_waiting;
  logic            [   NumTrackers-1:0]                     tracker_acquiring;
  logic            [   NumTrackers-1:0]                     tracker_owned;
  logic            [   NumTrackers-1:0]                     tracker_listed;
  logic            [   NumTrackers-1:0][ LineAddrWidth-1:0] tracker_line;
  logic            [   NumTrackers-1:0][   SlotIdWidth-1:0] tracker_slot;
  logic            [   NumTrackers-1:0]                     tracker_wait;
  logic            [   NumTrackers-1:0][   SlotIdWidth-1:0] tracker_wait_slot;
  logic            [   NumTrackers-1:0][     OpIdWidth-1:0] tracker_head;
  logic            [   NumTrackers-1:0][WordIndexWidth-1:0] tracker_head_word;
  logic            [   NumTrackers-1:0]                     tracker_head_writes;
  logic                                                     tracker_free_valid;
  logic            [TrackerIdWidth-1:0]                     tracker_free;

  // SLOT STATE
  logic            [      NumLines-1:0]                     slot_valid;
  logic            [      NumLines-1:0]                     slot_unique;
  logic            [      NumLines-1:0]                     slot_dirty;
  logic            [      NumLines-1:0]                     slot_evicting;
  logic            [      NumLines-1:0]                     slot_snoop;
  logic            [      NumLines-1:0][ LineAddrWidth-1:0] slot_tag;
  bfa_snp_e        [      NumLines-1:0]                     slot_snoop_kind;
  logic            [      NumLines-1:0][  SnoopIdWidth-1:0] slot_snoop_id;
  logic            [      NumLines-1:0]                     inflight;
  logic            [      NumLines-1:0]                     exclude;
  logic                                                     victim_valid;
  logic            [   SlotIdWidth-1:0]                     victim_slot;

  // K ACTIONS
  logic                                                     alloc_valid;
  logic            [ LineAddrWidth-1:0]                     alloc_line;
  logic            [   SlotIdWidth-1:0]                     alloc_slot;
  logic                                                     alloc_wait;
  logic            [   SlotIdWidth-1:0]                     alloc_wait_slot;
  logic                                                     join_valid;
  logic            [TrackerIdWidth-1:0]                     join_tracker;
  logic                                                     op_write_valid;
  bfa_op_control_t                                          new_control;
  bfa_operands_t                                            new_operands;
  logic                                                     op_writes;
  logic                                                     op_free_valid;
  logic            [     OpIdWidth-1:0]                     op_free;
  logic                                                     reserve_valid;
  logic            [   SlotIdWidth-1:0]                     reserve_slot;
  logic                                                     victim_take;
  logic                                                     snoop_mark_valid;
  logic            [   SlotIdWidth-1:0]                     snoop_mark_slot;
  bfa_snp_e                                                 snoop_mark_kind;
  logic            [  SnoopIdWidth-1:0]                     snoop_mark_id;
  logic                                                     snoop_drop_valid;
  logic            [   SlotIdWidth-1:0]                     snoop_drop_slot;
  logic                                                     answer_valid;
  bfa_ack_e                                                 answer_kind;
  logic            [  SnoopIdWidth-1:0]                     answer_snoop;
  logic            [               2:0]                     answer_free;
  logic                                                     hit_valid;
  bfa_mem_op_t                                              hit_op;
  bfa_mem_tag_t                                             hit_tag;
  logic            [   SlotIdWidth-1:0]                     hit_slot;
  logic                                                     hit_issue;

  // I EVENTS
  logic                                                     snoop_read;
  logic                                                     acquire_issue;
  logic                                                     fill_issue;
  logic                                                     pop_valid;
  logic                                                     requeue;
  logic                                                     replay_issue;
  logic            [TrackerIdWidth-1:0]                     fill_tracker;
  logic            [TrackerIdWidth-1:0]                     replay_tracker;
  logic            [TrackerIdWidth-1:0]                     acquire_tracker;
  logic            [TrackerIdWidth-1:0]                     pop_tracker;
  logic            [TrackerIdWidth-1:0]                     requeue_tracker;
  logic            [   SlotIdWidth-1:0]                     acquire_slot;
  logic            [   SlotIdWidth-1:0]                     fill_slot;
  logic            [   SlotIdWidth-1:0]                     snoop_slot;
  logic            [ LineAddrWidth-1:0]                     acquire_line;
  logic            [               1:0][     OpIdWidth-1:0] head_entry;
  logic            [     OpIdWidth-1:0]                     pop_entry;

  // EXECUTE
  logic                                                     r_valid;
  bfa_issue_t                                               r_item;
  bfa_operands_t                                            r_operands;
  logic                                                     acquire_room;
  logic                                                     line_read_valid;
  logic            [   SlotIdWidth-1:0]                     line_read_slot;
  logic            [     LineWidth-1:0]                     line_read_data;
  logic                                                     line_write_valid;
  logic            [   SlotIdWidth-1:0]                     line_write_slot;
  logic            [     LineWidth-1:0]                     line_write_data;
  logic            [     LineBytes-1:0]                     line_write_mask;
  logic                                                     table_read_valid;
  logic            [     OpIdWidth-1:0]                     table_read_entry;
  bfa_op_control_t                                          table_control;
  bfa_operands_t                                            operands;
  logic                                                     dirty_set;
  logic            [   SlotIdWidth-1:0]                     dirty_slot;

  // DISPATCHER
  bfa_dispatch #(
      .Cfg(Cfg)
  ) u_dispatch (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .req_valid_i         (req_valid_i),
      .req_ready_o         (req_ready_o),
      .req_i               (req_i),
      .snoop_valid_i       (snoop_valid_i),
      .snoop_ready_o       (snoop_ready_o),
      .snoop_i             (snoop_i),
      .answer_free_i       (answer_free),
      .lookup_line_o       (lookup_line),
      .tracker_match_i     (tracker_match),
      .slot_match_i        (slot_match),
      .hold_o              (hold),
      .tracker_owned_i     (tracker_owned),
      .tracker_slot_i      (tracker_slot),
      .slot_valid_i        (slot_valid),
      .slot_unique_i       (slot_unique),
      .slot_evicting_i     (slot_evicting),
      .slot_snoop_i        (slot_snoop),
      .retag_valid_i       (acquire_issue),
      .retag_slot_i        (acquire_slot),
      .tracker_free_valid_i(tracker_free_valid),
      .tracker_free_i      (tracker_free),
      .op_free_valid_i     (op_free_valid),
      .victim_valid_i      (victim_valid),
      .victim_slot_i       (victim_slot),
      .alloc_valid_o       (alloc_valid),
      .alloc_line_o        (alloc_line),
      .alloc_slot_o        (alloc_slot),
      .alloc_wait_o        (alloc_wait),
      .alloc_wait_slot_o   (alloc_wait_slot),
      .join_valid_o        (join_valid),
      .join_tracker_o      (join_tracker),
      .op_write_valid_o    (op_write_valid),
      .op_control_o        (new_control),
      .op_operands_o       (new_operands),
      .op_writes_o         (op_writes),
      .reserve_valid_o     (reserve_valid),
      .reserve_slot_o      (reserve_slot),
      .victim_take_o       (victim_take),
      .snoop_mark_valid_o  (snoop_mark_valid),
      .snoop_mark_slot_o   (snoop_mark_slot),
      .snoop_mark_kind_o   (snoop_mark_kind),
      .snoop_mark_id_o     (snoop_mark_id),
      .snoop_drop_valid_o  (snoop_drop_valid),
      .snoop_drop_slot_o   (snoop_drop_slot),
      .answer_valid_o      (answer_valid),
      .answer_kind_o       (answer_kind),
      .answer_snoop_o      (answer_snoop),
      .exclude_o           (exclude),
      .hit_valid_o         (hit_valid),
      .hit_op_o            (hit_op),
      .hit_tag_o           (hit_tag),
      .hit_slot_o          (hit_slot),
      .hit_issue_i         (hit_issue)
  );

  // TRACKER, OPERATION TABLE AND LINE STORE
  bfa_mem_tables #(
      .Cfg(Cfg)
  ) u_tables (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lookup_line_i(lookup_line),
      .tracker_match_o(tracker_match),
      .slot_match_o(slot_match),
      .hold_i(hold),
      .tracker_free_valid_o(tracker_free_valid),
      .tracker_free_o(tracker_free),
      .op_free_valid_o(op_free_valid),
      .op_free_o(op_free),
      .victim_valid_o(victim_valid),
      .victim_slot_o(victim_slot),
      .alloc_valid_i(alloc_valid),
      .alloc_line_i(alloc_line),
      .alloc_slot_i(alloc_slot),
      .alloc_wait_i(alloc_wait),
      .alloc_wait_slot_i(alloc_wait_slot),
      .join_valid_i(join_valid),
      .join_tracker_i(join_tracker),
      .op_write_valid_i(op_write_valid),
      .new_control_i(new_control),
      .new_operands_i(new_operands),
      .op_writes_i(op_writes),
      .reserve_valid_i(reserve_valid),
      .reserve_slot_i(reserve_slot),
      .victim_take_i(victim_take),
      .exclude_i(exclude),
      .snoop_mark_valid_i(snoop_mark_valid),
      .snoop_mark_slot_i(snoop_mark_slot),
      .snoop_mark_kind_i(snoop_mark_kind),
      .snoop_mark_id_i(snoop_mark_id),
      .snoop_drop_valid_i(snoop_drop_valid),
      .snoop_drop_slot_i(snoop_drop_slot),
      .tracker_valid_o(tracker_valid),
      .tracker_waiting_o(tracker_waiting),
      .tracker_acquiring_o(tracker_acquiring),
      .tracker_owned_o(tracker_owned),
      .tracker_listed_o(tracker_listed),
      .tracker_line_o(tracker_line),
      .tracker_slot_o(tracker_slot),
      .tracker_wait_o(tracker_wait),
      .tracker_wait_slot_o(tracker_wait_slot),
      .tracker_head_o(tracker_head),
      .tracker_head_word_o(tracker_head_word),
      .tracker_head_writes_o(tracker_head_writes),
      .slot_valid_o(slot_valid),
      .slot_unique_o(slot_unique),
      .slot_dirty_o(slot_dirty),
      .slot_evicting_o(slot_evicting),
      .slot_snoop_o(slot_snoop),
      .slot_tag_o(slot_tag),
      .slot_snoop_kind_o(slot_snoop_kind),
      .slot_snoop_id_o(slot_snoop_id),
      .inflight_i(inflight),
      .acquire_issue_i(acquire_issue),
      .fill_issue_i(fill_issue),
      .snoop_read_i(snoop_read),
      .pop_valid_i(pop_valid),
      .replay_issue_i(replay_issue),
      .fill_tracker_i(fill_tracker),
      .replay_tracker_i(replay_tracker),
      .requeue_i(requeue),
      .acquire_tracker_i(acquire_tracker),
      .pop_tracker_i(pop_tracker),
      .requeue_tracker_i(requeue_tracker),
      .acquire_slot_i(acquire_slot),
      .fill_slot_i(fill_slot),
      .snoop_slot_i(snoop_slot),
      .acquire_line_i(acquire_line),
      .head_entry_i(head_entry),
      .pop_entry_i(pop_entry),
      .table_read_valid_i(table_read_valid),
      .table_read_entry_i(table_read_entry),
      .table_control_o(table_control),
      .operands_o(operands),
      .line_read_valid_i(line_read_valid),
      .line_read_slot_i(line_read_slot),
      .line_read_data_o(line_read_data),
      .line_write_valid_i(line_write_valid),
      .line_write_slot_i(line_write_slot),
      .line_write_data_i(line_write_data),
      .line_write_mask_i(line_write_mask),
      .dirty_set_i(dirty_set),
      .dirty_slot_i(dirty_slot)
  );

  assign tracker_acquiring_o = tracker_acquiring;

  // ISSUE STAGE
  bfa_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .tracker_waiting_i    (tracker_waiting),
      .tracker_acquiring_i  (tracker_acquiring),
      .tracker_owned_i      (tracker_owned),
      .tracker_listed_i     (tracker_listed),
      .tracker_line_i       (tracker_line),
      .tracker_slot_i       (tracker_slot),
      .tracker_wait_i       (tracker_wait),
      .tracker_wait_slot_i  (tracker_wait_slot),
      .tracker_head_i       (tracker_head),
      .tracker_head_word_i  (tracker_head_word),
      .tracker_head_writes_i(tracker_head_writes),
      .slot_snoop_i         (slot_snoop),
      .slot_evicting_i      (slot_evicting),
      .slot_dirty_i         (slot_dirty),
      .slot_tag_i           (slot_tag),
      .slot_snoop_kind_i    (slot_snoop_kind),
      .slot_snoop_id_i      (slot_snoop_id),
      .inflight_o           (inflight),
      .hit_valid_i          (hit_valid),
      .hit_op_i             (hit_op),
      .hit_tag_i            (hit_tag),
      .hit_slot_i           (hit_slot),
      .hit_issue_o          (hit_issue),
      .head_entry_o         (head_entry),
      .acquire_room_i       (acquire_room),
      .fill_arrived_i       (fill_arrived_i),
      .fill_read_valid_o    (fill_read_valid_o),
      .fill_read_tracker_o  (fill_read_tracker_o),
      .ack_credit_i         (ack_credit_i),
      .ack_take_o           (ack_take_o),
      .write_clean_credit_i (write_clean_credit_i),
      .write_clean_take_o   (write_clean_take_o),
      .page_write_through_i (page_write_through_i),
      .snoop_read_o         (snoop_read),
      .acquire_issue_o      (acquire_issue),
      .fill_issue_o         (fill_issue),
      .pop_valid_o          (pop_valid),
      .requeue_o            (requeue),
      .acquire_tracker_o    (acquire_tracker),
      .pop_tracker_o        (pop_tracker),
      .requeue_tracker_o    (requeue_tracker),
      .pop_entry_o          (pop_entry),
      .replay_issue_o       (replay_issue),
      .fill_tracker_o       (fill_tracker),
      .replay_tracker_o     (replay_tracker),
      .acquire_slot_o       (acquire_slot),
      .fill_slot_o          (fill_slot),
      .snoop_slot_o         (snoop_slot),
      .acquire_line_o       (acquire_line),
      .r_valid_o            (r_valid),
      .r_item_o             (r_item),
      .r_operands_o         (r_operands)
  );

  // EXECUTE STAGES
  bfa_execute #(
      .Cfg(Cfg)
  ) u_execute (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .r_valid_i          (r_valid),
      .r_item_i           (r_item),
      .r_operands_i       (r_operands),
      .line_read_valid_o  (line_read_valid),
      .line_read_slot_o   (line_read_slot),
      .line_read_data_i   (line_read_data),
      .line_write_valid_o (line_write_valid),
      .line_write_slot_o  (line_write_slot),
      .line_write_data_o  (line_write_data),
      .line_write_mask_o  (line_write_mask),
      .table_read_valid_o (table_read_valid),
      .table_read_entry_o (table_read_entry),
      .table_control_i    (table_control),
      .operands_i         (operands),
      .fill_data_i        (fill_data_i),
      .dirty_set_o        (dirty_set),
      .dirty_slot_o       (dirty_slot),
      .resp_valid_o       (resp_valid_o),
      .resp_o             (resp_o),
      .write_clean_valid_o(write_clean_valid_o),
      .write_clean_o      (write_clean_o),
      .comp_ack_valid_o   (comp_ack_valid_o),
      .comp_ack_o         (comp_ack_o),
      .acquire_valid_o    (acquire_valid_o),
      .acquire_ready_i    (acquire_ready_i),
      .acquire_o          (acquire_o),
      .acquire_room_o     (acquire_room),
      .answer_valid_i     (answer_valid),
      .answer_kind_i      (answer_kind),
      .answer_snoop_i     (answer_snoop),
      .answer_free_o      (answer_free),
      .snoop_rsp_valid_o  (snoop_rsp_valid_o),
      .snoop_rsp_o        (snoop_rsp_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS

  // Shadow acceptance numbers follow every operation from the port handshake to W
  logic [31:0] accepted_q;
  logic [31:0] arbiter_sequence_q[2];
  logic [31:0] k_sequence_q;
  logic [31:0] entry_sequence_q[NumOps];
  logic [31:0] r_sequence_q;
  logic [31:0] a_sequence_q;
  logic [31:0] x1_sequence_q;
  logic [31:0] x2_sequence_q;
  logic [31:0] w_sequence_q;
  logic [NumOps-1:0] entry_issued_q;
  logic [31:0] last_sequence[logic [LineAddrWidth-1:0]];
  logic order_ok;
  logic issued_once_ok;
  logic [$clog2(NumOps)-1:0] new_entry;
  logic [$clog2(NumOps)-1:0] popped_entry;

  assign new_entry    = op_free[$clog2(NumOps)-1:0];
  assign popped_entry = pop_entry[$clog2(NumOps)-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q     <= '0;
      entry_issued_q <= '0;
      issued_once_ok <= 1'b1;
    end else begin
      if (|(req_valid_i & req_ready_o)) begin
        accepted_q <= accepted_q + 1;
      end
      if (u_dispatch.d_push) begin
        arbiter_sequence_q[u_dispatch.d_count_q-(u_dispatch.d_pop?1 : 0)] <= accepted_q;
      end
      if (u_dispatch.d_pop && u_dispatch.d_count_q == 2'd2) begin
        arbiter_sequence_q[0] <= arbiter_sequence_q[1];
      end
      if (u_dispatch.t_op_take) begin
        k_sequence_q <= arbiter_sequence_q[0];
      end
      if (op_write_valid) begin
        entry_sequence_q[new_entry] <= k_sequence_q;
        entry_issued_q[new_entry]   <= 1'b0;
      end
      issued_once_ok <= 1'b1;
      if (pop_valid) begin
        r_sequence_q                 <= entry_sequence_q[popped_entry];
        entry_issued_q[popped_entry] <= 1'b1;
        issued_once_ok               <= !entry_issued_q[popped_entry];
      end
      if (hit_issue) begin
        r_sequence_q <= k_sequence_q;
      end
      a_sequence_q  <= r_sequence_q;
      x1_sequence_q <= a_sequence_q;
      x2_sequence_q <= x1_sequence_q;
      w_sequence_q  <= x2_sequence_q;
    end
  end

  // Last acceptance number executed per line
  // verilator lint_off BLKSEQ
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_sequence.delete();
      order_ok = 1'b1;
    end else begin
      order_ok = 1'b1;
      if (resp_valid_o) begin
        if (last_sequence.exists(
                u_execute.w_item_q.line
            ) && last_sequence[u_execute.w_item_q.line] >= w_sequence_q) begin
          order_ok = 1'b0;
        end
        last_sequence[u_execute.w_item_q.line] = w_sequence_q;
      end
    end
  end
  // verilator lint_on BLKSEQ

  a_line_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok);

  a_new_entry_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_write_valid |-> 32'(op_free) < NumOps);

  a_issued_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issued_once_ok);

  // Every op-table list runs from head to tail through allocated entries, and the
  // lists together hold every allocated entry.
  function automatic logic lists_intact();
    int unsigned linked;
    linked = 0;
    for (int tracker = 0; tracker < NumTrackers; tracker++) begin
      if (tracker_valid[tracker] && tracker_listed[tracker]) begin
        logic [OpIdWidth-1:0] entry;
        int unsigned length;
        entry  = tracker_head[tracker];
        length = 1;
        while (entry != u_tables.u_line_tracker.tail_q[tracker]) begin
          if (u_tables.u_op_table.free_q[entry[$clog2(NumOps)-1:0]] || length > NumOps) begin
            return 1'b0;
          end
          entry  = u_tables.u_op_table.next_q[entry[$clog2(NumOps)-1:0]];
          length = length + 1;
        end
        if (u_tables.u_op_table.free_q[entry[$clog2(NumOps)-1:0]]) begin
          return 1'b0;
        end
        linked = linked + length;
      end else if (tracker_listed[tracker]) begin
        return 1'b0;
      end
    end
    // An entry popped in the previous cycle is on no list and not yet free
    return linked == NumOps - $countones(
        u_tables.u_op_table.free_q
    ) - (u_tables.u_op_table.popped_q &&
         !u_tables.u_op_table.free_q[u_tables.u_op_table.popped_index_q] ? 1 : 0);
  endfunction

  a_lists_intact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lists_intact());

  a_acquire_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acquire_valid_o && !acquire_ready_i |=> acquire_valid_o && $stable(
      acquire_o
  ));

  a_snoop_input_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_valid_i && !snoop_ready_o |=> snoop_valid_i && $stable(
      snoop_i
  ));

  for (genvar port = 0; port < Cfg.num_ports; port++) begin : g_port_check
    a_request_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i[port] && !req_ready_o[port] |=> req_valid_i[port] && $stable(
        req_i[port]
    ));
  end

  a_fill_for_acquiring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_read_valid_o |-> tracker_acquiring[fill_read_tracker_o[TrackerBits-1:0]]
      && fill_arrived_i[fill_read_tracker_o[TrackerBits-1:0]]);
`endif

endmodule
