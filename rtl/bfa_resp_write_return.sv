// B channel of one AXI port: pick of finished writes, sync fast path and B slice.

module bfa_resp_write_return
  import bfa_pkg::*;
#(
    parameter int unsigned NumSlots = 64,
    parameter int unsigned NumDone  = SyncDoneSources,

    localparam int unsigned SlotWidth = (NumSlots > 1) ? $clog2(NumSlots) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot state
    input logic [NumSlots-1:0] busy_i,
    input logic [NumSlots-1:0] done_i,
    input logic [NumSlots-1:0] read_i,
    input logic [NumSlots-1:0] need_b_i,
    input logic [NumSlots-1:0] head_i,
    input logic [ IdWidth-1:0] id_i    [NumSlots],
    input logic [         1:0] resp_i  [NumSlots],

    // Sync completions of this cycle
    input logic [NumDone-1:0]                sync_hit_i,
    input logic [NumDone-1:0][SlotWidth-1:0] sync_slot_i,
    input logic [NumDone-1:0][          1:0] sync_resp_i,

    // Slot that sent its B
    output logic                 write_pop_o,
    output logic [SlotWidth-1:0] write_pop_slot_o,

    // B channel
    output logic       b_valid_o,
    input  logic       b_ready_i,
    output bfa_axi_b_t b_o
);

  function automatic logic [NumSlots-1:0] decode(input logic [SlotWidth-1:0] index);
    return NumSlots'(1) << index;
  endfunction

  // B PICK
  logic                 b_grant_valid_q;
  logic [SlotWidth-1:0] b_grant_slot_q;
  logic [SlotWidth-1:0] write_last_pick_q;
  logic                 b_free;
  logic                 b_grant_issue;
  logic                 b_pick_enable;
  logic [ NumSlots-1:0] b_requests;
  logic                 b_any;
  logic [SlotWidth-1:0] b_pick;

  assign b_grant_issue = b_grant_valid_q && b_free;
  assign b_pick_enable = !b_grant_valid_q || b_grant_issue;

  always_comb begin
    b_requests = busy_i & ~read_i & head_i & done_i & need_b_i;
    if (b_grant_valid_q) begin
      b_requests = b_requests & ~decode(b_grant_slot_q);
    end
  end

  // Round robin, starting after the last slot picked
  bfa_rotate_pick #(
      .Width(NumSlots)
  ) u_b_pick (
      .request_i(b_requests),
      .pointer_i(write_last_pick_q + 1'b1),
      .found_o  (b_any),
      .index_o  (b_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_grant_valid_q   <= 1'b0;
      b_grant_slot_q    <= '0;
      write_last_pick_q <= '1;
    end else if (b_pick_enable) begin
      b_grant_valid_q <= b_any;
      if (b_any) begin
        b_grant_slot_q    <= b_pick;
        write_last_pick_q <= b_pick;
      end
    end
  end

  // B ISSUE
  // A sync completion at the head of its ID leaves on B in the next cycle
  // without waiting for the pick, so command timing stays exact.
  logic       [  NumDone-1:0] fast_ok;
  logic                       fast_issue;
  logic       [SlotWidth-1:0] fast_slot;
  logic       [          1:0] fast_resp;
  bfa_axi_b_t                 b_next;
  logic                       unused_b_ready_next;

  for (genvar source = 0; source < NumDone; source++) begin : g_fast
    assign fast_ok[source] = sync_hit_i[source] && busy_i[sync_slot_i[source]] &&
                             head_i[sync_slot_i[source]] && need_b_i[sync_slot_i[source]];
  end

  // Lower sources go first, so the link's answers never delay a local done
  always_comb begin
    fast_slot = sync_slot_i[0];
    fast_resp = sync_resp_i[0];
    for (int source = NumDone - 1; source >= 0; source--) begin
      if (fast_ok[source]) begin
        fast_slot = sync_slot_i[source];
        fast_resp = sync_resp_i[source];
      end
    end
  end

  assign fast_issue       = !b_grant_valid_q && b_free && fast_ok != '0;

  assign write_pop_o      = b_grant_issue || fast_issue;
  assign write_pop_slot_o = b_grant_issue ? b_grant_slot_q : fast_slot;

  assign b_next.id        = id_i[write_pop_slot_o];
  assign b_next.resp      = b_grant_issue ? resp_i[write_pop_slot_o] : fast_resp;

  // B SLICE
  bfa_reg_slice #(
      .T(bfa_axi_b_t)
  ) u_b_slice (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (write_pop_o),
      .in_ready_o     (b_free),
      .in_ready_next_o(unused_b_ready_next),
      .in_data_i      (b_next),
      .out_valid_o    (b_valid_o),
      .out_ready_i    (b_ready_i),
      .out_data_o     (b_o)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  WritePopOwed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_pop_o |-> !read_i[write_pop_slot_o] && need_b_i[write_pop_slot_o]);

  for (genvar first = 0; first < NumDone; first++) begin : g_done_distinct
    for (genvar second = first + 1; second < NumDone; second++) begin : g_pair
      DoneSlotsDistinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        sync_hit_i[first] && sync_hit_i[second] |-> sync_slot_i[first] != sync_slot_i[second]);
    end
  end

  WriteIssueDone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_grant_issue |-> done_i[b_grant_slot_q]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
