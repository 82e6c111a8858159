// Shared definitions of the Baitfish-AMU block.
package bfa_pkg;

  // FIXED WIDTHS
  // Index widths are sized for the full configuration, so reduced builds keep the same
  // interface structs and only use fewer entries.
  localparam int unsigned AddrWidth = 44;
  localparam int unsigned DataWidth = 128;
  localparam int unsigned StrbWidth = 16;
  localparam int unsigned IdWidth = 8;
  localparam int unsigned UserWidth = 7;
  localparam int unsigned LineWidth = 512;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineAddrWidth = AddrWidth - LineOffsetWidth;
  localparam int unsigned WordsPerLine = 4;
  localparam int unsigned WordIndexWidth = 2;
  localparam int unsigned ByteOffsetWidth = 4;
  localparam int unsigned PageOffsetWidth = 12;
  localparam int unsigned TimeWidth = 64;
  localparam int unsigned StampWidth = 16;

  localparam int unsigned PortIdWidth = 2;
  localparam int unsigned RespSlotWidth = 6;
  localparam int unsigned TrackerIdWidth = 5;
  localparam int unsigned OpIdWidth = 7;
  localparam int unsigned SlotIdWidth = 6;
  localparam int unsigned LockIdWidth = 8;
  localparam int unsigned ThreadIdWidth = 7;
  localparam int unsigned NodeIdWidth = ThreadIdWidth + 1;  // own and peer threads
  localparam int unsigned FwdTagWidth = 4;
  localparam int unsigned BarrierIdWidth = 6;
  localparam int unsigned PageIdWidth = 8;
  localparam int unsigned SnoopIdWidth = 8;
  localparam int unsigned ParticipantWidth = 8;

  // CONFIGURATION
  typedef struct packed {
    int unsigned num_ports;
    int unsigned num_trackers;
    int unsigned num_ops;
    int unsigned num_lines;
    int unsigned num_locks;
    int unsigned num_threads;
    int unsigned peer_threads;  // zero on a single die
    int unsigned fwd_depth;  // forward-table entries, nonzero with peer threads
    int unsigned link_latency;  // largest adapter latency, sets the alive hold
    int unsigned num_barriers;
    int unsigned num_walkers;
    int unsigned num_pages;
    int unsigned resp_slots;
    int unsigned write_clean_credits;
    int unsigned ack_queue_depth;
    logic [AddrWidth-1:0] atomic_base;
    logic [AddrWidth-1:0] atomic_size;
    logic [AddrWidth-1:0] sync_base;
    logic [AddrWidth-1:0] sync_size;
    logic [31:0] id_value;
  } bfa_cfg_t;

  localparam bfa_cfg_t BfaDefaultCfg = '{
      num_ports: 4,
      num_trackers: 32,
      num_ops: 128,
      num_lines: 64,
      num_locks: 256,
      num_threads: 128,
      peer_threads: 0,
      fwd_depth: 0,
      link_latency: 0,
      num_barriers: 64,
      num_walkers: 4,
      num_pages: 256,
      resp_slots: 64,
      write_clean_credits: 8,
      ack_queue_depth: 8,
      atomic_base: 44'h000_4000_0000,
      atomic_size: 44'h000_0010_0000,
      sync_base: 44'h000_4010_0000,
      sync_size: 44'h000_0001_0000,
      id_value: 32'hBFA0_0100
  };

  // Dual-die package: the peer instance has as many threads as this one
  localparam bfa_cfg_t BfaDualDieCfg = '{
      num_ports: 4,
      num_trackers: 32,
      num_ops: 128,
      num_lines: 64,
      num_locks: 256,
      num_threads: 128,
      peer_threads: 128,
      fwd_depth: 8,
      link_latency: 16,
      num_barriers: 64,
      num_walkers: 4,
      num_pages: 256,
      resp_slots: 64,
      write_clean_credits: 8,
      ack_queue_depth: 8,
      atomic_base: 44'h000_4000_0000,
      atomic_size: 44'h000_0010_0000,
      sync_base: 44'h000_4010_0000,
      sync_size: 44'h000_0001_0000,
      id_value: 32'hBFA0_0100
  };

  // Proof size: 4 trackers, 8 operations, 4 locks, 8 nodes
  localparam bfa_cfg_t BfaFormalCfg = '{
      num_ports: 2,
      num_trackers: 4,
      num_ops: 8,
      num_lines: 8,
      num_locks: 4,
      num_threads: 8,
      peer_threads: 0,
      fwd_depth: 0,
      link_latency: 0,
      num_barriers: 2,
      num_walkers: 2,
      num_pages: 256,
      resp_slots: 8,
      write_clean_credits: 2,
      ack_queue_depth: 4,
      atomic_base: 44'h000_4000_0000,
      atomic_size: 44'h000_0010_0000,
      sync_base: 44'h000_4010_0000,
      sync_size: 44'h000_0001_0000,
      id_value: 32'hBFA0_0100
  };

  // Smallest whole block: one port, with every table at or just above its macro size
  localparam bfa_cfg_t BfaLayoutTopCfg = '{
      num_ports: 1,
      num_trackers: 16,
      num_ops: 16,
      num_lines: 16,
      num_locks: 4,
      num_threads: 8,
      peer_threads: 0,
      fwd_depth: 0,
      link_latency: 0,
      num_barriers: 2,
      num_walkers: 2,
      num_pages: 16,
      resp_slots: 4,
      write_clean_credits: 1,
      ack_queue_depth: 1,
      atomic_base: 44'h000_4000_0000,
      atomic_size: 44'h000_0010_0000,
      sync_base: 44'h000_4010_0000,
      sync_size: 44'h000_0001_0000,
      id_value: 32'hBFA0_0100
  };

  // Lock engine layout: every walker, with the threads cut to what fits one layout
  localparam bfa_cfg_t BfaLayoutLockCfg = '{
      num_ports: 4,
      num_trackers: 32,
      num_ops: 128,
      num_lines: 64,
      num_locks: 8,
      num_threads: 24,
      peer_threads: 0,
      fwd_depth: 0,
      link_latency: 0,
      num_barriers: 64,
      num_walkers: 4,
      num_pages: 256,
      resp_slots: 64,
      write_clean_credits: 8,
      ack_queue_depth: 8,
      atomic_base: 44'h000_4000_0000,
      atomic_size: 44'h000_0010_0000,
      sync_base: 44'h000_4010_0000,
      sync_size: 44'h000_0001_0000,
      id_value: 32'hBFA0_0100
  };

  // Dual-die lock engine layout: the lock layout's nodes, half of them for the peer die
  localparam bfa_cfg_t BfaLayoutLockDualCfg = '{
      num_ports: 4,
      num_trackers: 32,
      num_ops: 128,
      num_lines: 64,
      num_locks: 8,
      num_threads: 12,
      peer_threads: 12,
      fwd_depth: 0,
      link_latency: 0,
      num_barriers: 64,
      num_walkers: 4,
      num_pages: 256,
      resp_slots: 64,
      write_clean_credits: 8,
      ack_queue_depth: 8,
      atomic_base: 44'h000_4000_0000,
      atomic_size: 44'h000_0010_0000,
      sync_base: 44'h000_4010_0000,
      sync_size: 44'h000_0001_0000,
      id_value: 32'hBFA0_0100
  };

  // Issue stage layout: every tracker, with the operations and lines at the macro minimum
  localparam bfa_cfg_t BfaLayoutIssueCfg = '{
      num_ports: 4,
      num_trackers: 32,
      num_ops: 16,
      num_lines: 16,
      num_locks: 256,
      num_threads: 128,
      peer_threads: 0,
      fwd_depth: 0,
      link_latency: 0,
      num_barriers: 64,
      num_walkers: 4,
      num_pages: 16,
      resp_slots: 64,
      write_clean_credits: 8,
      ack_queue_depth: 8,
      atomic_base: 44'h000_4000_0000,
      atomic_size: 44'h000_0010_0000,
      sync_base: 44'h000_4010_0000,
      sync_size: 44'h000_0001_0000,
      id_value: 32'hBFA0_0100
  };

  // Barrier layout: half of the barriers, each with the same logic as at full size
  localparam bfa_cfg_t BfaLayoutBarrierCfg = '{
      num_ports: 4,
      num_trackers: 32,
      num_ops: 128,
      num_lines: 64,
      num_locks: 256,
      num_threads: 128,
      peer_threads: 0,
      fwd_depth: 0,
      link_latency: 0,
      num_barriers: 32,
      num_walkers: 4,
      num_pages: 256,
      resp_slots: 64,
      write_clean_credits: 8,
      ack_queue_depth: 8,
      atomic_base: 44'h000_4000_0000,
      atomic_size: 44'h000_0010_0000,
      sync_base: 44'h000_4010_0000,
      sync_size: 44'h000_0001_0000,
      id_value: 32'hBFA0_0100
  };

  // Link wake ports keep one bit on a single die, where they are inert
  function automatic int unsigned peer_wake_width(input int unsigned peer_threads);
    return peer_threads == 0 ? 1 : peer_threads;
  endfunction

  // AXI5 ENCODINGS
  typedef enum logic [1:0] {
    BurstFixed = 2'b00,
    BurstIncr  = 2'b01,
    BurstWrap  = 2'b10
  } bfa_axi_burst_e;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExokay = 2'b01,
    RespSlverr = 2'b10,
    RespDecerr = 2'b11
  } bfa_axi_resp_e;

  // AWATOP[5:4]
  localparam logic [1:0] AtopNone = 2'b00;
  localparam logic [1:0] AtopStore = 2'b01;
  localparam logic [1:0] AtopLoad = 2'b10;
  localparam logic [5:0] AtopSwap = 6'b110000;
  localparam logic [5:0] AtopCompare = 6'b110001;

  // AXI CHANNELS
  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
    logic [5:0]           atop;
    logic [UserWidth-1:0] user;
  } bfa_axi_aw_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strb;
    logic                 last;
  } bfa_axi_w_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [1:0]         resp;
  } bfa_axi_b_t;

  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
    logic [UserWidth-1:0] user;
  } bfa_axi_ar_t;

  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [DataWidth-1:0] data;
    logic [1:0]           resp;
    logic                 last;
  } bfa_axi_r_t;

  typedef struct packed {
    bfa_axi_aw_t aw;
    logic        aw_valid;
    bfa_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    bfa_axi_ar_t ar;
    logic        ar_valid;
    logic        r_ready;
  } bfa_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    logic       b_valid;
    bfa_axi_b_t b;
    logic       ar_ready;
    logic       r_valid;
    bfa_axi_r_t r;
  } bfa_axi_rsp_t;

  // PORT RESPONSES
  // Atomic with read data, queued in AW order for the R channel. A refused one has extra_beats
  // zero beats after the first (AWLEN, halved and rounded down for AtomicCompare).
  typedef struct packed {
    logic [7:0]               extra_beats;
    logic [RespSlotWidth-1:0] slot;
  } bfa_atomic_read_t;

  // APB4
  localparam int unsigned ApbAddrWidth = 16;

  typedef struct packed {
    logic [ApbAddrWidth-1:0] paddr;
    logic [2:0]              pprot;
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [31:0]             pwdata;
    logic [3:0]              pstrb;
  } bfa_apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } bfa_apb_rsp_t;

  // COHERENCE CHANNELS
  typedef enum logic [0:0] {
    CohAcquireUnique = 1'b0,
    CohWriteClean    = 1'b1
  } bfa_coh_req_e;

  // Unit to home. An ACQUIRE_UNIQUE carries the eviction of the victim its miss chose.
  typedef struct packed {
    bfa_coh_req_e              kind;
    logic [LineAddrWidth-1:0]  line;
    logic [TrackerIdWidth-1:0] tracker;
    logic                      evict_valid;
    logic [LineAddrWidth-1:0]  evict_line;
    logic                      evict_dirty;
    logic [LineWidth-1:0]      data;         // eviction data or written bytes
    logic [LineBytes-1:0]      mask;         // WRITE_CLEAN byte mask
  } bfa_coh_req_t;

  // Home to unit: DATA_UNIQUE
  typedef struct packed {
    logic [TrackerIdWidth-1:0] tracker;
    logic [LineWidth-1:0]      data;
  } bfa_coh_rsp_t;

  typedef enum logic [0:0] {
    SnpInvalidate = 1'b0,
    SnpShared     = 1'b1
  } bfa_snp_e;

  typedef struct packed {
    bfa_snp_e                 kind;
    logic [SnoopIdWidth-1:0]  snoop;
    logic [LineAddrWidth-1:0] line;
  } bfa_coh_snp_t;

  typedef enum logic [2:0] {
    AckCompAck  = 3'd0,
    AckRspI     = 3'd1,
    AckRspIData = 3'd2,
    AckRspS     = 3'd3,
    AckRspSData = 3'd4
  } bfa_ack_e;

  // Unit to home: COMP_ACK (tracker and line) and snoop responses (snoop number and data)
  typedef struct packed {
    bfa_ack_e                  kind;
    logic [TrackerIdWidth-1:0] tracker;
    logic [LineAddrWidth-1:0]  line;
    logic [SnoopIdWidth-1:0]   snoop;
    logic [LineWidth-1:0]      data;
  } bfa_coh_ack_t;

  // MEMORY OPERATIONS
  typedef enum logic [2:0] {
    MemRead          = 3'd0,
    MemWrite         = 3'd1,
    MemAtomicStore   = 3'd2,
    MemAtomicLoad    = 3'd3,
    MemAtomicSwap    = 3'd4,
    MemAtomicCompare = 3'd5
  } bfa_mem_kind_e;

  // Same order as AWATOP[2:0]
  typedef enum logic [2:0] {
    AtomicAdd  = 3'd0,
    AtomicClr  = 3'd1,
    AtomicEor  = 3'd2,
    AtomicSet  = 3'd3,
    AtomicSmax = 3'd4,
    AtomicSmin = 3'd5,
    AtomicUmax = 3'd6,
    AtomicUmin = 3'd7
  } bfa_atomic_op_e;

  // Operand bytes sit on the byte lanes of their address within the 16-byte word. For
  // AtomicCompare the adapter has already moved the compare and swap values onto the
  // lanes of the target, so both fields line up with strb.
  typedef struct packed {
    bfa_mem_kind_e              kind;
    bfa_atomic_op_e             atomic_op;
    logic                       big_endian;
    logic [2:0]                 size;        // log2 of operand bytes, 0 to 4
    logic [LineAddrWidth-1:0]   line;
    logic [WordIndexWidth-1:0]  word;
    logic [ByteOffsetWidth-1:0] offset;      // first byte of the operand
    logic [StrbWidth-1:0]       strb;        // bytes read or written
    logic [DataWidth-1:0]       data;        // write data, operand or swap value
    logic [DataWidth-1:0]       compare;     // AtomicCompare compare value
  } bfa_mem_op_t;

  typedef struct packed {
    logic [PortIdWidth-1:0]   port;
    logic [RespSlotWidth-1:0] slot;
  } bfa_mem_tag_t;

  typedef struct packed {
    bfa_mem_op_t           op;
    bfa_mem_tag_t          tag;
    logic [StampWidth-1:0] stamp;  // cycle it entered the port's output queue
  } bfa_mem_req_t;

  // Written at W: read data or the old value, on its byte lanes
  typedef struct packed {
    bfa_mem_tag_t         tag;
    logic [DataWidth-1:0] data;
  } bfa_mem_resp_t;

  // MEMORY PIPELINE TO COHERENCE AGENT
  typedef struct packed {
    logic [TrackerIdWidth-1:0] tracker;
    logic [LineAddrWidth-1:0]  line;
    logic                      evict_valid;
    logic [LineAddrWidth-1:0]  evict_line;
    logic                      evict_dirty;
    logic [LineWidth-1:0]      evict_data;
  } bfa_acquire_t;

  typedef struct packed {
    logic [LineAddrWidth-1:0] line;
    logic [LineWidth-1:0]     data;
    logic [LineBytes-1:0]     mask;
  } bfa_write_clean_t;

  typedef struct packed {
    logic [TrackerIdWidth-1:0] tracker;
    logic [LineAddrWidth-1:0]  line;
  } bfa_comp_ack_t;

  typedef struct packed {
    bfa_ack_e                kind;
    logic [SnoopIdWidth-1:0] snoop;
    logic [LineWidth-1:0]    data;
  } bfa_snoop_rsp_t;

  // ATOMIC ALU
  typedef struct packed {
    bfa_mem_kind_e              kind;
    bfa_atomic_op_e             atomic_op;
    logic                       big_endian;
    logic [2:0]                 size;
    logic [ByteOffsetWidth-1:0] offset;
    logic [StrbWidth-1:0]       strb;
  } bfa_alu_op_t;

  // BARRIER STATE (register readback)
  typedef struct packed {
    logic                        sense;
    logic                        release_pending;
    logic [ParticipantWidth-1:0] arrived;
  } bfa_barrier_state_t;

  // SYNC COMMANDS
  // The kind is offset bits [14:12], so area 1 holds the condition-variable commands
  typedef enum logic [2:0] {
    SyncAcquire       = 3'd0,
    SyncAcquireShared = 3'd1,
    SyncRelease       = 3'd2,
    SyncArrive        = 3'd3,
    SyncWait          = 3'd4,
    SyncSignal        = 3'd5,
    SyncBroadcast     = 3'd6
  } bfa_sync_kind_e;

  localparam logic [TimeWidth-1:0] NoDeadline = '1;

  typedef struct packed {
    bfa_sync_kind_e           kind;
    logic [LockIdWidth-1:0]   index;     // lock, or barrier for ARRIVE
    logic [ThreadIdWidth-1:0] thread;
    logic [TimeWidth-1:0]     deadline;
    logic [1:0]               level;     // priority, 3 highest
    logic                     sense;
    logic                     forward;   // offset bit 15, for a lock of the peer die
    logic                     peer;      // forwarded in, thread of the peer die
    bfa_mem_tag_t             tag;
    logic [StampWidth-1:0]    stamp;
  } bfa_sync_cmd_t;

  typedef struct packed {
    bfa_mem_tag_t tag;
    logic         error;
    logic         peer;   // a forwarded command at its home, answered over the link
  } bfa_sync_done_t;

  // Done sources of the ports: lock engine, barrier unit and link
  localparam int unsigned SyncDoneSources = 3;

  // Sync aperture: offset[15] peer die, [14] area, [13:12] command, [11:4] index, [3:0] zero.
  // Command data: [63:0] deadline, [65:64] priority, [66] sense.
  localparam int unsigned SyncKindLsb = 12;
  localparam int unsigned SyncKindWidth = 3;
  localparam int unsigned SyncIndexLsb = 4;
  localparam int unsigned SyncAreaLsb = 14;
  localparam int unsigned SyncPeerBit = 15;
  localparam int unsigned SyncPriorityLsb = 64;
  localparam int unsigned SyncSenseBit = 66;

  // THREAD STATUS
  typedef enum logic [2:0] {
    StatusReset    = 3'd0,
    StatusIdle     = 3'd1,
    StatusGranted  = 3'd2,
    StatusWaiting  = 3'd3,
    StatusTimeout  = 3'd4,
    StatusReleased = 3'd5,
    StatusError    = 3'd6
  } bfa_status_state_e;

  typedef enum logic [3:0] {
    SyncErrNone            = 4'd0,
    SyncErrNotHolder       = 4'd1,
    SyncErrAlreadyHeld     = 4'd2,
    SyncErrThreadWaiting   = 4'd3,
    SyncErrSharedExclusive = 4'd4,
    SyncErrBarrierSense    = 4'd5,
    SyncErrBarrierDisabled = 4'd6,
    SyncErrBadIndex        = 4'd7,
    SyncErrBadThread       = 4'd8,
    SyncErrWrongMode       = 4'd9,
    SyncErrCountOverflow   = 4'd10,
    SyncErrPeerDown        = 4'd11,
    SyncErrPeerReset       = 4'd12
  } bfa_sync_error_e;

  typedef struct packed {
    logic [11:0]            reserved_high;
    bfa_sync_error_e        error;
    logic [LockIdWidth-1:0] index;
    logic [2:0]             reserved_low;
    logic                   shared;
    logic                   barrier;
    bfa_status_state_e      state;
  } bfa_status_t;

  // DIE-TO-DIE LINK
  // A forwarded command or status read, tagged with the requester's forward-table entry
  typedef struct packed {
    logic                     read;      // status read, no command
    bfa_sync_kind_e           kind;
    logic [LockIdWidth-1:0]   index;
    logic [ThreadIdWidth-1:0] thread;    // requester's own numbering
    logic [TimeWidth-1:0]     deadline;
    logic [1:0]               level;
    logic [FwdTagWidth-1:0]   tag;
  } bfa_fwd_req_t;

  // The home's answer: the thread's status word after the command, or the word read
  typedef struct packed {
    logic [FwdTagWidth-1:0] tag;
    logic                   error;
    bfa_status_t            status;
  } bfa_fwd_rsp_t;

  // The link's answer to a bit-15 status read, for the port and slot that handed it on
  typedef struct packed {
    bfa_mem_tag_t tag;
    logic         error;   // RDATA zero with SLVERR
    bfa_status_t  status;
  } bfa_fwd_read_done_t;

  // LOCK AND BARRIER CONFIGURATION
  typedef enum logic [2:0] {
    LockFifo         = 3'd0,
    LockPriority     = 3'd1,
    LockReaderWriter = 3'd2,
    LockSemaphore    = 3'd3,
    LockCondition    = 3'd4
  } bfa_lock_mode_e;

  localparam int unsigned SemCountWidth = 16;
  localparam logic [SemCountWidth-1:0] SemCountMax = '1;

  // LockMode register: the initial count is used by a semaphore, the mutex by a condition
  // variable, and both are kept as written in every mode
  typedef struct packed {
    logic [SemCountWidth-1:0] initial_count;
    logic [LockIdWidth-1:0]   mutex;
    logic [4:0]               reserved;
    bfa_lock_mode_e           mode;
  } bfa_lock_cfg_t;

  typedef struct packed {
    logic                        enable;
    logic                        timed;
    logic [ParticipantWidth-1:0] count;   // 1 to 128
    logic [TimeWidth-1:0]        period;
  } bfa_barrier_cfg_t;

  // ERRORS
  typedef enum logic [2:0] {
    ErrClassDecode   = 3'd0,  // DECERR
    ErrClassAccess   = 3'd1,  // malformed atomic or sync access, SLVERR
    ErrClassSync     = 3'd2,  // rejected sync command
    ErrClassConfig   = 3'd3,  // refused register write
    ErrClassProtocol = 3'd4,  // unexpected coherence message
    ErrClassPeer     = 3'd5   // clean-up after the peer die's reset
  } bfa_err_class_e;

  localparam int unsigned NumErrClasses = 5;

  // Error codes within each class
  localparam logic [3:0] DecodeErrRead = 4'd0;
  localparam logic [3:0] DecodeErrWrite = 4'd1;

  localparam logic [3:0] AccessErrBurstRule = 4'd1;
  localparam logic [3:0] AccessErrAtomicSize = 4'd2;
  localparam logic [3:0] AccessErrAtomicAlign = 4'd3;
  localparam logic [3:0] AccessErrAtomicBurst = 4'd4;
  localparam logic [3:0] AccessErrAtomicType = 4'd5;
  localparam logic [3:0] AccessErrSyncAtomic = 4'd6;
  localparam logic [3:0] AccessErrSyncWrite = 4'd7;
  localparam logic [3:0] AccessErrSyncRead = 4'd8;

  localparam logic [3:0] ConfigErrUnmapped = 4'd1;
  localparam logic [3:0] ConfigErrReadOnly = 4'd2;
  localparam logic [3:0] ConfigErrBusy = 4'd3;
  localparam logic [3:0] ConfigErrValue = 4'd4;

  localparam logic [3:0] ProtocolErrDataNotAcquiring = 4'd1;
  localparam logic [3:0] ProtocolErrDataDuplicate = 4'd2;
  localparam logic [3:0] ProtocolErrDataBadTracker = 4'd3;
  localparam logic [3:0] ProtocolErrSecondSnoop = 4'd4;

  typedef struct packed {
    bfa_err_class_e       err_class;
    logic [3:0]           code;
    logic [7:0]           source;     // port, thread, tracker or snoop
    logic [AddrWidth-1:0] addr;       // address, line, lock or barrier
  } bfa_err_event_t;

  // Error sources into the capture logic: ports 0 to 3, then these
  localparam int unsigned ErrSourceSnoop = 4;  // second snoops, from the coherence agent
  localparam int unsigned ErrSourceCoh = 5;  // DATA_UNIQUE errors
  localparam int unsigned ErrSourceLock = 6;
  localparam int unsigned ErrSourceBarrier = 7;
  localparam int unsigned NumErrSources = 8;

  // REGISTER MAP (APB byte offsets)
  localparam logic [ApbAddrWidth-1:0] RegId = 16'h0000;
  localparam logic [ApbAddrWidth-1:0] RegErrStatus = 16'h0010;
  localparam logic [ApbAddrWidth-1:0] RegErrEnable = 16'h0014;
  localparam logic [ApbAddrWidth-1:0] RegErrCount = 16'h0018;
  localparam logic [ApbAddrWidth-1:0] RegErrInfo = 16'h0020;
  localparam logic [ApbAddrWidth-1:0] RegErrAddrLow = 16'h0024;
  localparam logic [ApbAddrWidth-1:0] RegErrAddrHigh = 16'h0028;
  localparam logic [ApbAddrWidth-1:0] RegLinkStatus = 16'h0030;
  localparam logic [ApbAddrWidth-1:0] RegPageBase = 16'h0100;
  localparam logic [ApbAddrWidth-1:0] RegLockModeBase = 16'h0400;
  localparam logic [ApbAddrWidth-1:0] RegStatusBase = 16'h0800;
  localparam logic [ApbAddrWidth-1:0] RegPeerStatusBase = 16'h0A00;
  localparam logic [ApbAddrWidth-1:0] RegLockCountBase = 16'h0C00;
  localparam logic [ApbAddrWidth-1:0] RegBarrierBase = 16'h1000;
  localparam int unsigned RegBarrierStride = 32;
  localparam logic [4:0] RegBarrierConfig = 5'h00;
  localparam logic [4:0] RegBarrierState = 5'h04;
  localparam logic [4:0] RegBarrierReleaseLow = 5'h08;
  localparam logic [4:0] RegBarrierReleaseHigh = 5'h0C;
  localparam logic [4:0] RegBarrierPeriodLow = 5'h10;
  localparam logic [4:0] RegBarrierPeriodHigh = 5'h14;

  // AXI BURST RULES
  // A plain burst in the atomic region needs AxSIZE of at most 16 bytes and a defined AxBURST,
  // and a WRAP burst also needs 2, 4, 8 or 16 beats and an address aligned to its beat size.
  function automatic logic axi_burst_legal(input logic [PageOffsetWidth-1:0] addr,
                                           input logic [7:0] len, input logic [2:0] size,
                                           input logic [1:0] burst);
    logic [PageOffsetWidth-1:0] size_mask;
    logic                       legal;
    size_mask = PageOffsetWidth'((12'd1 << size) - 1'b1);
    legal = size <= 3'd4 && burst != 2'b11;
    if (burst == BurstWrap) begin
      legal = legal && (addr & size_mask) == '0 &&
              (len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15);
    end
    return legal;
  endfunction

endpackage
