// Per-thread status words and the registered wake lines.
module bfa_thread_status
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t    Cfg        = BfaDefaultCfg,
    parameter int unsigned NumReaders = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Immediate results
    input logic                            lock_write_valid_i,
    input logic        [ThreadIdWidth-1:0] lock_write_thread_i,
    input bfa_status_t                     lock_write_i,
    input logic                            barrier_write_valid_i,
    input logic        [ThreadIdWidth-1:0] barrier_write_thread_i,
    input bfa_status_t                     barrier_write_i,

    // Wakes, shown on wake_o one cycle later
    input logic [Cfg.num_threads-1:0]                     grant_wake_i,
    input logic [Cfg.num_threads-1:0]                     timeout_wake_i,
    input logic [Cfg.num_threads-1:0][   LockIdWidth-1:0] wake_lock_i,
    input logic [Cfg.num_threads-1:0]                     wake_shared_i,
    input logic [Cfg.num_threads-1:0]                     barrier_wake_i,
    input logic [Cfg.num_threads-1:0][BarrierIdWidth-1:0] wake_barrier_i,

    // Status reads, each word one cycle after its thread
    input  logic        [NumReaders-1:0][ThreadIdWidth-1:0] read_thread_i,
    output bfa_status_t [NumReaders-1:0]                    read_word_o,

    output logic [Cfg.num_threads-1:0] thread_waiting_o,
    output logic [Cfg.num_threads-1:0] wake_o
);

  localparam int unsigned NumThreads = Cfg.num_threads;

  // STORED FIELDS
  // Reserved bits of the word are constant zero, so only these fields are kept.
  typedef struct packed {
    bfa_sync_error_e        error;
    logic [LockIdWidth-1:0] index;
    logic                   shared;
    logic                   barrier;
    bfa_status_state_e      state;
  } stored_status_t;

  // Reserved bits of the incoming word are dropped on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic stored_status_t pack_status(input bfa_status_t word);
    stored_status_t stored;
    stored.error   = word.error;
    stored.index   = word.index;
    stored.shared  = word.shared;
    stored.barrier = word.barrier;
    stored.state   = word.state;
    return stored;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bfa_status_t unpack_status(input stored_status_t stored);
    bfa_status_t word;
    word         = '0;
    word.error   = stored.error;
    word.index   = stored.index;
    word.shared  = stored.shared;
    word.barrier = stored.barrier;
    word.state   = stored.state;
    return word;
  endfunction

  stored_status_t [NumThreads-1:0] status_q;
  stored_status_t [NumThreads-1:0] status_d;
  logic           [NumThreads-1:0] wake_q;
  logic           [NumThreads-1:0] waiting_q;
  logic           [NumThreads-1:0] waiting_d;
  logic           [NumThreads-1:0] wake_any;

  // NEXT STATUS
  // A wake outranks an immediate write to the same thread in the same cycle.
  // The waiting bit is kept apart from the word: a rejected command shows ERROR but
  // leaves its thread asleep until the wake.
  assign wake_any = grant_wake_i | timeout_wake_i | barrier_wake_i;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      status_d[thread]  = status_q[thread];
      waiting_d[thread] = waiting_q[thread];

      if ((barrier_write_valid_i && barrier_write_thread_i == ThreadIdWidth'(thread)
           && barrier_write_i.state == StatusWaiting)
          || (lock_write_valid_i && lock_write_thread_i == ThreadIdWidth'(thread)
              && lock_write_i.state == StatusWaiting)) begin
        waiting_d[thread] = 1'b1;
      end
      if (wake_any[thread]) begin
        waiting_d[thread] = 1'b0;
      end

      if (lock_write_valid_i && lock_write_thread_i == ThreadIdWidth'(thread)) begin
        status_d[thread] = pack_status(lock_write_i);
      end
      if (barrier_write_valid_i && barrier_write_thread_i == ThreadIdWidth'(thread)) begin
        status_d[thread] = pack_status(barrier_write_i);
      end

      if (barrier_wake_i[thread]) begin
        status_d[thread]         = '0;
        status_d[thread].state   = StatusReleased;
        status_d[thread].barrier = 1'b1;
        status_d[thread].index   = LockIdWidth'(wake_barrier_i[thread]);
      end
      if (timeout_wake_i[thread]) begin
        status_d[thread]        = '0;
        status_d[thread].state  = StatusTimeout;
        status_d[thread].index  = wake_lock_i[thread];
        status_d[thread].shared = wake_shared_i[thread];
      end
      if (grant_wake_i[thread]) begin
        status_d[thread]        = '0;
        status_d[thread].state  = StatusGranted;
        status_d[thread].index  = wake_lock_i[thread];
        status_d[thread].shared = wake_shared_i[thread];
      end
    end
  end

  // STATUS AND WAKE REGISTERS
  // Wake lines reset to ones: every thread sees a wake in the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q  <= '0;
      waiting_q <= '0;
      wake_q    <= '1;
    end else begin
      status_q  <= status_d;
      waiting_q <= waiting_d;
      wake_q    <= wake_any;
    end
  end

  assign wake_o = wake_q;

  assign thread_waiting_o = waiting_q;

  // READ PORTS
  // The thread number is registered on entry and the word is selected from the registers,
  // so a reader sees the word of the thread it showed one cycle before. The select is
  // decoded to one-hot lines from two predecoded halves, and the words are merged by an OR
  // tree, which is shallower than a tree of two-way muxes with a select of high fanout.
  localparam int unsigned LowBits = ThreadIdWidth / 2;
  localparam int unsigned HighBits = ThreadIdWidth - LowBits;

  logic [NumReaders-1:0][ThreadIdWidth-1:0] read_thread_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_thread_q <= '0;
    end else begin
      read_thread_q <= read_thread_i;
    end
  end

  for (genvar reader = 0; reader < NumReaders; reader++) begin : g_reader
    logic           [ 2**LowBits-1:0] low_select;
    logic           [2**HighBits-1:0] high_select;
    stored_status_t                   merged;

    always_comb begin
      low_select = '0;
      high_select = '0;
      low_select[read_thread_q[reader][LowBits-1:0]] = 1'b1;
      high_select[read_thread_q[reader][ThreadIdWidth-1:LowBits]] = 1'b1;
    end

    always_comb begin
      merged = '0;
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (high_select[thread>>LowBits] && low_select[thread&(2**LowBits-1)]) begin
          merged = merged | status_q[thread];
        end
      end
    end

    assign read_word_o[reader] = unpack_status(merged);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_wake_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((grant_wake_i & timeout_wake_i) | (grant_wake_i & barrier_wake_i)
      | (timeout_wake_i & barrier_wake_i)) == '0);

  // The sync lane hands on one command per cycle, and none in a cycle in which the lock engine
  // takes a moved node. Both units write a command's status one cycle after acceptance and a
  // moved node's one cycle after it is taken, so their immediate writes never meet.
  a_one_immediate_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(lock_write_valid_i && barrier_write_valid_i));

  a_lock_write_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lock_write_valid_i |-> 32'(lock_write_thread_i) < NumThreads);

  a_barrier_write_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    barrier_write_valid_i |-> 32'(barrier_write_thread_i) < NumThreads);
`endif

endmodule
