// AXI read requests of one port: decode, beat reads, status reads and error bursts.

module bfa_axi_read_path
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t    Cfg       = BfaDefaultCfg,
    parameter int unsigned PortIndex = 0,

    localparam int unsigned SlotWidth = (Cfg.resp_slots > 1) ? $clog2(Cfg.resp_slots) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [StampWidth-1:0] arrival_stamp_i,

    // AR channel
    input  bfa_axi_ar_t ar_i,
    input  logic        ar_valid_i,
    output logic        ar_ready_o,

    // Beat reads
    output logic                        op_request_o,
    input  logic                        op_fire_i,
    output bfa_mem_op_t                 op_o,
    output logic        [SlotWidth-1:0] op_slot_o,

    // Slot allocation
    input  logic                        slot_valid_i,
    input  logic        [SlotWidth-1:0] slot_i,
    input  logic                        status_entry_valid_i,
    output logic                        alloc_o,
    output logic        [  IdWidth-1:0] alloc_id_o,
    output logic                        alloc_first_o,
    output logic                        alloc_last_o,
    output logic                        alloc_zero_o,
    output logic                        alloc_status_o,
    output logic                        alloc_forward_o,
    output logic        [          7:0] alloc_beats_o,
    output logic        [          1:0] alloc_resp_o,
    output bfa_status_t                 alloc_word_o,

    // Burst still being split
    output logic burst_open_o,
    input  logic hold_start_i,

    // Status read
    output logic        [ThreadIdWidth-1:0] status_thread_o,
    input  bfa_status_t                     status_word_i,

    // Status read of the peer die, handed to the link, and the link's answers
    output logic                                   fwd_read_valid_o,
    input  logic                                   fwd_read_ready_i,
    output logic               [ThreadIdWidth-1:0] fwd_read_thread_o,
    output logic               [RespSlotWidth-1:0] fwd_read_slot_o,
    output logic               [   StampWidth-1:0] fwd_read_stamp_o,
    input  logic                                   fwd_read_done_valid_i,
    input  bfa_fwd_read_done_t                     fwd_read_done_i,
    input  logic                                   link_up_i,

    // Answer of a peer status read whose slot is already allocated
    output logic                        answer_valid_o,
    output logic        [SlotWidth-1:0] answer_slot_o,
    output logic                        answer_error_o,
    output bfa_status_t                 answer_word_o,

    // Errors
    output logic           error_valid_o,
    output bfa_err_event_t error_o,
    input  logic           error_taken_i
);

  localparam logic [AddrWidth-1:0] AtomicFirst = Cfg.atomic_base;
  localparam logic [AddrWidth-1:0] AtomicLast = Cfg.atomic_base + Cfg.atomic_size - 1'b1;
  localparam logic [AddrWidth-1:0] SyncFirst = Cfg.sync_base;
  localparam logic [AddrWidth-1:0] SyncLast = Cfg.sync_base + Cfg.sync_size - 1'b1;
  localparam bit PeerEnabled = Cfg.peer_threads != 0;

  // Error codes of this port
  localparam logic [3:0] CodeReadDecode = 4'd0;
  localparam logic [3:0] CodeBurstRule = 4'd1;
  localparam logic [3:0] CodeStatusRead = 4'd8;

  typedef enum logic [1:0] {
    ReadPlain,
    ReadStatus,
    ReadError,
    ReadForward  // status word of the peer die
  } read_kind_e;

  typedef struct packed {
    read_kind_e                         kind;
    logic [IdWidth-1:0]                 id;
    logic [UserWidth-1:0]               user;
    logic [1:0]                         resp;
    logic [2:0]                         size;
    logic [1:0]                         burst;
    logic [7:0]                         len;
    logic [AddrWidth-1:PageOffsetWidth] page;
    logic [PageOffsetWidth-1:0]         offset;
    logic [PageOffsetWidth-1:0]         wrap_mask;
  } read_burst_t;

  // DECODE
  // AR is decoded on its way into the request slice, so an error is reported in the cycle
  // after the handshake, however long the burst ahead of it takes.
  logic                  request_atomic;
  logic                  request_sync;
  logic                  request_forward;
  logic           [11:0] request_size_mask;
  logic                  request_burst_legal;
  read_burst_t           decoded;
  logic                  decoded_error;
  bfa_err_event_t        decoded_event;

  // Lock, protection, cache and QoS attributes do not change what the port does
  logic                  unused_attributes;
  assign unused_attributes = ^{ar_i.lock, ar_i.cache, ar_i.prot, ar_i.qos};

  assign request_atomic = ar_i.addr >= AtomicFirst && ar_i.addr <= AtomicLast;
  assign request_sync = ar_i.addr >= SyncFirst && ar_i.addr <= SyncLast;

  // A thread number past num_threads reads zero from the local words and is not handed on
  assign request_forward = PeerEnabled && ar_i.addr[SyncPeerBit] &&
                           32'(ar_i.user) < Cfg.num_threads;

  always_comb begin
    unique case (ar_i.size)
      3'd0: request_size_mask = 12'h000;
      3'd1: request_size_mask = 12'h001;
      3'd2: request_size_mask = 12'h003;
      3'd3: request_size_mask = 12'h007;
      default: request_size_mask = 12'h00F;
    endcase
  end

  assign request_burst_legal = axi_burst_legal(
      ar_i.addr[PageOffsetWidth-1:0], ar_i.len, ar_i.size, ar_i.burst
  );

  always_comb begin
    decoded.kind            = ReadPlain;
    decoded.id              = ar_i.id;
    decoded.user            = ar_i.user;
    decoded.resp            = RespOkay;
    decoded.size            = ar_i.size;
    decoded.burst           = ar_i.burst;
    decoded.len             = ar_i.len;
    decoded.page            = ar_i.addr[AddrWidth-1:PageOffsetWidth];
    decoded.offset          = ar_i.addr[PageOffsetWidth-1:0];
    decoded.wrap_mask       = ({4'b0, ar_i.len} << ar_i.size) | request_size_mask;

    decoded_event.err_class = ErrClassAccess;
    decoded_event.code      = CodeBurstRule;
    decoded_event.source    = 8'(PortIndex);
    decoded_event.addr      = ar_i.addr;
    decoded_error           = 1'b0;

    if (request_atomic) begin
      if (!request_burst_legal) begin
        decoded.kind  = ReadError;
        decoded.resp  = RespSlverr;
        decoded_error = 1'b1;
      end
    end else if (request_sync) begin
      if (ar_i.len == '0 && ar_i.size >= 3'd2 && ar_i.size <= 3'd4) begin
        decoded.kind = request_forward ? ReadForward : ReadStatus;
      end else begin
        decoded.kind       = ReadError;
        decoded.resp       = RespSlverr;
        decoded_event.code = CodeStatusRead;
        decoded_error      = 1'b1;
      end
    end else begin
      decoded.kind            = ReadError;
      decoded.resp            = RespDecerr;
      decoded_event.err_class = ErrClassDecode;
      decoded_event.code      = CodeReadDecode;
      decoded_error           = 1'b1;
    end
  end

  // REQUEST SLICE
  // ARREADY is high only while both the request slice and the error slice have room.
  logic        ar_ready_q;
  logic        handshake;
  logic        head_valid;
  logic        head_pop;
  read_burst_t head;
  logic        request_ready;
  logic        request_ready_next;
  logic        error_ready;
  logic        error_ready_next;
  logic        peer_space_next;

  assign ar_ready_o = ar_ready_q;
  assign handshake  = ar_valid_i && ar_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_ready_q <= 1'b0;
    end else begin
      ar_ready_q <= request_ready_next && error_ready_next && peer_space_next;
    end
  end

  bfa_reg_slice #(
      .T(read_burst_t)
  ) u_requests (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (handshake),
      .in_ready_o     (request_ready),
      .in_ready_next_o(request_ready_next),
      .in_data_i      (decoded),
      .out_valid_o    (head_valid),
      .out_ready_i    (head_pop),
      .out_data_o     (head)
  );

  // ERROR REPORT
  // Every AR passes the error slice, marked when it failed, and unmarked entries leave at once.
  // The slice's room then never depends on the decode, which keeps the decode off ARREADY.
  typedef struct packed {
    logic           failed;
    bfa_err_event_t event_info;
  } error_entry_t;

  error_entry_t error_in;
  error_entry_t error_out;
  logic         error_out_valid;

  assign error_in = '{failed: decoded_error, event_info: decoded_event};

  bfa_reg_slice #(
      .T(error_entry_t)
  ) u_errors (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (handshake),
      .in_ready_o     (error_ready),
      .in_ready_next_o(error_ready_next),
      .in_data_i      (error_in),
      .out_valid_o    (error_out_valid),
      .out_ready_i    (error_taken_i || !error_out.failed),
      .out_data_o     (error_out)
  );

  assign error_valid_o = error_out_valid && error_out.failed;
  assign error_o       = error_out.event_info;

  // BURST STATE
  logic burst_valid_q;
  read_burst_t burst_q;
  logic [7:0] beat_q;
  logic [PageOffsetWidth-1:0] offset_q;
  logic status_shown_q;  // thread held on status_thread_o a full cycle
  logic forward;
  logic forward_answered;  // the peer word is there at allocation
  logic forward_error;
  bfa_status_t forward_word;

  logic [StrbWidth-1:0] lanes;
  logic [PageOffsetWidth-1:0] next_offset;
  logic [AddrWidth-1:0] beat_addr;
  logic plain;
  logic finishing;
  logic load;

  bfa_axi_beat_addr u_beat (
      .addr_i     (offset_q),
      .size_i     (burst_q.size),
      .burst_i    (burst_q.burst),
      .wrap_mask_i(burst_q.wrap_mask),
      .lanes_o    (lanes),
      .next_addr_o(next_offset)
  );

  assign plain = burst_valid_q && burst_q.kind == ReadPlain;
  assign forward = PeerEnabled && burst_valid_q && burst_q.kind == ReadForward;

  // The first beat of a longer burst waits while the write side needs a slot
  // for an atomic that returns data.
  assign op_request_o = plain && slot_valid_i &&
                        !(beat_q == '0 && burst_q.len != '0 && hold_start_i);

  always_comb begin
    alloc_o = 1'b0;
    if (burst_valid_q) begin
      unique case (burst_q.kind)
        ReadPlain:  alloc_o = op_fire_i;
        ReadStatus: alloc_o = slot_valid_i && status_entry_valid_i && status_shown_q;
        ReadForward: alloc_o = forward && slot_valid_i && status_entry_valid_i;
        default:    alloc_o = slot_valid_i;
      endcase
    end
  end

  assign finishing = alloc_o && (burst_q.kind != ReadPlain || beat_q == burst_q.len);
  assign load = head_valid && (!burst_valid_q || finishing);
  assign head_pop = load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_valid_q  <= 1'b0;
      burst_q        <= '0;
      beat_q         <= '0;
      offset_q       <= '0;
      status_shown_q <= 1'b0;
    end else if (load) begin
      burst_valid_q  <= 1'b1;
      burst_q        <= head;
      beat_q         <= '0;
      offset_q       <= head.offset;
      status_shown_q <= 1'b0;
    end else begin
      status_shown_q <= burst_valid_q;
      if (finishing) begin
        burst_valid_q <= 1'b0;
      end
      if (plain && op_fire_i) begin
        beat_q   <= beat_q + 1'b1;
        offset_q <= next_offset;
      end
    end
  end

  // OUTPUTS
  assign beat_addr = {burst_q.page, offset_q};

  // The first beat's offset went to offset_q at load
  logic unused_burst_offset;
  assign unused_burst_offset = ^burst_q.offset;

  always_comb begin
    op_o           = '0;
    op_o.kind      = MemRead;
    op_o.atomic_op = AtomicAdd;
    op_o.size      = burst_q.size;
    op_o.line      = beat_addr[AddrWidth-1:LineOffsetWidth];
    op_o.word      = beat_addr[LineOffsetWidth-1:ByteOffsetWidth];
    op_o.offset    = beat_addr[ByteOffsetWidth-1:0];
    op_o.strb      = lanes;
  end

  assign op_slot_o = slot_i;

  assign alloc_id_o = burst_q.id;
  assign alloc_first_o = burst_q.kind != ReadPlain || beat_q == '0;
  assign alloc_last_o = burst_q.kind != ReadPlain || beat_q == burst_q.len;
  assign alloc_zero_o = burst_q.kind == ReadError;
  assign alloc_status_o = burst_q.kind == ReadStatus || forward;
  assign alloc_forward_o = forward && !forward_answered;
  assign alloc_beats_o = burst_q.len;
  assign alloc_resp_o = (forward && forward_answered && forward_error) ? RespSlverr : burst_q.resp;
  assign alloc_word_o = forward ? forward_word : status_word_i;

  assign burst_open_o = plain && beat_q != '0;

  assign status_thread_o = ThreadIdWidth'(burst_q.user);

  // PEER STATUS READS
  // A bit-15 read is offered to the link from the cycle after its AR handshake, ahead of the
  // bursts before it on this port. The ring holds it, in AR order, until both its answer and its
  // slot are there, and the link returns the ring index as the answer's tag. An answer that
  // comes before the slot waits in the ring and is written at allocation. In a cycle in which
  // the link is down, every read that the link has not taken reads zero, answered here so that
  // it waits for no other port.
  localparam int unsigned PeerDepth = 8;
  localparam int unsigned PeerIndexWidth = $clog2(PeerDepth);

  if (PeerEnabled) begin : g_peer
    typedef struct packed {
      logic [ThreadIdWidth-1:0] thread;
      logic [StampWidth-1:0]    stamp;
      logic [SlotWidth-1:0]     slot;
      logic                     error;
      bfa_status_t              word;
    } peer_read_t;

    peer_read_t                    entries_q                                      [PeerDepth];
    logic       [   PeerDepth-1:0] allocated_q;
    logic       [   PeerDepth-1:0] answered_q;
    logic       [   PeerDepth-1:0] zero_q;  // never taken by the link, reads zero
    logic       [PeerIndexWidth:0] push_q;  // pointers with a wrap bit
    logic       [PeerIndexWidth:0] hand_q;
    logic       [PeerIndexWidth:0] alloc_q;
    logic       [PeerIndexWidth:0] retire_q;

    logic                          push;
    logic                          hand;
    logic                          take;
    logic                          retire;
    logic       [PeerIndexWidth:0] count;
    logic       [PeerIndexWidth:0] count_bound;
    logic [PeerIndexWidth-1:0] push_index, hand_index, alloc_index, retire_index;

    assign push_index = push_q[PeerIndexWidth-1:0];
    assign hand_index = hand_q[PeerIndexWidth-1:0];
    assign alloc_index = alloc_q[PeerIndexWidth-1:0];
    assign retire_index = retire_q[PeerIndexWidth-1:0];

    assign push = handshake && decoded.kind == ReadForward;
    assign hand = hand_q != push_q;
    assign take = hand && fwd_read_ready_i;
    assign count = push_q - retire_q;
    assign retire = count != '0 && allocated_q[retire_index] && answered_q[retire_index];

    // Link down
    logic [PeerIndexWidth:0] untaken;
    logic [   PeerDepth-1:0] link_zero;

    assign untaken = push_q - hand_q;

    always_comb begin
      for (int index = 0; index < PeerDepth; index++) begin
        logic [PeerIndexWidth-1:0] offset;
        offset = PeerIndexWidth'(index) - hand_index;
        link_zero[index] = !link_up_i && {1'b0, offset} < untaken;
      end
    end

    // Every handshake is counted as a push, which keeps the decode off ARREADY
    assign count_bound = count - (PeerIndexWidth + 1)'(retire) + (PeerIndexWidth + 1)'(handshake);
    assign peer_space_next = count_bound < (PeerIndexWidth + 1)'(PeerDepth);

    // Answers
    logic                             answer_q;
    logic        [PeerIndexWidth-1:0] answer_index_q;
    logic                             answer_error_q;
    bfa_status_t                      answer_word_q;
    logic                             answer_bypass;
    logic        [     PeerDepth-1:0] zero_owed;
    logic        [PeerIndexWidth-1:0] zero_pick;
    logic                             zero_answer;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        answer_q       <= 1'b0;
        answer_index_q <= '0;
        answer_error_q <= 1'b0;
        answer_word_q  <= '0;
      end else begin
        answer_q <= fwd_read_done_valid_i && fwd_read_done_i.tag.port == PortIdWidth'(PortIndex);
        if (fwd_read_done_valid_i) begin
          answer_index_q <= fwd_read_done_i.tag.slot[PeerIndexWidth-1:0];
          answer_error_q <= fwd_read_done_i.error;
          answer_word_q  <= fwd_read_done_i.error ? '0 : fwd_read_done_i.status;
        end
      end
    end

    // An answer in the cycle of its allocation goes with the allocation, and so does a zero
    // that is already known
    assign answer_bypass = answer_q && alloc_o && forward && answer_index_q == alloc_index;
    assign forward_answered = answered_q[alloc_index] || zero_q[alloc_index] || answer_bypass;
    assign forward_error = !zero_q[alloc_index] &&
                           (answered_q[alloc_index] ? entries_q[alloc_index].error : answer_error_q);
    assign forward_word = zero_q[alloc_index] ? '0 :
                          answered_q[alloc_index] ? entries_q[alloc_index].word : answer_word_q;

    // A zero for a read whose slot is already allocated uses the answer write when the link's
    // answers leave it free
    assign zero_owed = zero_q & allocated_q & ~answered_q;
    assign zero_answer = !answer_q && zero_owed != '0;

    always_comb begin
      zero_pick = '0;
      for (int index = PeerDepth - 1; index >= 0; index--) begin
        if (zero_owed[index]) begin
          zero_pick = PeerIndexWidth'(index);
        end
      end
    end

    assign answer_valid_o = (answer_q && allocated_q[answer_index_q]) || zero_answer;
    assign answer_slot_o  = answer_q ? entries_q[answer_index_q].slot : entries_q[zero_pick].slot;
    assign answer_error_o = answer_q && answer_error_q;
    assign answer_word_o  = answer_q ? answer_word_q : '0;

    // Ring
    always_ff @(posedge clk_i) begin
      if (push) begin
        entries_q[push_index].thread <= ThreadIdWidth'(ar_i.user);
        entries_q[push_index].stamp  <= arrival_stamp_i + 1'b1;
      end
      if (alloc_o && forward) begin
        entries_q[alloc_index].slot <= slot_i;
      end
      if (answer_q && !allocated_q[answer_index_q] && !answer_bypass) begin
        entries_q[answer_index_q].error <= answer_error_q;
        entries_q[answer_index_q].word  <= answer_word_q;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        allocated_q <= '0;
        answered_q  <= '0;
        zero_q      <= '0;
        push_q      <= '0;
        hand_q      <= '0;
        alloc_q     <= '0;
        retire_q    <= '0;
      end else begin
        zero_q <= zero_q | link_zero;
        if (retire) begin
          allocated_q[retire_index] <= 1'b0;
          answered_q[retire_index]  <= 1'b0;
          zero_q[retire_index]      <= 1'b0;
          retire_q                  <= retire_q + 1'b1;
        end
        if (alloc_o && forward) begin
          allocated_q[alloc_index] <= 1'b1;
          alloc_q                  <= alloc_q + 1'b1;
          if (zero_q[alloc_index]) begin
            answered_q[alloc_index] <= 1'b1;
          end
        end
        if (answer_q) begin
          answered_q[answer_index_q] <= 1'b1;
        end
        if (zero_answer) begin
          answered_q[zero_pick] <= 1'b1;
        end
        if (push) begin
          push_q <= push_q + 1'b1;
        end
        if (!link_up_i) begin
          hand_q <= push_q;
        end else if (take) begin
          hand_q <= hand_q + 1'b1;
        end
      end
    end

    assign fwd_read_valid_o  = hand;
    assign fwd_read_thread_o = entries_q[hand_index].thread;
    assign fwd_read_slot_o   = RespSlotWidth'(hand_index);
    assign fwd_read_stamp_o  = entries_q[hand_index].stamp;
  end else begin : g_single_die
    logic unused_link;
    assign unused_link = ^{fwd_read_ready_i, fwd_read_done_valid_i, fwd_read_done_i,
                           arrival_stamp_i, link_up_i};
    assign peer_space_next = 1'b1;
    assign forward_answered = 1'b0;
    assign forward_error = 1'b0;
    assign forward_word = '0;
    assign answer_valid_o = 1'b0;
    assign answer_slot_o = '0;
    assign answer_error_o = 1'b0;
    assign answer_word_o = '0;
    assign fwd_read_valid_o = 1'b0;
    assign fwd_read_thread_o = '0;
    assign fwd_read_slot_o = '0;
    assign fwd_read_stamp_o = '0;
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  logic ar_stalled;
  assign ar_stalled = ar_valid_i && !ar_ready_o;

  RequestHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_stalled |=> ar_valid_i);

  RequestStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_stalled |=> $stable(ar_i));

  SlicesTakeRequest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_ready_q |-> request_ready && error_ready);

  FireOnlyWhenAsked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_fire_i |-> op_request_o);

  AllocNeedsSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_o |-> slot_valid_i);

  PlainSize :
  assert property (@(posedge clk_i) disable iff (!rst_ni) plain |-> burst_q.size <= 3'd4);

  BeatInBurst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) plain |-> beat_q <= burst_q.len);

  logic capture;
  assign capture = alloc_o && burst_q.kind == ReadStatus;

  logic fwd_stalled;
  assign fwd_stalled = fwd_read_valid_o && !fwd_read_ready_i;

  // A read offered while the link is down reads zero and is withdrawn
  ForwardHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fwd_stalled && link_up_i |=> fwd_read_valid_o);

  ForwardStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_stalled && link_up_i |=> $stable(
      {fwd_read_thread_o, fwd_read_slot_o}
  ));

  if (PeerEnabled) begin : g_peer_checks
    logic [PeerIndexWidth-1:0] answer_offset;
    logic [  PeerIndexWidth:0] handed;

    assign answer_offset = g_peer.answer_index_q - g_peer.retire_index;
    assign handed = g_peer.hand_q - g_peer.retire_q;

    PushHasRoom :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      g_peer.push |-> g_peer.count < (PeerIndexWidth + 1)'(PeerDepth));

    AllocInRing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_o && forward |-> g_peer.alloc_q != g_peer.push_q &&
                             !g_peer.allocated_q[g_peer.alloc_index]);

    AnswerToHandedRead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      g_peer.answer_q |-> !g_peer.answered_q[g_peer.answer_index_q] &&
                          (PeerIndexWidth + 1)'(answer_offset) < handed);

    TakeWhileUp :
    assert property (@(posedge clk_i) disable iff (!rst_ni) g_peer.take |-> link_up_i);

    ZeroNeverTaken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      g_peer.answer_q |-> !g_peer.zero_q[g_peer.answer_index_q]);
  end

  if (!PeerEnabled) begin : g_single_die_checks
    NoForwardOnSingleDie :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(burst_valid_q && burst_q.kind == ReadForward));
  end

  StatusThreadHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture |-> $stable(status_thread_o));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
