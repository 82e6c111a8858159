// Memory-side races and design-review cases, by bin of memory_race_cg and design_review_cg
typedef enum int {
  RaceSnoopBetweenQueuedOps,
  RaceSnoopCrossedEviction,
  RaceWriteCleanCrossedSnoop,
  RaceCompareTwoBeatMeetsWrite
} bfa_memory_race_e;

typedef enum int {
  ReviewDirtyEvictionInAcquire,
  ReviewPartialWriteCleansOneLine,
  ReviewWriteCleanAfterReqStall,
  ReviewReacquireOfEvictedLine,
  ReviewAcquireOfSharedLine,
  ReviewSnoopParkedOnQueuedOps,
  ReviewSameWordAtomicsInFlight,
  ReviewTrackerReusedBeforeCompAck,
  ReviewBurstToMissingLine,
  ReviewSnoopDuringAckStall,
  ReviewFillWithReplays,
  ReviewAcquireAfterSnoopAnswer,
  ReviewEvictionUnderHits,
  ReviewOperationWaitsDuringSnoops
} bfa_review_case_e;

// One finished memory transaction, kept for a while to find overlaps
class bfa_coverage_span;
  line_addr_t line;
  bit [AddrWidth-1:4] word;
  bit compare_two_beat;
  bit plain_write;
  bit atomic;
  longint first;
  longint last;
endclass

class bfa_coverage extends bfa_axi_observer;
  localparam int unsigned RecentSpans = 64;
  localparam longint ReacquireWindow = 256;
  localparam longint AnswerWindow = 16;
  localparam int ReplayDepth = 3;

  int kind;  // 0 read, 1 write, 2 to 5 atomic store, load, swap, compare
  int size;
  int burst;
  int big_endian;
  int atomic_op;
  int access;
  int compare_code;
  int snoop_code;
  int record_code;
  int race;
  int review;

  bfa_home home;
  bfa_coverage_span spans[$];
  longint req_stalled_cycle = -2;
  longint evicted_cycle[line_addr_t];
  longint parked_cycle[line_addr_t];
  line_addr_t last_clean_line;
  line_mask_t last_clean_mask;
  longint last_clean_cycle = -100;
  longint acquired_cycle[line_addr_t];
  longint answered_cycle[line_addr_t];
  int unsigned executed_before;
  bit [3:0] executing;  // a cycle with an executed operation, newest in bit 0

  // AXI OPERATIONS

  covergroup access_cg;
    access_cp: coverpoint access {
      bins memory = {AccessMemory};
      bins malformed = {AccessMalformed};
      bins sync = {AccessSync};
      bins refused = {AccessSyncRefused};
      bins unmapped = {AccessUnmapped};
    }
  endgroup

  covergroup operation_cg;
    kind_cp: coverpoint kind {bins read = {0}; bins write = {1};}
    size_cp: coverpoint size {bins sizes[] = {[0 : 4]};}
    burst_cp: coverpoint burst {bins fixed = {0}; bins incr = {1}; bins wrap = {2};}
    kind_size: cross kind_cp, size_cp;
    kind_burst: cross kind_cp, burst_cp;
  endgroup

  covergroup atomic_cg;
    kind_cp: coverpoint kind {bins store = {2}; bins load = {3};}
    op_cp: coverpoint atomic_op {bins ops[] = {[0 : 7]};}
    endian_cp: coverpoint big_endian {bins little = {0}; bins big = {1};}
    size_cp: coverpoint size {bins sizes[] = {[0 : 3]};}
    kind_op_endian_size: cross kind_cp, op_cp, endian_cp, size_cp;
  endgroup

  // AtomicSwap and AtomicCompare have no endianness
  covergroup compare_cg;
    swap_cp: coverpoint size iff (kind == 4) {bins sizes[] = {[0 : 3]};}
    compare_cp: coverpoint compare_code iff (kind == 5) {
      bins bytes_2_lower = {10};
      bins bytes_2_upper = {11};
      bins bytes_4_lower = {20};
      bins bytes_4_upper = {21};
      bins bytes_8_lower = {30};
      bins bytes_8_upper = {31};
      bins bytes_16_lower = {40};
      bins bytes_16_upper = {41};
      bins bytes_32_two_beats_incr = {50};
      bins bytes_32_two_beats_wrap = {51};
    }
  endgroup

  // COHERENCE

  covergroup snoop_cg;
    answer_cp: coverpoint snoop_code {
      bins invalidate_rsp_i = {int'(SnpInvalidate) * 8 + int'(AckRspI)};
      bins invalidate_rsp_i_data = {int'(SnpInvalidate) * 8 + int'(AckRspIData)};
      bins shared_rsp_i = {int'(SnpShared) * 8 + int'(AckRspI)};
      bins shared_rsp_s = {int'(SnpShared) * 8 + int'(AckRspS)};
      bins shared_rsp_s_data = {int'(SnpShared) * 8 + int'(AckRspSData)};
    }
    record_cp: coverpoint record_code {
      bins invalidate_not_held = {int'(SnpInvalidate) * 4 + int'(HomeNone)};
      bins invalidate_owner = {int'(SnpInvalidate) * 4 + int'(HomeOwner)};
      bins invalidate_sharer = {int'(SnpInvalidate) * 4 + int'(HomeSharer)};
      bins shared_not_held = {int'(SnpShared) * 4 + int'(HomeNone)};
      bins shared_owner = {int'(SnpShared) * 4 + int'(HomeOwner)};
      bins shared_sharer = {int'(SnpShared) * 4 + int'(HomeSharer)};
    }
  endgroup

  covergroup memory_race_cg;
    race_cp: coverpoint race {
      bins snoop_between_queued_ops = {RaceSnoopBetweenQueuedOps};
      bins snoop_crossed_eviction = {RaceSnoopCrossedEviction};
      bins write_clean_crossed_snoop = {RaceWriteCleanCrossedSnoop};
      bins compare_two_beat_meets_write = {RaceCompareTwoBeatMeetsWrite};
    }
  endgroup

  covergroup design_review_cg;
    review_cp: coverpoint review {
      bins dr01_dirty_eviction_in_acquire = {ReviewDirtyEvictionInAcquire};
      bins dr02_partial_write_cleans_one_line = {ReviewPartialWriteCleansOneLine};
      bins dr03_write_clean_after_req_stall = {ReviewWriteCleanAfterReqStall};
      bins dr04_reacquire_of_evicted_line = {ReviewReacquireOfEvictedLine};
      bins dr06_acquire_of_shared_line = {ReviewAcquireOfSharedLine};
      bins dr07_snoop_parked_on_queued_ops = {ReviewSnoopParkedOnQueuedOps};
      bins dr08_same_word_atomics_in_flight = {ReviewSameWordAtomicsInFlight};
      bins dr13_tracker_reused_before_comp_ack = {ReviewTrackerReusedBeforeCompAck};
      bins dr20_burst_to_missing_line = {ReviewBurstToMissingLine};
      bins dr21_snoop_during_ack_stall = {ReviewSnoopDuringAckStall};
      bins dr22_fill_with_replays = {ReviewFillWithReplays};
      bins dr23_acquire_after_snoop_answer = {ReviewAcquireAfterSnoopAnswer};
      bins dr24_eviction_under_hits = {ReviewEvictionUnderHits};
      bins dr51_operation_waits_during_snoops = {ReviewOperationWaitsDuringSnoops};
    }
  endgroup

  function new();
    access_cg = new();
    operation_cg = new();
    atomic_cg = new();
    compare_cg = new();
    snoop_cg = new();
    memory_race_cg = new();
    design_review_cg = new();
  endfunction

  function void hit_race(bfa_memory_race_e name);
    race = int'(name);
    memory_race_cg.sample();
  endfunction

  function void hit_review(bfa_review_case_e name);
    review = int'(name);
    design_review_cg.sample();
  endfunction

  // TRANSACTIONS

  virtual function void completed(bfa_axi_txn txn);
    size   = int'(txn.size);
    burst  = int'(txn.burst);
    access = txn.access;
    if (!txn.write) kind = 0;
    else if (!txn.is_atomic()) kind = 1;
    else if (txn.atop[5:4] == AtopStore) kind = 2;
    else if (txn.atop[5:4] == AtopLoad) kind = 3;
    else if (txn.atop == AtopSwap) kind = 4;
    else kind = 5;
    access_cg.sample();
    if (txn.access != AccessMemory) return;

    case (kind)
      0, 1: operation_cg.sample();
      2, 3: begin
        atomic_op  = int'(txn.atop[2:0]);
        big_endian = int'(txn.atop[3]);
        atomic_cg.sample();
      end
      default: begin
        if (txn.len == 1) compare_code = 50 + int'(txn.addr[4]);
        else compare_code = 10 * size + int'(txn.burst == BurstWrap);
        compare_cg.sample();
      end
    endcase
    note_span(txn);
    if (kind == 1) note_burst(txn);
  endfunction

  // The first two beats of a write burst on one line, their data taken in consecutive cycles,
  // and the line acquired while the burst was open
  function void note_burst(bfa_axi_txn txn);
    bit [AddrWidth-1:0] beat_bytes = AddrWidth'(1) << txn.size;
    bit [AddrWidth-1:0] second = (txn.addr & ~(beat_bytes - 1)) + beat_bytes;
    line_addr_t line = txn.addr[AddrWidth-1:LineOffsetWidth];
    if (txn.len == 0 || txn.burst != BurstIncr || txn.data_cycle.size() < 2) return;
    if (second[AddrWidth-1:LineOffsetWidth] != line || txn.data_cycle[1] != txn.data_cycle[0] + 1)
      return;
    if (txn.data_cycle[0] < txn.addr_cycle || !acquired_cycle.exists(line)) return;
    if (acquired_cycle[line] >= txn.addr_cycle && acquired_cycle[line] <= txn.b_cycle)
      hit_review(ReviewBurstToMissingLine);
  endfunction

  // Two transactions are in flight together when their address phase and last response overlap
  function void note_span(bfa_axi_txn txn);
    bfa_coverage_span span = new();
    span.line = txn.addr[AddrWidth-1:LineOffsetWidth];
    span.word = txn.addr[AddrWidth-1:4];
    span.compare_two_beat = kind == 5 && txn.len == 1;
    span.plain_write = kind == 1;
    span.atomic = kind >= 2;
    span.first = txn.addr_cycle;
    span.last = txn.b_cycle;
    foreach (txn.r_cycle[beat]) if (txn.r_cycle[beat] > span.last) span.last = txn.r_cycle[beat];

    foreach (spans[index]) begin
      bfa_coverage_span other = spans[index];
      if (other.line != span.line || other.last < span.first || span.last < other.first) continue;
      if (span.compare_two_beat && other.plain_write || span.plain_write && other.compare_two_beat)
        hit_race(RaceCompareTwoBeatMeetsWrite);
      if (span.atomic && other.atomic && span.word == other.word)
        hit_review(ReviewSameWordAtomicsInFlight);
    end
    spans.push_back(span);
    if (spans.size() > RecentSpans) void'(spans.pop_front());
  endfunction

  // HOME SIDE

  // Called by the home model in every cycle out of reset, before it handles the handshakes
  function void sample_home(bfa_home source);
    home = source;
    executing = {executing[2:0], home.model.executed_count != executed_before};
    executed_before = home.model.executed_count;
    if (home.vif.snp_valid && home.vif.ack_valid && !home.vif.ack_ready)
      hit_review(ReviewSnoopDuringAckStall);
    if (home.vif.rsp_valid && home.vif.rsp_ready && home.answer_presented != null)
      sample_fill(home.answer_presented.line);
    if (!home.vif.req_valid) return;
    if (!home.vif.req_ready) begin
      req_stalled_cycle = home.cycle;
      return;
    end
    if (home.vif.req.kind == CohAcquireUnique) sample_acquire(home.vif.req);
    else sample_write_clean(home.vif.req);
  endfunction

  // A fill whose first operation is followed by at least two replays of the same entry
  function void sample_fill(line_addr_t line);
    bfa_line_record record;
    if (!home.model.lines.exists(line)) return;
    record = home.model.lines[line];
    if (record.ops.size() - record.executed >= ReplayDepth) hit_review(ReviewFillWithReplays);
  endfunction

  function void sample_acquire(bfa_coh_req_t message);
    line_addr_t line = message.line;
    acquired_cycle[line] = home.cycle;
    if (message.evict_valid && executing == '1) hit_review(ReviewEvictionUnderHits);
    if (answered_cycle.exists(line) && home.cycle - answered_cycle[line] <= AnswerWindow)
      hit_review(ReviewAcquireAfterSnoopAnswer);
    if (message.evict_valid && message.evict_dirty) hit_review(ReviewDirtyEvictionInAcquire);
    if (message.evict_valid) begin
      if (home.snoop_of_line.exists(
              message.evict_line
          ) && home.snoop_of_line[message.evict_line].awaits_eviction)
        hit_race(RaceSnoopCrossedEviction);
      evicted_cycle[message.evict_line] = home.cycle;
    end
    if (evicted_cycle.exists(line) && home.cycle - evicted_cycle[line] <= ReacquireWindow)
      hit_review(ReviewReacquireOfEvictedLine);
    if (home.record(line) == HomeSharer) hit_review(ReviewAcquireOfSharedLine);
    if (parked_cycle.exists(line)) begin
      if (home.cycle - parked_cycle[line] <= ReacquireWindow) begin
        hit_race(RaceSnoopBetweenQueuedOps);
        hit_review(ReviewSnoopParkedOnQueuedOps);
      end
      parked_cycle.delete(line);
    end
    foreach (home.open_acquire[open_line])
    if (open_line != line && home.open_acquire[open_line].tracker == message.tracker)
      hit_review(ReviewTrackerReusedBeforeCompAck);
  endfunction

  function void sample_write_clean(bfa_coh_req_t message);
    if (home.record(message.line) != HomeOwner || home.snoop_of_line.exists(message.line))
      hit_race(RaceWriteCleanCrossedSnoop);
    if (req_stalled_cycle == home.cycle - 1) hit_review(ReviewWriteCleanAfterReqStall);
    if (message.line == last_clean_line && home.cycle - last_clean_cycle <= 4 &&
        message.mask != '1 && (message.mask & last_clean_mask) == '0)
      hit_review(ReviewPartialWriteCleansOneLine);
    last_clean_line  = message.line;
    last_clean_mask  = message.mask;
    last_clean_cycle = home.cycle;
  endfunction

  // Called by the home model when a snoop response arrives, before it acts on it
  function void sample_snoop(bfa_home_snoop snoop, bfa_ack_e answer);
    snoop_code  = int'(snoop.kind) * 8 + int'(answer);
    record_code = int'(snoop.kind) * 4 + int'(snoop.record);
    snoop_cg.sample();

    // An owner that answers RSP_I has picked the line as victim, and its eviction is still on req
    if (answer == AckRspI && snoop.record == HomeOwner) hit_race(RaceSnoopCrossedEviction);

    // The line's queued operations go on after a new ACQUIRE_UNIQUE, seen in sample_acquire
    if (answer inside {AckRspIData, AckRspSData} && snoop.ops_waiting)
      parked_cycle[snoop.line] = snoop.cycle;

    // Operations waited behind the snoop, so the line's next ACQUIRE_UNIQUE follows the answer
    if (snoop.ops_waiting) answered_cycle[snoop.line] = home.cycle;
  endfunction
endclass
