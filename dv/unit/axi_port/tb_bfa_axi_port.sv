// Self-checking testbench of one AXI5 port adapter with a memory and sync model.

module tb_bfa_axi_port
  import bfa_pkg::*;
#(
    parameter int unsigned ResponseSlots = BfaDefaultCfg.resp_slots,
    parameter int unsigned NumThreads    = BfaDefaultCfg.num_threads,
    parameter int unsigned PeerThreads   = 0
);

  // The bench processes keep their own state in blocking assignments
  /* verilator lint_off BLKSEQ */

  // TRANSACTIONS
  // Lint does not follow the uses of class members, and the classes are the
  // bench's own, so they stay in this file.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */

  // One AXI transaction as the manager sends it, with what the bench expects back
  class txn_c;
    int unsigned number;
    bit write;
    bit [7:0] id;
    bit [43:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit [5:0] atop;
    bit [6:0] user;

    bit [127:0] wdata[$];
    bit [15:0] wstrb[$];
    int w_stamp[$];  // arrival stamp seen at each W handshake
    int aw_cycle;
    int w_cycle;  // last W handshake
    int ar_cycle;
    bit [15:0] ar_stamp;

    bit [1:0] bresp;
    bit [1:0] rresp;
    int unsigned rbeats;
    bit [127:0] rdata[];
    bit [15:0] rmask[];
    bit rknown[];
    int unsigned rseen;
    bit bseen;

    bit sync;  // a command the sync units see
    bit forward;  // a bit-15 command, for a lock of the peer die
    bit fwd_read;  // a bit-15 status read, answered by the link
    bit ar_link_down;  // AR handshake in a cycle with the link down
    int take_cycle;  // the link took the bit-15 read
    bit link_zero;  // answered zero at the port because the link went down
    int zero_cycle;
    bit zero_met_answer;  // a link answer for this port came in zero_cycle
    int alloc_cycle;  // slot allocation of a bit-15 read
    bit sync_error;
    int done_cycle;
    bit exact_b;  // B must leave exactly one cycle after done
    bit status;
    bit event_expected;
    bit [2:0] event_class;
    bit [3:0] event_code;
  endclass

  // A memory operation the port must send, in order
  class expected_op_c;
    txn_c        txn;
    int          beat;  // R beat it answers, or -1
    int          stamp_beat;  // W beat that completes it, or -1
    bit          returns;  // response data goes to an R beat
    bfa_mem_op_t op;
  endclass

  class pending_resp_c;
    bfa_mem_resp_t resp;
    int            due;
  endclass

  class pending_done_c;
    bfa_sync_done_t done;
    txn_c           txn;
    int             due;
  endclass

  class pending_read_c;
    txn_c                            txn;
    logic        [RespSlotWidth-1:0] slot;
    bit                              error;
    bfa_status_t                     word;
    int                              due;
  endclass

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bfa_cfg_t bench_cfg();
    bfa_cfg_t cfg;
    cfg = BfaDefaultCfg;
    cfg.resp_slots = ResponseSlots;
    cfg.num_threads = NumThreads;
    cfg.peer_threads = PeerThreads;
    cfg.fwd_depth = (PeerThreads != 0) ? 8 : 0;
    return cfg;
  endfunction

  localparam bfa_cfg_t Cfg = bench_cfg();
  localparam bit PeerEnabled = PeerThreads != 0;
  localparam int unsigned PortIndex = 2;
  localparam int unsigned Seed = 1;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned ChecksMin = 20000;
  localparam int unsigned RandomTransactions = 3000;

  localparam logic [43:0] AtomicBase = Cfg.atomic_base;
  localparam logic [43:0] SyncBase = Cfg.sync_base;
  localparam logic [43:0] OutsideBase = 44'h000_2000_0000;

  // CLOCK, RESET AND COUNTERS

  logic clk;
  logic rst_n;
  logic release_next;  // rst_n rises at the coming edge
  int cycle;
  logic [StampWidth-1:0] stamp;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp <= '0;
    end else begin
      stamp <= stamp + 1'b1;
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog expired after %0d cycles", WatchdogCycles);
    $finish;
  end

  int unsigned checks;
  int unsigned failures;

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) begin
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // Counts a check; messages are only formatted for failures
  function automatic bit tally(bit condition);
    checks++;
    return condition;
  endfunction

  function automatic void check(bit condition, string what);
    if (!tally(condition)) begin
      fail(what);
    end
  endfunction

  // DEVICE UNDER TEST

  bfa_axi_req_t                             axi_req;
  bfa_axi_rsp_t                             axi_rsp;
  logic                                     mem_valid;
  logic                                     mem_ready;
  bfa_mem_req_t                             mem_req;
  logic                                     mem_resp_valid;
  bfa_mem_resp_t                            mem_resp;
  logic                                     sync_valid;
  logic                                     sync_ready;
  bfa_sync_cmd_t                            sync_cmd;
  logic               [SyncDoneSources-1:0] done_valid;
  bfa_sync_done_t     [SyncDoneSources-1:0] done;
  logic               [                6:0] status_thread;
  bfa_status_t                              status_word;
  logic                                     fwd_read_valid;
  logic                                     fwd_read_ready;
  logic               [  ThreadIdWidth-1:0] fwd_read_thread;
  logic               [  RespSlotWidth-1:0] fwd_read_slot;
  logic               [     StampWidth-1:0] fwd_read_stamp;
  logic                                     fwd_read_done_valid;
  bfa_fwd_read_done_t                       fwd_read_done;
  logic                                     link_up;
  logic                                     error_valid;
  bfa_err_event_t                           error_event;

  bfa_axi_port #(
      .Cfg      (Cfg),
      .PortIndex(PortIndex),
      .axi_req_t(bfa_axi_req_t),
      .axi_rsp_t(bfa_axi_rsp_t)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .arrival_stamp_i      (stamp),
      .axi_req_i            (axi_req),
      .axi_rsp_o            (axi_rsp),
      .mem_valid_o          (mem_valid),
      .mem_ready_i          (mem_ready),
      .mem_req_o            (mem_req),
      .mem_resp_valid_i     (mem_resp_valid),
      .mem_resp_i           (mem_resp),
      .sync_valid_o         (sync_valid),
      .sync_ready_i         (sync_ready),
      .sync_cmd_o           (sync_cmd),
      .sync_done_valid_i    (done_valid),
      .sync_done_i          (done),
      .status_thread_o      (status_thread),
      .status_word_i        (status_word),
      .fwd_read_valid_o     (fwd_read_valid),
      .fwd_read_ready_i     (fwd_read_ready),
      .fwd_read_thread_o    (fwd_read_thread),
      .fwd_read_slot_o      (fwd_read_slot),
      .fwd_read_stamp_o     (fwd_read_stamp),
      .fwd_read_done_valid_i(fwd_read_done_valid),
      .fwd_read_done_i      (fwd_read_done),
      .link_up_i            (link_up),
      .error_valid_o        (error_valid),
      .error_o              (error_event)
  );

  function automatic bfa_status_t status_of(logic [6:0] thread);
    /* verilator no_inline_task */
    return bfa_status_t'({thread, 1'b1, ~thread, 2'b10, thread, 1'b0, thread});
  endfunction

  // Threads past num_threads read zero
  function automatic bfa_status_t local_status(logic [6:0] thread);
    return (32'(thread) < NumThreads) ? status_of(thread) : '0;
  endfunction

  assign status_word = local_status(status_thread);

  // KNOBS
  int unsigned aw_gap = 30;  // percent of cycles a channel stays idle
  int unsigned w_gap = 30;
  int unsigned ar_gap = 30;
  int unsigned b_stall = 30;
  int unsigned r_stall = 30;
  int unsigned mem_stall = 20;
  int unsigned sync_stall = 30;
  int unsigned resp_delay_max = 20;
  int unsigned done_delay_max = 6;
  int unsigned link_delay_max = 40;  // answers of the link, commands and reads
  int unsigned fwd_stall = 30;
  int unsigned link_up_min = 10;  // cycles between outages
  int unsigned link_up_max = 200;
  int unsigned link_down_max = 30;
  int unsigned link_flicker = 20;  // percent of up and down periods cut to 1 to 3 cycles
  int          outage_start;  // first cycle of an outage that a sequence asks for
  int          read_budget;  // reads the link takes before it stalls, when not negative
  int          read_answer_delay = -1;  // fixed delay of the link's read answers when not negative
  bit          b_always_ready;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  int unsigned         BurstLengths         [  9] = '{1, 2, 3, 4, 8, 16, 17, 64, 256};

  // BENCH STATE
  txn_c                aw_queue             [  $];
  txn_c                w_queue              [  $];
  txn_c                ar_queue             [  $];
  txn_c                write_order          [256]                                              [$];
  txn_c                read_order           [256]                                              [$];
  expected_op_c        write_ops            [  $];
  expected_op_c        read_ops             [  $];
  txn_c                sync_expected        [  $];
  txn_c                events_expected      [  $];
  pending_resp_c       responses            [  $];
  pending_done_c       lock_done            [  $];
  pending_done_c       barrier_done         [  $];
  pending_done_c       link_done            [  $];
  txn_c                fwd_reads            [  $];  // bit-15 status reads in AR order
  pending_read_c       read_answers         [  $];
  int unsigned         forwarded_commands;
  int unsigned         forwarded_reads;
  txn_c                fwd_allocations      [  $];
  txn_c                zero_reads           [  $];
  int unsigned         link_outages;
  int unsigned         zero_count;
  int unsigned         zero_after_alloc;
  int unsigned         zero_at_alloc;
  int unsigned         zero_before_alloc;
  int unsigned         zero_behind_answer;
  int unsigned         zero_together;
  int unsigned         taken_after_down;
  int unsigned         failed_reads;
  int unsigned         refused_peer_arrives;
  logic          [7:0] memory               [logic                                     [43:0]];
  int unsigned         open_txns;
  int unsigned         txn_count;
  int unsigned         reset_transfers;
  bit                  atomic_reserved      [256];  // handed out, not yet issued

  // REFERENCE

  function automatic logic [7:0] memory_byte(logic [43:0] address);
    if (memory.exists(address)) begin
      return memory[address];
    end
    return address[7:0] ^ address[15:8] ^ 8'h5A;
  endfunction

  function automatic logic [15:0] lane_mask(int unsigned first, int unsigned bytes);
    /* verilator no_inline_task */
    logic [15:0] mask;
    mask = '0;
    for (int unsigned lane = 0; lane < 16; lane++) begin
      if (lane >= first && lane < first + bytes) begin
        mask[lane] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic logic [127:0] byte_mask(logic [15:0] strobes);
    /* verilator no_inline_task */
    logic [127:0] mask;
    for (int lane = 0; lane < 16; lane++) begin
      mask[lane*8+:8] = {8{strobes[lane]}};
    end
    return mask;
  endfunction

  // Address and lanes of beat n by the burst equations of the AXI specification
  function automatic void beat_of(txn_c t, int n, output logic [43:0] address,
                                  output logic [15:0] lanes);
    /* verilator no_inline_task */
    longint unsigned start, number_bytes, aligned, total, boundary, current, lower, upper;
    start        = 64'(t.addr);
    number_bytes = 64'(1) << t.size;
    aligned      = (start / number_bytes) * number_bytes;
    if (t.burst == BurstFixed || n == 0) begin
      current = start;
    end else if (t.burst == BurstIncr) begin
      current = aligned + 64'(n) * number_bytes;
    end else begin
      total    = number_bytes * (64'(t.len) + 1);
      boundary = (start / total) * total;
      current  = start + 64'(n) * number_bytes;
      if (current >= boundary + total) begin
        current = current - total;
      end
    end
    lower = current % 16;
    if (t.burst == BurstFixed || n == 0) begin
      upper = aligned + number_bytes - 1 - (start / 16) * 16;
    end else begin
      upper = lower + number_bytes - 1;
    end
    lanes = '0;
    for (int lane = 0; lane < 16; lane++) begin
      if (64'(lane) >= lower && 64'(lane) <= upper) begin
        lanes[lane] = 1'b1;
      end
    end
    address = 44'(current);
  endfunction

  function automatic bit burst_legal(txn_c t);
    /* verilator no_inline_task */
    if (t.size > 4 || t.burst == 2'b11) return 0;
    if (t.burst == BurstWrap) begin
      if (!(t.len inside {8'd1, 8'd3, 8'd7, 8'd15})) return 0;
      if ((64'(t.addr) % (64'(1) << t.size)) != 0) return 0;
    end
    return 1;
  endfunction

  // Expected outcome of a write, and its memory operations
  function automatic void plan_write(txn_c t);
    bit in_atomic, in_sync, is_atomic, returns, store, load, swap, compare;
    int unsigned outbound, value;
    longint unsigned address;
    expected_op_c e;

    address          = 64'(t.addr);
    in_atomic        = t.addr >= AtomicBase && t.addr < AtomicBase + Cfg.atomic_size;
    in_sync          = t.addr >= SyncBase && t.addr < SyncBase + Cfg.sync_size;
    is_atomic        = t.atop[5:4] != 2'b00;
    store            = t.atop[5:4] == 2'b01;
    load             = t.atop[5:4] == 2'b10;
    swap             = t.atop == 6'b110000;
    compare          = t.atop == 6'b110001;
    returns          = load || swap || compare;

    t.bresp          = RespOkay;
    t.rresp          = RespOkay;
    t.rbeats         = returns ? 1 : 0;
    t.event_expected = 1'b0;
    t.event_class    = ErrClassAccess;

    if (!in_atomic && !in_sync) begin
      t.bresp = RespDecerr;
      t.event_class = ErrClassDecode;
      t.event_code = 4'd1;
    end else if (is_atomic) begin
      t.bresp = RespSlverr;
      if (in_sync) begin
        t.event_code = 4'd6;
      end else if (!(store || load || swap || compare)) begin
        t.event_code = 4'd5;
      end else if (compare) begin
        outbound = (32'd1 << t.size) * (32'(t.len) + 1);
        value = outbound / 2;
        if (!((t.len == 0 && t.size inside {[3'd1 : 3'd4]}) || (t.len == 1 && t.size == 4))) begin
          t.event_code = 4'd2;
        end else if (address % 64'(value) != 0) begin
          t.event_code = 4'd3;
        end else if (t.burst != ((address % 64'(outbound) == 0) ? BurstIncr : BurstWrap)) begin
          t.event_code = 4'd4;
        end else begin
          t.bresp = RespOkay;
        end
      end else if (t.len != 0 || t.size > 3) begin
        t.event_code = 4'd2;
      end else if (address % (64'(1) << t.size) != 0) begin
        t.event_code = 4'd3;
      end else if (t.burst != BurstIncr) begin
        t.event_code = 4'd4;
      end else begin
        t.bresp = RespOkay;
      end
    end else if (in_sync) begin
      if (t.len == 0 && t.size == 4 && t.addr[3:0] == 0 && t.addr[14:12] != 3'd7 &&
          (t.addr[15] == 0 || (PeerEnabled && t.addr[14:12] != 3'd3)) && t.wstrb[0] == 16'hFFFF) begin
        t.sync = 1'b1;
        t.forward = t.addr[15];
        t.sync_error = chance(20);
        t.bresp = t.sync_error ? RespSlverr : RespOkay;
      end else begin
        t.bresp = RespSlverr;
        t.event_code = 4'd7;
        if (PeerEnabled && t.addr[15] && t.addr[14:12] == 3'd3) begin
          refused_peer_arrives++;
        end
      end
    end else if (!burst_legal(t)) begin
      t.bresp = RespSlverr;
      t.event_code = 4'd1;
    end

    t.event_expected = t.bresp != RespOkay && !t.sync;
    // A failed atomic returns AWLEN + 1 zero beats, half that rounded up for AtomicCompare
    if (returns) begin
      if (t.bresp != RespOkay) t.rbeats = compare ? (32'(t.len) + 2) / 2 : 32'(t.len) + 1;
      t.rresp  = t.bresp;
      t.rdata  = new[t.rbeats];
      t.rmask  = new[t.rbeats];
      t.rknown = new[t.rbeats];
      for (int n = 0; n < t.rbeats; n++) begin
        t.rmask[n]  = 16'hFFFF;
        t.rknown[n] = t.bresp != RespOkay;
      end
    end
    if (t.bresp != RespOkay || t.sync) begin
      return;
    end

    // Operations
    if (!is_atomic) begin
      for (int n = 0; n <= int'(t.len); n++) begin
        logic [43:0] beat_address;
        logic [15:0] lanes;
        beat_of(t, n, beat_address, lanes);
        e = new;
        e.txn = t;
        e.beat = -1;
        e.stamp_beat = n;
        e.op = '0;
        e.op.kind = MemWrite;
        e.op.size = t.size;
        e.op.line = beat_address[43:6];
        e.op.word = beat_address[5:4];
        e.op.offset = beat_address[3:0];
        e.op.strb = lanes & t.wstrb[n];
        e.op.data = t.wdata[n] & byte_mask(e.op.strb);
        write_ops.push_back(e);
      end
    end else begin
      e = new;
      e.txn = t;
      e.beat = returns ? 0 : -1;
      e.returns = returns;
      e.stamp_beat = int'(t.len);
      e.op = '0;
      e.op.line = t.addr[43:6];
      e.op.word = t.addr[5:4];
      e.op.offset = t.addr[3:0];
      if (compare) begin
        value = (32'd1 << t.size) * (32'(t.len) + 1) / 2;
        e.op.kind = MemAtomicCompare;
        e.op.size = 3'($clog2(value));
        e.op.strb = lane_mask(32'(t.addr[3:0]), value);
        if (t.len == 1) begin
          e.op.compare = t.wdata[0];
          e.op.data = t.wdata[1];
        end else begin
          // Compare value at AWADDR, swap value in the other half
          logic [127:0] swap_lanes;
          int unsigned first, swap_first;
          first = 32'(t.addr[3:0]);
          swap_first = (address % 64'(2 * value) == 0) ? first + value : first - value;
          swap_lanes = '0;
          for (int unsigned b = 0; b < value; b++) begin
            swap_lanes[(first+b)*8+:8] = t.wdata[0][(swap_first+b)*8+:8];
          end
          e.op.compare = t.wdata[0] & byte_mask(e.op.strb);
          e.op.data = swap_lanes;
        end
      end else begin
        e.op.kind = swap ? MemAtomicSwap : (store ? MemAtomicStore : MemAtomicLoad);
        e.op.atomic_op = (swap ? AtomicAdd : bfa_atomic_op_e'(t.atop[2:0]));
        e.op.big_endian = swap ? 1'b0 : t.atop[3];
        e.op.size = t.size;
        e.op.strb = lane_mask(32'(t.addr[3:0]), 32'd1 << t.size);
        e.op.data = t.wdata[0] & byte_mask(e.op.strb);
      end
      write_ops.push_back(e);
    end
  endfunction

  function automatic void plan_read(txn_c t);
    bit in_atomic, in_sync;
    expected_op_c e;

    in_atomic = t.addr >= AtomicBase && t.addr < AtomicBase + Cfg.atomic_size;
    in_sync = t.addr >= SyncBase && t.addr < SyncBase + Cfg.sync_size;
    t.rbeats = 32'(t.len) + 1;
    t.rdata = new[t.rbeats];
    t.rmask = new[t.rbeats];
    t.rknown = new[t.rbeats];
    t.rresp = RespOkay;
    t.event_class = ErrClassAccess;

    if (!in_atomic && !in_sync) begin
      t.rresp = RespDecerr;
      t.event_class = ErrClassDecode;
      t.event_code = 4'd0;
    end else if (in_sync) begin
      if (t.len == 0 && t.size inside {3'd2, 3'd3, 3'd4}) begin
        t.status   = 1'b1;
        t.rmask[0] = 16'hFFFF;
        if (PeerEnabled && t.addr[15] && 32'(t.user) < NumThreads) begin
          // Word and response come with the link's answer
          t.fwd_read  = 1'b1;
          t.rknown[0] = 1'b0;
        end else begin
          t.rknown[0] = 1'b1;
          t.rdata[0]  = {4{local_status(t.user)}};
        end
      end else begin
        t.rresp = RespSlverr;
        t.event_code = 4'd8;
      end
    end else if (!burst_legal(t)) begin
      t.rresp = RespSlverr;
      t.event_code = 4'd1;
    end
    t.event_expected = t.rresp != RespOkay;
    if (t.rresp != RespOkay) begin
      for (int n = 0; n < t.rbeats; n++) begin
        t.rknown[n] = 1'b1;
        t.rmask[n]  = 16'hFFFF;
        t.rdata[n]  = '0;
      end
    end
    if (t.rresp != RespOkay || t.status) begin
      return;
    end

    for (int n = 0; n <= int'(t.len); n++) begin
      logic [43:0] beat_address;
      logic [15:0] lanes;
      beat_of(t, n, beat_address, lanes);
      e = new;
      e.txn = t;
      e.beat = n;
      e.returns = 1'b1;
      e.stamp_beat = -1;
      e.op = '0;
      e.op.kind = MemRead;
      e.op.size = t.size;
      e.op.line = beat_address[43:6];
      e.op.word = beat_address[5:4];
      e.op.offset = beat_address[3:0];
      e.op.strb = lanes;
      read_ops.push_back(e);
    end
  endfunction

  // Queue a transaction at the manager
  function automatic void issue(txn_c t);
    atomic_reserved[t.id] = 1'b0;
    t.number = txn_count++;
    open_txns++;
    if (t.write) begin
      plan_write(t);
      aw_queue.push_back(t);
      w_queue.push_back(t);
      write_order[t.id].push_back(t);
      if (t.rbeats != 0) begin
        read_order[t.id].push_back(t);
      end
      if (t.sync) begin
        sync_expected.push_back(t);
      end
    end else begin
      plan_read(t);
      ar_queue.push_back(t);
      read_order[t.id].push_back(t);
      if (t.fwd_read) begin
        fwd_reads.push_back(t);
        fwd_allocations.push_back(t);
      end
    end
    if (t.event_expected) begin
      events_expected.push_back(t);
    end
  endfunction

  function automatic void finish_if_done(txn_c t);
    if ((!t.write || t.bseen) && t.rseen == t.rbeats) begin
      open_txns--;
    end
  endfunction

  // TRANSACTION BUILDERS

  function automatic txn_c new_txn(bit write, logic [7:0] id, logic [43:0] addr, logic [7:0] len,
                                   logic [2:0] size, logic [1:0] burst);
    /* verilator no_inline_task */
    txn_c t = new;
    t.write = write;
    t.id    = id;
    t.addr  = addr;
    t.len   = len;
    t.size  = size;
    t.burst = burst;
    t.atop  = '0;
    t.user  = 7'($urandom);
    if (write) begin
      for (int n = 0; n <= int'(len); n++) begin
        logic [43:0] unused_address;
        logic [15:0] lanes;
        t.wdata.push_back({$urandom, $urandom, $urandom, $urandom});
        if (size <= 4 && burst != 2'b11) begin
          beat_of(t, n, unused_address, lanes);
        end else begin
          lanes = '1;
        end
        t.wstrb.push_back(chance(50) ? lanes : (lanes & 16'($urandom)));
      end
    end
    return t;
  endfunction

  // A legal plain burst inside one 4 KB page of the atomic region
  function automatic txn_c random_plain(bit write, logic [7:0] id, int unsigned window);
    logic [ 2:0] size;
    logic [ 1:0] burst;
    logic [ 7:0] len;
    logic [43:0] addr;
    int unsigned bytes, page_offset;
    size  = 3'(pick(0, 4));
    bytes = 32'd1 << size;
    case (pick(
        0, 9
    ))
      0, 1: burst = BurstFixed;
      2, 3: burst = BurstWrap;
      default: burst = BurstIncr;
    endcase
    if (burst == BurstWrap) begin
      len = 8'((2 << pick(0, 3)) - 1);
    end else if (burst == BurstFixed) begin
      len = 8'(pick(0, 15));
    end else begin
      len = chance(10) ? 8'(pick(0, 255)) : 8'(pick(0, 15));
    end
    page_offset = pick(0, 4095);
    if (burst == BurstWrap) begin
      page_offset = page_offset & ~(bytes - 1);
    end else if (burst == BurstIncr) begin
      // stay inside the page
      while ((page_offset & ~(bytes - 1)) + (32'(len) + 1) * bytes > 4096) begin
        len = len / 2;
      end
    end
    addr = AtomicBase + 44'(pick(0, window - 1)) * 4096 + 44'(page_offset);
    return new_txn(write, id, addr, len, size, burst);
  endfunction

  function automatic txn_c atomic_txn(logic [7:0] id, logic [5:0] atop, logic [43:0] addr,
                                      logic [2:0] size, logic [7:0] len, logic [1:0] burst);
    /* verilator no_inline_task */
    txn_c t = new_txn(1'b1, id, addr, len, size, burst);
    t.atop = atop;
    return t;
  endfunction

  // AtomicCompare of the given outbound size, compare value at AWADDR
  function automatic txn_c compare_txn(logic [7:0] id, int unsigned outbound, bit upper_half,
                                       int unsigned window);
    /* verilator no_inline_task */
    logic [43:0] addr;
    int unsigned value, offset;
    value  = outbound / 2;
    offset = pick(0, 4095) & ~(outbound - 1);
    addr   = AtomicBase + 44'(pick(0, window - 1)) * 4096 + 44'(offset);
    if (upper_half) begin
      addr = addr + 44'(value);
    end
    if (outbound == 32) begin
      return atomic_txn(id, 6'b110001, addr, 3'd4, 8'd1, upper_half ? BurstWrap : BurstIncr);
    end
    return atomic_txn(
        id, 6'b110001, addr, 3'($clog2(outbound)), 8'd0, upper_half ? BurstWrap : BurstIncr
    );
  endfunction

  function automatic txn_c sync_txn(logic [7:0] id, bit legal);
    /* verilator no_inline_task */
    logic [43:0] addr;
    txn_c t;
    addr = SyncBase + 44'({PeerEnabled && chance(50), 3'(pick(0, 6)), 8'(pick(0, 255)), 4'h0});
    t = new_txn(1'b1, id, addr, 8'd0, 3'd4, BurstIncr);
    t.wstrb[0] = 16'hFFFF;
    t.wdata[0][66:64] = 3'($urandom);
    if (!legal) begin
      case (pick(
          0, 4
      ))
        0: t.wstrb[0] = 16'h7FFF;
        1: t.addr[15:12] = 4'(pick(7, 15));
        2: t.addr[3:0] = 4'(pick(1, 15));
        3: begin
          t.size = 3'd3;
          t.addr[3:0] = 4'h0;
        end
        default: begin
          t.len = 8'd1;
          t.wdata.push_back({4{$urandom}});
          t.wstrb.push_back(16'hFFFF);
        end
      endcase
    end
    return t;
  endfunction

  // An ID with nothing outstanding, as AXI asks of atomics
  function automatic logic [7:0] free_atomic_id();
    int unsigned start;
    start = pick(0, 126);
    for (int unsigned step = 0; step < 127; step++) begin
      logic [7:0] id;
      id = 8'h80 + 8'((start + step) % 127);
      if (write_order[id].size() == 0 && read_order[id].size() == 0 && !atomic_reserved[id]) begin
        atomic_reserved[id] = 1'b1;
        return id;
      end
    end
    return 8'hFF;
  endfunction

  // MANAGER DRIVERS

  txn_c aw_current, w_current, ar_current;
  int w_beat;

  // A manager drops its requests in reset, but for the one that waits for the first edge
  always @(posedge clk) begin
    bit go;
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      aw_current.aw_cycle = cycle;
      aw_current = null;
      axi_req.aw_valid <= 1'b0;
    end
    if (!rst_n && !release_next) begin
      aw_current = null;
      axi_req.aw_valid <= 1'b0;
    end
    go = release_next || (rst_n && !chance(aw_gap));
    if (go && aw_current == null && aw_queue.size() != 0) begin
      aw_current = aw_queue.pop_front();
      axi_req.aw_valid <= 1'b1;
      axi_req.aw.id <= aw_current.id;
      axi_req.aw.addr <= aw_current.addr;
      axi_req.aw.len <= aw_current.len;
      axi_req.aw.size <= aw_current.size;
      axi_req.aw.burst <= aw_current.burst;
      axi_req.aw.lock <= 1'($urandom);
      axi_req.aw.cache <= 4'($urandom);
      axi_req.aw.prot <= 3'($urandom);
      axi_req.aw.qos <= 4'($urandom);
      axi_req.aw.atop <= aw_current.atop;
      axi_req.aw.user <= aw_current.user;
    end
  end

  always @(posedge clk) begin
    bit go;
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      w_current.w_cycle = cycle;
      w_current.w_stamp.push_back(int'(stamp));
      axi_req.w_valid <= 1'b0;
      w_beat++;
      if (w_beat > int'(w_current.len)) begin
        w_current = null;
      end
    end
    if (!rst_n) begin
      w_current = null;
      axi_req.w_valid <= 1'b0;
    end
    if (rst_n && w_current == null && w_queue.size() != 0) begin
      w_current = w_queue.pop_front();
      w_beat = 0;
    end
    go = rst_n && w_current != null && !(axi_req.w_valid && !axi_rsp.w_ready) && !chance(w_gap);
    if (go) begin
      axi_req.w_valid <= 1'b1;
      axi_req.w.data  <= w_current.wdata[w_beat];
      axi_req.w.strb  <= w_current.wstrb[w_beat];
      axi_req.w.last  <= w_beat == int'(w_current.len);
    end
  end

  always @(posedge clk) begin
    bit go;
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      ar_current.ar_cycle = cycle;
      ar_current.ar_stamp = stamp;
      ar_current.ar_link_down = !link_up;
      ar_current = null;
      axi_req.ar_valid <= 1'b0;
    end
    if (!rst_n && !release_next) begin
      ar_current = null;
      axi_req.ar_valid <= 1'b0;
    end
    go = release_next || (rst_n && !chance(ar_gap));
    if (go && ar_current == null && ar_queue.size() != 0) begin
      ar_current = ar_queue.pop_front();
      axi_req.ar_valid <= 1'b1;
      axi_req.ar.id <= ar_current.id;
      axi_req.ar.addr <= ar_current.addr;
      axi_req.ar.len <= ar_current.len;
      axi_req.ar.size <= ar_current.size;
      axi_req.ar.burst <= ar_current.burst;
      axi_req.ar.lock <= 1'($urandom);
      axi_req.ar.cache <= 4'($urandom);
      axi_req.ar.prot <= 3'($urandom);
      axi_req.ar.qos <= 4'($urandom);
      axi_req.ar.user <= ar_current.user;
    end
  end

  always @(posedge clk) begin
    axi_req.b_ready <= rst_n && (b_always_ready || !chance(b_stall));
    axi_req.r_ready <= rst_n && !chance(r_stall);
  end

  // RESET CHECKS
  int cycles_in_reset;
  int first_edge;  // cycle of the first edge with rst_n high

  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_in_reset++;
      check(
          !(axi_rsp.aw_ready || axi_rsp.w_ready || axi_rsp.ar_ready || axi_rsp.b_valid ||
              axi_rsp.r_valid || mem_valid || sync_valid || error_valid),
          "a READY or VALID is high in reset");
    end else if (cycle == first_edge) begin
      check(!axi_rsp.aw_ready && !axi_rsp.ar_ready, "AWREADY or ARREADY high in the first cycle");
      check(axi_req.aw_valid && axi_req.ar_valid, "first-cycle AW and AR not presented");
    end else if (cycle == first_edge + 1) begin
      check(axi_req.aw_valid && axi_rsp.aw_ready, "first-cycle AW not taken in the second cycle");
      check(axi_req.ar_valid && axi_rsp.ar_ready, "first-cycle AR not taken in the second cycle");
      reset_transfers++;
    end
  end

  // Responses owed since the last reset. A B or R beat that shows up with nothing owed
  // (a slot that came out of reset looking busy, say) fails even while READY is low.
  int unsigned b_owed;
  int unsigned r_owed;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_owed = 0;
      r_owed = 0;
    end else begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        b_owed++;
        if (axi_req.aw.atop[5:4] == 2'b10 || axi_req.aw.atop inside {6'b110000, 6'b110001}) begin
          r_owed += (axi_req.aw.atop == 6'b110001) ? (int'(axi_req.aw.len) + 2) / 2 :
              int'(axi_req.aw.len) + 1;
        end
      end
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        r_owed += int'(axi_req.ar.len) + 1;
      end
      if (axi_rsp.b_valid) begin
        check(b_owed != 0, "BVALID with no write owed since reset");
      end
      if (axi_rsp.r_valid) begin
        check(r_owed != 0, "RVALID with no read beat owed since reset");
      end
      if (axi_rsp.b_valid && axi_req.b_ready && b_owed != 0) begin
        b_owed--;
      end
      if (axi_rsp.r_valid && axi_req.r_ready && r_owed != 0) begin
        r_owed--;
      end
    end
  end

  // MEMORY MODEL

  function automatic logic [127:0] execute(bfa_mem_op_t op);
    logic [ 43:0] base;
    logic [127:0] old;
    logic [63:0] value, operand, result;
    int unsigned bytes;
    base = {op.line, op.word, 4'h0};
    for (int lane = 0; lane < 16; lane++) begin
      old[lane*8+:8] = memory_byte(base + 44'(lane));
    end
    if (op.kind == MemRead) begin
      return old;
    end
    if (op.kind == MemWrite || op.kind == MemAtomicSwap ||
        (op.kind == MemAtomicCompare && (old & byte_mask(
            op.strb
        )) == op.compare)) begin
      for (int lane = 0; lane < 16; lane++) begin
        if (op.strb[lane]) memory[base+44'(lane)] = op.data[lane*8+:8];
      end
      return old;
    end
    if (op.kind == MemAtomicCompare) begin
      return old;
    end

    // Store and load operations on up to eight bytes
    bytes   = 1 << op.size;
    value   = '0;
    operand = '0;
    for (int b = 0; b < bytes; b++) begin
      int lane;
      lane = op.big_endian ? int'(op.offset) + bytes - 1 - b : int'(op.offset) + b;
      value[b*8+:8] = old[lane*8+:8];
      operand[b*8+:8] = op.data[lane*8+:8];
    end
    if (bytes < 8) begin
      // sign extend for the signed compares
      for (int bit_index = bytes * 8; bit_index < 64; bit_index++) begin
        value[bit_index]   = value[bytes*8-1];
        operand[bit_index] = operand[bytes*8-1];
      end
    end
    case (op.atomic_op)
      AtomicAdd: result = value + operand;
      AtomicClr: result = value & ~operand;
      AtomicEor: result = value ^ operand;
      AtomicSet: result = value | operand;
      AtomicSmax: result = ($signed(value) > $signed(operand)) ? value : operand;
      AtomicSmin: result = ($signed(value) < $signed(operand)) ? value : operand;
      AtomicUmax: result = (value > operand) ? value : operand;
      default: result = (value < operand) ? value : operand;
    endcase
    if (bytes < 8 && op.atomic_op inside {AtomicUmax, AtomicUmin}) begin
      logic [63:0] low_value, low_operand;
      low_value = value & ((64'd1 << (bytes * 8)) - 1);
      low_operand = operand & ((64'd1 << (bytes * 8)) - 1);
      result = (op.atomic_op == AtomicUmax) ? ((low_value > low_operand) ? value : operand) :
                                              ((low_value < low_operand) ? value : operand);
    end
    for (int b = 0; b < bytes; b++) begin
      int lane;
      lane = op.big_endian ? int'(op.offset) + bytes - 1 - b : int'(op.offset) + b;
      memory[base+44'(lane)] = result[b*8+:8];
    end
    return old;
  endfunction

  logic [15:0] last_op_stamp;
  bit saw_op;

  always @(posedge clk) begin
    mem_ready <= rst_n && !chance(mem_stall);
  end

  always @(posedge clk) begin
    if (rst_n && mem_valid && mem_ready) begin
      expected_op_c e;
      bit write_side;
      write_side = mem_req.op.kind != MemRead;
      if (write_side ? write_ops.size() == 0 : read_ops.size() == 0) begin
        fail($sformatf("unexpected operation %p", mem_req.op));
      end else begin
        e = write_side ? write_ops.pop_front() : read_ops.pop_front();
        if (!tally(mem_req.op == e.op))
          fail($sformatf(
               "operation of transaction %0d beat %0d: got %p, expected %p",
               e.txn.number,
               e.beat,
               mem_req.op,
               e.op
               ));
        check(mem_req.tag.port == 2'(PortIndex), "operation tagged with another port");
        if (e.stamp_beat >= 0) begin
          if (!tally(mem_req.stamp == 16'(e.txn.w_stamp[e.stamp_beat] + 1)))
            fail($sformatf(
                 "operation of transaction %0d stamped %0d, W beat stamp %0d",
                 e.txn.number,
                 mem_req.stamp,
                 e.txn.w_stamp[e.stamp_beat]
                 ));
        end
        if (saw_op) begin
          check(16'(mem_req.stamp - last_op_stamp) < 16'h8000, "operation stamps go back");
        end
        check(16'(stamp - mem_req.stamp) < 16'h8000, "operation stamp ahead of time");
        saw_op = 1'b1;
        last_op_stamp = mem_req.stamp;

        begin
          pending_resp_c p;
          logic [127:0] data;
          data = execute(mem_req.op);
          if (e.returns) begin
            e.txn.rdata[e.beat]  = data;
            e.txn.rmask[e.beat]  = mem_req.op.strb;
            e.txn.rknown[e.beat] = 1'b1;
          end
          p = new;
          p.resp.tag = mem_req.tag;
          p.resp.data = data;
          p.due = cycle + pick(1, resp_delay_max);
          responses.push_back(p);
        end
      end
    end

    // One response per cycle, any that is due, and foreign ones in idle cycles
    mem_resp_valid <= 1'b0;
    mem_resp.tag   <= 8'($urandom);
    mem_resp.data  <= {$urandom, $urandom, $urandom, $urandom};
    if (rst_n) begin
      int chosen;
      chosen = -1;
      for (int index = 0; index < responses.size(); index++) begin
        if (responses[index].due <= cycle && (chosen < 0 || chance(30))) begin
          chosen = index;
        end
      end
      if (chosen >= 0) begin
        mem_resp_valid <= 1'b1;
        mem_resp <= responses[chosen].resp;
        responses.delete(chosen);
      end else if (chance(10)) begin
        bfa_mem_resp_t foreign;
        foreign.tag = 8'($urandom);
        foreign.data = {$urandom, $urandom, $urandom, $urandom};
        foreign.tag.port = 2'(PortIndex + pick(1, 3));
        mem_resp_valid <= 1'b1;
        mem_resp <= foreign;
      end
    end
  end

  // SYNC MODEL
  bit sync_hold;

  always @(posedge clk) begin
    sync_ready <= rst_n && !chance(sync_stall);
  end

  always @(posedge clk) begin
    if (rst_n && sync_valid) begin
      if (!sync_hold) begin
        if (sync_expected.size() == 0) begin
          check(0, "unexpected sync command");
        end else begin
          txn_c t;
          t = sync_expected[0];
          if (!tally(cycle == (t.aw_cycle > t.w_cycle ? t.aw_cycle : t.w_cycle) + 1))
            fail($sformatf(
                 "sync command of transaction %0d in cycle %0d, handshakes %0d and %0d",
                 t.number,
                 cycle,
                 t.aw_cycle,
                 t.w_cycle
                 ));
        end
      end
      sync_hold <= !sync_ready;
      if (sync_ready && sync_expected.size() != 0) begin
        txn_c t;
        pending_done_c p;
        t = sync_expected.pop_front();
        check(sync_cmd.kind == bfa_sync_kind_e'(t.addr[14:12]), "sync command kind");
        check(sync_cmd.index == t.addr[11:4], "sync command index");
        check(sync_cmd.thread == t.user, "sync command thread");
        check(sync_cmd.deadline == t.wdata[0][63:0], "sync command deadline");
        check(sync_cmd.level == t.wdata[0][65:64], "sync command priority");
        check(sync_cmd.sense == t.wdata[0][66], "sync command sense");
        check(sync_cmd.tag.port == 2'(PortIndex), "sync command port");
        check(sync_cmd.stamp == 16'(t.w_stamp[t.len] + 1), "sync command stamp");
        check(sync_cmd.forward == t.forward, "sync command peer bit");
        check(!sync_cmd.peer, "sync command marked as forwarded in");
        p = new;
        p.txn = t;
        p.done.tag = sync_cmd.tag;
        p.done.error = t.sync_error;
        p.due = cycle + pick(1, done_delay_max);
        if (sync_cmd.kind == SyncArrive) begin
          barrier_done.push_back(p);
        end else if (t.forward && chance(75)) begin
          // Forwarded, answered by the link. The rest are rejected at S1 of the lock engine.
          forwarded_commands++;
          p.due = cycle + pick(1, link_delay_max);
          link_done.push_back(p);
        end else begin
          lock_done.push_back(p);
        end
      end
    end else begin
      sync_hold <= 1'b0;
    end

    // Each unit answers its own commands in order
    done_valid <= '0;
    done <= '0;
    if (rst_n) begin
      if (lock_done.size() != 0 && lock_done[0].due <= cycle) begin
        pending_done_c p;
        p = lock_done.pop_front();
        p.txn.done_cycle = cycle + 1;
        done_valid[0] <= 1'b1;
        done[0] <= p.done;
      end else if (chance(5)) begin
        done_valid[0] <= 1'b1;
        done[0].tag.port <= 2'(PortIndex + 1);
      end
      if (barrier_done.size() != 0 && barrier_done[0].due <= cycle) begin
        pending_done_c p;
        p = barrier_done.pop_front();
        p.txn.done_cycle = cycle + 1;
        done_valid[1] <= 1'b1;
        done[1] <= p.done;
      end
      if (PeerEnabled) begin
        int chosen;
        chosen = -1;
        for (int index = 0; index < link_done.size(); index++) begin
          if (link_done[index].due <= cycle && (chosen < 0 || chance(30))) begin
            chosen = index;
          end
        end
        if (chosen >= 0) begin
          link_done[chosen].txn.done_cycle = cycle + 1;
          done_valid[2] <= 1'b1;
          done[2] <= link_done[chosen].done;
          link_done.delete(chosen);
        end else if (chance(5)) begin
          done_valid[2] <= 1'b1;
          done[2].tag.port <= 2'(PortIndex + pick(1, 3));
        end
      end
    end
  end

  // LINK MODEL
  // The link is up most of the time and goes down for a few cycles now and then, at times
  // several short periods in a row. It takes no read while down, and in every down cycle each
  // bit-15 read that came before that cycle and was not taken reads zero with OKAY. The reads it
  // takes are answered after a random delay with a word or an error, and those still open when
  // it goes down get the error of the clean-up. Answers of one port may pass each other. A read
  // must be offered from the cycle after its AR handshake, or from the cycle after the read ahead
  // of it was taken, with the stamp of the first of those cycles after the handshake.
  logic [RespSlotWidth-1:0] held_slot;
  logic [ThreadIdWidth-1:0] held_thread;
  bit                       read_held;
  bit                       slot_open   [2**RespSlotWidth];
  int                       link_left;

  always @(posedge clk) begin
    bit up_next;
    up_next = link_up;
    if (!rst_n || !PeerEnabled) begin
      up_next   = 1'b0;
      link_left = pick(1, 40);
    end else if (cycle + 1 == outage_start) begin
      up_next   = 1'b0;
      link_left = pick(1, 4);
      if (link_up) begin
        link_outages++;
      end
    end else if (link_left > 1) begin
      link_left--;
    end else begin
      up_next = !link_up;
      if (chance(link_flicker)) begin
        link_left = pick(1, 3);
      end else begin
        link_left = up_next ? pick(link_up_min, link_up_max) : pick(1, link_down_max);
      end
      if (!up_next) begin
        link_outages++;
      end
    end
    if (fwd_read_valid && fwd_read_ready && read_budget > 0) begin
      read_budget--;
    end
    link_up <= up_next;
    fwd_read_ready <= up_next && read_budget != 0 && !chance(fwd_stall);
  end

  // Bit-15 reads still waiting for the link in a down cycle
  function automatic void answer_link_down();
    int unsigned count;
    count = 0;
    while (fwd_reads.size() != 0 && fwd_reads[0].ar_cycle > 0 && fwd_reads[0].ar_cycle < cycle) begin
      txn_c t;
      t = fwd_reads.pop_front();
      t.link_zero = 1'b1;
      t.zero_cycle = cycle;
      t.zero_met_answer = fwd_read_done_valid && fwd_read_done.tag.port == 2'(PortIndex);
      t.rdata[0] = '0;
      t.rresp = RespOkay;
      t.rknown[0] = 1'b1;
      zero_reads.push_back(t);
      count++;
    end
    zero_count += count;
    if (count > 1) begin
      zero_together++;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      read_held = 1'b0;
    end else if (!PeerEnabled) begin
      check(!fwd_read_valid, "status read offered to the link on a single die");
    end else begin
      if (read_held) begin
        check(fwd_read_valid && fwd_read_thread == held_thread && fwd_read_slot == held_slot,
              "forwarded read withdrawn or changed before the link took it");
      end
      read_held   = link_up && fwd_read_valid && !fwd_read_ready;
      held_thread = fwd_read_thread;
      held_slot   = fwd_read_slot;
      if (!link_up) begin
        answer_link_down();
        foreach (read_answers[index]) begin
          if (!read_answers[index].error) begin
            read_answers[index].error = 1'b1;
            failed_reads++;
          end
        end
      end
      if (fwd_reads.size() != 0 && fwd_reads[0].ar_cycle > 0 && cycle > fwd_reads[0].ar_cycle) begin
        if (!tally(fwd_read_valid && fwd_read_thread == fwd_reads[0].user))
          fail($sformatf(
               "forwarded read of transaction %0d not offered %0d cycles after its AR",
               fwd_reads[0].number,
               cycle - fwd_reads[0].ar_cycle
               ));
        if (!tally(fwd_read_stamp == 16'(fwd_reads[0].ar_stamp + 1)))
          fail($sformatf(
               "forwarded read of transaction %0d stamped %0d, AR stamp %0d",
               fwd_reads[0].number,
               fwd_read_stamp,
               fwd_reads[0].ar_stamp
               ));
      end
    end

    if (rst_n && fwd_read_valid && fwd_read_ready) begin
      // A read that read zero is looked for by its stamp until the stamp can come round again
      for (int index = zero_reads.size() - 1; index >= 0; index--) begin
        txn_c t;
        t = zero_reads[index];
        if (cycle - t.zero_cycle > 30000) begin
          zero_reads.delete(index);
        end else if (!tally(
                !(fwd_read_stamp == 16'(t.ar_stamp + 1) && fwd_read_thread == t.user)
            )) begin
          fail($sformatf(
               "forwarded read of transaction %0d taken after it read zero in cycle %0d",
               t.number,
               t.zero_cycle
               ));
        end
      end
      if (fwd_reads.size() == 0) begin
        fail($sformatf("unexpected forwarded read of thread %0d", fwd_read_thread));
      end else begin
        txn_c t;
        pending_read_c a;
        t = fwd_reads.pop_front();
        if (!tally(fwd_read_thread == t.user))
          fail($sformatf(
               "forwarded read of transaction %0d: thread %0d, expected %0d",
               t.number,
               fwd_read_thread,
               t.user
               ));
        check(!slot_open[fwd_read_slot], "forwarded read on a slot with an open read");
        check(t.ar_cycle > 0 && cycle > t.ar_cycle, "forwarded read before its AR");
        slot_open[fwd_read_slot] = 1'b1;
        forwarded_reads++;
        t.take_cycle = cycle;
        if (t.ar_link_down) begin
          taken_after_down++;
        end
        a = new;
        a.txn = t;
        a.slot = fwd_read_slot;
        case (pick(
            0, 9
        ))
          0, 1: begin
            a.error = 1'b1;
            a.word  = bfa_status_t'($urandom);
            a.due   = cycle + pick(0, link_delay_max);
            failed_reads++;
          end
          default: begin
            a.error = 1'b0;
            a.word  = bfa_status_t'($urandom);
            a.due   = cycle + pick(0, link_delay_max);
          end
        endcase
        if (read_answer_delay >= 0) begin
          a.due = cycle + read_answer_delay;
        end
        read_answers.push_back(a);
      end
    end

    // One answer per cycle on the bus shared by all ports, foreign ones in idle cycles
    fwd_read_done_valid <= 1'b0;
    fwd_read_done <= '0;
    if (rst_n && PeerEnabled) begin
      int chosen;
      chosen = -1;
      for (int index = 0; index < read_answers.size(); index++) begin
        if (read_answers[index].due <= cycle && (chosen < 0 || chance(30))) begin
          chosen = index;
        end
      end
      if (chosen >= 0) begin
        pending_read_c a;
        a = read_answers[chosen];
        read_answers.delete(chosen);
        a.txn.rdata[0] = a.error ? '0 : {4{a.word}};
        a.txn.rresp = a.error ? RespSlverr : RespOkay;
        a.txn.rknown[0] = 1'b1;
        slot_open[a.slot] = 1'b0;
        fwd_read_done_valid <= 1'b1;
        fwd_read_done.tag.port <= 2'(PortIndex);
        fwd_read_done.tag.slot <= a.slot;
        fwd_read_done.error <= a.error;
        fwd_read_done.status <= a.word;
      end else if (chance(10)) begin
        fwd_read_done_valid <= 1'b1;
        fwd_read_done.tag.port <= 2'(PortIndex + pick(1, 3));
        fwd_read_done.tag.slot <= 6'($urandom);
        fwd_read_done.error <= 1'($urandom);
        fwd_read_done.status <= bfa_status_t'($urandom);
      end
    end
  end

  // Bit-15 reads take their slots in AR order. The cycle is kept only to sort the link-down
  // cases for the covers.
  always @(posedge clk) begin
    if (rst_n && dut.u_read_path.alloc_o && dut.u_read_path.forward) begin
      if (fwd_allocations.size() == 0) begin
        fail("slot allocated for a bit-15 read that is not open");
      end else begin
        txn_c t;
        t = fwd_allocations.pop_front();
        t.alloc_cycle = cycle;
      end
    end
  end

  // RESPONSE MONITORS
  txn_c r_burst;  // burst part way out on R

  always @(posedge clk) begin
    if (rst_n && axi_rsp.b_valid && axi_req.b_ready) begin
      logic [7:0] id;
      id = axi_rsp.b.id;
      if (write_order[id].size() == 0) begin
        fail($sformatf("B for ID %0d with no write open", id));
      end else begin
        txn_c t;
        t = write_order[id].pop_front();
        if (!tally(axi_rsp.b.resp == t.bresp))
          fail($sformatf(
               "B of transaction %0d: resp %0d, expected %0d", t.number, axi_rsp.b.resp, t.bresp));
        if (t.sync) begin
          check(cycle >= t.done_cycle + 1, "B of a sync command before its done");
          if (t.exact_b) begin
            if (!tally(cycle == t.done_cycle + 1))
              fail($sformatf(
                   "B of sync command %0d in cycle %0d, done in %0d", t.number, cycle, t.done_cycle
                   ));
          end
        end
        t.bseen = 1'b1;
        finish_if_done(t);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && axi_rsp.r_valid && axi_req.r_ready) begin
      logic [7:0] id;
      id = axi_rsp.r.id;
      if (r_burst != null) begin
        check(r_burst.id == id, "R beats of two bursts interleaved");
      end
      if (read_order[id].size() == 0) begin
        fail($sformatf("R for ID %0d with no read open", id));
      end else begin
        txn_c t;
        int   beat;
        t = read_order[id][0];
        beat = t.rseen;
        if (!tally(t.rknown[beat]))
          fail($sformatf("R beat %0d of transaction %0d before its data", beat, t.number));
        if (!tally(
                (axi_rsp.r.data & byte_mask(
                    t.rmask[beat]
                )) == (t.rdata[beat] & byte_mask(
                    t.rmask[beat]))
            ))
          fail($sformatf(
               "R data of transaction %0d beat %0d: %h, expected %h under %h",
               t.number,
               beat,
               axi_rsp.r.data,
               t.rdata[beat],
               t.rmask[beat]
               ));
        if (!tally(axi_rsp.r.resp == t.rresp))
          fail($sformatf("R resp of transaction %0d", t.number));
        if (!tally(axi_rsp.r.last == (beat == t.rbeats - 1)))
          fail($sformatf("RLAST of transaction %0d beat %0d", t.number, beat));
        t.rseen++;
        r_burst = axi_rsp.r.last ? null : t;
        if (t.rseen == t.rbeats) begin
          void'(read_order[id].pop_front());
          finish_if_done(t);
          if (t.link_zero) begin
            if (t.alloc_cycle < t.zero_cycle) begin
              zero_after_alloc++;
            end else if (t.alloc_cycle == t.zero_cycle) begin
              zero_at_alloc++;
            end else begin
              zero_before_alloc++;
            end
            // Owed from the next cycle, in which the link's answer takes the answer write
            if (t.alloc_cycle <= t.zero_cycle && t.zero_met_answer) begin
              zero_behind_answer++;
            end
          end
        end
      end
    end
  end

  // Cycle in which a transaction's request was complete (AR, or the later of AW and the
  // last W), or -1 while it is not
  function automatic int request_complete(txn_c t);
    if (!t.write) return (t.ar_cycle > 0) ? t.ar_cycle : -1;
    if (t.aw_cycle <= 0 || t.w_stamp.size() != int'(t.len) + 1) return -1;
    return (t.aw_cycle > t.w_cycle) ? t.aw_cycle : t.w_cycle;
  endfunction

  // Events are matched by class, code and address. Of several that match, the one whose
  // request completed first is taken.
  always @(posedge clk) begin
    if (rst_n && error_valid) begin
      int found;
      int found_complete;
      found = -1;
      found_complete = -1;
      for (int index = 0; index < events_expected.size(); index++) begin
        if (events_expected[index].addr == error_event.addr &&
            events_expected[index].event_class == 3'(error_event.err_class) &&
            events_expected[index].event_code == error_event.code) begin
          int complete;
          complete = request_complete(events_expected[index]);
          if (found < 0 || (complete >= 0 && (found_complete < 0 || complete < found_complete)))
          begin
            found = index;
            found_complete = complete;
          end
        end
      end
      if (!tally(found >= 0)) fail($sformatf("unexpected error event %p", error_event));
      check(error_event.source == 8'(PortIndex), "error event source");
      if (found >= 0) begin
        // The port registers the event two cycles after the request is complete, or three
        // when the other path's event wins the tie, which leaves the error capture its cycle
        if (!tally(found_complete >= 0 && cycle - found_complete <= 3))
          fail($sformatf(
               "error event of transaction %0d (write %0b) in cycle %0d, request complete in %0d",
               events_expected[found].number,
               events_expected[found].write,
               cycle,
               found_complete
               ));
        events_expected.delete(found);
      end
    end
  end

  // SEQUENCES

  // Sequences collect transactions here and issue them in one place
  txn_c batch[$];

  task automatic flush_batch();
    while (batch.size() != 0) begin
      issue(batch.pop_front());
    end
  endtask

  task automatic wait_idle();
    int start;
    flush_batch();
    start = cycle;
    while (open_txns != 0 || events_expected.size() != 0) begin
      @(posedge clk);
      if (cycle - start > 50000) begin
        $error("traffic did not drain: %0d transactions open", open_txns);
        $finish;
      end
    end
    repeat (5) @(posedge clk);
  endtask

  // Everything in flight is lost in a reset, on both sides
  function automatic void flush_bench();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    foreach (write_order[id]) write_order[id].delete();
    foreach (read_order[id]) read_order[id].delete();
    foreach (atomic_reserved[id]) atomic_reserved[id] = 1'b0;
    write_ops.delete();
    read_ops.delete();
    sync_expected.delete();
    events_expected.delete();
    responses.delete();
    lock_done.delete();
    barrier_done.delete();
    link_done.delete();
    fwd_reads.delete();
    fwd_allocations.delete();
    zero_reads.delete();
    read_answers.delete();
    foreach (slot_open[slot]) slot_open[slot] = 1'b0;
    batch.delete();
    read_budget = -1;
    open_txns = 0;
    r_burst = null;
    saw_op = 1'b0;
  endfunction

  // Reset for some cycles (at least three), with a write and a read waiting at
  // the first edge after it
  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    release_next <= 1'b0;
    repeat (2) @(posedge clk);
    flush_bench();
    repeat (cycles - 2) @(posedge clk);
    release_next <= 1'b1;
    batch.push_back(new_txn(1'b1, 8'h01, AtomicBase + 44'h40, 8'd0, 3'd4, BurstIncr));
    batch.push_back(new_txn(1'b0, 8'h01, AtomicBase + 44'h40, 8'd0, 3'd4, BurstIncr));
    flush_batch();
    @(posedge clk);
    rst_n <= 1'b1;
    release_next <= 1'b0;
    first_edge = cycle + 1;
  endtask

  task automatic directed_bursts();
    for (int size = 0; size <= 4; size++) begin
      foreach (BurstLengths[index]) begin
        for (int burst = 0; burst < 3; burst++) begin
          txn_c t;
          logic [43:0] addr;
          int unsigned length;
          length = BurstLengths[index];
          if (2'(burst) == BurstWrap && !(length inside {2, 4, 8, 16})) continue;
          if (2'(burst) == BurstFixed && length > 16) continue;
          addr = AtomicBase + 44'h1000 * 44'(pick(0, 3)) + 44'(pick(0, 255));
          if (2'(burst) == BurstWrap) addr = addr & ~44'((1 << size) - 1);
          if (2'(burst) == BurstIncr && length * (1 << size) > 2048) addr[11:0] = 12'(pick(0, 7));
          t = new_txn(1'b1, 8'(pick(0, 7)), addr, 8'(length - 1), 3'(size), 2'(burst));
          batch.push_back(t);
          batch.push_back(new_txn(1'b0, 8'(pick(0, 7)), addr, 8'(length - 1), 3'(size), 2'(burst)));
        end
      end
    end
  endtask

  task automatic directed_atomics();
    // AtomicCompare of 2 to 32 bytes with the compare value low and high
    for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
      for (int outbound = 2; outbound <= 32; outbound *= 2) begin
        for (int upper = 0; upper < 2; upper++) begin
          batch.push_back(compare_txn(free_atomic_id(), outbound, upper[0], 2));
        end
      end
    end

    // AtomicStore and AtomicLoad of every operation, size and endianness, and AtomicSwap
    for (int op = 0; op < 8; op++) begin
      for (int size = 0; size <= 3; size++) begin
        for (int endian = 0; endian < 2; endian++) begin
          logic [43:0] addr;
          addr = AtomicBase + 44'(pick(0, 8191) & ~((1 << size) - 1));
          batch.push_back(
              atomic_txn(
              free_atomic_id(), {2'b01, endian[0], op[2:0]}, addr, 3'(size), 8'd0, BurstIncr));
          batch.push_back(
              atomic_txn(
              free_atomic_id(), {2'b10, endian[0], op[2:0]}, addr, 3'(size), 8'd0, BurstIncr));
        end
      end
    end
    for (int size = 0; size <= 3; size++) begin
      batch.push_back(atomic_txn(
                      free_atomic_id(),
                      6'b110000,
                      AtomicBase + 44'(8 * pick(
                          0, 1023
                      )),
                      3'(size),
                      8'd0,
                      BurstIncr
                      ));
    end
  endtask

  task automatic directed_errors();
    logic [43:0] region;
    region = AtomicBase + 44'h2000;
    // Outside both apertures
    batch.push_back(new_txn(1'b1, 8'h02, OutsideBase + 44'h100, 8'd3, 3'd4, BurstIncr));
    batch.push_back(new_txn(1'b0, 8'h02, OutsideBase + 44'h200, 8'd3, 3'd2, BurstIncr));
    batch.push_back(atomic_txn(free_atomic_id(), 6'b100000, OutsideBase, 3'd3, 8'd0, BurstIncr));
    batch.push_back(atomic_txn(
                    free_atomic_id(), 6'b010000, OutsideBase + 44'h8, 3'd2, 8'd0, BurstIncr));
    // Atomics in the sync aperture
    batch.push_back(atomic_txn(free_atomic_id(), 6'b100001, SyncBase + 44'h10, 3'd3, 8'd0, BurstIncr
                    ));
    batch.push_back(atomic_txn(free_atomic_id(), 6'b110001, SyncBase + 44'h20, 3'd4, 8'd1, BurstIncr
                    ));
    // Malformed atomics
    batch.push_back(atomic_txn(free_atomic_id(), 6'b010000, region, 3'd4, 8'd0, BurstIncr));
    batch.push_back(atomic_txn(free_atomic_id(), 6'b100010, region, 3'd2, 8'd1, BurstIncr));
    batch.push_back(atomic_txn(free_atomic_id(), 6'b110000, region + 44'h2, 3'd2, 8'd0, BurstIncr));
    batch.push_back(atomic_txn(free_atomic_id(), 6'b100111, region, 3'd2, 8'd0, BurstWrap));
    batch.push_back(atomic_txn(free_atomic_id(), 6'b110001, region, 3'd0, 8'd0, BurstIncr));
    batch.push_back(atomic_txn(free_atomic_id(), 6'b110001, region + 44'h2, 3'd3, 8'd0, BurstIncr));
    batch.push_back(atomic_txn(free_atomic_id(), 6'b110001, region + 44'h8, 3'd4, 8'd0, BurstIncr));
    batch.push_back(atomic_txn(free_atomic_id(), 6'b110001, region, 3'd4, 8'd0, BurstWrap));
    batch.push_back(atomic_txn(free_atomic_id(), 6'b110001, region + 44'h10, 3'd4, 8'd1, BurstIncr
                    ));
    batch.push_back(atomic_txn(free_atomic_id(), 6'b110001, region, 3'd3, 8'd1, BurstIncr));
    batch.push_back(atomic_txn(free_atomic_id(), 6'b110010, region, 3'd3, 8'd0, BurstIncr));
    batch.push_back(atomic_txn(free_atomic_id(), 6'b111001, region, 3'd3, 8'd0, BurstIncr));
    // Refused atomics with read data and several beats
    batch.push_back(atomic_txn(
                    free_atomic_id(), 6'b100010, OutsideBase + 44'h680, 3'd3, 8'd3, BurstIncr));
    batch.push_back(atomic_txn(free_atomic_id(), 6'b101010, region + 44'h100, 3'd1, 8'd3, BurstIncr
                    ));
    batch.push_back(atomic_txn(
                    free_atomic_id(), 6'b100001, SyncBase + 44'h40, 3'd2, 8'd15, BurstIncr));
    batch.push_back(atomic_txn(free_atomic_id(), 6'b110000, region + 44'h200, 3'd2, 8'd6, BurstIncr
                    ));
    batch.push_back(atomic_txn(free_atomic_id(), 6'b110001, region + 44'h100, 3'd4, 8'd3, BurstIncr
                    ));
    batch.push_back(atomic_txn(free_atomic_id(), 6'b110001, region + 44'h300, 3'd2, 8'd4, BurstIncr
                    ));
    batch.push_back(atomic_txn(
                    free_atomic_id(), 6'b110001, OutsideBase + 44'h40, 3'd4, 8'd2, BurstIncr));
    batch.push_back(atomic_txn(
                    free_atomic_id(), 6'b100000, region + 44'h400, 3'd3, 8'd255, BurstIncr));
    // Illegal plain bursts
    batch.push_back(new_txn(1'b1, 8'h03, region, 8'd2, 3'd2, BurstWrap));
    batch.push_back(new_txn(1'b1, 8'h03, region + 44'h2, 8'd3, 3'd2, BurstWrap));
    batch.push_back(new_txn(1'b1, 8'h03, region, 8'd0, 3'd5, BurstIncr));
    batch.push_back(new_txn(1'b0, 8'h03, region, 8'd4, 3'd2, BurstWrap));
    batch.push_back(new_txn(1'b0, 8'h03, region, 8'd1, 3'd2, 2'b11));
    batch.push_back(new_txn(1'b0, 8'h03, region, 8'd0, 3'd6, BurstIncr));
    // Sync aperture misuse
    for (int index = 0; index < 10; index++) begin
      batch.push_back(sync_txn(8'(pick(0, 7)), 1'b0));
    end
    batch.push_back(new_txn(1'b0, 8'h04, SyncBase + 44'h30, 8'd1, 3'd2, BurstIncr));
    batch.push_back(new_txn(1'b0, 8'h04, SyncBase + 44'h31, 8'd0, 3'd0, BurstIncr));
    batch.push_back(new_txn(1'b0, 8'h04, SyncBase + 44'h30, 8'd0, 3'd1, BurstIncr));
  endtask

  // Every command kind and status reads with the peer bit, on a few IDs so that they queue
  // behind each other and behind plain reads
  task automatic directed_peer_bit();
    for (int kind = 0; kind < 8; kind++) begin
      for (int index = 0; index < 3; index++) begin
        txn_c t;
        t = new_txn(
            1'b1,
            8'(pick(
                0, 3
            )),
            SyncBase + 44'({1'b1, 3'(kind), 8'(pick(
                0, 255
            )), 4'h0}),
            8'd0,
            3'd4,
            BurstIncr
        );
        t.wstrb[0] = 16'hFFFF;
        batch.push_back(t);
      end
    end
    for (int index = 0; index < 40; index++) begin
      int unsigned kind;
      kind = pick(0, 9);
      if (kind < 6) begin
        batch.push_back(new_txn(
                        1'b0,
                        8'(pick(
                            0, 3
                        )),
                        SyncBase + 44'h8000 + 44'(pick(
                            0, 32767
                        )),
                        8'd0,
                        3'(pick(
                            2, 4
                        )),
                        BurstIncr
                        ));
      end else if (kind < 8) begin
        batch.push_back(
            new_txn(
            1'b0, 8'(pick(0, 3)), SyncBase + 44'(pick(0, 32767)), 8'd0, 3'(pick(2, 4)), BurstIncr));
      end else begin
        batch.push_back(random_plain(1'b0, 8'(pick(0, 3)), 1));
      end
    end
  endtask

  // Bit-15 reads behind a plain burst, with the answer delay swept so that answers come before,
  // with and after the allocation of the read's slot
  task automatic directed_peer_answer_timing();
    for (int round = 0; round < 3; round++) begin
      for (int delay = 0; delay <= 24; delay++) begin
        read_answer_delay = delay;
        batch.push_back(new_txn(1'b0, 8'h05, AtomicBase + 44'h2000, 8'(pick(0, 7)), 3'd4, BurstIncr
                        ));
        for (int index = 0; index < 3; index++) begin
          batch.push_back(new_txn(1'b0, 8'(6 + index), SyncBase + 44'h8000, 8'd0, 3'd2, BurstIncr));
          batch[$].user = 7'(pick(0, NumThreads - 1));
        end
        wait_idle();
      end
    end
    read_answer_delay = -1;
  endtask

  // Bit-15 reads while the link goes up and down every few cycles. The link takes every read
  // it is offered, some or none, and some reads wait behind a plain burst for their slots.
  task automatic directed_peer_link_down();
    link_up_min   = 1;
    link_up_max   = 6;
    link_down_max = 4;
    for (int round = 0; round < 300; round++) begin
      int unsigned reads;
      fwd_stall = 50 * (round % 3);
      read_answer_delay = chance(50) ? int'(pick(0, 12)) : -1;
      if (chance(40)) begin
        batch.push_back(new_txn(1'b0, 8'h05, AtomicBase + 44'h2000, 8'(pick(0, 15)), 3'd4, BurstIncr
                        ));
      end
      reads = pick(1, 5);
      for (int index = 0; index < reads; index++) begin
        batch.push_back(
            new_txn(1'b0, 8'(pick(5, 8)), SyncBase + 44'h8000, 8'd0, 3'(pick(2, 4)), BurstIncr));
        batch[$].user = 7'(pick(0, NumThreads - 1));
      end
      wait_idle();
    end
    link_up_min = 10;
    link_up_max = 200;
    link_down_max = 30;
    fwd_stall = 30;
    read_answer_delay = -1;
  endtask

  // Two bit-15 reads of which the link takes the first. The second gets its slot while the link
  // holds it, and the link goes down in the cycle in which the first one's answer comes back.
  task automatic directed_peer_zero_behind_answer();
    link_up_min  = 100000;
    link_up_max  = 100000;
    link_flicker = 0;
    for (int round = 0; round < 20; round++) begin
      txn_c first;
      int unsigned delay;
      while (!link_up || link_left < 1000) @(posedge clk);
      delay = pick(6, 12);
      read_answer_delay = int'(delay);
      fwd_stall = 0;
      read_budget = 1;
      for (int index = 0; index < 2; index++) begin
        batch.push_back(new_txn(1'b0, 8'(5 + index), SyncBase + 44'h8000, 8'd0, 3'd2, BurstIncr));
        batch[$].user = 7'(pick(0, NumThreads - 1));
      end
      first = batch[0];
      flush_batch();
      while (first.take_cycle == 0 && !first.link_zero) @(posedge clk);
      if (!first.link_zero) begin
        outage_start = first.take_cycle + int'(delay) + 1;
      end
      wait_idle();
      read_budget = -1;
    end
    link_up_min = 10;
    link_up_max = 200;
    link_flicker = 20;
    link_left = 1;
    fwd_stall = 30;
    read_answer_delay = -1;
  endtask

  // Sync commands one at a time, with BREADY held high, so B timing is exact
  task automatic directed_sync_timing();
    b_always_ready = 1'b1;
    for (int index = 0; index < 40; index++) begin
      txn_c t;
      t = sync_txn(8'(pick(0, 15)), 1'b1);
      t.exact_b = 1'b1;
      batch.push_back(t);
      wait_idle();
    end
    b_always_ready = 1'b0;
  endtask

  task automatic random_traffic(int unsigned count, int unsigned window);
    for (int index = 0; index < count; index++) begin
      int unsigned kind;
      kind = pick(0, 99);
      if (kind < 35) begin
        batch.push_back(random_plain(1'b1, 8'(pick(0, 15)), window));
      end else if (kind < 70) begin
        batch.push_back(random_plain(1'b0, 8'(pick(0, 15)), window));
      end else if (kind < 85) begin
        logic [7:0] id;
        id = free_atomic_id();
        if (id == 8'hFF) begin
          continue;
        end
        if (chance(40)) begin
          batch.push_back(compare_txn(id, 2 << pick(0, 4), chance(50), window));
        end else begin
          logic [2:0] size;
          size = 3'(pick(0, 3));
          batch.push_back(atomic_txn(
                          id,
                          chance(
                              20
                          ) ? 6'b110000 : {chance(
                              50
                          ) ? 2'b01 : 2'b10, 1'($urandom), 3'($urandom)},
                          AtomicBase + 44'(pick(
                              0, window * 4096 - 1
                          ) & ~((1 << size) - 1)),
                          size,
                          8'd0,
                          BurstIncr
                          ));
        end
      end else if (kind < 92) begin
        batch.push_back(sync_txn(8'(pick(0, 15)), chance(90)));
      end else if (kind < 97) begin
        batch.push_back(
            new_txn(
            1'b0, 8'(pick(0, 15)), SyncBase + 44'(pick(0, 65535)), 8'd0, 3'(pick(2, 4)), BurstIncr
            ));
      end else begin
        batch.push_back(new_txn(
                        chance(
                            50
                        ),
                        8'(pick(
                            0, 15
                        )),
                        OutsideBase + 44'(pick(
                            0, 4095
                        ) & ~15),
                        8'(pick(
                            0, 3
                        )),
                        3'd4,
                        BurstIncr
                        ));
      end
      flush_batch();
      // Keep the manager queues short so responses stay interleaved with requests
      while (aw_queue.size() + ar_queue.size() > 8) @(posedge clk);
    end
  endtask

  initial begin
    void'($urandom(Seed));
    axi_req = '0;
    mem_ready = 1'b0;
    mem_resp_valid = 1'b0;
    mem_resp = '0;
    sync_ready = 1'b0;
    done_valid = '0;
    done = '0;
    fwd_read_ready = 1'b0;
    fwd_read_done_valid = 1'b0;
    fwd_read_done = '0;
    link_up = 1'b0;
    read_budget = -1;
    cycle = 0;
    release_next = 1'b0;
    rst_n = 1'b0;
    first_edge = -1;

    do_reset(5);
    wait_idle();

    directed_bursts();
    wait_idle();
    $display("bursts done at cycle %0d, %0d checks", cycle, checks);

    directed_atomics();
    wait_idle();
    $display("atomics done at cycle %0d, %0d checks", cycle, checks);

    directed_errors();
    wait_idle();
    $display("errors done at cycle %0d, %0d checks", cycle, checks);

    directed_peer_bit();
    wait_idle();
    $display("peer bit done at cycle %0d, %0d checks", cycle, checks);

    if (PeerEnabled) begin
      directed_peer_answer_timing();
      $display("peer answer timing done at cycle %0d, %0d checks", cycle, checks);
      directed_peer_link_down();
      directed_peer_zero_behind_answer();
      $display("peer link down done at cycle %0d, %0d checks", cycle, checks);
    end

    directed_sync_timing();
    $display("sync timing done at cycle %0d, %0d checks", cycle, checks);

    random_traffic(RandomTransactions, 4);
    wait_idle();
    $display("random traffic done at cycle %0d, %0d checks", cycle, checks);

    // Reset again with the port idle, and then in mid-traffic
    @(posedge clk);
    do_reset(3);
    wait_idle();
    random_traffic(300, 4);
    repeat (pick(0, 30)) @(posedge clk);
    do_reset(4);
    wait_idle();
    $display("resets done at cycle %0d, %0d checks", cycle, checks);

    // Slow R and B with long bursts and atomics, so the slots run out
    r_stall = 85;
    b_stall = 70;
    resp_delay_max = 40;
    for (int index = 0; index < 6; index++) begin
      batch.push_back(new_txn(1'b0, 8'(pick(0, 3)), AtomicBase + 44'h3000, 8'd255, 3'd4, BurstIncr
                      ));
    end
    random_traffic(RandomTransactions / 2, 2);
    wait_idle();
    r_stall = 30;
    b_stall = 30;
    $display("slot pressure done at cycle %0d, %0d checks", cycle, checks);

    // Writes that cannot return B hold most slots while long reads go out, fast
    // enough that R catches up with the slots the burst gets
    b_stall = 100;
    r_stall = 0;
    mem_stall = 0;
    resp_delay_max = 2;
    for (int index = 0; index < 62; index++) begin
      batch.push_back(
          new_txn(1'b1, 8'(pick(0, 15)), AtomicBase + 44'(16 * pick(0, 255)), 8'd0, 3'd4, BurstIncr
          ));
    end
    for (int index = 0; index < 2; index++) begin
      batch.push_back(new_txn(1'b0, 8'(pick(16, 19)), AtomicBase + 44'h1000, 8'd63, 3'd4, BurstIncr
                      ));
    end
    flush_batch();
    repeat (200) @(posedge clk);
    batch.push_back(compare_txn(free_atomic_id(), 16, 1'b0, 1));
    flush_batch();
    repeat (2000) @(posedge clk);
    b_stall = 30;
    r_stall = 30;
    mem_stall = 20;
    resp_delay_max = 20;
    wait_idle();
    $display("held B done at cycle %0d, %0d checks", cycle, checks);

    check(reset_transfers == 3, "first-cycle transfers taken after every reset");
    if (PeerEnabled) begin
      $display("forwarded %0d commands and %0d reads (%0d failed), refused %0d ARRIVEs",
               forwarded_commands, forwarded_reads, failed_reads, refused_peer_arrives);
      $display("link down %0d times, %0d reads read zero, %0d reads taken after an AR while down",
               link_outages, zero_count, taken_after_down);
      $display("zero reads: %0d after, %0d at and %0d before allocation, %0d behind an answer",
               zero_after_alloc, zero_at_alloc, zero_before_alloc, zero_behind_answer);
      $display("%0d down cycles with several zero reads", zero_together);
      check(
          forwarded_commands >= 50 && forwarded_reads >= 50 && failed_reads >= 5 &&
                refused_peer_arrives >= 3,
          "too few forwarded commands, reads or refused ARRIVEs");
      check(link_outages >= 100 && zero_count >= 100, "too few link outages or zero reads");
      check(zero_after_alloc != 0,
            "no zero read with its slot allocated before the link went down");
      check(zero_before_alloc != 0, "no zero read ahead of its slot allocation");
      check(zero_at_alloc != 0, "no zero read in the cycle of its slot allocation");
      check(zero_behind_answer != 0, "no zero read meeting a link answer of this port");
      check(zero_together != 0, "no down cycle with several zero reads");
      check(taken_after_down != 0, "no read taken after an AR in the last down cycle");
    end else begin
      check(forwarded_commands == 0 && forwarded_reads == 0, "peer traffic on a single die");
    end
    check(responses.size() == 0 && write_ops.size() == 0 && read_ops.size() == 0,
          "operations left over");
    if (failures == 0 && checks >= ChecksMin) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $error("%0d of %0d checks failed (at least %0d needed)", failures, checks, ChecksMin);
    end
    $finish;
  end

  /* verilator lint_on BLKSEQ */

endmodule
