// Types shared by the units of the memory pipeline.
package bfa_mem_pkg;

  import bfa_pkg::*;

  // OPERATION FIELDS
  // Operands live in the operand RAM, everything else in flops.
  typedef struct packed {
    logic [StrbWidth-1:0] strb;
    logic [DataWidth-1:0] compare;
    logic [DataWidth-1:0] data;
  } bfa_operands_t;

  typedef struct packed {
    bfa_mem_kind_e              kind;
    bfa_atomic_op_e             atomic_op;
    logic                       big_endian;
    logic [2:0]                 size;
    logic [WordIndexWidth-1:0]  word;
    logic [ByteOffsetWidth-1:0] offset;
    bfa_mem_tag_t               tag;
  } bfa_op_control_t;

  // TRACKER AND LINE STATES
  typedef enum logic [1:0] {
    TrackerWait      = 2'd0,  // request not issued yet
    TrackerAcquiring = 2'd1,
    TrackerOwned     = 2'd2   // fill issued, queue draining
  } bfa_tracker_state_e;

  typedef enum logic [1:0] {
    LineInvalid = 2'd0,
    LineShared  = 2'd1,
    LineUnique  = 2'd2
  } bfa_line_state_e;

  // ISSUED ITEMS
  typedef enum logic [1:0] {
    IssueOp        = 2'd0,
    IssueSnoopRead = 2'd1,
    IssueAcquire   = 2'd2
  } bfa_issue_kind_e;

  typedef struct packed {
    bfa_issue_kind_e           kind;
    logic                      fill;
    logic                      from_table;
    logic [OpIdWidth-1:0]      entry;
    logic [TrackerIdWidth-1:0] tracker;
    logic [SlotIdWidth-1:0]    slot;
    logic [LineAddrWidth-1:0]  line;
    bfa_op_control_t           control;
    logic                      write_through;  // write-clean credit taken
    bfa_snp_e                  snoop_kind;
    logic [SnoopIdWidth-1:0]   snoop;
    logic                      evict_valid;
    logic                      evict_dirty;
    logic [LineAddrWidth-1:0]  evict_line;
  } bfa_issue_t;

  // HELPERS
  // Each helper takes the fields it needs from a whole operation
  // verilator lint_off UNUSEDSIGNAL
  function automatic bfa_op_control_t make_control(input bfa_mem_op_t op, input bfa_mem_tag_t tag);
    bfa_op_control_t control;
    control.kind       = op.kind;
    control.atomic_op  = op.atomic_op;
    control.big_endian = op.big_endian;
    control.size       = op.size;
    control.word       = op.word;
    control.offset     = op.offset;
    control.tag        = tag;
    return control;
  endfunction

  function automatic bfa_operands_t make_operands(input bfa_mem_op_t op);
    bfa_operands_t operands;
    operands.strb    = op.strb;
    operands.compare = op.compare;
    operands.data    = op.data;
    return operands;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ADD and the four compares run through the split adder in X1 and X2
  function automatic logic op_arithmetic(input bfa_mem_kind_e kind,
                                         input bfa_atomic_op_e atomic_op);
    return kind inside {MemAtomicStore, MemAtomicLoad}
        && atomic_op inside {AtomicAdd, AtomicSmax, AtomicSmin, AtomicUmax, AtomicUmin};
  endfunction

  // Every kind but a plain read may write, and so needs unique permission
  function automatic logic kind_writes(input bfa_mem_kind_e kind);
    return kind != MemRead;
  endfunction

endpackage
