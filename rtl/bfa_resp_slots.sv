// Response slots of one AXI port, with per-ID return order and the B and R channels.

module bfa_resp_slots
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t    Cfg       = BfaDefaultCfg,
    parameter int unsigned PortIndex = 0,

    localparam int unsigned NumSlots  = Cfg.resp_slots,
    localparam int unsigned SlotWidth = (NumSlots > 1) ? $clog2(NumSlots) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Read side allocation
    output logic                        read_slot_valid_o,
    output logic        [SlotWidth-1:0] read_slot_o,
    output logic                        status_entry_valid_o,
    input  logic                        read_alloc_i,
    input  logic        [  IdWidth-1:0] read_alloc_id_i,
    input  logic                        read_alloc_first_i,
    input  logic                        read_alloc_last_i,
    input  logic                        read_alloc_zero_i,
    input  logic                        read_alloc_status_i,
    input  logic                        read_alloc_forward_i,  // status word comes from the link
    input  logic        [          7:0] read_alloc_beats_i,    // zero-data beats after the first
    input  logic        [          1:0] read_alloc_resp_i,
    input  bfa_status_t                 read_alloc_word_i,

    // Write side allocation
    output logic                 write_slot_valid_o,
    output logic [SlotWidth-1:0] write_slot_o,
    output logic                 atomic_read_space_o,
    input  logic                 write_alloc_i,
    input  logic [  IdWidth-1:0] write_alloc_id_i,
    input  logic [          8:0] write_alloc_ops_i,
    input  logic [          1:0] write_alloc_resp_i,
    input  logic                 write_alloc_read_i,
    input  logic [          7:0] write_alloc_beats_i,  // R beats after the first
    input  logic                 write_alloc_zero_i,
    input  logic                 write_done_i,
    input  logic [SlotWidth-1:0] write_done_slot_i,
    input  logic [          1:0] write_done_resp_i,

    // Completions
    input logic                                 mem_resp_valid_i,
    input bfa_mem_resp_t                        mem_resp_i,
    input logic           [SyncDoneSources-1:0] sync_done_valid_i,
    input bfa_sync_done_t [SyncDoneSources-1:0] sync_done_i,
    input logic                                 answer_valid_i,     // peer status word
    input logic           [      SlotWidth-1:0] answer_slot_i,
    input logic                                 answer_error_i,
    input bfa_status_t                          answer_word_i,

    // Responses
    output logic       b_valid_o,
    input  logic       b_ready_i,
    output bfa_axi_b_t b_o,
    output logic       r_valid_o,
    input  logic       r_ready_i,
    output bfa_axi_r_t r_o
);

  localparam bit PeerEnabled = Cfg.peer_threads != 0;
  localparam int unsigned NumDone = SyncDoneSources;
  localparam int unsigned LinkDoneSource = 2;
  localparam int unsigned CountWidth = 9;

  // A peer status read keeps its word entry over the link's round trip
  localparam int unsigned StatusEntries = PeerEnabled ? 8 : 4;
  localparam int unsigned StatusIndexWidth = $clog2(StatusEntries);
  localparam int unsigned AtomicReadDepth = (NumSlots < 16) ? NumSlots : 16;

  if (NumSlots < 2 || NumSlots > 2 ** RespSlotWidth || 2 ** SlotWidth != NumSlots) begin : g_bad_slots
    $error("bfa_resp_slots needs a power of two from 2 to %0d slots", 2 ** RespSlotWidth);
  end

  // HELPERS

  function automatic logic [NumSlots-1:0] lowest(input logic [NumSlots-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  function automatic logic [NumSlots-1:0] reversed(input logic [NumSlots-1:0] bits);
    logic [NumSlots-1:0] result;
    for (int slot = 0; slot < NumSlots; slot++) begin
      result[slot] = bits[NumSlots-1-slot];
    end
    return result;
  endfunction

  function automatic logic [SlotWidth-1:0] encode(input logic [NumSlots-1:0] onehot);
    logic [SlotWidth-1:0] index;
    index = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (onehot[slot]) begin
        index = index | SlotWidth'(slot);
      end
    end
    return index;
  endfunction

  function automatic logic [NumSlots-1:0] decode(input logic [SlotWidth-1:0] index);
    return NumSlots'(1) << index;
  endfunction

  // SLOT STATE

  logic [NumSlots-1:0] busy_q, busy_d;
  logic [NumSlots-1:0] done_q, done_d;
  logic [NumSlots-1:0] first_q, first_d;  // first beat of a read burst, not yet started
  logic [NumSlots-1:0] last_q, last_d;
  logic [NumSlots-1:0] read_q, read_d;  // on a read list, else on a write list
  logic [NumSlots-1:0] zero_q, zero_d;
  logic [NumSlots-1:0] status_q, status_d;
  logic [NumSlots-1:0] need_b_q, need_b_d;
  logic [NumSlots-1:0] need_r_q, need_r_d;  // atomic R beat still owed

  logic [   IdWidth-1:0] id_q   [NumSlots];
  logic [   IdWidth-1:0] id_d   [NumSlots];
  logic [           1:0] resp_q [NumSlots];
  logic [           1:0] resp_d [NumSlots];
  logic [CountWidth-1:0] count_q[NumSlots];
  logic [CountWidth-1:0] count_d[NumSlots];

  // FREE SLOT CANDIDATES
  // Candidates are registered. Each cycle's candidates skip the previous ones,
  // taken or not, so a slot is never handed out twice before busy_q shows it.
  logic [SlotWidth-1:0] low_q, high_q;
  logic low_valid_q, high_valid_q;
  logic single_q;
  logic share_token_q;  // with one free slot, the write side takes it when set
  logic [NumSlots-1:0] offered;
  logic [NumSlots-1:0] candidate_mask;
  logic [NumSlots-1:0] low_hot, high_hot;

  assign offered = (low_valid_q ? decode(low_q) : '0) | (high_valid_q ? decode(high_q) : '0);
  assign candidate_mask = busy_q | offered;
  assign low_hot = lowest(~candidate_mask);
  assign high_hot = reversed(lowest(reversed(~candidate_mask)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q         <= '0;
      high_q        <= '0;
      low_valid_q   <= 1'b0;
      high_valid_q  <= 1'b0;
      single_q      <= 1'b0;
      share_token_q <= 1'b0;
    end else begin
      low_q         <= encode(low_hot);
      high_q        <= encode(high_hot);
      low_valid_q   <= low_hot != '0;
      high_valid_q  <= high_hot != '0;
      single_q      <= low_hot == high_hot && low_hot != '0;
      share_token_q <= share_token_q ^ single_q;
    end
  end

  assign read_slot_valid_o  = low_valid_q && !(single_q && share_token_q);
  assign read_slot_o        = low_q;
  assign write_slot_valid_o = high_valid_q && !(single_q && !share_token_q);
  assign write_slot_o       = high_q;

  logic [NumSlots-1:0] read_alloc_hot, write_alloc_hot;

  assign read_alloc_hot  = read_alloc_i ? decode(low_q) : '0;
  assign write_alloc_hot = write_alloc_i ? decode(high_q) : '0;

  // STATUS WORDS
  logic        [StatusEntries-1:0] status_busy_q;
  bfa_status_t                     status_word_q      [StatusEntries];
  logic        [StatusEntries-1:0] status_free_hot;
  logic        [StatusEntries-1:0] status_release_hot;

  assign status_free_hot = ~status_busy_q & (status_busy_q + 1'b1);
  assign status_entry_valid_o = status_free_hot != '0;

  function automatic logic [StatusIndexWidth-1:0] status_index(
      input logic [StatusEntries-1:0] onehot);
    logic [StatusIndexWidth-1:0] index;
    index = '0;
    for (int entry = 0; entry < StatusEntries; entry++) begin
      if (onehot[entry]) begin
        index = index | StatusIndexWidth'(entry);
      end
    end
    return index;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_busy_q <= '0;
    end else begin
      status_busy_q <= (status_busy_q & ~status_release_hot) |
                       ((read_alloc_i && read_alloc_status_i) ? status_free_hot : '0);
    end
  end

  // PEER STATUS ANSWERS
  // An answer to a read that is already allocated fills the word entry that the read took, and
  // an error returns zero.
  logic                            answer_valid_q;
  logic        [    SlotWidth-1:0] answer_slot_q;
  logic                            answer_error_q;
  bfa_status_t                     answer_word_q;
  logic        [     NumSlots-1:0] answer_hot;
  logic        [StatusEntries-1:0] answer_entry_hot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
      answer_slot_q  <= '0;
      answer_error_q <= 1'b0;
      answer_word_q  <= '0;
    end else begin
      answer_valid_q <= PeerEnabled && answer_valid_i;
      if (answer_valid_i) begin
        answer_slot_q  <= answer_slot_i;
        answer_error_q <= answer_error_i;
        answer_word_q  <= answer_word_i;
      end
    end
  end

  assign answer_hot = answer_valid_q ? decode(answer_slot_q) : '0;
  assign answer_entry_hot = answer_valid_q ?
      StatusEntries'(1) << count_q[answer_slot_q][StatusIndexWidth-1:0] : '0;

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < StatusEntries; entry++) begin
      if (read_alloc_i && read_alloc_status_i && status_free_hot[entry]) begin
        status_word_q[entry] <= read_alloc_word_i;
      end else if (answer_entry_hot[entry]) begin
        status_word_q[entry] <= answer_word_q;
      end
    end
  end

  // MEMORY RESPONSES
  logic                  resp_valid_q;
  logic [ SlotWidth-1:0] resp_slot_q;
  logic [ DataWidth-1:0] resp_data_q;
  logic                  resp_is_read;
  logic [CountWidth-1:0] resp_count;
  logic [  NumSlots-1:0] resp_hot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
      resp_slot_q  <= '0;
    end else begin
      resp_valid_q <= mem_resp_valid_i && mem_resp_i.tag.port == PortIdWidth'(PortIndex);
      resp_slot_q  <= mem_resp_i.tag.slot[SlotWidth-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_resp_valid_i) begin
      resp_data_q <= mem_resp_i.data;
    end
  end

  assign resp_is_read = read_q[resp_slot_q];
  assign resp_count   = count_q[resp_slot_q];
  assign resp_hot     = resp_valid_q ? decode(resp_slot_q) : '0;

  // SYNC COMPLETIONS
  logic [NumDone-1:0]                sync_hit;
  logic [NumDone-1:0][SlotWidth-1:0] sync_slot;
  logic [NumDone-1:0][          1:0] sync_resp;

  // The link's dones count only on a die with a peer
  for (genvar source = 0; source < NumDone; source++) begin : g_done
    assign sync_hit[source] = (PeerEnabled || source != LinkDoneSource) &&
                              sync_done_valid_i[source] &&
                              sync_done_i[source].tag.port == PortIdWidth'(PortIndex);
    assign sync_slot[source] = sync_done_i[source].tag.slot[SlotWidth-1:0];
    assign sync_resp[source] = sync_done_i[source].error ? RespSlverr : RespOkay;
  end

  // ORDER LISTS
  logic                                read_pop;
  logic [SlotWidth-1:0]                read_pop_slot;
  logic                                write_pop;
  logic [SlotWidth-1:0]                write_pop_slot;
  logic [ NumSlots-1:0]                head_q;
  logic [ NumSlots-1:0]                linked_q;
  logic [ NumSlots-1:0][SlotWidth-1:0] next_q;

  bfa_resp_order #(
      .NumSlots(NumSlots)
  ) u_order (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .read_append_i      (read_alloc_i),
      .read_append_id_i   (read_alloc_id_i),
      .read_append_slot_i (low_q),
      .write_append_i     (write_alloc_i),
      .write_append_id_i  (write_alloc_id_i),
      .write_append_slot_i(high_q),
      .read_pop_i         (read_pop),
      .read_pop_id_i      (id_q[read_pop_slot]),
      .read_pop_slot_i    (read_pop_slot),
      .write_pop_i        (write_pop),
      .write_pop_id_i     (id_q[write_pop_slot]),
      .write_pop_slot_i   (write_pop_slot),
      .head_o             (head_q),
      .linked_o           (linked_q),
      .next_o             (next_q)
  );

  // ATOMIC R QUEUE
  logic                                             atomic_valid;
  bfa_atomic_read_t                                 atomic_entry;
  logic                                             atomic_pop;
  logic             [$clog2(AtomicReadDepth+1)-1:0] unused_atomic_count;

  bfa_fifo #(
      .Depth(AtomicReadDepth),
      .T    (bfa_atomic_read_t)
  ) u_atomic_reads (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(write_alloc_i && write_alloc_read_i),
      .push_ready_o(atomic_read_space_o),
      .push_data_i ('{extra_beats: write_alloc_beats_i, slot: RespSlotWidth'(high_q)}),
      .pop_valid_o (atomic_valid),
      .pop_ready_i (atomic_pop),
      .pop_data_o  (atomic_entry),
      .count_o     (unused_atomic_count)
  );

  // R CHANNEL
  logic [NumSlots-1:0] first_clear_hot;
  logic [NumSlots-1:0] need_r_clear_hot;

  bfa_resp_read_return #(
      .NumSlots     (NumSlots),
      .StatusEntries(StatusEntries)
  ) u_read_return (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .busy_i           (busy_q),
      .done_i           (done_q),
      .first_i          (first_q),
      .last_i           (last_q),
      .read_i           (read_q),
      .zero_i           (zero_q),
      .status_i         (status_q),
      .id_i             (id_q),
      .resp_i           (resp_q),
      .count_i          (count_q),
      .status_word_i    (status_word_q),
      .head_i           (head_q),
      .linked_i         (linked_q),
      .next_i           (next_q),
      .read_alloc_i     (read_alloc_i),
      .read_alloc_slot_i(low_q),
      .atomic_valid_i   (atomic_valid),
      .atomic_i         (atomic_entry),
      .atomic_pop_o     (atomic_pop),
      .ram_write_i      (resp_valid_q && (resp_is_read || need_r_q[resp_slot_q])),
      .ram_write_slot_i (resp_slot_q),
      .ram_write_data_i (resp_data_q),
      .read_pop_o       (read_pop),
      .read_pop_slot_o  (read_pop_slot),
      .first_clear_o    (first_clear_hot),
      .need_r_clear_o   (need_r_clear_hot),
      .status_release_o (status_release_hot),
      .r_valid_o        (r_valid_o),
      .r_ready_i        (r_ready_i),
      .r_o              (r_o)
  );

  // B CHANNEL

  bfa_resp_write_return #(
      .NumSlots(NumSlots),
      .NumDone (NumDone)
  ) u_write_return (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .busy_i          (busy_q),
      .done_i          (done_q),
      .read_i          (read_q),
      .need_b_i        (need_b_q),
      .head_i          (head_q),
      .id_i            (id_q),
      .resp_i          (resp_q),
      .sync_hit_i      (sync_hit),
      .sync_slot_i     (sync_slot),
      .sync_resp_i     (sync_resp),
      .write_pop_o     (write_pop),
      .write_pop_slot_o(write_pop_slot),
      .b_valid_o       (b_valid_o),
      .b_ready_i       (b_ready_i),
      .b_o             (b_o)
  );

  // SLOT UPDATE
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      busy_d[slot]   = busy_q[slot];
      done_d[slot]   = done_q[slot];
      first_d[slot]  = first_q[slot];
      last_d[slot]   = last_q[slot];
      read_d[slot]   = read_q[slot];
      zero_d[slot]   = zero_q[slot];
      status_d[slot] = status_q[slot];
      need_b_d[slot] = need_b_q[slot];
      need_r_d[slot] = need_r_q[slot];
      id_d[slot]     = id_q[slot];
      resp_d[slot]   = resp_q[slot];
      count_d[slot]  = count_q[slot];

      // Completions
      if (resp_hot[slot]) begin
        if (resp_is_read) begin
          done_d[slot] = 1'b1;
        end else begin
          count_d[slot] = resp_count - 1'b1;
          if (resp_count == CountWidth'(1)) begin
            done_d[slot] = 1'b1;
          end
        end
      end
      for (int source = 0; source < NumDone; source++) begin
        if (sync_hit[source] && sync_slot[source] == SlotWidth'(slot)) begin
          done_d[slot] = 1'b1;
          resp_d[slot] = sync_resp[source];
        end
      end
      if (write_done_i && write_done_slot_i == SlotWidth'(slot)) begin
        done_d[slot] = 1'b1;
        resp_d[slot] = write_done_resp_i;
      end
      if (answer_hot[slot]) begin
        done_d[slot] = 1'b1;
        resp_d[slot] = answer_error_q ? RespSlverr : RespOkay;
      end

      // Issue
      if (first_clear_hot[slot]) begin
        first_d[slot] = 1'b0;
      end
      if (need_r_clear_hot[slot]) begin
        need_r_d[slot] = 1'b0;
      end
      if (write_pop && write_pop_slot == SlotWidth'(slot)) begin
        need_b_d[slot] = 1'b0;
      end

      // Release
      if (read_q[slot]) begin
        busy_d[slot] = busy_q[slot] && !(read_pop && read_pop_slot == SlotWidth'(slot));
      end else begin
        busy_d[slot] = busy_q[slot] && (need_b_d[slot] || need_r_d[slot]);
      end

      // Allocation
      if (read_alloc_hot[slot]) begin
        busy_d[slot] = 1'b1;
        done_d[slot] = read_alloc_zero_i || (read_alloc_status_i && !read_alloc_forward_i);
        first_d[slot] = read_alloc_first_i;
        last_d[slot] = read_alloc_last_i;
        read_d[slot] = 1'b1;
        zero_d[slot] = read_alloc_zero_i;
        status_d[slot] = read_alloc_status_i;
        need_b_d[slot] = 1'b0;
        need_r_d[slot] = 1'b0;
        id_d[slot] = read_alloc_id_i;
        resp_d[slot] = read_alloc_resp_i;
        count_d[slot] = read_alloc_status_i ? CountWidth'(status_index(status_free_hot)) :
            CountWidth'(read_alloc_beats_i);
      end
      if (write_alloc_hot[slot]) begin
        busy_d[slot]   = 1'b1;
        done_d[slot]   = 1'b0;
        first_d[slot]  = 1'b0;
        last_d[slot]   = 1'b1;
        read_d[slot]   = 1'b0;
        zero_d[slot]   = write_alloc_zero_i;
        status_d[slot] = 1'b0;
        need_b_d[slot] = 1'b1;
        need_r_d[slot] = write_alloc_read_i;
        id_d[slot]     = write_alloc_id_i;
        resp_d[slot]   = write_alloc_resp_i;
        count_d[slot]  = write_alloc_ops_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      done_q   <= '0;
      first_q  <= '0;
      last_q   <= '0;
      read_q   <= '0;
      zero_q   <= '0;
      status_q <= '0;
      need_b_q <= '0;
      need_r_q <= '0;
      for (int slot = 0; slot < NumSlots; slot++) begin
        id_q[slot]    <= '0;
        resp_q[slot]  <= '0;
        count_q[slot] <= '0;
      end
    end else begin
      busy_q   <= busy_d;
      done_q   <= done_d;
      first_q  <= first_d;
      last_q   <= last_d;
      read_q   <= read_d;
      zero_q   <= zero_d;
      status_q <= status_d;
      need_b_q <= need_b_d;
      need_r_q <= need_r_d;
      id_q     <= id_d;
      resp_q   <= resp_d;
      count_q  <= count_d;
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  ReadAllocFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_alloc_i |-> read_slot_valid_o && !busy_q[low_q]);

  WriteAllocFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_alloc_i |-> write_slot_valid_o && !busy_q[high_q]);

  AllocDistinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_alloc_i && write_alloc_i |-> low_q != high_q);

  StatusEntryFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_alloc_i && read_alloc_status_i |-> status_entry_valid_o);

  AtomicQueueSpace :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_alloc_i && write_alloc_read_i |-> atomic_read_space_o);

  ResponseToBusySlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_valid_q |-> busy_q[resp_slot_q] && !done_q[resp_slot_q] && !status_q[resp_slot_q] &&
                     !zero_q[resp_slot_q]);

  WriteCountNoUnderflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_valid_q && !resp_is_read |-> resp_count != '0);

  for (genvar source = 0; source < NumDone; source++) begin : g_done_checks
    SyncDoneToOpenSlot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_hit[source] |-> busy_q[sync_slot[source]] && !read_q[sync_slot[source]] &&
                           !done_q[sync_slot[source]] && count_q[sync_slot[source]] == '0);
  end

  if (!PeerEnabled) begin : g_single_die_checks
    NoForwardOnSingleDie :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_alloc_i && read_alloc_forward_i));
  end

  ForwardIsStatus :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_alloc_i && read_alloc_forward_i |-> read_alloc_status_i);

  AnswerToOpenRead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer_valid_q |-> busy_q[answer_slot_q] && read_q[answer_slot_q] &&
                       status_q[answer_slot_q] && !done_q[answer_slot_q]);

  AnswerEntryBusy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer_valid_q |-> (answer_entry_hot & status_busy_q) != '0 &&
                       (answer_entry_hot & status_free_hot) == '0);

  WriteDoneToOpenSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_done_i |-> busy_q[write_done_slot_i] && !done_q[write_done_slot_i] &&
                     count_q[write_done_slot_i] == '0);

  logic [SlotWidth-1:0] atomic_head;
  assign atomic_head = atomic_entry.slot[SlotWidth-1:0];

  AtomicPopOwed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_pop |-> need_r_q[atomic_head] && !read_q[atomic_head]);

  AtomicBeatsOnlyRefused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_alloc_i && write_alloc_read_i && write_alloc_beats_i != '0 |-> write_alloc_zero_i);

  logic b_stalled;
  assign b_stalled = b_valid_o && !b_ready_i;

  BValidHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_stalled |=> b_valid_o);

  BValidStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_stalled |=> $stable(b_o));

  logic r_stalled;
  assign r_stalled = r_valid_o && !r_ready_i;

  RValidHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_stalled |=> r_valid_o);

  RValidStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_stalled |=> $stable(r_o));

  HeadOnlyWhenBusy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (head_q & ~busy_q) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
