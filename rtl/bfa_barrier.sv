// Counting and timed barriers with sense reversal.
module bfa_barrier
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDefaultCfg
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [TimeWidth-1:0] timebase_i,

    input  logic          cmd_valid_i,
    output logic          cmd_ready_o,
    // Deadline, priority and stamp mean nothing to an ARRIVE
    /* verilator lint_off UNUSEDSIGNAL */
    input  bfa_sync_cmd_t cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic           done_valid_o,
    output bfa_sync_done_t done_o,

    output logic                            status_write_valid_o,
    output logic        [ThreadIdWidth-1:0] status_write_thread_o,
    output bfa_status_t                     status_write_o,

    input  logic           [Cfg.num_threads-1:0]                     thread_waiting_i,
    input  logic                                                     lock_accept_i,
    input  logic           [  ThreadIdWidth-1:0]                     lock_accept_thread_i,
    input  bfa_sync_kind_e                                           lock_accept_kind_i,
    input  logic                                                     lock_accept_forward_i,
    input  logic           [Cfg.num_threads-1:0]                     peer_busy_i,
    input  logic                                                     requeue_take_i,
    output logic           [Cfg.num_threads-1:0]                     wake_o,
    output logic           [Cfg.num_threads-1:0][BarrierIdWidth-1:0] wake_barrier_o,

    input  bfa_barrier_cfg_t   [Cfg.num_barriers-1:0]                barrier_cfg_i,
    output logic               [Cfg.num_barriers-1:0]                barrier_busy_o,
    output bfa_barrier_state_t [Cfg.num_barriers-1:0]                barrier_state_o,
    input  logic                                                     release_write_valid_i,
    input  logic               [  BarrierIdWidth-1:0]                release_write_index_i,
    input  logic               [       TimeWidth-1:0]                release_write_time_i,
    output logic               [Cfg.num_barriers-1:0][TimeWidth-1:0] release_time_o,

    output logic           error_valid_o,
    output bfa_err_event_t error_o
);

  localparam int unsigned NumBarriers = Cfg.num_barriers;
  localparam int unsigned NumThreads = Cfg.num_threads;

  // BARRIER STATE
  // One release can be pending per sense value, so the next episode can close while the
  // release of the one before still waits for its time.
  logic [NumBarriers-1:0]                                      sense_q;
  logic [NumBarriers-1:0][ParticipantWidth-1:0]                arrived_q;
  logic [NumBarriers-1:0][                 1:0]                pending_q;
  logic [NumBarriers-1:0][                 1:0][TimeWidth-1:0] fire_time_q;
  logic [NumBarriers-1:0][       TimeWidth-1:0]                release_time_q;

  // Per-thread episode
  logic [ NumThreads-1:0]                                      waiting_q;
  logic [ NumThreads-1:0][  BarrierIdWidth-1:0]                thread_barrier_q;
  logic [ NumThreads-1:0]                                      thread_sense_q;

  // LOOK-AHEAD TIMEBASE
  // The timebase is registered on entry, so timebase_q lags it by one. timebase_ahead_q is
  // formed from that copy and holds timebase + 2 of the current cycle. The fire flags are
  // registered, so a release compares one cycle early and its wake reaches the thread-status
  // register in the cycle before the timebase reaches X. Both copies are wrong for two
  // cycles after reset, when no release can be pending.
  logic [  TimeWidth-1:0]                                      timebase_q;
  logic [  TimeWidth-1:0]                                      timebase_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timebase_q       <= '0;
      timebase_ahead_q <= '0;
    end else begin
      timebase_q       <= timebase_i;
      timebase_ahead_q <= timebase_q + TimeWidth'(4);
    end
  end

  // ARRIVAL CHECK
  logic            [BarrierIdWidth-1:0]      barrier;
  logic            [ ThreadIdWidth-1:0]      thread;
  logic                                      index_in_range;
  logic                                      thread_in_range;
  logic                                      accept;
  logic                                      accepted;
  bfa_sync_error_e                           reject_code;

  logic            [    NumThreads-1:0]      thread_busy;
  logic            [   NumBarriers-1:0]      barrier_disabled;
  logic            [   NumBarriers-1:0][1:0] barrier_refused;
  logic            [   NumBarriers-1:0][1:0] sense_refused;
  logic            [   NumBarriers-1:0]      closes;

  for (genvar index = 0; index < NumBarriers; index++) begin : g_check
    assign barrier_disabled[index] = !barrier_cfg_i[index].enable;
    for (genvar sense = 0; sense < 2; sense++) begin : g_sense
      // Wrong sense, or a release of this sense still pending
      assign sense_refused[index][sense] = barrier_cfg_i[index].enable
          && (sense_q[index] != 1'(sense) || pending_q[index][sense]);
      assign barrier_refused[index][sense] = barrier_disabled[index] || sense_refused[index][sense];
    end
    assign closes[index] = arrived_q[index] + 1'b1 >= barrier_cfg_i[index].count;
  end

  // A thread that waits at the peer die is waiting here too
  if (Cfg.peer_threads != 0) begin : g_peer_busy
    assign thread_busy = thread_waiting_i | waiting_q | peer_busy_i;
  end else begin : g_own_busy
    logic unused_peer;
    assign unused_peer = ^{peer_busy_i, lock_accept_forward_i};
    assign thread_busy = thread_waiting_i | waiting_q;
  end

  assign barrier = cmd_i.index[BarrierIdWidth-1:0];
  assign thread = cmd_i.thread;
  assign index_in_range = 32'(cmd_i.index) < NumBarriers;
  assign thread_in_range = 32'(thread) < NumThreads;

  logic bad_index;
  logic thread_waiting;
  logic disabled;
  logic refused;
  logic sense_bad;
  logic rejected;

  assign bad_index = !index_in_range;
  assign thread_waiting = thread_busy[thread];
  assign disabled = barrier_disabled[barrier];
  assign refused = barrier_refused[barrier][cmd_i.sense];
  assign sense_bad = sense_refused[barrier][cmd_i.sense];

  // Codes 7, 3, 6 and 5 in that order of priority
  always_comb begin
    reject_code = bfa_sync_error_e'({
      1'b0,
      bad_index || (!thread_waiting && refused),
      bad_index || thread_waiting || disabled,
      bad_index || thread_waiting || sense_bad
    });
    if (!thread_in_range) begin
      reject_code = SyncErrBadThread;
    end
  end

  assign rejected = !thread_in_range || bad_index || thread_waiting || refused;

  // ACQUIRE OR WAIT IN S1
  // An ARRIVE waits behind an acquire of its own thread that the lock engine accepted in the
  // cycle before, and behind a WAIT of its own thread for both of the WAIT's S1 cycles. The
  // lock command's S1 result then shows in thread_waiting_i, so a queued acquire or WAIT
  // rejects the ARRIVE and the thread never waits on a lock and a barrier at once. A bit-15
  // ACQUIRE, ACQUIRE_SHARED or WAIT has one S1 cycle, which sets the thread peer-busy.
  logic lock_forward;
  logic lock_acquire_q;
  logic [ThreadIdWidth-1:0] lock_acquire_thread_q;
  logic [1:0] lock_wait_q;  // WAIT accepted one and two cycles before
  logic [1:0][ThreadIdWidth-1:0] lock_wait_thread_q;
  logic wait_hold;

  assign lock_forward = Cfg.peer_threads != 0 && lock_accept_forward_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_acquire_q        <= 1'b0;
      lock_acquire_thread_q <= '0;
      lock_wait_q           <= '0;
      lock_wait_thread_q    <= '0;
    end else begin
      lock_acquire_q <= lock_accept_i
          && (lock_accept_kind_i == SyncAcquire || lock_accept_kind_i == SyncAcquireShared
              || lock_forward && lock_accept_kind_i == SyncWait);
      lock_acquire_thread_q <= lock_accept_thread_i;
      lock_wait_q <= {
        lock_wait_q[0], lock_accept_i && lock_accept_kind_i == SyncWait && !lock_forward
      };
      lock_wait_thread_q <= {lock_wait_thread_q[0], lock_accept_thread_i};
    end
  end

  assign wait_hold = (lock_wait_q[0] && lock_wait_thread_q[0] == thread)
      || (lock_wait_q[1] && lock_wait_thread_q[1] == thread);

  // The lock engine's S0 takes a moved node or a revocation, and the sync lane hands on nothing
  // in that cycle
  assign cmd_ready_o = !(lock_acquire_q && lock_acquire_thread_q == thread) && !wait_hold
      && !requeue_take_i;
  assign accept = cmd_valid_i && cmd_ready_o;
  assign accepted = accept && !rejected;

  // RESULTS
  // Done, the error event and the status write all leave from registers in the cycle after
  // acceptance, so the status shows two cycles after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o         <= 1'b0;
      error_valid_o        <= 1'b0;
      status_write_valid_o <= 1'b0;
    end else begin
      done_valid_o         <= accept;
      error_valid_o        <= accept && rejected;
      status_write_valid_o <= accept && thread_in_range;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      done_o.tag             <= cmd_i.tag;
      done_o.error           <= rejected;
      done_o.peer            <= 1'b0;
      error_o.err_class      <= ErrClassSync;
      error_o.code           <= reject_code;
      error_o.source         <= 8'(thread);
      error_o.addr           <= AddrWidth'(cmd_i.index);
      status_write_thread_o  <= thread;
      status_write_o         <= '0;
      status_write_o.barrier <= 1'b1;
      status_write_o.index   <= cmd_i.index;
      status_write_o.error   <= reject_code;
      status_write_o.state   <= rejected ? StatusError : StatusWaiting;
    end
  end

  // CLOSING ARRIVAL
  // A close is finished over the next two cycles from registers. In the first the fire
  // time max(R, a + 3) is formed, the flag for a release at a + 3 is set and R advances by
  // P. In the second the fire time is compared once more and then written to its entry.
  // Until then the general compare must not look at that entry's old fire time.
  logic                      close_valid_q;
  logic [BarrierIdWidth-1:0] close_barrier_q;
  logic                      close_sense_q;
  logic                      close_timed_q;
  logic [     TimeWidth-1:0] close_release_q;
  logic [     TimeWidth-1:0] close_period_q;
  logic                      closing;
  logic [     TimeWidth-1:0] next_release;
  logic                      release_forward;

  logic                      settle_valid_q;
  logic [BarrierIdWidth-1:0] settle_barrier_q;
  logic                      settle_sense_q;
  logic [     TimeWidth-1:0] settle_time_q;

  assign closing = accepted && closes[barrier];

  // A barrier of one can close again in the next cycle, before its new R is written, so the
  // sum is forwarded.
  assign next_release = close_release_q + close_period_q;
  assign release_forward = close_valid_q && close_timed_q && close_barrier_q == barrier;

  logic                 release_later;
  logic [TimeWidth-1:0] close_fire_time;

  assign release_later   = close_timed_q && close_release_q > timebase_ahead_q;
  assign close_fire_time = release_later ? close_release_q : timebase_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_valid_q  <= 1'b0;
      settle_valid_q <= 1'b0;
    end else begin
      close_valid_q  <= closing;
      settle_valid_q <= close_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (closing) begin
      close_barrier_q <= barrier;
      close_sense_q   <= sense_q[barrier];
      close_timed_q   <= barrier_cfg_i[barrier].timed;
      close_release_q <= release_forward ? next_release : release_time_q[barrier];
      close_period_q  <= barrier_cfg_i[barrier].period;
    end
    if (close_valid_q) begin
      settle_barrier_q <= close_barrier_q;
      settle_sense_q   <= close_sense_q;
      settle_time_q    <= close_fire_time;
    end
  end

  // RELEASE COMPARE
  logic [NumBarriers-1:0][1:0] fire_q;
  logic [NumBarriers-1:0][1:0] fire_next;

  for (genvar index = 0; index < NumBarriers; index++) begin : g_fire
    for (genvar sense = 0; sense < 2; sense++) begin : g_sense
      logic fresh;
      logic settling;
      assign fresh = close_valid_q && close_barrier_q == BarrierIdWidth'(index)
          && close_sense_q == 1'(sense);
      assign settling = settle_valid_q && settle_barrier_q == BarrierIdWidth'(index)
          && settle_sense_q == 1'(sense);
      always_comb begin
        if (fresh) begin
          fire_next[index][sense] = !release_later;
        end else if (settling) begin
          fire_next[index][sense] = pending_q[index][sense] && settle_time_q == timebase_ahead_q;
        end else begin
          fire_next[index][sense] = pending_q[index][sense]
              && fire_time_q[index][sense] == timebase_ahead_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_q <= '0;
    end else begin
      fire_q <= fire_next;
    end
  end

  // BARRIER UPDATE
  // A timed barrier's release time advances by the period in the cycle after its close.
  // The register block refuses a release-time write to a busy barrier with PSLVERR, and the
  // write is dropped here on the same busy bit. A close leaves its release pending, so the
  // two never meet on one barrier.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sense_q        <= '0;
      arrived_q      <= '0;
      pending_q      <= '0;
      fire_time_q    <= '0;
      release_time_q <= '0;
    end else begin
      pending_q <= pending_q & ~fire_q;

      if (settle_valid_q) begin
        fire_time_q[settle_barrier_q][settle_sense_q] <= settle_time_q;
      end

      if (release_write_valid_i && 32'(release_write_index_i) < NumBarriers
          && !barrier_busy_o[release_write_index_i]) begin
        release_time_q[release_write_index_i] <= release_write_time_i;
      end
      if (close_valid_q && close_timed_q) begin
        release_time_q[close_barrier_q] <= next_release;
      end

      if (accepted) begin
        if (closes[barrier]) begin
          arrived_q[barrier]                   <= '0;
          sense_q[barrier]                     <= !sense_q[barrier];
          pending_q[barrier][sense_q[barrier]] <= 1'b1;
        end else begin
          arrived_q[barrier] <= arrived_q[barrier] + 1'b1;
        end
      end
    end
  end

  // THREAD EPISODES
  // A thread wakes with the release of its own episode's sense
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q        <= '0;
      thread_barrier_q <= '0;
      thread_sense_q   <= '0;
    end else begin
      waiting_q <= waiting_q & ~wake_o;
      if (accepted) begin
        waiting_q[thread]        <= 1'b1;
        thread_barrier_q[thread] <= barrier;
        thread_sense_q[thread]   <= cmd_i.sense;
      end
    end
  end

  // The wake is selected from the registered fire flags and is registered again in the
  // thread-status unit, which drives the wake lines.
  always_comb begin
    for (int index = 0; index < NumThreads; index++) begin
      wake_o[index] = waiting_q[index] && fire_q[thread_barrier_q[index]][thread_sense_q[index]];
    end
  end

  assign wake_barrier_o = thread_barrier_q;

  // REGISTER VIEW
  // A held ARRIVE counts as busy, which keeps the hold off the busy path
  logic                      accepted_before_q;
  logic [BarrierIdWidth-1:0] barrier_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_before_q <= 1'b0;
      barrier_before_q  <= '0;
    end else begin
      accepted_before_q <= accept && index_in_range;
      barrier_before_q  <= barrier;
    end
  end

  for (genvar index = 0; index < NumBarriers; index++) begin : g_view
    assign barrier_busy_o[index] = arrived_q[index] != '0 || pending_q[index] != '0
        || (cmd_valid_i && index_in_range && barrier == BarrierIdWidth'(index))
        || (accepted_before_q && barrier_before_q == BarrierIdWidth'(index));
    assign barrier_state_o[index].sense = sense_q[index];
    assign barrier_state_o[index].release_pending = pending_q[index] != '0;
    assign barrier_state_o[index].arrived = arrived_q[index];
    assign release_time_o[index] = release_time_q[index];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_arrive_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i |-> cmd_i.kind == SyncArrive);

  a_count_below_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accepted |-> arrived_q[barrier] < barrier_cfg_i[barrier].count);

  a_fire_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_valid_q |-> close_fire_time >= timebase_i + TimeWidth'(2));

  // Counts the edges since reset, which can be shorter than one sampling edge
  logic [1:0] warm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warm_q <= '0;
    end else begin
      warm_q <= {warm_q[0], 1'b1};
    end
  end

  a_timebase_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    warm_q[1] |-> timebase_ahead_q == timebase_i + TimeWidth'(2));

  a_no_write_on_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_valid_q && close_timed_q && release_write_valid_i
      && !barrier_busy_o[release_write_index_i] |-> release_write_index_i != close_barrier_q);

  a_no_double_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    closing |-> !pending_q[barrier][sense_q[barrier]]);

  a_fresh_close_not_firing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_valid_q |-> !fire_q[close_barrier_q][close_sense_q]);

  a_hold_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && !cmd_ready_o |=> !lock_acquire_q);

  a_no_arrive_at_requeue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) requeue_take_i |-> !accept);

  // A WAIT of the same thread holds an ARRIVE in each of the two cycles after it
  a_wait_holds_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) warm_q[1] && $past(
      lock_accept_i && lock_accept_kind_i == SyncWait
  ) && cmd_valid_i && cmd_i.thread == $past(
      lock_accept_thread_i
  ) |-> !cmd_ready_o);

  a_wait_holds_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni) warm_q[1] && $past(
      lock_accept_i && lock_accept_kind_i == SyncWait && !lock_forward, 2
  ) && cmd_valid_i && cmd_i.thread == $past(
      lock_accept_thread_i, 2
  ) |-> !cmd_ready_o);

  a_no_arrive_beside_acquire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cmd_valid_i && lock_accept_i));

  a_wake_only_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wake_o & ~waiting_q) == '0);
`endif

endmodule
