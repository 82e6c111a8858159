// Line tracker: one entry per line being fetched or drained, holding the ends of its op list.
module bfa_line_tracker
  import bfa_pkg::*;
  import bfa_mem_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup in T
    input  logic [   LineAddrWidth-1:0] lookup_line_i,
    output logic [Cfg.num_trackers-1:0] lookup_match_o,
    input  logic [Cfg.num_trackers-1:0] hold_i,          // an item of the line sits in T or K

    // Allocation and join in K
    output logic                      free_valid_o,
    output logic [TrackerIdWidth-1:0] free_tracker_o,
    input  logic                      alloc_valid_i,
    input  logic [ LineAddrWidth-1:0] alloc_line_i,
    input  logic [   SlotIdWidth-1:0] alloc_slot_i,
    input  logic                      alloc_wait_i,
    input  logic [   SlotIdWidth-1:0] alloc_wait_slot_i,
    input  logic                      join_valid_i,
    input  logic [TrackerIdWidth-1:0] join_tracker_i,
    input  logic [     OpIdWidth-1:0] new_entry_i,
    input  logic [WordIndexWidth-1:0] new_word_i,
    input  logic                      new_writes_i,
    output logic                      link_valid_o,
    output logic [     OpIdWidth-1:0] link_from_o,

    // Issue
    input logic acquire_issue_i,
    input logic fill_issue_i,
    input logic pop_valid_i,
    input logic requeue_i,
    input logic [TrackerIdWidth-1:0] acquire_tracker_i,
    input logic [TrackerIdWidth-1:0] pop_tracker_i,
    input logic [TrackerIdWidth-1:0] requeue_tracker_i,
    input logic replay_issue_i,
    input logic [TrackerIdWidth-1:0] fill_tracker_i,
    input logic [TrackerIdWidth-1:0] replay_tracker_i,
    input logic [1:0][OpIdWidth-1:0] head_next_i,  // behind the fill and replay heads
    input logic [1:0][WordIndexWidth-1:0] head_next_word_i,
    input logic [1:0] head_next_writes_i,

    // Entry state
    output logic [Cfg.num_trackers-1:0]                     valid_o,
    output logic [Cfg.num_trackers-1:0]                     waiting_o,
    output logic [Cfg.num_trackers-1:0]                     acquiring_o,
    output logic [Cfg.num_trackers-1:0]                     owned_o,
    output logic [Cfg.num_trackers-1:0]                     listed_o,
    output logic [Cfg.num_trackers-1:0][ LineAddrWidth-1:0] line_o,
    output logic [Cfg.num_trackers-1:0][   SlotIdWidth-1:0] slot_o,
    output logic [Cfg.num_trackers-1:0]                     wait_o,
    output logic [Cfg.num_trackers-1:0][   SlotIdWidth-1:0] wait_slot_o,
    output logic [Cfg.num_trackers-1:0][     OpIdWidth-1:0] head_o,
    output logic [Cfg.num_trackers-1:0][WordIndexWidth-1:0] head_word_o,
    output logic [Cfg.num_trackers-1:0]                     head_writes_o,
    output logic [Cfg.num_trackers-1:0]                     release_o
);

  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned TrackerBits = $clog2(NumTrackers);

  // ENTRY STATE
  logic [NumTrackers-1:0] valid_q;
  bfa_tracker_state_e state_q[NumTrackers];
  logic [NumTrackers-1:0][LineAddrWidth-1:0] line_q;
  logic [NumTrackers-1:0][SlotIdWidth-1:0] slot_q;
  logic [NumTrackers-1:0] wait_q;
  logic [NumTrackers-1:0][SlotIdWidth-1:0] wait_slot_q;
  logic [NumTrackers-1:0] listed_q;  // op list not empty
  logic [NumTrackers-1:0][OpIdWidth-1:0] head_q;
  logic [NumTrackers-1:0][OpIdWidth-1:0] tail_q;
  logic [NumTrackers-1:0][WordIndexWidth-1:0] head_word_q;
  logic [NumTrackers-1:0] head_writes_q;

  // LOOKUP
  for (genvar tracker = 0; tracker < NumTrackers; tracker++) begin : g_lookup
    assign lookup_match_o[tracker] = valid_q[tracker] && line_q[tracker] == lookup_line_i;
  end

  // FREE ENTRY
  // The lowest free entry, found by a prefix of doubling spans and kept one-hot, so the
  // allocation below needs no compare
  logic [NumTrackers-1:0] free_entries;
  logic [NumTrackers-1:0] free_below;
  logic [NumTrackers-1:0] free_hit;
  logic [TrackerBits-1:0] free_index;

  always_comb begin
    free_below = free_entries << 1;
    for (int span = 1; span < NumTrackers; span = span * 2) begin
      free_below = free_below | (free_below << span);
    end
    free_index = '0;
    for (int tracker = 0; tracker < NumTrackers; tracker++) begin
      if (free_hit[tracker]) begin
        free_index = free_index | TrackerBits'(tracker);
      end
    end
  end

  assign free_entries   = ~valid_q;
  assign free_hit       = free_entries & ~free_below;
  assign free_valid_o   = |free_entries;
  assign free_tracker_o = TrackerIdWidth'(free_index);

  // EVENTS PER ENTRY
  logic [TrackerBits-1:0] join_index;
  logic [TrackerBits-1:0] acquire_index;
  logic [TrackerBits-1:0] issue_index;  // of the pop
  logic [TrackerBits-1:0] requeue_index;
  logic [NumTrackers-1:0] alloc_here;
  logic [NumTrackers-1:0] join_here;
  logic [NumTrackers-1:0] pop_here;
  logic [NumTrackers-1:0] fill_here;
  logic [TrackerBits-1:0] fill_index;
  logic [TrackerBits-1:0] replay_index;
  logic [NumTrackers-1:0] listed_after_pop;
  logic [NumTrackers-1:0] listed_next;

  assign join_index = join_tracker_i[TrackerBits-1:0];
  assign acquire_index = acquire_tracker_i[TrackerBits-1:0];
  assign issue_index = pop_tracker_i[TrackerBits-1:0];
  assign fill_index = fill_tracker_i[TrackerBits-1:0];
  assign replay_index = replay_tracker_i[TrackerBits-1:0];
  assign requeue_index = requeue_tracker_i[TrackerBits-1:0];

  always_comb begin
    for (int tracker = 0; tracker < NumTrackers; tracker++) begin
      alloc_here[tracker] = alloc_valid_i && free_hit[tracker];
      join_here[tracker] = join_valid_i && join_index == TrackerBits'(tracker);
      // Both candidates are compared from registers, and the late selects come last
      fill_here[tracker] = fill_issue_i && fill_index == TrackerBits'(tracker);
      pop_here[tracker] = fill_here[tracker]
          || replay_issue_i && replay_index == TrackerBits'(tracker);
      listed_after_pop[tracker] = listed_q[tracker]
          && !(pop_here[tracker] && head_q[tracker] == tail_q[tracker]);
      listed_next[tracker] = alloc_here[tracker] || join_here[tracker] || listed_after_pop[tracker];
      release_o[tracker] = valid_q[tracker] && !listed_next[tracker] && !hold_i[tracker];
    end
  end

  // A join links behind the old tail even when the pop in this cycle empties the list,
  // so the link does not wait for the issue pick. The popped entry is then free and its
  // link is never read.
  assign link_valid_o = join_valid_i && listed_q[join_index];
  assign link_from_o  = tail_q[join_index];

  // ENTRY UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      wait_q        <= '0;
      listed_q      <= '0;
      slot_q        <= '0;
      wait_slot_q   <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      head_word_q   <= '0;
      head_writes_q <= '0;
      for (int tracker = 0; tracker < NumTrackers; tracker++) begin
        state_q[tracker] <= TrackerWait;
      end
    end else begin
      for (int tracker = 0; tracker < NumTrackers; tracker++) begin
        if (alloc_here[tracker]) begin
          valid_q[tracker]       <= 1'b1;
          state_q[tracker]       <= TrackerWait;
          slot_q[tracker]        <= alloc_slot_i;
          wait_q[tracker]        <= alloc_wait_i;
          wait_slot_q[tracker]   <= alloc_wait_slot_i;
          listed_q[tracker]      <= 1'b1;
          head_q[tracker]        <= new_entry_i;
          tail_q[tracker]        <= new_entry_i;
          head_word_q[tracker]   <= new_word_i;
          head_writes_q[tracker] <= new_writes_i;
        end else begin
          listed_q[tracker] <= listed_next[tracker];

          if (pop_here[tracker] && listed_after_pop[tracker]) begin
            head_q[tracker]        <= head_next_i[!fill_here[tracker]];
            head_word_q[tracker]   <= head_next_word_i[!fill_here[tracker]];
            head_writes_q[tracker] <= head_next_writes_i[!fill_here[tracker]];
          end

          if (join_here[tracker]) begin
            tail_q[tracker] <= new_entry_i;
            if (!listed_after_pop[tracker]) begin
              head_q[tracker]        <= new_entry_i;
              head_word_q[tracker]   <= new_word_i;
              head_writes_q[tracker] <= new_writes_i;
            end
          end

          if (acquire_issue_i && acquire_index == TrackerBits'(tracker)) begin
            state_q[tracker] <= TrackerAcquiring;
            wait_q[tracker]  <= 1'b0;
          end
          if (fill_here[tracker]) begin
            state_q[tracker] <= TrackerOwned;
          end
          if (requeue_i && requeue_index == TrackerBits'(tracker)) begin
            state_q[tracker] <= TrackerWait;
          end
          if (release_o[tracker]) begin
            valid_q[tracker] <= 1'b0;
            state_q[tracker] <= TrackerWait;
            wait_q[tracker]  <= 1'b0;
          end
        end
      end
    end
  end

  // Line addresses are data and need no reset
  always_ff @(posedge clk_i) begin
    for (int tracker = 0; tracker < NumTrackers; tracker++) begin
      if (alloc_here[tracker]) begin
        line_q[tracker] <= alloc_line_i;
      end
    end
  end

  // OUTPUTS
  for (genvar tracker = 0; tracker < NumTrackers; tracker++) begin : g_state
    assign waiting_o[tracker]   = valid_q[tracker] && state_q[tracker] == TrackerWait;
    assign acquiring_o[tracker] = valid_q[tracker] && state_q[tracker] == TrackerAcquiring;
    assign owned_o[tracker]     = valid_q[tracker] && state_q[tracker] == TrackerOwned;
  end

  assign valid_o       = valid_q;
  assign listed_o      = listed_q;
  assign line_o        = line_q;
  assign slot_o        = slot_q;
  assign wait_o        = wait_q;
  assign wait_slot_o   = wait_slot_q;
  assign head_o        = head_q;
  assign head_word_o   = head_word_q;
  assign head_writes_o = head_writes_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic lines_distinct();
    for (int first = 0; first < NumTrackers; first++) begin
      for (int second = first + 1; second < NumTrackers; second++) begin
        if (valid_q[first] && valid_q[second]) begin
          if (line_q[first] == line_q[second] || slot_q[first] == slot_q[second]) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  a_one_entry_per_line_and_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lines_distinct());

  a_indexes_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!join_valid_i || 32'(join_tracker_i) < NumTrackers)
      && (!acquire_issue_i || 32'(acquire_tracker_i) < NumTrackers)
      && (!pop_valid_i || 32'(pop_tracker_i) < NumTrackers)
      && (!fill_issue_i || 32'(fill_tracker_i) < NumTrackers)
      && (!replay_issue_i || 32'(replay_tracker_i) < NumTrackers)
      && (!requeue_i || 32'(requeue_tracker_i) < NumTrackers));

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> free_valid_o);

  a_join_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    join_valid_i |-> valid_q[join_index] && !alloc_valid_i);

  a_pop_listed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid_i |-> valid_q[issue_index] && listed_q[issue_index]);

  a_pop_candidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid_i == (fill_issue_i || replay_issue_i) && !(fill_issue_i && replay_issue_i)
      && (!fill_issue_i || fill_index == issue_index)
      && (!replay_issue_i || replay_index == issue_index));

  a_acquire_from_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acquire_issue_i |-> waiting_o[acquire_index] && listed_q[acquire_index]);

  a_fill_from_acquiring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_issue_i |-> acquiring_o[issue_index] && pop_valid_i);

  a_replay_from_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid_i && !fill_issue_i |-> owned_o[issue_index]);

  a_requeue_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    requeue_i |-> owned_o[requeue_index] && !pop_valid_i);

  a_release_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (release_o & hold_i) == '0);

  a_acquiring_listed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (acquiring_o & ~listed_q) == '0);

  a_match_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lookup_match_o));
`endif

endmodule
