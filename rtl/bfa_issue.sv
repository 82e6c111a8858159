// Issue stage: picks one operation or pseudo-operation per cycle for the line store.
module bfa_issue
  import bfa_pkg::*;
  import bfa_mem_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Tracker entries
    input logic [Cfg.num_trackers-1:0]                     tracker_waiting_i,
    input logic [Cfg.num_trackers-1:0]                     tracker_acquiring_i,
    input logic [Cfg.num_trackers-1:0]                     tracker_owned_i,
    input logic [Cfg.num_trackers-1:0]                     tracker_listed_i,
    input logic [Cfg.num_trackers-1:0][ LineAddrWidth-1:0] tracker_line_i,
    input logic [Cfg.num_trackers-1:0][   SlotIdWidth-1:0] tracker_slot_i,
    input logic [Cfg.num_trackers-1:0]                     tracker_wait_i,
    input logic [Cfg.num_trackers-1:0][   SlotIdWidth-1:0] tracker_wait_slot_i,
    input logic [Cfg.num_trackers-1:0][     OpIdWidth-1:0] tracker_head_i,
    input logic [Cfg.num_trackers-1:0][WordIndexWidth-1:0] tracker_head_word_i,
    input logic [Cfg.num_trackers-1:0]                     tracker_head_writes_i,

    // Slots
    input  logic     [Cfg.num_lines-1:0]                    slot_snoop_i,
    input  logic     [Cfg.num_lines-1:0]                    slot_evicting_i,
    input  logic     [Cfg.num_lines-1:0]                    slot_dirty_i,
    input  logic     [Cfg.num_lines-1:0][LineAddrWidth-1:0] slot_tag_i,
    input  bfa_snp_e [Cfg.num_lines-1:0]                    slot_snoop_kind_i,
    input  logic     [Cfg.num_lines-1:0][ SnoopIdWidth-1:0] slot_snoop_id_i,
    output logic     [Cfg.num_lines-1:0]                    inflight_o,

    // Hit waiting in K
    input logic hit_valid_i,
    input bfa_mem_op_t hit_op_i,
    input bfa_mem_tag_t hit_tag_i,
    input logic [SlotIdWidth-1:0] hit_slot_i,
    output logic hit_issue_o,

    // Heads of the fill and replay candidates, and the entries behind them
    output logic [1:0][OpIdWidth-1:0] head_entry_o,

    input logic acquire_room_i,

    // Coherence agent
    input  logic [Cfg.num_trackers-1:0] fill_arrived_i,
    output logic                        fill_read_valid_o,
    output logic [  TrackerIdWidth-1:0] fill_read_tracker_o,
    input  logic                        ack_credit_i,
    output logic                        ack_take_o,
    input  logic                        write_clean_credit_i,
    output logic                        write_clean_take_o,
    input  logic [   Cfg.num_pages-1:0] page_write_through_i,

    // Issue events
    output logic                      snoop_read_o,
    output logic                      acquire_issue_o,
    output logic                      fill_issue_o,
    output logic                      pop_valid_o,
    output logic                      requeue_o,
    output logic [TrackerIdWidth-1:0] acquire_tracker_o,
    output logic [TrackerIdWidth-1:0] pop_tracker_o,
    output logic [TrackerIdWidth-1:0] requeue_tracker_o,
    output logic [     OpIdWidth-1:0] pop_entry_o,
    output logic                      replay_issue_o,
    output logic [TrackerIdWidth-1:0] fill_tracker_o,
    output logic [TrackerIdWidth-1:0] replay_tracker_o,
    output logic [   SlotIdWidth-1:0] acquire_slot_o,
    output logic [   SlotIdWidth-1:0] fill_slot_o,
    output logic [   SlotIdWidth-1:0] snoop_slot_o,
    output logic [ LineAddrWidth-1:0] acquire_line_o,

    // R stage
    output logic          r_valid_o,
    output bfa_issue_t    r_item_o,
    output bfa_operands_t r_operands_o
);

  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned NumLines = Cfg.num_lines;
  localparam int unsigned NumPages = Cfg.num_pages;
  localparam int unsigned TrackerBits = $clog2(NumTrackers);
  localparam int unsigned SlotBits = $clog2(NumLines);
  localparam int unsigned PageBits = $clog2(NumPages);
  localparam int unsigned PageLsb = PageOffsetWidth - LineOffsetWidth;

  // R REGISTER
  logic                         r_valid_q;
  bfa_issue_t                   r_item_q;
  bfa_operands_t                r_operands_q;
  logic                         r_is_op;
  logic          [SlotBits-1:0] r_slot;

  assign r_is_op = r_valid_q && r_item_q.kind == IssueOp;
  assign r_slot  = r_item_q.slot[SlotBits-1:0];

  // SLOTS IN USE
  // Everything from R to W, and the hit waiting in K. The execute stages never stall,
  // so one-hot copies of their slots are carried here instead of decoding their numbers.
  logic [NumLines-1:0] r_slots_q;
  logic [NumLines-1:0] later_slots_q;  // A, X1, X2 and W
  logic [NumLines-1:0] a_slots_q;
  logic [NumLines-1:0] x1_slots_q;
  logic [NumLines-1:0] x2_slots_q;
  logic [NumLines-1:0] hit_slots;
  logic [SlotBits-1:0] hit_index;

  assign hit_index  = hit_slot_i[SlotBits-1:0];
  assign inflight_o = r_slots_q | later_slots_q;

  always_comb begin
    hit_slots = '0;
    if (hit_valid_i) begin
      hit_slots[hit_index] = 1'b1;
    end
  end

  // Bit n is set when some bit below n is set, by a prefix of doubling spans, so the lowest
  // request is found in log2 steps and not by a priority chain.
  function automatic logic [NumLines-1:0] slots_below(input logic [NumLines-1:0] vector);
    logic [NumLines-1:0] below;
    below = vector << 1;
    for (int span = 1; span < NumLines; span = span * 2) begin
      below = below | (below << span);
    end
    return below;
  endfunction

  function automatic logic [NumTrackers-1:0] trackers_below(input logic [NumTrackers-1:0] vector);
    logic [NumTrackers-1:0] below;
    below = vector << 1;
    for (int span = 1; span < NumTrackers; span = span * 2) begin
      below = below | (below << span);
    end
    return below;
  endfunction

  function automatic logic [SlotBits-1:0] slot_encode(input logic [NumLines-1:0] hit);
    logic [SlotBits-1:0] index;
    index = '0;
    for (int slot = 0; slot < NumLines; slot++) begin
      if (hit[slot]) begin
        index = index | SlotBits'(slot);
      end
    end
    return index;
  endfunction

  function automatic logic [TrackerBits-1:0] tracker_encode(input logic [NumTrackers-1:0] hit);
    logic [TrackerBits-1:0] index;
    index = '0;
    for (int tracker = 0; tracker < NumTrackers; tracker++) begin
      if (hit[tracker]) begin
        index = index | TrackerBits'(tracker);
      end
    end
    return index;
  endfunction

  function automatic logic [NumTrackers-1:0] tracker_decode(input logic [TrackerBits-1:0] index);
    logic [NumTrackers-1:0] hit;
    for (int tracker = 0; tracker < NumTrackers; tracker++) begin
      hit[tracker] = index == TrackerBits'(tracker);
    end
    return hit;
  endfunction

  // SNOOP READS
  logic [NumLines-1:0] snoop_ready;
  logic [NumLines-1:0] snoop_hit;  // lowest ready slot, one-hot
  logic                snoop_found;
  logic [SlotBits-1:0] snoop_index;

  // A hit in K is never on a slot that is snoop-pending or evicting, or that a tracker
  // entry owns, so these reads do not wait for K's decision. The assertions below check it.
  assign snoop_ready = slot_snoop_i & ~inflight_o;
  assign snoop_hit   = snoop_ready & ~slots_below(snoop_ready);
  assign snoop_found = |snoop_ready;
  assign snoop_index = slot_encode(snoop_hit);

  // ACQUIRE CANDIDATES
  logic [NumLines-1:0]    slot_busy;
  logic [NumTrackers-1:0] acquire_ready;
  logic [NumTrackers-1:0] snoop_owner;

  assign slot_busy = slot_snoop_i | inflight_o;

  always_comb begin
    for (int tracker = 0; tracker < NumTrackers; tracker++) begin
      logic [SlotBits-1:0] own_slot;
      logic [SlotBits-1:0] wait_slot;
      own_slot = tracker_slot_i[tracker][SlotBits-1:0];
      wait_slot = tracker_wait_slot_i[tracker][SlotBits-1:0];
      acquire_ready[tracker] = tracker_waiting_i[tracker] && tracker_listed_i[tracker]
          && !(tracker_wait_i[tracker] && slot_evicting_i[wait_slot]) && !slot_busy[own_slot];
      // The registered slot number selects from the late one-hot pick, so no compare
      // follows the pick
      snoop_owner[tracker] = tracker_owned_i[tracker] && snoop_hit[own_slot];
    end
  end

  logic                     acquire_found;
  logic [  TrackerBits-1:0] acquire_index;
  logic [  TrackerBits-1:0] acquire_pointer_q;
  logic [  NumTrackers-1:0] acquire_ahead;
  logic [  NumTrackers-1:0] acquire_hit;  // the rotating pick, one-hot
  logic [  SlotIdWidth-1:0] acquire_slot_id;
  logic [LineAddrWidth-1:0] acquire_line;
  logic                     owner_found;
  logic [  TrackerBits-1:0] owner_index;

  // The first ready entry at or after the pointer, else the first one. The pick stays one-hot,
  // so the entry's slot and line are an AND-OR and not a mux behind an encoder.
  always_comb begin
    for (int tracker = 0; tracker < NumTrackers; tracker++) begin
      acquire_ahead[tracker] = acquire_ready[tracker] && TrackerBits'(tracker) >= acquire_pointer_q;
    end
    if (|acquire_ahead) begin
      acquire_hit = acquire_ahead & ~trackers_below(acquire_ahead);
    end else begin
      acquire_hit = acquire_ready & ~trackers_below(acquire_ready);
    end
    acquire_slot_id = '0;
    acquire_line = '0;
    for (int tracker = 0; tracker < NumTrackers; tracker++) begin
      if (acquire_hit[tracker]) begin
        acquire_slot_id = acquire_slot_id | tracker_slot_i[tracker];
        acquire_line = acquire_line | tracker_line_i[tracker];
      end
    end
  end

  assign acquire_found = |acquire_ready;
  assign acquire_index = tracker_encode(acquire_hit);

  // Entries hold distinct slots, so at most one entry owns the snooped slot
  assign owner_found   = |snoop_owner;
  assign owner_index   = tracker_encode(snoop_owner);

  // FILL AND REPLAY PICKS
  // Both are picked a cycle ahead from registered state, so the head lookups below start at
  // flops. A pick whose tracker changed in between is checked again here and waits. A pick
  // that did not issue names its entry again, so an entry short of a credit is never passed
  // over, and only the final select chooses between the two rotations.
  logic [NumTrackers-1:0] fill_want;
  logic [NumTrackers-1:0] replay_want;
  logic                   fill_next_found;
  logic [TrackerBits-1:0] fill_next_index;
  logic                   fill_stay_found;
  logic [TrackerBits-1:0] fill_stay_index;
  logic                   replay_next_found;
  logic [TrackerBits-1:0] replay_next_index;
  logic                   replay_stay_found;
  logic [TrackerBits-1:0] replay_stay_index;
  logic                   fill_pick_valid_q;
  logic [TrackerBits-1:0] fill_pick_q;
  logic                   replay_pick_valid_q;
  logic [TrackerBits-1:0] replay_pick_q;

  always_comb begin
    for (int tracker = 0; tracker < NumTrackers; tracker++) begin
      fill_want[tracker] = tracker_acquiring_i[tracker] && fill_arrived_i[tracker];
      replay_want[tracker] = tracker_owned_i[tracker] && tracker_listed_i[tracker]
          && !slot_snoop_i[tracker_slot_i[tracker][SlotBits-1:0]];
    end
  end

  bfa_rotate_pick #(
      .Width(NumTrackers)
  ) u_fill_pick (
      .request_i(fill_want),
      .pointer_i(fill_pick_q + 1'b1),
      .found_o  (fill_next_found),
      .index_o  (fill_next_index)
  );

  bfa_rotate_pick #(
      .Width(NumTrackers)
  ) u_fill_stay (
      .request_i(fill_want),
      .pointer_i(fill_pick_q),
      .found_o  (fill_stay_found),
      .index_o  (fill_stay_index)
  );

  bfa_rotate_pick #(
      .Width(NumTrackers)
  ) u_replay_pick (
      .request_i(replay_want),
      .pointer_i(replay_pick_q + 1'b1),
      .found_o  (replay_next_found),
      .index_o  (replay_next_index)
  );

  bfa_rotate_pick #(
      .Width(NumTrackers)
  ) u_replay_stay (
      .request_i(replay_want),
      .pointer_i(replay_pick_q),
      .found_o  (replay_stay_found),
      .index_o  (replay_stay_index)
  );

  // The page attributes are registered on entry, so a change reaches I one cycle late
  logic [NumPages-1:0] page_write_through_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_write_through_q <= '0;
    end else begin
      page_write_through_q <= page_write_through_i;
    end
  end

  // FIELDS OF THE TWO PICKED ENTRIES
  // The picks are also kept one-hot, and every per-entry test is made from flops beside them,
  // so each field is one AND-OR and no decoder or compare follows the pick registers.
  logic [   NumTrackers-1:0] fill_pick_hit_q;
  logic [   NumTrackers-1:0] replay_pick_hit_q;
  logic [   NumTrackers-1:0] interlock;  // the entry's head waits for the item in R
  logic [   NumTrackers-1:0] page_through;  // the entry's line is on a write-through page
  logic [      SlotBits-1:0] fill_slot;
  logic [      SlotBits-1:0] replay_slot;
  logic [WordIndexWidth-1:0] fill_word;
  logic [WordIndexWidth-1:0] replay_word;
  logic [     OpIdWidth-1:0] fill_head;
  logic [     OpIdWidth-1:0] replay_head;
  logic [ LineAddrWidth-1:0] fill_line;
  logic [ LineAddrWidth-1:0] replay_line;
  logic                      fill_ready;
  logic                      replay_ready;
  logic                      fill_write_through;
  logic                      replay_write_through;

  always_comb begin
    fill_slot            = '0;
    replay_slot          = '0;
    fill_word            = '0;
    replay_word          = '0;
    fill_head            = '0;
    replay_head          = '0;
    fill_line            = '0;
    replay_line          = '0;
    fill_ready           = 1'b0;
    replay_ready         = 1'b0;
    fill_write_through   = 1'b0;
    replay_write_through = 1'b0;
    for (int tracker = 0; tracker < NumTrackers; tracker++) begin
      interlock[tracker] = r_is_op && r_slot == tracker_slot_i[tracker][SlotBits-1:0]
          && (r_item_q.fill || r_item_q.control.word == tracker_head_word_i[tracker]);
      page_through[tracker] = tracker_head_writes_i[tracker]
          && page_write_through_q[tracker_line_i[tracker][PageLsb+:PageBits]];
      if (fill_pick_hit_q[tracker]) begin
        fill_slot          = fill_slot | tracker_slot_i[tracker][SlotBits-1:0];
        fill_word          = fill_word | tracker_head_word_i[tracker];
        fill_head          = fill_head | tracker_head_i[tracker];
        fill_line          = fill_line | tracker_line_i[tracker];
        fill_ready         = fill_ready | (fill_want[tracker] && !interlock[tracker]);
        fill_write_through = fill_write_through | page_through[tracker];
      end
      if (replay_pick_hit_q[tracker]) begin
        replay_slot          = replay_slot | tracker_slot_i[tracker][SlotBits-1:0];
        replay_word          = replay_word | tracker_head_word_i[tracker];
        replay_head          = replay_head | tracker_head_i[tracker];
        replay_line          = replay_line | tracker_line_i[tracker];
        replay_ready         = replay_ready | (replay_want[tracker] && !interlock[tracker]);
        replay_write_through = replay_write_through | page_through[tracker];
      end
    end
    fill_ready   = fill_ready && fill_pick_valid_q;
    replay_ready = replay_ready && replay_pick_valid_q;
  end

  assign head_entry_o = {replay_head, fill_head};

  // CREDITS
  // A write to a write-through page takes a write-clean credit here and waits while none is free.
  logic hit_write_through;
  logic hit_interlock;
  logic acquire_go;
  logic fill_go;
  logic replay_go;
  logic hit_go;

  assign hit_write_through = kind_writes(
      hit_op_i.kind
  ) && page_write_through_q[hit_op_i.line[PageLsb+:PageBits]];
  assign hit_interlock = r_is_op && r_slot == hit_index
      && (r_item_q.fill || r_item_q.control.word == hit_op_i.word);

  assign acquire_go = acquire_found && acquire_room_i;
  assign fill_go = fill_ready && ack_credit_i && (!fill_write_through || write_clean_credit_i);
  assign replay_go = replay_ready && (!replay_write_through || write_clean_credit_i);
  assign hit_go = hit_valid_i && !hit_interlock && (!hit_write_through || write_clean_credit_i);

  // SELECTION
  // Oldest kind first: snoop read, victim read, fill, replay, hit. A replay passed over by a
  // victim read or fill takes the turn from them until it issues or stops being ready, so a
  // stream of misses or re-acquires never holds it back. It keeps the turn while it waits for a
  // write-clean credit, so fills cannot take every credit that returns. The turn is a flop, to
  // keep it off the picks.
  logic snoop_select;
  logic acquire_select;
  logic fill_select;
  logic replay_select;
  logic hit_select;
  logic acquire_take;
  logic fill_take;
  logic replay_turn_q;

  assign acquire_take   = acquire_go && !replay_turn_q;
  assign fill_take      = fill_go && !replay_turn_q;
  assign snoop_select   = snoop_found;
  assign acquire_select = !snoop_select && acquire_take;
  assign fill_select    = !snoop_select && !acquire_take && fill_take;
  assign replay_select  = !snoop_select && !acquire_take && !fill_take && replay_go;
  assign hit_select     = !snoop_select && !acquire_take && !fill_take && !replay_go && hit_go;

  logic [TrackerBits-1:0] pop_index;
  logic [   SlotBits-1:0] acquire_slot;

  assign pop_index = fill_select ? fill_pick_q : replay_pick_q;
  assign acquire_slot = acquire_slot_id[SlotBits-1:0];

  // EVENTS
  assign snoop_read_o = snoop_select;
  assign acquire_issue_o = acquire_select;
  assign fill_issue_o = fill_select;
  assign pop_valid_o = fill_select || replay_select;
  assign requeue_o = snoop_select && owner_found;
  assign hit_issue_o = hit_select;
  assign pop_entry_o = fill_select ? fill_head : replay_head;
  assign replay_issue_o = replay_select;

  // Each event names its own entry and slot, so no update waits for the final select
  assign acquire_tracker_o = TrackerIdWidth'(acquire_index);
  assign pop_tracker_o = TrackerIdWidth'(pop_index);
  assign fill_tracker_o = TrackerIdWidth'(fill_pick_q);
  assign replay_tracker_o = TrackerIdWidth'(replay_pick_q);
  assign requeue_tracker_o = TrackerIdWidth'(owner_index);
  assign acquire_slot_o = acquire_slot_id;
  assign fill_slot_o = SlotIdWidth'(fill_slot);
  assign snoop_slot_o = SlotIdWidth'(snoop_index);
  assign acquire_line_o = acquire_line;
  assign fill_read_valid_o = fill_select;
  assign fill_read_tracker_o = TrackerIdWidth'(fill_pick_q);
  assign ack_take_o = fill_select;
  assign write_clean_take_o  = fill_select && fill_write_through
      || replay_select && replay_write_through || hit_select && hit_write_through;

  // NEXT R CONTENTS
  bfa_issue_t                item;
  logic       [NumLines-1:0] issue_slots;

  always_comb begin
    issue_slots = '0;
    if (snoop_select || acquire_select || fill_select || replay_select || hit_select) begin
      issue_slots[item.slot[SlotBits-1:0]] = 1'b1;
    end
  end

  // Every candidate's item is built from its own pick in parallel, and the selects, which
  // settle last, only choose among them.
  bfa_issue_t snoop_item;
  bfa_issue_t acquire_item;
  bfa_issue_t fill_item;
  bfa_issue_t replay_item;
  bfa_issue_t hit_item;

  always_comb begin
    snoop_item                = '0;
    snoop_item.snoop_kind     = SnpInvalidate;
    snoop_item.kind           = IssueSnoopRead;
    snoop_item.slot           = SlotIdWidth'(snoop_index);
    snoop_item.line           = slot_tag_i[snoop_index];
    snoop_item.snoop_kind     = slot_snoop_kind_i[snoop_index];
    snoop_item.snoop          = slot_snoop_id_i[snoop_index];

    acquire_item              = '0;
    acquire_item.snoop_kind   = SnpInvalidate;
    acquire_item.kind         = IssueAcquire;
    acquire_item.tracker      = TrackerIdWidth'(acquire_index);
    acquire_item.slot         = acquire_slot_id;
    acquire_item.line         = acquire_line;
    acquire_item.evict_valid  = slot_evicting_i[acquire_slot];
    acquire_item.evict_dirty  = slot_evicting_i[acquire_slot] && slot_dirty_i[acquire_slot];
    acquire_item.evict_line   = slot_tag_i[acquire_slot];

    // The rest of the control fields are read from the table in R
    fill_item                 = '0;
    fill_item.snoop_kind      = SnpInvalidate;
    fill_item.kind            = IssueOp;
    fill_item.fill            = 1'b1;
    fill_item.from_table      = 1'b1;
    fill_item.entry           = fill_head;
    fill_item.tracker         = TrackerIdWidth'(fill_pick_q);
    fill_item.slot            = SlotIdWidth'(fill_slot);
    fill_item.line            = fill_line;
    fill_item.control.word    = fill_word;
    fill_item.write_through   = fill_write_through;

    replay_item               = fill_item;
    replay_item.fill          = 1'b0;
    replay_item.entry         = replay_head;
    replay_item.tracker       = TrackerIdWidth'(replay_pick_q);
    replay_item.slot          = SlotIdWidth'(replay_slot);
    replay_item.line          = replay_line;
    replay_item.control.word  = replay_word;
    replay_item.write_through = replay_write_through;

    hit_item                  = '0;
    hit_item.snoop_kind       = SnpInvalidate;
    hit_item.kind             = IssueOp;
    hit_item.slot             = hit_slot_i;
    hit_item.line             = hit_op_i.line;
    hit_item.control          = make_control(hit_op_i, hit_tag_i);
    hit_item.write_through    = hit_write_through;
  end

  always_comb begin
    if (snoop_select) begin
      item = snoop_item;
    end else if (acquire_select) begin
      item = acquire_item;
    end else if (fill_select) begin
      item = fill_item;
    end else if (replay_select) begin
      item = replay_item;
    end else begin
      item = hit_item;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q           <= 1'b0;
      r_slots_q           <= '0;
      a_slots_q           <= '0;
      x1_slots_q          <= '0;
      x2_slots_q          <= '0;
      later_slots_q       <= '0;
      acquire_pointer_q   <= '0;
      fill_pick_valid_q   <= 1'b0;
      fill_pick_q         <= '0;
      fill_pick_hit_q     <= '0;
      replay_pick_valid_q <= 1'b0;
      replay_pick_q       <= '0;
      replay_pick_hit_q   <= '0;
      replay_turn_q       <= 1'b0;
    end else begin
      r_valid_q <= snoop_select || acquire_select || fill_select || replay_select || hit_select;
      replay_turn_q <= replay_ready && !replay_select
          && (acquire_select || fill_select || replay_turn_q);
      r_slots_q <= issue_slots;
      a_slots_q <= r_slots_q;
      x1_slots_q <= a_slots_q;
      x2_slots_q <= x1_slots_q;
      later_slots_q <= r_slots_q | a_slots_q | x1_slots_q | x2_slots_q;
      if (acquire_select) begin
        acquire_pointer_q <= acquire_index + 1'b1;
      end
      if (fill_select) begin
        fill_pick_valid_q <= fill_next_found;
        fill_pick_q       <= fill_next_index;
        fill_pick_hit_q   <= tracker_decode(fill_next_index);
      end else begin
        fill_pick_valid_q <= fill_stay_found;
        fill_pick_q       <= fill_stay_index;
        fill_pick_hit_q   <= tracker_decode(fill_stay_index);
      end
      if (replay_select) begin
        replay_pick_valid_q <= replay_next_found;
        replay_pick_q       <= replay_next_index;
        replay_pick_hit_q   <= tracker_decode(replay_next_index);
      end else begin
        replay_pick_valid_q <= replay_stay_found;
        replay_pick_q       <= replay_stay_index;
        replay_pick_hit_q   <= tracker_decode(replay_stay_index);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    r_item_q <= item;
    if (hit_select) begin
      r_operands_q <= make_operands(hit_op_i);
    end
  end

  assign r_valid_o    = r_valid_q;
  assign r_item_o     = r_item_q;
  assign r_operands_o = r_operands_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {snoop_select, acquire_select, fill_select, replay_select, hit_select}
  ));

  a_fill_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_select |-> ack_credit_i);

  a_write_clean_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_clean_take_o |-> write_clean_credit_i);

  a_same_word_interlock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid_o |-> !(r_is_op && r_slot == tracker_slot_i[pop_index][SlotBits-1:0]
      && (r_item_q.fill || r_item_q.control.word == tracker_head_word_i[pop_index])));

  a_quiet_line_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acquire_select |-> !inflight_o[acquire_slot] && !hit_slots[acquire_slot]);

  a_snoop_read_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_select |-> !inflight_o[snoop_index] && !hit_slots[snoop_index]);

  a_acquire_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acquire_select |-> acquire_room_i);

  // A ready replay is passed over by one victim read or fill in a row at most, even while it
  // waits for a write-clean credit
  a_replay_passed_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    replay_ready && (acquire_select || fill_select) ##1 replay_ready |->
      !acquire_select && !fill_select);

  a_acquire_pick_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      acquire_hit
  ) && (|acquire_hit == acquire_found));

  a_one_snoop_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(snoop_owner));

  // A candidate that did not issue is named again
  a_fill_pick_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_pick_valid_q && fill_want[fill_pick_q] && !fill_select
      |=> fill_pick_valid_q && fill_pick_q == $past(
      fill_pick_q
  ));

  a_replay_pick_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_pick_valid_q && replay_want[replay_pick_q] && !replay_select
      |=> replay_pick_valid_q && replay_pick_q == $past(
      replay_pick_q
  ));
`endif

endmodule
