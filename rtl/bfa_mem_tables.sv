// Line tracker, operation table and line store, with the slot release between them.
module bfa_mem_tables
  import bfa_pkg::*;
  import bfa_mem_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup in T
    input logic [LineAddrWidth-1:0] lookup_line_i,
    output logic [Cfg.num_trackers-1:0] tracker_match_o,
    output logic [Cfg.num_lines-1:0] slot_match_o,
    input logic [Cfg.num_trackers-1:0] hold_i,

    // Allocation and join in K
    output logic tracker_free_valid_o,
    output logic [TrackerIdWidth-1:0] tracker_free_o,
    output logic op_free_valid_o,
    output logic [OpIdWidth-1:0] op_free_o,
    output logic victim_valid_o,
    output logic [SlotIdWidth-1:0] victim_slot_o,
    input logic alloc_valid_i,
    input logic [LineAddrWidth-1:0] alloc_line_i,
    input logic [SlotIdWidth-1:0] alloc_slot_i,
    input logic alloc_wait_i,
    input logic [SlotIdWidth-1:0] alloc_wait_slot_i,
    input logic join_valid_i,
    input logic [TrackerIdWidth-1:0] join_tracker_i,
    input logic op_write_valid_i,
    input bfa_op_control_t new_control_i,
    input bfa_operands_t new_operands_i,
    input logic op_writes_i,
    input logic reserve_valid_i,
    input logic [SlotIdWidth-1:0] reserve_slot_i,
    input logic victim_take_i,
    input logic [Cfg.num_lines-1:0] exclude_i,

    // Snoop marks
    input logic snoop_mark_valid_i,
    input logic [SlotIdWidth-1:0] snoop_mark_slot_i,
    input bfa_snp_e snoop_mark_kind_i,
    input logic [SnoopIdWidth-1:0] snoop_mark_id_i,
    input logic snoop_drop_valid_i,
    input logic [SlotIdWidth-1:0] snoop_drop_slot_i,

    // Tracker entries
    output logic [Cfg.num_trackers-1:0] tracker_valid_o,
    output logic [Cfg.num_trackers-1:0] tracker_waiting_o,
    output logic [Cfg.num_trackers-1:0] tracker_acquiring_o,
    output logic [Cfg.num_trackers-1:0] tracker_owned_o,
    output logic [Cfg.num_trackers-1:0] tracker_listed_o,
    output logic [Cfg.num_trackers-1:0][LineAddrWidth-1:0] tracker_line_o,
    output logic [Cfg.num_trackers-1:0][SlotIdWidth-1:0] tracker_slot_o,
    output logic [Cfg.num_trackers-1:0] tracker_wait_o,
    output logic [Cfg.num_trackers-1:0][SlotIdWidth-1:0] tracker_wait_slot_o,
    output logic [Cfg.num_trackers-1:0][OpIdWidth-1:0] tracker_head_o,
    output logic [Cfg.num_trackers-1:0][WordIndexWidth-1:0] tracker_head_word_o,
    output logic [Cfg.num_trackers-1:0] tracker_head_writes_o,

    // Slots
    output logic [Cfg.num_lines-1:0] slot_valid_o,
    output logic [Cfg.num_lines-1:0] slot_unique_o,
    output logic [Cfg.num_lines-1:0] slot_dirty_o,
    output logic [Cfg.num_lines-1:0] slot_evicting_o,
    output logic [Cfg.num_lines-1:0] slot_snoop_o,
    output logic [Cfg.num_lines-1:0][LineAddrWidth-1:0] slot_tag_o,
    output bfa_snp_e [Cfg.num_lines-1:0] slot_snoop_kind_o,
    output logic [Cfg.num_lines-1:0][SnoopIdWidth-1:0] slot_snoop_id_o,
    input logic [Cfg.num_lines-1:0] inflight_i,

    // Issue events
    input logic acquire_issue_i,
    input logic fill_issue_i,
    input logic snoop_read_i,
    input logic pop_valid_i,
    input logic replay_issue_i,
    input logic [TrackerIdWidth-1:0] fill_tracker_i,
    input logic [TrackerIdWidth-1:0] replay_tracker_i,
    input logic requeue_i,
    input logic [TrackerIdWidth-1:0] acquire_tracker_i,
    input logic [TrackerIdWidth-1:0] pop_tracker_i,
    input logic [TrackerIdWidth-1:0] requeue_tracker_i,
    input logic [SlotIdWidth-1:0] acquire_slot_i,
    input logic [SlotIdWidth-1:0] fill_slot_i,
    input logic [SlotIdWidth-1:0] snoop_slot_i,
    input logic [LineAddrWidth-1:0] acquire_line_i,
    input logic [1:0][OpIdWidth-1:0] head_entry_i,
    input logic [OpIdWidth-1:0] pop_entry_i,

    // Execute stages
    input logic table_read_valid_i,
    input logic [OpIdWidth-1:0] table_read_entry_i,
    output bfa_op_control_t table_control_o,
    output bfa_operands_t operands_o,
    input logic line_read_valid_i,
    input logic [SlotIdWidth-1:0] line_read_slot_i,
    output logic [LineWidth-1:0] line_read_data_o,
    input logic line_write_valid_i,
    input logic [SlotIdWidth-1:0] line_write_slot_i,
    input logic [LineWidth-1:0] line_write_data_i,
    input logic [LineBytes-1:0] line_write_mask_i,
    input logic dirty_set_i,
    input logic [SlotIdWidth-1:0] dirty_slot_i
);

  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned NumLines = Cfg.num_lines;
  localparam int unsigned SlotBits = $clog2(NumLines);

  logic                                       link_valid;
  logic [  OpIdWidth-1:0]                     link_from;
  logic [            1:0][     OpIdWidth-1:0] head_next;  // behind the fill and replay heads
  logic [            1:0][WordIndexWidth-1:0] head_next_word;
  logic [            1:0]                     head_next_writes;
  logic [NumTrackers-1:0]                     tracker_release;
  logic [   NumLines-1:0]                     slot_tracked;  // read by the assertions only

  // LINE TRACKER
  bfa_line_tracker #(
      .Cfg(Cfg)
  ) u_line_tracker (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lookup_line_i(lookup_line_i),
      .lookup_match_o(tracker_match_o),
      .hold_i(hold_i),
      .free_valid_o(tracker_free_valid_o),
      .free_tracker_o(tracker_free_o),
      .alloc_valid_i(alloc_valid_i),
      .alloc_line_i(alloc_line_i),
      .alloc_slot_i(alloc_slot_i),
      .alloc_wait_i(alloc_wait_i),
      .alloc_wait_slot_i(alloc_wait_slot_i),
      .join_valid_i(join_valid_i),
      .join_tracker_i(join_tracker_i),
      .new_entry_i(op_free_o),
      .new_word_i(new_control_i.word),
      .new_writes_i(op_writes_i),
      .link_valid_o(link_valid),
      .link_from_o(link_from),
      .acquire_issue_i(acquire_issue_i),
      .fill_issue_i(fill_issue_i),
      .pop_valid_i(pop_valid_i),
      .requeue_i(requeue_i),
      .acquire_tracker_i(acquire_tracker_i),
      .pop_tracker_i(pop_tracker_i),
      .requeue_tracker_i(requeue_tracker_i),
      .replay_issue_i(replay_issue_i),
      .fill_tracker_i(fill_tracker_i),
      .replay_tracker_i(replay_tracker_i),
      .head_next_i(head_next),
      .head_next_word_i(head_next_word),
      .head_next_writes_i(head_next_writes),
      .valid_o(tracker_valid_o),
      .waiting_o(tracker_waiting_o),
      .acquiring_o(tracker_acquiring_o),
      .owned_o(tracker_owned_o),
      .listed_o(tracker_listed_o),
      .line_o(tracker_line_o),
      .slot_o(tracker_slot_o),
      .wait_o(tracker_wait_o),
      .wait_slot_o(tracker_wait_slot_o),
      .head_o(tracker_head_o),
      .head_word_o(tracker_head_word_o),
      .head_writes_o(tracker_head_writes_o),
      .release_o(tracker_release)
  );

  // The slot follows its entry's release one cycle later, so the release, which waits
  // for the issue pick, does not reach the slot state in the same cycle. The entry numbers
  // are registered and their slots decoded in the next cycle, when a released entry still
  // holds its old slot number, because an allocation rewrites it only at the end of that cycle.
  logic [NumTrackers-1:0] tracker_release_q;
  logic [   NumLines-1:0] released_slots;

  always_comb begin
    released_slots = '0;
    for (int tracker = 0; tracker < NumTrackers; tracker++) begin
      if (tracker_release_q[tracker]) begin
        released_slots[tracker_slot_o[tracker][SlotBits-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracker_release_q <= '0;
    end else begin
      tracker_release_q <= tracker_release;
    end
  end

  // OPERATION TABLE
  bfa_op_table #(
      .Cfg(Cfg)
  ) u_op_table (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .free_valid_o(op_free_valid_o),
      .free_entry_o(op_free_o),
      .write_valid_i(op_write_valid_i),
      .write_control_i(new_control_i),
      .write_operands_i(new_operands_i),
      .link_valid_i(link_valid),
      .link_from_i(link_from),
      .head_entry_i(head_entry_i),
      .head_next_o(head_next),
      .head_next_word_o(head_next_word),
      .head_next_writes_o(head_next_writes),
      .pop_valid_i(pop_valid_i),
      .pop_entry_i(pop_entry_i),
      .read_valid_i(table_read_valid_i),
      .read_entry_i(table_read_entry_i),
      .read_control_o(table_control_o),
      .operands_o(operands_o)
  );

  // LINE STORE
  bfa_line_store #(
      .Cfg(Cfg)
  ) u_line_store (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lookup_line_i(lookup_line_i),
      .lookup_match_o(slot_match_o),
      .valid_o(slot_valid_o),
      .unique_o(slot_unique_o),
      .dirty_o(slot_dirty_o),
      .evicting_o(slot_evicting_o),
      .snoop_o(slot_snoop_o),
      .tracked_o(slot_tracked),
      .tag_o(slot_tag_o),
      .snoop_kind_o(slot_snoop_kind_o),
      .snoop_id_o(slot_snoop_id_o),
      .inflight_i(inflight_i),
      .exclude_i(exclude_i),
      .victim_valid_o(victim_valid_o),
      .victim_slot_o(victim_slot_o),
      .reserve_valid_i(reserve_valid_i),
      .reserve_slot_i(reserve_slot_i),
      .victim_take_i(victim_take_i),
      .snoop_mark_valid_i(snoop_mark_valid_i),
      .snoop_mark_slot_i(snoop_mark_slot_i),
      .snoop_mark_kind_i(snoop_mark_kind_i),
      .snoop_mark_id_i(snoop_mark_id_i),
      .snoop_drop_valid_i(snoop_drop_valid_i),
      .snoop_drop_slot_i(snoop_drop_slot_i),
      .acquire_issue_i(acquire_issue_i),
      .fill_issue_i(fill_issue_i),
      .snoop_read_i(snoop_read_i),
      .acquire_slot_i(acquire_slot_i),
      .fill_slot_i(fill_slot_i),
      .snoop_slot_i(snoop_slot_i),
      .acquire_line_i(acquire_line_i),
      .release_i(released_slots),
      .dirty_set_i(dirty_set_i),
      .dirty_slot_i(dirty_slot_i),
      .read_valid_i(line_read_valid_i),
      .read_slot_i(line_read_slot_i),
      .read_data_o(line_read_data_o),
      .write_valid_i(line_write_valid_i),
      .write_slot_i(line_write_slot_i),
      .write_data_i(line_write_data_i),
      .write_mask_i(line_write_mask_i)
  );


  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic [NumLines-1:0] tracked_slots(
      input logic [NumTrackers-1:0] valid, input logic [NumTrackers-1:0][SlotIdWidth-1:0] slot);
    logic [NumLines-1:0] slots;
    slots = '0;
    for (int tracker = 0; tracker < NumTrackers; tracker++) begin
      if (valid[tracker]) begin
        slots[slot[tracker][SlotBits-1:0]] = 1'b1;
      end
    end
    return slots;
  endfunction

  a_tracked_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_tracked == (tracked_slots(
      tracker_valid_o, tracker_slot_o
  ) | released_slots));

  a_tracker_not_released_while_looked_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tracker_release & hold_i) == '0);

  a_release_one_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      released_slots
  ) == $countones(
      tracker_release_q
  ));
`endif

endmodule
