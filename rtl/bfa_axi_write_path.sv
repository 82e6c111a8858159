// AXI write requests of one port: decode, beat writes, atomics and sync commands.

module bfa_axi_write_path
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t    Cfg       = BfaDefaultCfg,
    parameter int unsigned PortIndex = 0,

    localparam int unsigned SlotWidth = (Cfg.resp_slots > 1) ? $clog2(Cfg.resp_slots) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [StampWidth-1:0] arrival_stamp_i,

    // AW and W channels
    input  bfa_axi_aw_t aw_i,
    input  logic        aw_valid_i,
    output logic        aw_ready_o,
    input  bfa_axi_w_t  w_i,
    input  logic        w_valid_i,
    output logic        w_ready_o,

    // Memory operations. The lane is granted a cycle ahead, so WREADY can be a register.
    output logic                        op_lane_next_o,   // wants the lane next cycle
    input  logic                        op_grant_next_i,  // lane and queue space next cycle
    output logic                        op_valid_o,
    output bfa_mem_op_t                 op_o,
    output logic        [SlotWidth-1:0] op_slot_o,

    // Slot allocation
    input  logic                 slot_valid_i,
    input  logic [SlotWidth-1:0] slot_i,
    input  logic                 atomic_read_space_i,
    input  logic                 burst_open_i,
    output logic                 hold_read_o,
    output logic                 alloc_o,
    output logic [  IdWidth-1:0] alloc_id_o,
    output logic [          8:0] alloc_ops_o,
    output logic [          1:0] alloc_resp_o,
    output logic                 alloc_read_o,
    output logic [          7:0] alloc_beats_o,        // R beats after the first
    output logic                 alloc_zero_o,
    output logic                 done_o,
    output logic [SlotWidth-1:0] done_slot_o,
    output logic [          1:0] done_resp_o,

    // Sync commands
    output logic          sync_valid_o,
    input  logic          sync_ready_i,
    output bfa_sync_cmd_t sync_cmd_o,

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

  if (Cfg.sync_base[15:0] != '0) begin : g_bad_sync_base
    $error("the sync aperture must start on a 64 KB boundary");
  end

  // Error codes of this port
  localparam logic [3:0] CodeWriteDecode = 4'd1;
  localparam logic [3:0] CodeBurstRule = 4'd1;
  localparam logic [3:0] CodeAtomicSize = 4'd2;
  localparam logic [3:0] CodeAtomicAlign = 4'd3;
  localparam logic [3:0] CodeAtomicBurst = 4'd4;
  localparam logic [3:0] CodeAtomicReserved = 4'd5;
  localparam logic [3:0] CodeAtomicSync = 4'd6;
  localparam logic [3:0] CodeSyncWrite = 4'd7;

  typedef enum logic [2:0] {
    WritePlain,
    WriteAtomic,
    WriteCompareWide,  // 32-byte AtomicCompare over two beats
    WriteSync,
    WriteError
  } write_kind_e;

  typedef struct packed {
    write_kind_e                kind;
    bfa_mem_kind_e              mem_kind;
    bfa_atomic_op_e             atomic_op;
    logic                       big_endian;
    logic [UserWidth-1:0]       user;
    logic [2:0]                 size;        // beat size, or compare value size
    logic [1:0]                 burst;
    logic [7:0]                 len;
    logic                       swap_above;  // swap value above the compare value
    logic [PageOffsetWidth-1:0] wrap_mask;
    logic [1:0]                 resp;
    bfa_err_class_e             err_class;
    logic [3:0]                 code;
    logic [AddrWidth-1:0]       addr;
  } write_burst_t;

  // REQUEST SLICE
  logic        head_valid;
  logic        head_pop;
  bfa_axi_aw_t head;
  logic        unused_request_ready_next;

  bfa_reg_slice #(
      .T(bfa_axi_aw_t)
  ) u_requests (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (aw_valid_i),
      .in_ready_o     (aw_ready_o),
      .in_ready_next_o(unused_request_ready_next),
      .in_data_i      (aw_i),
      .out_valid_o    (head_valid),
      .out_ready_i    (head_pop),
      .out_data_o     (head)
  );

  // DECODE
  logic                head_atomic_region;
  logic                head_sync_region;
  logic                head_sync_kind_legal;
  logic                head_peer_legal;
  logic         [11:0] head_size_mask;
  logic                head_burst_legal;
  logic                head_is_atomic;
  logic                head_store;
  logic                head_load;
  logic                head_swap;
  logic                head_compare;
  logic                head_returns_data;
  logic                compare_wide;
  logic         [ 2:0] compare_value_size;
  logic         [ 4:0] value_mask;
  logic         [ 5:0] outbound_mask;
  logic                compare_above;
  write_burst_t        decoded;

  assign head_atomic_region = head.addr >= AtomicFirst && head.addr <= AtomicLast;
  assign head_sync_region = head.addr >= SyncFirst && head.addr <= SyncLast;

  // Kind 7 has no command and is refused like a bad area. Barriers are not forwarded, so an
  // ARRIVE with the peer bit is refused too.
  assign head_sync_kind_legal = head.addr[SyncKindLsb+:SyncKindWidth] != '1;
  assign head_peer_legal = !head.addr[SyncPeerBit] ||
      (PeerEnabled && head.addr[SyncKindLsb+:SyncKindWidth] != SyncArrive);

  always_comb begin
    unique case (head.size)
      3'd0: head_size_mask = 12'h000;
      3'd1: head_size_mask = 12'h001;
      3'd2: head_size_mask = 12'h003;
      3'd3: head_size_mask = 12'h007;
      default: head_size_mask = 12'h00F;
    endcase
  end

  assign head_burst_legal = axi_burst_legal(
      head.addr[PageOffsetWidth-1:0], head.len, head.size, head.burst
  );

  // Lock, protection, cache and QoS attributes do not change what the port does
  logic unused_attributes;
  assign unused_attributes  = ^{head.lock, head.cache, head.prot, head.qos};

  // AWATOP types
  assign head_is_atomic     = head.atop[5:4] != AtopNone;
  assign head_store         = head.atop[5:4] == AtopStore;
  assign head_load          = head.atop[5:4] == AtopLoad;
  assign head_swap          = head.atop == AtopSwap;
  assign head_compare       = head.atop == AtopCompare;
  assign head_returns_data  = head_load || head_swap || head_compare;

  // AtomicCompare sends compare and swap values together, so each value is half
  // the outbound size. The compare value sits at AWADDR.
  assign compare_wide       = head.len == 8'd1 && head.size == 3'd4;
  assign compare_value_size = compare_wide ? 3'd4 : head.size - 1'b1;

  always_comb begin
    unique case (compare_value_size)
      3'd0: value_mask = 5'h00;
      3'd1: value_mask = 5'h01;
      3'd2: value_mask = 5'h03;
      3'd3: value_mask = 5'h07;
      default: value_mask = 5'h0F;
    endcase
  end

  assign outbound_mask = {value_mask, 1'b1};
  assign compare_above = (head.addr[5:0] & outbound_mask) == '0;

  always_comb begin
    decoded.kind       = WritePlain;
    decoded.mem_kind   = MemWrite;
    decoded.atomic_op  = AtomicAdd;
    decoded.big_endian = 1'b0;
    decoded.user       = head.user;
    decoded.size       = head.size;
    decoded.burst      = head.burst;
    decoded.len        = head.len;
    decoded.swap_above = compare_above;
    decoded.wrap_mask  = ({4'b0, head.len} << head.size) | head_size_mask;
    decoded.resp       = RespSlverr;
    decoded.err_class  = ErrClassAccess;
    decoded.code       = CodeBurstRule;
    decoded.addr       = head.addr;

    if (!head_atomic_region && !head_sync_region) begin
      decoded.kind      = WriteError;
      decoded.resp      = RespDecerr;
      decoded.err_class = ErrClassDecode;
      decoded.code      = CodeWriteDecode;
    end else if (head_is_atomic) begin
      decoded.kind = WriteError;
      if (head_sync_region) begin
        decoded.code = CodeAtomicSync;
      end else if (!head_store && !head_load && !head_swap && !head_compare) begin
        decoded.code = CodeAtomicReserved;
      end else if (head_compare) begin
        if (!(compare_wide || (head.len == '0 && head.size != '0 && head.size <= 3'd4))) begin
          decoded.code = CodeAtomicSize;
        end else if ((head.addr[4:0] & value_mask) != '0) begin
          decoded.code = CodeAtomicAlign;
        end else if (head.burst != (compare_above ? BurstIncr : BurstWrap)) begin
          decoded.code = CodeAtomicBurst;
        end else begin
          decoded.kind     = compare_wide ? WriteCompareWide : WriteAtomic;
          decoded.mem_kind = MemAtomicCompare;
          decoded.size     = compare_value_size;
          decoded.resp     = RespOkay;
        end
      end else if (head.len != '0 || head.size > 3'd3) begin
        decoded.code = CodeAtomicSize;
      end else if ((head.addr[11:0] & head_size_mask) != '0) begin
        decoded.code = CodeAtomicAlign;
      end else if (head.burst != BurstIncr) begin
        decoded.code = CodeAtomicBurst;
      end else begin
        decoded.kind = WriteAtomic;
        decoded.resp = RespOkay;
        if (head_swap) begin
          decoded.mem_kind = MemAtomicSwap;
        end else begin
          decoded.mem_kind   = head_store ? MemAtomicStore : MemAtomicLoad;
          decoded.atomic_op  = bfa_atomic_op_e'(head.atop[2:0]);
          decoded.big_endian = head.atop[3];
        end
      end
    end else if (head_sync_region) begin
      if (head.len == '0 && head.size == 3'd4 && head.addr[3:0] == '0 && head_sync_kind_legal &&
          head_peer_legal) begin
        decoded.kind = WriteSync;
        decoded.resp = RespOkay;
      end else begin
        decoded.kind = WriteError;
        decoded.code = CodeSyncWrite;
      end
    end else if (head_burst_legal) begin
      decoded.resp = RespOkay;
    end else begin
      decoded.kind = WriteError;
    end
  end

  // BURST QUEUE
  // Decoded bursts wait here with their slot until their W beats come. A burst is loaded only
  // while the queue has room, without counting the one that may finish in the same cycle, so
  // WVALID never reaches the slot allocation.
  localparam int unsigned BurstDepth = 2;

  typedef struct packed {
    write_burst_t         burst;
    logic [SlotWidth-1:0] slot;
  } burst_entry_t;

  burst_entry_t bursts_q[BurstDepth];
  logic burst_read_q;
  logic burst_write_q;
  logic [1:0] burst_count_q;
  logic [1:0] burst_count_d;
  burst_entry_t current_entry;
  write_burst_t burst_q;
  logic burst_valid_q;
  logic [SlotWidth-1:0] slot_q;
  logic [7:0] beat_q;
  logic [PageOffsetWidth-1:0] offset_q;  // page offset of beats after the first
  logic [DataWidth-1:0] compare_q;  // first beat of a 32-byte AtomicCompare

  logic w_ready_q;
  logic lane_q;  // the current beat uses the operation lane
  logic sync_valid_q;
  bfa_sync_cmd_t sync_cmd_q;
  logic error_valid_q;
  bfa_err_event_t error_q;

  logic head_wants_read;
  logic handshake;
  logic last_beat;
  logic finishing;
  logic strobes_full;
  logic load;
  logic [PageOffsetWidth-1:0] beat_offset;
  logic [StrbWidth-1:0] lanes;
  logic [PageOffsetWidth-1:0] next_offset;
  logic [AddrWidth-1:0] beat_addr;
  logic [StrbWidth-1:0] strobes;
  logic [DataWidth-1:0] byte_mask;
  logic [DataWidth-1:0] swap_value;
  logic [DataWidth-1:0] swap_shifted;

  assign current_entry = bursts_q[burst_read_q];
  assign burst_q = current_entry.burst;
  assign slot_q = current_entry.slot;
  assign burst_valid_q = burst_count_q != '0;

  assign beat_offset = (beat_q == '0) ? burst_q.addr[PageOffsetWidth-1:0] : offset_q;

  bfa_axi_beat_addr u_beat (
      .addr_i     (beat_offset),
      .size_i     (burst_q.size),
      .burst_i    (burst_q.burst),
      .wrap_mask_i(burst_q.wrap_mask),
      .lanes_o    (lanes),
      .next_addr_o(next_offset)
  );

  assign head_wants_read = head_returns_data && head_is_atomic;

  // An atomic that returns data may not take a slot while a read burst is half
  // split, because that burst may already own the R channel.
  assign load = head_valid && burst_count_q != 2'(BurstDepth) && slot_valid_i &&
                (!head_wants_read || (!burst_open_i && atomic_read_space_i));
  assign head_pop = load;
  assign hold_read_o = head_valid && head_wants_read && burst_count_q != 2'(BurstDepth);

  assign w_ready_o = w_ready_q;
  assign handshake = w_valid_i && w_ready_q;
  assign last_beat = beat_q == burst_q.len;
  assign finishing = handshake && last_beat;
  assign op_valid_o = handshake && lane_q;

  assign burst_count_d = burst_count_q + 2'(load) - 2'(finishing);

  always_ff @(posedge clk_i) begin
    if (load) begin
      bursts_q[burst_write_q] <= '{burst: decoded, slot: slot_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_read_q  <= 1'b0;
      burst_write_q <= 1'b0;
      burst_count_q <= '0;
      beat_q        <= '0;
      offset_q      <= '0;
    end else begin
      burst_count_q <= burst_count_d;
      if (load) begin
        burst_write_q <= !burst_write_q;
      end
      if (finishing) begin
        burst_read_q <= !burst_read_q;
        beat_q       <= '0;
      end else if (handshake) begin
        beat_q <= beat_q + 1'b1;
      end
      if (handshake) begin
        offset_q <= (burst_q.kind == WritePlain) ? next_offset : beat_offset;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (handshake && burst_q.kind == WriteCompareWide && beat_q == '0) begin
      compare_q <= w_i.data;
    end
  end

  // NEXT BEAT
  // WREADY for the next cycle is worked out from the burst that will be current then. The
  // sync and error registers are taken as busy whenever they might be, which costs a cycle
  // only after a sync command or an error burst.
  write_kind_e       next_kind;
  logic        [7:0] next_len;
  logic              next_valid;
  logic        [7:0] next_beat;
  logic              next_lane;
  logic              next_report;
  logic              sync_busy_next;
  logic              error_busy_next;
  logic              w_ready_d;

  always_comb begin
    next_kind = decoded.kind;
    next_len  = decoded.len;
    if (burst_count_q - 2'(finishing) != '0) begin
      next_kind = bursts_q[burst_read_q^finishing].burst.kind;
      next_len  = bursts_q[burst_read_q^finishing].burst.len;
    end
    next_valid = burst_count_d != '0;
    next_beat  = finishing ? '0 : beat_q + 8'(handshake);
  end

  assign next_lane = next_kind == WritePlain || next_kind == WriteAtomic ||
                     (next_kind == WriteCompareWide && next_beat != '0);
  assign next_report = next_kind == WriteSync || (next_kind == WriteError && next_beat == next_len);
  assign sync_busy_next = (handshake && burst_q.kind == WriteSync) ||
                          (sync_valid_q && !sync_ready_i);
  assign error_busy_next = (finishing && (burst_q.kind == WriteError ||
                                          burst_q.kind == WriteSync)) ||
                           (error_valid_q && !error_taken_i);

  assign op_lane_next_o = next_valid && next_lane;

  always_comb begin
    w_ready_d = next_valid;
    if (next_lane && !op_grant_next_i) begin
      w_ready_d = 1'b0;
    end
    if (next_kind == WriteSync && sync_busy_next) begin
      w_ready_d = 1'b0;
    end
    if (next_report && error_busy_next) begin
      w_ready_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_ready_q <= 1'b0;
      lane_q    <= 1'b0;
    end else begin
      w_ready_q <= w_ready_d;
      lane_q    <= next_valid && next_lane;
    end
  end

  // SLOT ALLOCATION
  assign alloc_o      = load;
  assign alloc_id_o   = head.id;
  assign alloc_read_o = head_wants_read;
  assign alloc_zero_o = decoded.kind == WriteError;
  assign alloc_resp_o = decoded.resp;

  always_comb begin
    unique case (decoded.kind)
      WritePlain:                    alloc_ops_o = {1'b0, head.len} + 1'b1;
      WriteAtomic, WriteCompareWide: alloc_ops_o = 9'd1;
      default:                       alloc_ops_o = '0;
    endcase
  end

  // A refused atomic returns AWLEN + 1 R beats, or half that rounded up for AtomicCompare. A
  // well-formed one has AWLEN 0, or 1 for a 32-byte AtomicCompare, so this gives it none.
  assign alloc_beats_o = head_compare ? head.len >> 1 : head.len;

  // Error bursts and refused commands complete on their last beat
  assign strobes_full = w_i.strb == '1;
  assign done_o       = finishing && (burst_q.kind == WriteError ||
                                      (burst_q.kind == WriteSync && !strobes_full));
  assign done_slot_o = slot_q;
  assign done_resp_o = (burst_q.kind == WriteSync) ? RespSlverr : burst_q.resp;

  // OPERATION
  // Atomics address their target at AWADDR whatever beat carries the operation
  assign beat_addr = (burst_q.kind == WritePlain) ?
      {burst_q.addr[AddrWidth-1:PageOffsetWidth], beat_offset} : burst_q.addr;

  // Plain writes keep their strobes, atomics write every byte of the operand
  assign strobes = (burst_q.mem_kind == MemWrite) ? (w_i.strb & lanes) : lanes;

  for (genvar lane = 0; lane < StrbWidth; lane++) begin : g_mask
    assign byte_mask[lane*8+:8] = {8{strobes[lane]}};
  end

  // Move the swap value onto the lanes of the compare value
  always_comb begin
    swap_shifted = w_i.data;
    unique case (burst_q.size)
      3'd0: swap_shifted = burst_q.swap_above ? w_i.data >> 8 : w_i.data << 8;
      3'd1: swap_shifted = burst_q.swap_above ? w_i.data >> 16 : w_i.data << 16;
      3'd2: swap_shifted = burst_q.swap_above ? w_i.data >> 32 : w_i.data << 32;
      3'd3: swap_shifted = burst_q.swap_above ? w_i.data >> 64 : w_i.data << 64;
      default: swap_shifted = w_i.data;
    endcase
  end

  assign swap_value = (burst_q.kind == WriteCompareWide) ? w_i.data : swap_shifted;

  always_comb begin
    op_o            = '0;
    op_o.kind       = burst_q.mem_kind;
    op_o.atomic_op  = burst_q.atomic_op;
    op_o.big_endian = burst_q.big_endian;
    op_o.size       = burst_q.size;
    op_o.line       = beat_addr[AddrWidth-1:LineOffsetWidth];
    op_o.word       = beat_addr[LineOffsetWidth-1:ByteOffsetWidth];
    op_o.offset     = beat_addr[ByteOffsetWidth-1:0];
    op_o.strb       = strobes;
    op_o.data       = w_i.data & byte_mask;
    if (burst_q.mem_kind == MemAtomicCompare) begin
      op_o.data    = swap_value & byte_mask;
      op_o.compare = ((burst_q.kind == WriteCompareWide) ? compare_q : w_i.data) & byte_mask;
    end
  end

  assign op_slot_o = slot_q;

  // SYNC COMMAND
  // Presented in the cycle after the W handshake, which is always the later one
  // because W waits for its decoded AW.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_valid_q <= 1'b0;
      sync_cmd_q   <= '0;
    end else if (handshake && burst_q.kind == WriteSync && strobes_full) begin
      sync_valid_q        <= 1'b1;
      sync_cmd_q.kind     <= bfa_sync_kind_e'(burst_q.addr[SyncKindLsb+:SyncKindWidth]);
      sync_cmd_q.index    <= burst_q.addr[SyncKindLsb-1:SyncIndexLsb];
      sync_cmd_q.thread   <= ThreadIdWidth'(burst_q.user);
      sync_cmd_q.deadline <= w_i.data[TimeWidth-1:0];
      sync_cmd_q.level    <= w_i.data[SyncPriorityLsb+:2];
      sync_cmd_q.sense    <= w_i.data[SyncSenseBit];
      sync_cmd_q.forward  <= PeerEnabled && burst_q.addr[SyncPeerBit];
      sync_cmd_q.tag.port <= PortIdWidth'(PortIndex);
      sync_cmd_q.tag.slot <= RespSlotWidth'(slot_q);
      sync_cmd_q.stamp    <= arrival_stamp_i + 1'b1;
    end else if (sync_ready_i) begin
      sync_valid_q <= 1'b0;
    end
  end

  assign sync_valid_o = sync_valid_q;
  assign sync_cmd_o   = sync_cmd_q;

  // ERROR REPORT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
      error_q       <= '0;
    end else if (finishing && (burst_q.kind == WriteError ||
                               (burst_q.kind == WriteSync && !strobes_full))) begin
      error_valid_q     <= 1'b1;
      error_q.err_class <= burst_q.err_class;
      error_q.code      <= (burst_q.kind == WriteSync) ? CodeSyncWrite : burst_q.code;
      error_q.source    <= 8'(PortIndex);
      error_q.addr      <= burst_q.addr;
    end else if (error_taken_i) begin
      error_valid_q <= 1'b0;
    end
  end

  assign error_valid_o = error_valid_q;
  assign error_o       = error_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  logic aw_stalled;
  assign aw_stalled = aw_valid_i && !aw_ready_o;

  RequestHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_stalled |=> aw_valid_i);

  RequestStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_stalled |=> $stable(aw_i));

  logic w_stalled;
  assign w_stalled = w_valid_i && !w_ready_o;

  DataHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_stalled |=> w_valid_i);

  DataStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_stalled |=> $stable(w_i));

  LastMatchesLength :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handshake |-> w_i.last == last_beat);

  logic sync_stalled;
  assign sync_stalled = sync_valid_o && !sync_ready_i;

  SyncHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_stalled |=> sync_valid_o);

  SyncStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_stalled |=> $stable(sync_cmd_o));

  SyncAfterHandshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    handshake && burst_q.kind == WriteSync && strobes_full |=> sync_valid_o);

  SyncKindDefined :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sync_valid_o |-> sync_cmd_o.kind inside {SyncAcquire, SyncAcquireShared, SyncRelease,
                                             SyncArrive, SyncWait, SyncSignal, SyncBroadcast});

  ReadyWithBurst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_ready_q |-> burst_valid_q);

  LaneMatchesBeat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_ready_q |-> lane_q == (burst_q.kind inside {WritePlain, WriteAtomic} ||
                             (burst_q.kind == WriteCompareWide && beat_q != '0)));

  SyncRegisterFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    handshake && burst_q.kind == WriteSync |-> !sync_valid_q);

  ReportRegisterFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    finishing && burst_q.kind inside {WriteSync, WriteError} |-> !error_valid_q);

  OperandSize :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_q && lane_q |-> burst_q.size <= 3'd4);

  BurstCountInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_count_q <= 2'(BurstDepth));

  if (!PeerEnabled) begin : g_single_die_checks
    NoForwardOnSingleDie :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(sync_valid_o && sync_cmd_o.forward));
  end

  ForwardNeverArrive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sync_valid_o && sync_cmd_o.forward |-> sync_cmd_o.kind != SyncArrive);

  LoadNeedsSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> slot_valid_i);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
