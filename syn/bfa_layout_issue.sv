// Issue stage with its tables between port registers, laid out on its own.
module bfa_layout_issue
  import bfa_pkg::*;
  import bfa_mem_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaLayoutIssueCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatcher
    input  logic            [   LineAddrWidth-1:0] lookup_line_i,
    output logic            [Cfg.num_trackers-1:0] tracker_match_o,
    output logic            [   Cfg.num_lines-1:0] slot_match_o,
    input  logic            [Cfg.num_trackers-1:0] hold_i,
    output logic                                   tracker_free_valid_o,
    output logic            [  TrackerIdWidth-1:0] tracker_free_o,
    output logic                                   op_free_valid_o,
    output logic            [       OpIdWidth-1:0] op_free_o,
    output logic                                   victim_valid_o,
    output logic            [     SlotIdWidth-1:0] victim_slot_o,
    input  logic                                   alloc_valid_i,
    input  logic            [   LineAddrWidth-1:0] alloc_line_i,
    input  logic            [     SlotIdWidth-1:0] alloc_slot_i,
    input  logic                                   alloc_wait_i,
    input  logic            [     SlotIdWidth-1:0] alloc_wait_slot_i,
    input  logic                                   join_valid_i,
    input  logic            [  TrackerIdWidth-1:0] join_tracker_i,
    input  logic                                   op_write_valid_i,
    input  bfa_op_control_t                        new_control_i,
    input  bfa_operands_t                          new_operands_i,
    input  logic                                   op_writes_i,
    input  logic                                   reserve_valid_i,
    input  logic            [     SlotIdWidth-1:0] reserve_slot_i,
    input  logic                                   victim_take_i,
    input  logic            [   Cfg.num_lines-1:0] exclude_i,
    input  logic                                   snoop_mark_valid_i,
    input  logic            [     SlotIdWidth-1:0] snoop_mark_slot_i,
    input  bfa_snp_e                               snoop_mark_kind_i,
    input  logic            [    SnoopIdWidth-1:0] snoop_mark_id_i,
    input  logic                                   snoop_drop_valid_i,
    input  logic            [     SlotIdWidth-1:0] snoop_drop_slot_i,
    output logic            [   Cfg.num_lines-1:0] slot_valid_o,
    output logic            [   Cfg.num_lines-1:0] slot_unique_o,
    input  logic                                   hit_valid_i,
    input  bfa_mem_op_t                            hit_op_i,
    input  bfa_mem_tag_t                           hit_tag_i,
    input  logic            [     SlotIdWidth-1:0] hit_slot_i,
    output logic                                   hit_issue_o,

    // Coherence agent
    input  logic [Cfg.num_trackers-1:0] fill_arrived_i,
    output logic                        fill_read_valid_o,
    output logic [  TrackerIdWidth-1:0] fill_read_tracker_o,
    input  logic                        ack_credit_i,
    output logic                        ack_take_o,
    input  logic                        write_clean_credit_i,
    output logic                        write_clean_take_o,
    input  logic [   Cfg.num_pages-1:0] page_write_through_i,
    output logic [Cfg.num_trackers-1:0] tracker_acquiring_o,

    // Execute stages
    output logic                              r_valid_o,
    output bfa_issue_t                        r_item_o,
    output bfa_operands_t                     r_operands_o,
    input  logic                              acquire_room_i,
    input  logic                              table_read_valid_i,
    input  logic            [  OpIdWidth-1:0] table_read_entry_i,
    output bfa_op_control_t                   table_control_o,
    output bfa_operands_t                     operands_o,
    input  logic                              line_read_valid_i,
    input  logic            [SlotIdWidth-1:0] line_read_slot_i,
    output logic            [  LineWidth-1:0] line_read_data_o,
    input  logic                              line_write_valid_i,
    input  logic            [SlotIdWidth-1:0] line_write_slot_i,
    input  logic            [  LineBytes-1:0] line_write_mask_i,
    input  logic                              dirty_set_i,
    input  logic            [SlotIdWidth-1:0] dirty_slot_i
);

  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned NumLines = Cfg.num_lines;
  localparam int unsigned NumPages = Cfg.num_pages;

  // INPUT REGISTERS
  // In the top these come from the K register of the dispatcher, the execute stages and the
  // coherence agent, and the registers here stand in for them. The line write data is the line
  // read in the cycle before, as the execute stages build it from the line they read. That spares
  // 512 input pins, each of which would need a chain of hold buffers behind the clock tree.
  logic            [ LineAddrWidth-1:0] lookup_line_q;
  logic            [   NumTrackers-1:0] hold_q;
  logic                                 alloc_valid_q;
  logic            [ LineAddrWidth-1:0] alloc_line_q;
  logic            [   SlotIdWidth-1:0] alloc_slot_q;
  logic                                 alloc_wait_q;
  logic            [   SlotIdWidth-1:0] alloc_wait_slot_q;
  logic                                 join_valid_q;
  logic            [TrackerIdWidth-1:0] join_tracker_q;
  logic                                 op_write_valid_q;
  bfa_op_control_t                      new_control_q;
  bfa_operands_t                        new_operands_q;
  logic                                 op_writes_q;
  logic                                 reserve_valid_q;
  logic            [   SlotIdWidth-1:0] reserve_slot_q;
  logic                                 victim_take_q;
  logic            [      NumLines-1:0] exclude_q;
  logic                                 snoop_mark_valid_q;
  logic            [   SlotIdWidth-1:0] snoop_mark_slot_q;
  bfa_snp_e                             snoop_mark_kind_q;
  logic            [  SnoopIdWidth-1:0] snoop_mark_id_q;
  logic                                 snoop_drop_valid_q;
  logic            [   SlotIdWidth-1:0] snoop_drop_slot_q;
  logic                                 hit_valid_q;
  bfa_mem_op_t                          hit_op_q;
  bfa_mem_tag_t                         hit_tag_q;
  logic            [   SlotIdWidth-1:0] hit_slot_q;
  logic            [   NumTrackers-1:0] fill_arrived_q;
  logic                                 ack_credit_q;
  logic                                 write_clean_credit_q;
  logic            [      NumPages-1:0] page_write_through_q;
  logic                                 acquire_room_q;
  logic                                 table_read_valid_q;
  logic            [     OpIdWidth-1:0] table_read_entry_q;
  logic                                 line_read_valid_q;
  logic            [   SlotIdWidth-1:0] line_read_slot_q;
  logic                                 line_write_valid_q;
  logic            [   SlotIdWidth-1:0] line_write_slot_q;
  logic            [     LineWidth-1:0] line_write_data_q;
  logic            [     LineBytes-1:0] line_write_mask_q;
  logic                                 dirty_set_q;
  logic            [   SlotIdWidth-1:0] dirty_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_line_q        <= '0;
      hold_q               <= '0;
      alloc_valid_q        <= 1'b0;
      alloc_line_q         <= '0;
      alloc_slot_q         <= '0;
      alloc_wait_q         <= 1'b0;
      alloc_wait_slot_q    <= '0;
      join_valid_q         <= 1'b0;
      join_tracker_q       <= '0;
      op_write_valid_q     <= 1'b0;
      new_control_q        <= '0;
      new_operands_q       <= '0;
      op_writes_q          <= 1'b0;
      reserve_valid_q      <= 1'b0;
      reserve_slot_q       <= '0;
      victim_take_q        <= 1'b0;
      exclude_q            <= '0;
      snoop_mark_valid_q   <= 1'b0;
      snoop_mark_slot_q    <= '0;
      snoop_mark_kind_q    <= SnpInvalidate;
      snoop_mark_id_q      <= '0;
      snoop_drop_valid_q   <= 1'b0;
      snoop_drop_slot_q    <= '0;
      hit_valid_q          <= 1'b0;
      hit_op_q             <= '0;
      hit_tag_q            <= '0;
      hit_slot_q           <= '0;
      fill_arrived_q       <= '0;
      ack_credit_q         <= 1'b0;
      write_clean_credit_q <= 1'b0;
      page_write_through_q <= '0;
      acquire_room_q       <= 1'b0;
      table_read_valid_q   <= 1'b0;
      table_read_entry_q   <= '0;
      line_read_valid_q    <= 1'b0;
      line_read_slot_q     <= '0;
      line_write_valid_q   <= 1'b0;
      line_write_slot_q    <= '0;
      line_write_data_q    <= '0;
      line_write_mask_q    <= '0;
      dirty_set_q          <= 1'b0;
      dirty_slot_q         <= '0;
    end else begin
      lookup_line_q        <= lookup_line_i;
      hold_q               <= hold_i;
      alloc_valid_q        <= alloc_valid_i;
      alloc_line_q         <= alloc_line_i;
      alloc_slot_q         <= alloc_slot_i;
      alloc_wait_q         <= alloc_wait_i;
      alloc_wait_slot_q    <= alloc_wait_slot_i;
      join_valid_q         <= join_valid_i;
      join_tracker_q       <= join_tracker_i;
      op_write_valid_q     <= op_write_valid_i;
      new_control_q        <= new_control_i;
      new_operands_q       <= new_operands_i;
      op_writes_q          <= op_writes_i;
      reserve_valid_q      <= reserve_valid_i;
      reserve_slot_q       <= reserve_slot_i;
      victim_take_q        <= victim_take_i;
      exclude_q            <= exclude_i;
      snoop_mark_valid_q   <= snoop_mark_valid_i;
      snoop_mark_slot_q    <= snoop_mark_slot_i;
      snoop_mark_kind_q    <= snoop_mark_kind_i;
      snoop_mark_id_q      <= snoop_mark_id_i;
      snoop_drop_valid_q   <= snoop_drop_valid_i;
      snoop_drop_slot_q    <= snoop_drop_slot_i;
      hit_valid_q          <= hit_valid_i;
      hit_op_q             <= hit_op_i;
      hit_tag_q            <= hit_tag_i;
      hit_slot_q           <= hit_slot_i;
      fill_arrived_q       <= fill_arrived_i;
      ack_credit_q         <= ack_credit_i;
      write_clean_credit_q <= write_clean_credit_i;
      page_write_through_q <= page_write_through_i;
      acquire_room_q       <= acquire_room_i;
      table_read_valid_q   <= table_read_valid_i;
      table_read_entry_q   <= table_read_entry_i;
      line_read_valid_q    <= line_read_valid_i;
      line_read_slot_q     <= line_read_slot_i;
      line_write_valid_q   <= line_write_valid_i;
      line_write_slot_q    <= line_write_slot_i;
      line_write_data_q    <= line_read_data_o;
      line_write_mask_q    <= line_write_mask_i;
      dirty_set_q          <= dirty_set_i;
      dirty_slot_q         <= dirty_slot_i;
    end
  end

  // TABLE STATE
  // Only the memory pipeline's assertions read it
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [   NumTrackers-1:0]                     tracker_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [   NumTrackers-1:0]                     tracker_waiting;
  logic     [   NumTrackers-1:0]                     tracker_owned;
  logic     [   NumTrackers-1:0]                     tracker_listed;
  logic     [   NumTrackers-1:0][ LineAddrWidth-1:0] tracker_line;
  logic     [   NumTrackers-1:0][   SlotIdWidth-1:0] tracker_slot;
  logic     [   NumTrackers-1:0]                     tracker_wait;
  logic     [   NumTrackers-1:0][   SlotIdWidth-1:0] tracker_wait_slot;
  logic     [   NumTrackers-1:0][     OpIdWidth-1:0] tracker_head;
  logic     [   NumTrackers-1:0][WordIndexWidth-1:0] tracker_head_word;
  logic     [   NumTrackers-1:0]                     tracker_head_writes;
  logic     [      NumLines-1:0]                     slot_dirty;
  logic     [      NumLines-1:0]                     slot_evicting;
  logic     [      NumLines-1:0]                     slot_snoop;
  logic     [      NumLines-1:0][ LineAddrWidth-1:0] slot_tag;
  bfa_snp_e [      NumLines-1:0]                     slot_snoop_kind;
  logic     [      NumLines-1:0][  SnoopIdWidth-1:0] slot_snoop_id;

  // ISSUE EVENTS
  logic     [      NumLines-1:0]                     inflight;
  logic     [               1:0][     OpIdWidth-1:0] head_entry;
  logic                                              snoop_read;
  logic                                              acquire_issue;
  logic                                              fill_issue;
  logic                                              pop_valid;
  logic                                              requeue;
  logic                                              replay_issue;
  logic     [TrackerIdWidth-1:0]                     fill_tracker;
  logic     [TrackerIdWidth-1:0]                     replay_tracker;
  logic     [TrackerIdWidth-1:0]                     acquire_tracker;
  logic     [TrackerIdWidth-1:0]                     pop_tracker;
  logic     [TrackerIdWidth-1:0]                     requeue_tracker;
  logic     [   SlotIdWidth-1:0]                     acquire_slot;
  logic     [   SlotIdWidth-1:0]                     fill_slot;
  logic     [   SlotIdWidth-1:0]                     snoop_slot;
  logic     [ LineAddrWidth-1:0]                     acquire_line;
  logic     [     OpIdWidth-1:0]                     pop_entry;

  // TRACKER, OPERATION TABLE AND LINE STORE
  bfa_mem_tables #(
      .Cfg(Cfg)
  ) u_tables (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .lookup_line_i        (lookup_line_q),
      .tracker_match_o      (tracker_match_o),
      .slot_match_o         (slot_match_o),
      .hold_i               (hold_q),
      .tracker_free_valid_o (tracker_free_valid_o),
      .tracker_free_o       (tracker_free_o),
      .op_free_valid_o      (op_free_valid_o),
      .op_free_o            (op_free_o),
      .victim_valid_o       (victim_valid_o),
      .victim_slot_o        (victim_slot_o),
      .alloc_valid_i        (alloc_valid_q),
      .alloc_line_i         (alloc_line_q),
      .alloc_slot_i         (alloc_slot_q),
      .alloc_wait_i         (alloc_wait_q),
      .alloc_wait_slot_i    (alloc_wait_slot_q),
      .join_valid_i         (join_valid_q),
      .join_tracker_i       (join_tracker_q),
      .op_write_valid_i     (op_write_valid_q),
      .new_control_i        (new_control_q),
      .new_operands_i       (new_operands_q),
      .op_writes_i          (op_writes_q),
      .reserve_valid_i      (reserve_valid_q),
      .reserve_slot_i       (reserve_slot_q),
      .victim_take_i        (victim_take_q),
      .exclude_i            (exclude_q),
      .snoop_mark_valid_i   (snoop_mark_valid_q),
      .snoop_mark_slot_i    (snoop_mark_slot_q),
      .snoop_mark_kind_i    (snoop_mark_kind_q),
      .snoop_mark_id_i      (snoop_mark_id_q),
      .snoop_drop_valid_i   (snoop_drop_valid_q),
      .snoop_drop_slot_i    (snoop_drop_slot_q),
      .tracker_valid_o      (tracker_valid),
      .tracker_waiting_o    (tracker_waiting),
      .tracker_acquiring_o  (tracker_acquiring_o),
      .tracker_owned_o      (tracker_owned),
      .tracker_listed_o     (tracker_listed),
      .tracker_line_o       (tracker_line),
      .tracker_slot_o       (tracker_slot),
      .tracker_wait_o       (tracker_wait),
      .tracker_wait_slot_o  (tracker_wait_slot),
      .tracker_head_o       (tracker_head),
      .tracker_head_word_o  (tracker_head_word),
      .tracker_head_writes_o(tracker_head_writes),
      .slot_valid_o         (slot_valid_o),
      .slot_unique_o        (slot_unique_o),
      .slot_dirty_o         (slot_dirty),
      .slot_evicting_o      (slot_evicting),
      .slot_snoop_o         (slot_snoop),
      .slot_tag_o           (slot_tag),
      .slot_snoop_kind_o    (slot_snoop_kind),
      .slot_snoop_id_o      (slot_snoop_id),
      .inflight_i           (inflight),
      .acquire_issue_i      (acquire_issue),
      .fill_issue_i         (fill_issue),
      .snoop_read_i         (snoop_read),
      .pop_valid_i          (pop_valid),
      .replay_issue_i       (replay_issue),
      .fill_tracker_i       (fill_tracker),
      .replay_tracker_i     (replay_tracker),
      .requeue_i            (requeue),
      .acquire_tracker_i    (acquire_tracker),
      .pop_tracker_i        (pop_tracker),
      .requeue_tracker_i    (requeue_tracker),
      .acquire_slot_i       (acquire_slot),
      .fill_slot_i          (fill_slot),
      .snoop_slot_i         (snoop_slot),
      .acquire_line_i       (acquire_line),
      .head_entry_i         (head_entry),
      .pop_entry_i          (pop_entry),
      .table_read_valid_i   (table_read_valid_q),
      .table_read_entry_i   (table_read_entry_q),
      .table_control_o      (table_control_o),
      .operands_o           (operands_o),
      .line_read_valid_i    (line_read_valid_q),
      .line_read_slot_i     (line_read_slot_q),
      .line_read_data_o     (line_read_data_o),
      .line_write_valid_i   (line_write_valid_q),
      .line_write_slot_i    (line_write_slot_q),
      .line_write_data_i    (line_write_data_q),
      .line_write_mask_i    (line_write_mask_q),
      .dirty_set_i          (dirty_set_q),
      .dirty_slot_i         (dirty_slot_q)
  );

  // ISSUE STAGE
  bfa_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .tracker_waiting_i    (tracker_waiting),
      .tracker_acquiring_i  (tracker_acquiring_o),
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
      .hit_valid_i          (hit_valid_q),
      .hit_op_i             (hit_op_q),
      .hit_tag_i            (hit_tag_q),
      .hit_slot_i           (hit_slot_q),
      .hit_issue_o          (hit_issue_o),
      .head_entry_o         (head_entry),
      .acquire_room_i       (acquire_room_q),
      .fill_arrived_i       (fill_arrived_q),
      .fill_read_valid_o    (fill_read_valid_o),
      .fill_read_tracker_o  (fill_read_tracker_o),
      .ack_credit_i         (ack_credit_q),
      .ack_take_o           (ack_take_o),
      .write_clean_credit_i (write_clean_credit_q),
      .write_clean_take_o   (write_clean_take_o),
      .page_write_through_i (page_write_through_q),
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
      .r_valid_o            (r_valid_o),
      .r_item_o             (r_item_o),
      .r_operands_o         (r_operands_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {hit_issue_o, r_valid_o, fill_read_valid_o, ack_take_o, write_clean_take_o}
  ));
`endif

endmodule
