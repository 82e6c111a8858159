// Message side of the coherence port: request order, fill buffer, snoop hand-off and ack queue.
module bfa_coh_agent
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDefaultCfg,
    parameter type coh_req_t = bfa_coh_req_t,
    parameter type coh_rsp_t = bfa_coh_rsp_t,
    parameter type coh_snp_t = bfa_coh_snp_t,
    parameter type coh_ack_t = bfa_coh_ack_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Home node
    output logic     coh_req_valid_o,
    input  logic     coh_req_ready_i,
    output coh_req_t coh_req_o,
    input  logic     coh_rsp_valid_i,
    output logic     coh_rsp_ready_o,
    input  coh_rsp_t coh_rsp_i,
    input  logic     coh_snp_valid_i,
    output logic     coh_snp_ready_o,
    input  coh_snp_t coh_snp_i,
    output logic     coh_ack_valid_o,
    input  logic     coh_ack_ready_i,
    output coh_ack_t coh_ack_o,

    // Requests from the memory pipeline
    input  logic         acquire_valid_i,
    output logic         acquire_ready_o,
    input  bfa_acquire_t acquire_i,

    output logic             write_clean_credit_o,
    input  logic             write_clean_take_i,
    input  logic             write_clean_valid_i,
    input  bfa_write_clean_t write_clean_i,

    // Fills
    output logic [Cfg.num_trackers-1:0] fill_arrived_o,
    input  logic                        fill_read_valid_i,
    input  logic [  TrackerIdWidth-1:0] fill_read_tracker_i,
    output logic [       LineWidth-1:0] fill_data_o,
    input  logic [Cfg.num_trackers-1:0] tracker_acquiring_i,

    // Ack queue
    output logic          ack_credit_o,
    input  logic          ack_take_i,
    input  logic          comp_ack_valid_i,
    input  bfa_comp_ack_t comp_ack_i,

    // Snoops
    output logic           snoop_valid_o,
    input  logic           snoop_ready_i,
    output bfa_coh_snp_t   snoop_o,
    input  logic           snoop_rsp_valid_i,
    input  bfa_snoop_rsp_t snoop_rsp_i,

    // Errors of DATA_UNIQUE and of snoops, one event of each per cycle at most
    output logic           error_valid_o,
    output bfa_err_event_t error_o,
    output logic           snoop_error_valid_o,
    output bfa_err_event_t snoop_error_o
);

  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned CleanCredits = Cfg.write_clean_credits;
  localparam int unsigned AcquireSlots = 2;  // a power of two
  localparam int unsigned ReqDepth = CleanCredits + AcquireSlots;
  localparam int unsigned AckDepth = Cfg.ack_queue_depth;

  localparam int unsigned TrackerIndexWidth = (NumTrackers > 1) ? $clog2(NumTrackers) : 1;
  localparam int unsigned ReqIndexWidth = $clog2(ReqDepth);
  localparam int unsigned AckIndexWidth = (AckDepth > 1) ? $clog2(AckDepth) : 1;
  localparam int unsigned CleanCountWidth = $clog2(CleanCredits + 1);
  localparam int unsigned AcquireCountWidth = $clog2(AcquireSlots + 1);
  localparam int unsigned ReqCountWidth = $clog2(ReqDepth + 1);
  localparam int unsigned AckCountWidth = $clog2(AckDepth + 1);
  localparam int unsigned WordBytes = LineBytes / WordsPerLine;

  // Protocol error codes
  localparam logic [3:0] CohErrNotAcquiring = 4'd1;
  localparam logic [3:0] CohErrFillBuffered = 4'd2;
  localparam logic [3:0] CohErrBadTracker = 4'd3;

  if (CleanCredits < 1 || AckDepth < 2 || NumTrackers < 1) begin : g_bad_config
    $error("bfa_coh_agent needs a write-clean credit, two ack entries and a tracker");
  end

  // A WRITE_CLEAN holds the bytes of one operation, so one 16-byte word of the line is kept
  typedef struct packed {
    bfa_coh_req_e              kind;
    logic [LineAddrWidth-1:0]  line;
    logic [TrackerIdWidth-1:0] tracker;
    logic                      evict_valid;
    logic [LineAddrWidth-1:0]  evict_line;
    logic                      evict_dirty;
    logic [WordIndexWidth-1:0] word;
    logic [StrbWidth-1:0]      strb;
  } req_entry_t;

  typedef struct packed {
    bfa_ack_e                  kind;
    logic [TrackerIdWidth-1:0] tracker;
    logic [LineAddrWidth-1:0]  line;
    logic [SnoopIdWidth-1:0]   snoop;
  } ack_entry_t;

  function automatic logic carries_data(input bfa_ack_e kind);
    return kind inside {AckRspIData, AckRspSData};
  endfunction

  // REQUEST INTAKE

  logic                                 req_send;
  logic                                 req_load;
  bfa_coh_req_t                         req_out_q;
  logic                                 req_out_valid_q;
  logic         [AcquireCountWidth-1:0] acquire_count_q;
  logic         [AcquireCountWidth-1:0] acquire_count_d;
  logic         [  CleanCountWidth-1:0] clean_count_q;
  logic         [  CleanCountWidth-1:0] clean_count_d;
  logic                                 acquire_ready_q;
  logic                                 clean_credit_q;

  logic                                 acquire_push;
  logic                                 clean_push;
  logic                                 clean_drop;
  logic         [   WordIndexWidth-1:0] clean_word;
  logic         [        DataWidth-1:0] clean_data;
  logic         [        StrbWidth-1:0] clean_strb;

  assign acquire_ready_o = acquire_ready_q;
  assign write_clean_credit_o = clean_credit_q;
  assign acquire_push = acquire_valid_i && acquire_ready_o;

  // Word select
  // An empty mask (an AtomicCompare that missed) is dropped here and its credit returned.
  always_comb begin
    clean_word = '0;
    for (int word = 0; word < WordsPerLine; word++) begin
      if (|write_clean_i.mask[word*WordBytes+:WordBytes]) begin
        clean_word = WordIndexWidth'(word);
      end
    end
    clean_data = write_clean_i.data[clean_word*DataWidth+:DataWidth];
    clean_strb = write_clean_i.mask[clean_word*WordBytes+:WordBytes];
  end

  assign clean_push = write_clean_valid_i && (|write_clean_i.mask);
  assign clean_drop = write_clean_valid_i && !(|write_clean_i.mask);

  // Credit and slot counts
  logic acquire_sent;
  logic clean_sent;

  assign acquire_sent = req_send && req_out_q.kind == CohAcquireUnique;
  assign clean_sent = req_send && req_out_q.kind == CohWriteClean;

  assign acquire_count_d = acquire_count_q + AcquireCountWidth'(acquire_push) -
      AcquireCountWidth'(acquire_sent);
  assign clean_count_d = clean_count_q + CleanCountWidth'(write_clean_take_i) -
      CleanCountWidth'(clean_sent) - CleanCountWidth'(clean_drop);

  // READY and the credit are registered from the next counts, which keeps rst_ni off the data
  // path. They are low in the first cycle after reset, when the pipeline has nothing to send.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquire_count_q <= '0;
      clean_count_q   <= '0;
      acquire_ready_q <= 1'b0;
      clean_credit_q  <= 1'b0;
    end else begin
      acquire_count_q <= acquire_count_d;
      clean_count_q   <= clean_count_d;
      acquire_ready_q <= acquire_count_d < AcquireCountWidth'(AcquireSlots);
      clean_credit_q  <= clean_count_d < CleanCountWidth'(CleanCredits);
    end
  end

  // REQUEST QUEUE
  // One ring holds every request in creation order. Only the payloads are split by kind,
  // and each kind uses its data slots in the same order as the ring.

  function automatic logic [ReqIndexWidth-1:0] req_next(input logic [ReqIndexWidth-1:0] index);
    return (index == ReqIndexWidth'(ReqDepth - 1)) ? '0 : index + 1'b1;
  endfunction

  req_entry_t                     req_ring_q    [ReqDepth];
  logic       [ReqIndexWidth-1:0] req_head_q;
  logic       [ReqIndexWidth-1:0] req_tail_q;
  logic       [ReqCountWidth-1:0] req_count_q;
  logic       [ReqIndexWidth-1:0] acquire_slot;
  req_entry_t                     acquire_entry;
  req_entry_t                     clean_entry;

  // A WRITE_CLEAN and an ACQUIRE_UNIQUE of the same cycle are queued in that order
  assign acquire_slot = clean_push ? req_next(req_tail_q) : req_tail_q;

  always_comb begin
    acquire_entry             = '0;
    acquire_entry.kind        = CohAcquireUnique;
    acquire_entry.line        = acquire_i.line;
    acquire_entry.tracker     = acquire_i.tracker;
    acquire_entry.evict_valid = acquire_i.evict_valid;
    acquire_entry.evict_line  = acquire_i.evict_line;
    acquire_entry.evict_dirty = acquire_i.evict_dirty;

    clean_entry               = '0;
    clean_entry.kind          = CohWriteClean;
    clean_entry.line          = write_clean_i.line;
    clean_entry.word          = clean_word;
    clean_entry.strb          = clean_strb;
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < ReqDepth; slot++) begin
      if (clean_push && req_tail_q == ReqIndexWidth'(slot)) begin
        req_ring_q[slot] <= clean_entry;
      end else if (acquire_push && acquire_slot == ReqIndexWidth'(slot)) begin
        req_ring_q[slot] <= acquire_entry;
      end
    end
  end

  assign req_send = req_out_valid_q && coh_req_ready_i;
  assign req_load = req_count_q != '0 && (!req_out_valid_q || coh_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_head_q  <= '0;
      req_tail_q  <= '0;
      req_count_q <= '0;
    end else begin
      if (req_load) begin
        req_head_q <= req_next(req_head_q);
      end
      if (clean_push && acquire_push) begin
        req_tail_q <= req_next(req_next(req_tail_q));
      end else if (clean_push || acquire_push) begin
        req_tail_q <= req_next(req_tail_q);
      end
      req_count_q <= req_count_q + ReqCountWidth'(clean_push) + ReqCountWidth'(acquire_push) -
          ReqCountWidth'(req_load);
    end
  end

  // Payload queues
  // Each kind keeps its payloads in creation order, so a queue per kind follows the ring. They
  // are flops read in the same cycle, so the whole message is built before the output register.
  logic                                    acquire_data_read;
  logic                                    clean_data_read;
  logic       [             LineWidth-1:0] acquire_data;
  logic       [             DataWidth-1:0] clean_stored;
  logic                                    unused_acquire_space;
  logic                                    unused_acquire_waiting;
  logic                                    unused_clean_space;
  logic                                    unused_clean_waiting;
  logic       [$clog2(AcquireSlots+1)-1:0] unused_acquire_count;
  logic       [$clog2(CleanCredits+1)-1:0] unused_clean_count;

  // Head select
  // The ring depth need not be a power of two, so the head is a plain select that never
  // indexes past the end.
  req_entry_t                              req_head_entry;

  always_comb begin
    req_head_entry = '0;
    for (int slot = 0; slot < ReqDepth; slot++) begin
      if (req_head_q == ReqIndexWidth'(slot)) req_head_entry = req_ring_q[slot];
    end
  end

  assign acquire_data_read = req_load && req_head_entry.kind == CohAcquireUnique;
  assign clean_data_read   = req_load && req_head_entry.kind == CohWriteClean;

  bfa_fifo #(
      .Depth(AcquireSlots),
      .T    (logic [LineWidth-1:0])
  ) u_acquire_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(acquire_push),
      .push_ready_o(unused_acquire_space),
      .push_data_i (acquire_i.evict_data),
      .pop_valid_o (unused_acquire_waiting),
      .pop_ready_i (acquire_data_read),
      .pop_data_o  (acquire_data),
      .count_o     (unused_acquire_count)
  );

  bfa_fifo #(
      .Depth(CleanCredits),
      .T    (logic [DataWidth-1:0])
  ) u_clean_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(clean_push),
      .push_ready_o(unused_clean_space),
      .push_data_i (clean_data),
      .pop_valid_o (unused_clean_waiting),
      .pop_ready_i (clean_data_read),
      .pop_data_o  (clean_stored),
      .count_o     (unused_clean_count)
  );

  // Message assembly
  bfa_coh_req_t request;

  always_comb begin
    request             = '0;
    request.kind        = req_head_entry.kind;
    request.line        = req_head_entry.line;
    request.tracker     = req_head_entry.tracker;
    request.evict_valid = req_head_entry.evict_valid;
    request.evict_line  = req_head_entry.evict_line;
    request.evict_dirty = req_head_entry.evict_dirty;
    if (req_head_entry.kind == CohAcquireUnique) begin
      if (req_head_entry.evict_valid && req_head_entry.evict_dirty) begin
        request.data = acquire_data;
      end
    end else begin
      for (int word = 0; word < WordsPerLine; word++) begin
        if (req_head_entry.word == WordIndexWidth'(word)) begin
          request.mask[word*WordBytes+:WordBytes] = req_head_entry.strb;
          for (int lane = 0; lane < WordBytes; lane++) begin
            if (req_head_entry.strb[lane]) begin
              request.data[(word*WordBytes+lane)*8+:8] = clean_stored[lane*8+:8];
            end
          end
        end
      end
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_out_valid_q <= 1'b0;
      req_out_q       <= '0;
    end else begin
      if (req_load) begin
        req_out_valid_q <= 1'b1;
        req_out_q       <= request;
      end else if (req_send) begin
        req_out_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    coh_req_o             = '0;
    coh_req_o.kind        = req_out_q.kind;
    coh_req_o.line        = req_out_q.line;
    coh_req_o.tracker     = req_out_q.tracker;
    coh_req_o.evict_valid = req_out_q.evict_valid;
    coh_req_o.evict_line  = req_out_q.evict_line;
    coh_req_o.evict_dirty = req_out_q.evict_dirty;
    coh_req_o.data        = req_out_q.data;
    coh_req_o.mask        = req_out_q.mask;
  end

  assign coh_req_valid_o = req_out_valid_q;

  // FILL BUFFER
  // DATA_UNIQUE is taken in every cycle out of reset, whatever req is doing.

  logic [TrackerIdWidth-1:0] rsp_tracker;
  logic [     LineWidth-1:0] rsp_data;
  logic                      rsp_take;
  logic                      rsp_known;
  logic                      rsp_acquiring;
  logic                      rsp_buffered;
  logic                      fill_write;
  logic                      fill_error;
  logic [   NumTrackers-1:0] fill_arrived_q;
  logic [               3:0] fill_error_code;

  // READY rises at the end of the first cycle after reset and stays high
  logic                      rsp_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ready_q <= 1'b0;
    end else begin
      rsp_ready_q <= 1'b1;
    end
  end

  assign coh_rsp_ready_o = rsp_ready_q;
  assign rsp_tracker = coh_rsp_i.tracker;
  assign rsp_data = coh_rsp_i.data;
  assign rsp_take = coh_rsp_valid_i && coh_rsp_ready_o;

  always_comb begin
    rsp_known     = 1'b0;
    rsp_acquiring = 1'b0;
    rsp_buffered  = 1'b0;
    for (int tracker = 0; tracker < NumTrackers; tracker++) begin
      if (rsp_tracker == TrackerIdWidth'(tracker)) begin
        rsp_known     = 1'b1;
        rsp_acquiring = tracker_acquiring_i[tracker];
        rsp_buffered  = fill_arrived_q[tracker];
      end
    end
  end

  assign fill_write = rsp_take && rsp_acquiring && !rsp_buffered;
  assign fill_error = rsp_take && !fill_write;

  always_comb begin
    if (!rsp_known) begin
      fill_error_code = CohErrBadTracker;
    end else if (!rsp_acquiring) begin
      fill_error_code = CohErrNotAcquiring;
    end else begin
      fill_error_code = CohErrFillBuffered;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_arrived_q <= '0;
    end else begin
      for (int tracker = 0; tracker < NumTrackers; tracker++) begin
        if (fill_write && rsp_tracker == TrackerIdWidth'(tracker)) begin
          fill_arrived_q[tracker] <= 1'b1;
        end else if (fill_read_valid_i && fill_read_tracker_i == TrackerIdWidth'(tracker)) begin
          fill_arrived_q[tracker] <= 1'b0;
        end
      end
    end
  end

  bfa_ram_1r1w #(
      .Depth    (NumTrackers),
      .Width    (LineWidth),
      .MaskWidth(1)
  ) u_fill_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ren_i  (fill_read_valid_i),
      .raddr_i(TrackerIndexWidth'(fill_read_tracker_i)),
      .rdata_o(fill_data_o),
      .wen_i  (fill_write),
      .waddr_i(TrackerIndexWidth'(rsp_tracker)),
      .wdata_i(rsp_data),
      .wmask_i(1'b1)
  );

  assign fill_arrived_o = fill_arrived_q;

  // Error capture
  // The failed DATA_UNIQUE is noted in a few flops at the handshake and its event is built in
  // the next cycle, so the tracker select stays off the wide event register.
  logic                                error_pending_q;
  logic           [               3:0] error_code_q;
  logic           [TrackerIdWidth-1:0] error_tracker_q;
  logic                                error_valid_q;
  bfa_err_event_t                      error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_pending_q <= 1'b0;
      error_code_q    <= '0;
      error_tracker_q <= '0;
    end else begin
      error_pending_q <= fill_error;
      error_code_q    <= fill_error_code;
      error_tracker_q <= rsp_tracker;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
      error_q       <= '0;
    end else begin
      error_valid_q <= error_pending_q;
      if (error_pending_q) begin
        error_q.err_class <= ErrClassProtocol;
        error_q.code      <= error_code_q;
        error_q.source    <= 8'(error_tracker_q);
        error_q.addr      <= '0;
      end
    end
  end

  assign error_valid_o = error_valid_q;
  assign error_o = error_q;

  // SNOOPS

  bfa_coh_snp_t                     snoop_in;
  bfa_coh_snp_t                     snoop_head;
  logic                             snoop_pass;
  logic                             snoop_load;
  logic                             snoop_wants;  // the head could go but for an ack entry
  logic                             snoop_turn_q;  // the head was refused an entry and waits
  logic                             snoop_turn_d;
  logic                             snoop_valid_q;
  bfa_coh_snp_t                     snoop_q;
  logic                             snoop_close;
  logic         [AckCountWidth-1:0] ack_reserved_q;
  logic                             ack_send;
  ack_entry_t                       ack_out_q;

  always_comb begin
    snoop_in       = '0;
    snoop_in.kind  = bfa_snp_e'(coh_snp_i.kind);
    snoop_in.snoop = coh_snp_i.snoop;
    snoop_in.line  = coh_snp_i.line;
  end

  // A snoop goes to the pipeline only with an ack entry reserved for its answer. The last free
  // entry goes to a fill's COMP_ACK, except that a snoop refused in the cycle before takes it
  // first, so neither side waits for more than one turn. A second snoop to a line leaves the
  // buffer without one.
  assign snoop_wants = snoop_pass && (!snoop_valid_q || snoop_ready_i);
  assign snoop_load = snoop_wants &&
      ack_reserved_q < (snoop_turn_q ? AckCountWidth'(AckDepth) : AckCountWidth'(AckDepth - 1));
  assign snoop_turn_d = snoop_pass && !snoop_load && (snoop_turn_q || snoop_wants);
  assign snoop_close = ack_send && ack_out_q.kind != AckCompAck;

  bfa_snoop_intake #(
      .OpenDepth(AckDepth)
  ) u_snoop_intake (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .snp_valid_i  (coh_snp_valid_i),
      .snp_ready_o  (coh_snp_ready_o),
      .snp_i        (snoop_in),
      .head_pass_o  (snoop_pass),
      .head_load_i  (snoop_load),
      .head_o       (snoop_head),
      .close_valid_i(snoop_close),
      .close_snoop_i(ack_out_q.snoop),
      .error_valid_o(snoop_error_valid_o),
      .error_o      (snoop_error_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_valid_q <= 1'b0;
      snoop_q       <= '0;
    end else begin
      if (snoop_load) begin
        snoop_valid_q <= 1'b1;
        snoop_q       <= snoop_head;
      end else if (snoop_ready_i) begin
        snoop_valid_q <= 1'b0;
      end
    end
  end

  assign snoop_valid_o = snoop_valid_q;
  assign snoop_o = snoop_q;

  // ACK QUEUE
  // Entries are reserved by ack_take_i and by snoops handed to the pipeline, and fill in
  // arrival order. A COMP_ACK and a snoop answer of the same cycle go in that order.

  function automatic logic [AckIndexWidth-1:0] ack_next(input logic [AckIndexWidth-1:0] index);
    return (index == AckIndexWidth'(AckDepth - 1)) ? '0 : index + 1'b1;
  endfunction

  ack_entry_t                     ack_ring_q        [AckDepth];
  logic       [AckIndexWidth-1:0] ack_head_q;
  logic       [AckIndexWidth-1:0] ack_tail_q;
  logic       [AckCountWidth-1:0] ack_count_q;
  logic       [AckIndexWidth-1:0] answer_slot;
  ack_entry_t                     comp_ack_entry;
  ack_entry_t                     answer_entry;
  logic                           ack_load;
  logic                           ack_out_valid_q;
  logic                           ack_data_read;
  logic                           answer_data_write;
  logic       [    LineWidth-1:0] ack_data;

  // Credit
  // The credit leaves the last entry to a snoop that holds the turn, so a take and a snoop load
  // in the same cycle always fit. It is registered from the next state, like the request
  // side's.
  logic       [AckCountWidth-1:0] ack_reserved_d;
  logic                           ack_credit_q;

  assign ack_credit_o = ack_credit_q;
  assign ack_send = ack_out_valid_q && coh_ack_ready_i;
  assign ack_reserved_d = ack_reserved_q + AckCountWidth'(ack_take_i) +
      AckCountWidth'(snoop_load) - AckCountWidth'(ack_send);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_reserved_q <= '0;
      ack_credit_q   <= 1'b0;
      snoop_turn_q   <= 1'b0;
    end else begin
      ack_reserved_q <= ack_reserved_d;
      ack_credit_q   <= ack_reserved_d <
          (snoop_turn_d ? AckCountWidth'(AckDepth - 1) : AckCountWidth'(AckDepth));
      snoop_turn_q <= snoop_turn_d;
    end
  end

  // Entries
  always_comb begin
    comp_ack_entry         = '0;
    comp_ack_entry.kind    = AckCompAck;
    comp_ack_entry.tracker = comp_ack_i.tracker;
    comp_ack_entry.line    = comp_ack_i.line;

    answer_entry           = '0;
    answer_entry.kind      = snoop_rsp_i.kind;
    answer_entry.snoop     = snoop_rsp_i.snoop;
  end

  assign answer_slot = comp_ack_valid_i ? ack_next(ack_tail_q) : ack_tail_q;
  assign answer_data_write = snoop_rsp_valid_i && carries_data(snoop_rsp_i.kind);

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < AckDepth; slot++) begin
      if (comp_ack_valid_i && ack_tail_q == AckIndexWidth'(slot)) begin
        ack_ring_q[slot] <= comp_ack_entry;
      end else if (snoop_rsp_valid_i && answer_slot == AckIndexWidth'(slot)) begin
        ack_ring_q[slot] <= answer_entry;
      end
    end
  end

  assign ack_load = ack_count_q != '0 && (!ack_out_valid_q || coh_ack_ready_i);
  ack_entry_t ack_head_entry;

  always_comb begin
    ack_head_entry = '0;
    for (int slot = 0; slot < AckDepth; slot++) begin
      if (ack_head_q == AckIndexWidth'(slot)) ack_head_entry = ack_ring_q[slot];
    end
  end

  assign ack_data_read = ack_load && carries_data(ack_head_entry.kind);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_head_q  <= '0;
      ack_tail_q  <= '0;
      ack_count_q <= '0;
    end else begin
      if (ack_load) begin
        ack_head_q <= ack_next(ack_head_q);
      end
      if (comp_ack_valid_i && snoop_rsp_valid_i) begin
        ack_tail_q <= ack_next(ack_next(ack_tail_q));
      end else if (comp_ack_valid_i || snoop_rsp_valid_i) begin
        ack_tail_q <= ack_next(ack_tail_q);
      end
      ack_count_q <= ack_count_q + AckCountWidth'(comp_ack_valid_i) +
          AckCountWidth'(snoop_rsp_valid_i) - AckCountWidth'(ack_load);
    end
  end

  // Snoop data sits at the slot index of its entry
  bfa_ram_1r1w #(
      .Depth    (AckDepth),
      .Width    (LineWidth),
      .MaskWidth(1)
  ) u_ack_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ren_i  (ack_data_read),
      .raddr_i(ack_head_q),
      .rdata_o(ack_data),
      .wen_i  (answer_data_write),
      .waddr_i(answer_slot),
      .wdata_i(snoop_rsp_i.data),
      .wmask_i(1'b1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_out_valid_q <= 1'b0;
      ack_out_q       <= '0;
    end else begin
      if (ack_load) begin
        ack_out_valid_q <= 1'b1;
        ack_out_q       <= ack_head_entry;
      end else if (ack_send) begin
        ack_out_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    coh_ack_o         = '0;
    coh_ack_o.kind    = ack_out_q.kind;
    coh_ack_o.tracker = ack_out_q.tracker;
    coh_ack_o.line    = ack_out_q.line;
    coh_ack_o.snoop   = ack_out_q.snoop;
    coh_ack_o.data    = ack_data;
  end

  assign coh_ack_valid_o = ack_out_valid_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  // Reset
  // Checked from the second edge in reset, because a simulation that starts with the reset
  // already low has had no falling edge to clear the registers at the first one.
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !coh_req_valid_o && !coh_rsp_ready_o && !coh_snp_ready_o && !coh_ack_valid_o &&
    !acquire_ready_o && !write_clean_credit_o && !ack_credit_o && !snoop_valid_o &&
    fill_arrived_o == '0 && !error_valid_o);

  a_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        acquire_valid_i,
        write_clean_take_i,
        write_clean_valid_i,
        fill_read_valid_i,
        ack_take_i,
        comp_ack_valid_i,
        snoop_ready_i,
        snoop_rsp_valid_i,
        coh_req_ready_i,
        coh_rsp_valid_i,
        coh_snp_valid_i,
        coh_ack_ready_i
      }
  ));

  // Handshakes
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    coh_req_valid_o && !coh_req_ready_i |=> coh_req_valid_o && $stable(
      coh_req_o
  ));

  a_ack_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    coh_ack_valid_o && !coh_ack_ready_i |=> coh_ack_valid_o && $stable(
      coh_ack_o
  ));

  a_snoop_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_valid_o && !snoop_ready_i |=> snoop_valid_o && $stable(
      snoop_o
  ));

  a_acquire_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acquire_valid_i && !acquire_ready_o |=> acquire_valid_i && $stable(
      acquire_i
  ));

  // Credits
  a_clean_take_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_clean_take_i |-> write_clean_credit_o);

  a_ack_take_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_take_i |-> ack_credit_o);

  // A fill is refused its credit only while every entry is reserved, or while a snoop that
  // was refused holds the turn for the last one. The credit is low in the first cycle after
  // reset, and settled_q keeps the check off that cycle, because a reset can end one edge after
  // it began.
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  a_ack_credit_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled_q |-> ack_credit_o ==
      (ack_reserved_q < (snoop_turn_q ? AckCountWidth'(AckDepth - 1) : AckCountWidth'(AckDepth))));

  a_snoop_leaves_last_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_load && !snoop_turn_q |-> ack_reserved_q < AckCountWidth'(AckDepth - 1));

  // A snoop that holds the turn takes the next entry that frees, and a fill the one after
  a_snoop_turn_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_turn_q && snoop_wants && ack_reserved_q < AckCountWidth'(AckDepth) |-> snoop_load);

  a_credit_after_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_send && !snoop_turn_d |=> ack_credit_o);

  a_counts_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acquire_count_q <= AcquireCountWidth'(AcquireSlots) &&
    clean_count_q <= CleanCountWidth'(CleanCredits) &&
    ack_reserved_q <= AckCountWidth'(AckDepth) &&
    req_count_q <= ReqCountWidth'(ReqDepth) &&
    ack_count_q + AckCountWidth'(ack_out_valid_q) <= ack_reserved_q);

  a_clean_one_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_clean_valid_i |-> write_clean_i.mask ==
      LineBytes'(clean_strb) << (clean_word * WordBytes));

  // Outstanding reservations, kept for the checks only
  int unsigned clean_reserved;
  int unsigned comp_ack_reserved;
  logic [2**SnoopIdWidth-1:0] snoop_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_reserved    <= 0;
      comp_ack_reserved <= 0;
      snoop_open        <= '0;
    end else begin
      clean_reserved <= clean_reserved + 32'(write_clean_take_i) - 32'(write_clean_valid_i);
      comp_ack_reserved <= comp_ack_reserved + 32'(ack_take_i) - 32'(comp_ack_valid_i);
      for (int snoop = 0; snoop < 2 ** SnoopIdWidth; snoop++) begin
        if (snoop_valid_o && snoop_ready_i && snoop_o.snoop == SnoopIdWidth'(snoop)) begin
          snoop_open[snoop] <= 1'b1;
        end else if (snoop_rsp_valid_i && snoop_rsp_i.snoop == SnoopIdWidth'(snoop)) begin
          snoop_open[snoop] <= 1'b0;
        end
      end
    end
  end

  a_write_clean_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_clean_valid_i |-> clean_reserved != 0 || write_clean_take_i);

  a_comp_ack_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    comp_ack_valid_i |-> comp_ack_reserved != 0 || ack_take_i);

  a_one_answer_per_snoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_rsp_valid_i |-> snoop_open[snoop_rsp_i.snoop] && snoop_rsp_i.kind != AckCompAck);

  a_snoop_number_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_valid_o && snoop_ready_i |-> !snoop_open[snoop_o.snoop]);

  // Fill reads
  a_fill_read_buffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_read_valid_i |-> int'(fill_read_tracker_i) < NumTrackers &&
      fill_arrived_q[TrackerIndexWidth'(fill_read_tracker_i)]);

  // Request order: every message leaves with the next creation number
  int unsigned req_created;
  int unsigned req_sent;
  int unsigned req_stamp_q[ReqDepth];
  int unsigned req_out_stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_created <= 0;
      req_sent    <= 0;
    end else begin
      req_created <= req_created + 32'(clean_push) + 32'(acquire_push);
      if (req_send) req_sent <= req_sent + 1;
      if (clean_push) req_stamp_q[req_tail_q] <= req_created;
      if (acquire_push) req_stamp_q[acquire_slot] <= req_created + 32'(clean_push);
      if (req_load) req_out_stamp_q <= req_stamp_q[req_head_q];
    end
  end

  a_req_in_creation_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_send |-> req_out_stamp_q == req_sent);

`endif

endmodule
