// Link states of one die, by bin of link_state_cg
typedef enum int {
  LinkInReset,
  LinkAliveLow,
  LinkAlive,
  LinkCleaning,
  LinkReady,
  LinkUp
} dual_link_state_e;

// Link transitions, by bin of link_event_cg
typedef enum int {
  EventUpAtStart,
  EventUpAfterOwnReset,
  EventUpAfterPeerReset,
  EventHomeResetWithOpenEntries,
  EventRequesterResetWithPeerState,
  EventResetShorterThanLatency,
  EventBackToBackResets,
  EventResetDuringOwnCleanup
} dual_link_event_e;

// Clean-up and link races, by bin of peer_race_cg
typedef enum int {
  PeerRaceEntryAnsweredByCleanup,
  PeerRaceS1InFallCycleAnswered,
  PeerRaceS1AfterFallPeerDown,
  PeerRaceBusyThreadWoken,
  PeerRaceCleanupAfterRememberedWake,
  PeerRaceRememberedWake,
  PeerRaceBusyKeptByWaiting,
  PeerRaceWakeInFlightAtHomeReset,
  PeerRaceWakeInFlightAtRequesterReset,
  PeerRaceRevocationPendingAtHomeReset,
  PeerRaceForwardedS1WithFlagSet,
  PeerRaceForwardedDroppedAtS0,
  PeerRaceIntakeDroppedAtFall,
  PeerRaceAnswersFlushedAtFall,
  PeerRaceQueuedPeerNodeDropped,
  PeerRaceHolderRevoked,
  PeerRaceReaderRevoked,
  PeerRaceRevocationStartedHandoff,
  PeerRaceCommandWaitingForEntry
} dual_peer_race_e;

// Forwarded commands and bit-15 status reads as the package sees them at its ports, sampled once
// per cycle after the package model
class dual_coverage;
  localparam int unsigned NumDies = 2;
  localparam int unsigned NumThreads = 128;

  // Outcome of a forwarded command. The first five come from the answer, the others from the
  // requester alone, which knows no lock mode.
  localparam int OutcomeAtOnce = 0;
  localparam int OutcomeQueued = 1;
  localparam int OutcomeRefused = 2;
  localparam int OutcomeDone = 3;
  localparam int OutcomeRejected = 4;
  localparam int OutcomePeerDown = 5;
  localparam int OutcomeCleanup = 6;
  localparam int OutcomeThreadWaiting = 7;
  localparam int NoMode = 7;
  localparam int StatusRead = 7;  // in place of the kind

  dual_model model;
  int forward_code;
  int die_index;
  int state_index;
  int event_index;
  int race_index;

  // WATCHED ITEMS
  dual_forward answers[NumDies][$];  // forwarded messages whose answer is still due
  dual_forward reads[NumDies][$];  // bit-15 status reads not yet settled

  // PREVIOUS CYCLE
  dual_sample_t last;
  bit have_last;
  int open_before[NumDies];
  int intake_before[NumDies];
  int at_home_before[NumDies];
  int revokes_before[NumDies];
  bit flag_before[NumDies];
  bit remembered_before[NumDies];
  sync_time_t wake_sent[NumDies];  // last cycle with a fwd_wake_o pulse
  bit wake_seen[NumDies];

  // RESET AND LINK HISTORY
  sync_time_t fall[NumDies];
  bit fallen[NumDies];
  bit ever_up[NumDies];
  bit up_before[NumDies];  // the link was up at the die in the cycle before
  bit own_reset[NumDies];  // since the link was last up at the die
  bit peer_reset[NumDies];
  int reset_cycles[NumDies];
  int unsigned races_before[NumDies][string];
  int unsigned handoffs_before[NumDies];

  covergroup forward_cg;
    forward_cp: coverpoint forward_code {
      bins fifo_acquire_at_once = {(int'(LockFifo) * 8 + int'(SyncAcquire)) * 8 + OutcomeAtOnce};
      bins fifo_acquire_queued = {(int'(LockFifo) * 8 + int'(SyncAcquire)) * 8 + OutcomeQueued};
      bins fifo_acquire_refused = {(int'(LockFifo) * 8 + int'(SyncAcquire)) * 8 + OutcomeRefused};
      bins fifo_acquire_rejected = {(int'(LockFifo) * 8 + int'(SyncAcquire)) * 8 + OutcomeRejected};
      bins fifo_acquire_shared_rejected = {
          (int'(LockFifo) * 8 + int'(SyncAcquireShared)) * 8 + OutcomeRejected
      };
      bins fifo_release = {(int'(LockFifo) * 8 + int'(SyncRelease)) * 8 + OutcomeDone};
      bins fifo_release_rejected = {(int'(LockFifo) * 8 + int'(SyncRelease)) * 8 + OutcomeRejected};
      bins fifo_wait_rejected = {(int'(LockFifo) * 8 + int'(SyncWait)) * 8 + OutcomeRejected};
      bins fifo_signal_rejected = {(int'(LockFifo) * 8 + int'(SyncSignal)) * 8 + OutcomeRejected};
      bins fifo_broadcast_rejected = {
          (int'(LockFifo) * 8 + int'(SyncBroadcast)) * 8 + OutcomeRejected
      };
      bins priority_acquire_at_once = {
          (int'(LockPriority) * 8 + int'(SyncAcquire)) * 8 + OutcomeAtOnce
      };
      bins priority_acquire_queued = {
          (int'(LockPriority) * 8 + int'(SyncAcquire)) * 8 + OutcomeQueued
      };
      bins priority_acquire_refused = {
          (int'(LockPriority) * 8 + int'(SyncAcquire)) * 8 + OutcomeRefused
      };
      bins priority_release = {(int'(LockPriority) * 8 + int'(SyncRelease)) * 8 + OutcomeDone};
      bins reader_writer_acquire_at_once = {
          (int'(LockReaderWriter) * 8 + int'(SyncAcquire)) * 8 + OutcomeAtOnce
      };
      bins reader_writer_acquire_queued = {
          (int'(LockReaderWriter) * 8 + int'(SyncAcquire)) * 8 + OutcomeQueued
      };
      bins reader_writer_acquire_shared_at_once = {
          (int'(LockReaderWriter) * 8 + int'(SyncAcquireShared)) * 8 + OutcomeAtOnce
      };
      bins reader_writer_acquire_shared_queued = {
          (int'(LockReaderWriter) * 8 + int'(SyncAcquireShared)) * 8 + OutcomeQueued
      };
      bins reader_writer_acquire_shared_refused = {
          (int'(LockReaderWriter) * 8 + int'(SyncAcquireShared)) * 8 + OutcomeRefused
      };
      bins reader_writer_release = {
          (int'(LockReaderWriter) * 8 + int'(SyncRelease)) * 8 + OutcomeDone
      };
      bins semaphore_acquire_at_once = {
          (int'(LockSemaphore) * 8 + int'(SyncAcquire)) * 8 + OutcomeAtOnce
      };
      bins semaphore_acquire_queued = {
          (int'(LockSemaphore) * 8 + int'(SyncAcquire)) * 8 + OutcomeQueued
      };
      bins semaphore_acquire_refused = {
          (int'(LockSemaphore) * 8 + int'(SyncAcquire)) * 8 + OutcomeRefused
      };
      bins semaphore_release = {(int'(LockSemaphore) * 8 + int'(SyncRelease)) * 8 + OutcomeDone};
      bins condition_acquire_rejected = {
          (int'(LockCondition) * 8 + int'(SyncAcquire)) * 8 + OutcomeRejected
      };
      bins condition_wait_queued = {(int'(LockCondition) * 8 + int'(SyncWait)) * 8 + OutcomeQueued};
      bins condition_wait_refused = {
          (int'(LockCondition) * 8 + int'(SyncWait)) * 8 + OutcomeRefused
      };
      bins condition_wait_rejected = {
          (int'(LockCondition) * 8 + int'(SyncWait)) * 8 + OutcomeRejected
      };
      bins condition_signal = {(int'(LockCondition) * 8 + int'(SyncSignal)) * 8 + OutcomeDone};
      bins condition_broadcast = {
          (int'(LockCondition) * 8 + int'(SyncBroadcast)) * 8 + OutcomeDone
      };
      bins acquire_peer_down = {(NoMode * 8 + int'(SyncAcquire)) * 8 + OutcomePeerDown};
      bins acquire_shared_peer_down = {(NoMode * 8 + int'(SyncAcquireShared)) * 8 + OutcomePeerDown};
      bins release_peer_down = {(NoMode * 8 + int'(SyncRelease)) * 8 + OutcomePeerDown};
      bins wait_peer_down = {(NoMode * 8 + int'(SyncWait)) * 8 + OutcomePeerDown};
      bins signal_peer_down = {(NoMode * 8 + int'(SyncSignal)) * 8 + OutcomePeerDown};
      bins broadcast_peer_down = {(NoMode * 8 + int'(SyncBroadcast)) * 8 + OutcomePeerDown};
      bins acquire_peer_reset = {(NoMode * 8 + int'(SyncAcquire)) * 8 + OutcomeCleanup};
      bins acquire_shared_peer_reset = {(NoMode * 8 + int'(SyncAcquireShared)) * 8 + OutcomeCleanup};
      bins release_peer_reset = {(NoMode * 8 + int'(SyncRelease)) * 8 + OutcomeCleanup};
      bins wait_peer_reset = {(NoMode * 8 + int'(SyncWait)) * 8 + OutcomeCleanup};
      bins signal_peer_reset = {(NoMode * 8 + int'(SyncSignal)) * 8 + OutcomeCleanup};
      bins broadcast_peer_reset = {(NoMode * 8 + int'(SyncBroadcast)) * 8 + OutcomeCleanup};
      bins status_read_answered = {(NoMode * 8 + StatusRead) * 8 + OutcomeDone};
      bins status_read_link_down = {(NoMode * 8 + StatusRead) * 8 + OutcomePeerDown};
      bins status_read_peer_reset = {(NoMode * 8 + StatusRead) * 8 + OutcomeCleanup};
      bins acquire_thread_waiting = {(NoMode * 8 + int'(SyncAcquire)) * 8 + OutcomeThreadWaiting};
      bins release_thread_waiting = {(NoMode * 8 + int'(SyncRelease)) * 8 + OutcomeThreadWaiting};
    }
  endgroup

  covergroup link_state_cg;
    die_cp: coverpoint die_index {bins die_a = {0}; bins die_b = {1};}
    state_cp: coverpoint state_index {
      bins in_reset = {LinkInReset};
      bins alive_low = {LinkAliveLow};
      bins alive = {LinkAlive};
      bins cleaning = {LinkCleaning};
      bins ready = {LinkReady};
      bins up = {LinkUp};
    }
    die_state: cross die_cp, state_cp;
  endgroup

  covergroup link_event_cg;
    event_cp: coverpoint event_index {
      bins up_at_start = {EventUpAtStart};
      bins up_after_own_reset = {EventUpAfterOwnReset};
      bins up_after_peer_reset = {EventUpAfterPeerReset};
      bins home_reset_with_open_entries = {EventHomeResetWithOpenEntries};
      bins requester_reset_with_peer_state = {EventRequesterResetWithPeerState};
      bins reset_shorter_than_latency = {EventResetShorterThanLatency};
      bins back_to_back_resets = {EventBackToBackResets};
      bins reset_during_own_cleanup = {EventResetDuringOwnCleanup};
    }
  endgroup

  covergroup peer_race_cg;
    race_cp: coverpoint race_index {
      bins entry_answered_by_cleanup = {PeerRaceEntryAnsweredByCleanup};
      bins s1_in_fall_cycle_answered = {PeerRaceS1InFallCycleAnswered};
      bins s1_after_fall_peer_down = {PeerRaceS1AfterFallPeerDown};
      bins busy_thread_woken = {PeerRaceBusyThreadWoken};
      bins cleanup_after_remembered_wake = {PeerRaceCleanupAfterRememberedWake};
      bins remembered_wake = {PeerRaceRememberedWake};
      bins busy_kept_by_waiting = {PeerRaceBusyKeptByWaiting};
      bins wake_in_flight_at_home_reset = {PeerRaceWakeInFlightAtHomeReset};
      bins wake_in_flight_at_requester_reset = {PeerRaceWakeInFlightAtRequesterReset};
      bins revocation_pending_at_home_reset = {PeerRaceRevocationPendingAtHomeReset};
      bins forwarded_s1_with_flag_set = {PeerRaceForwardedS1WithFlagSet};
      bins forwarded_dropped_at_s0 = {PeerRaceForwardedDroppedAtS0};
      bins intake_dropped_at_fall = {PeerRaceIntakeDroppedAtFall};
      bins answers_flushed_at_fall = {PeerRaceAnswersFlushedAtFall};
      bins queued_peer_node_dropped = {PeerRaceQueuedPeerNodeDropped};
      bins holder_revoked = {PeerRaceHolderRevoked};
      bins reader_revoked = {PeerRaceReaderRevoked};
      bins revocation_started_handoff = {PeerRaceRevocationStartedHandoff};
      bins command_waiting_for_entry = {PeerRaceCommandWaitingForEntry};
    }
  endgroup

  function new(dual_model package_model);
    model = package_model;
    forward_cg = new();
    link_state_cg = new();
    link_event_cg = new();
    peer_race_cg = new();
  endfunction

  function void hit_event(dual_link_event_e name);
    event_index = int'(name);
    link_event_cg.sample();
  endfunction

  function void hit_race(dual_peer_race_e name);
    race_index = int'(name);
    peer_race_cg.sample();
  endfunction

  function void hit_forward(int mode, int kind, int outcome);
    forward_code = (mode * 8 + kind) * 8 + outcome;
    forward_cg.sample();
  endfunction

  // FORWARDED COMMANDS

  function bit watched(dual_forward list[$], dual_forward item);
    foreach (list[index]) if (list[index] == item) return 1;
    return 0;
  endfunction

  function bit still_open(int die, dual_forward item);
    return model.open_tag[die].exists(item.tag) && model.open_tag[die][item.tag] == item;
  endfunction

  // The answer's state gives the outcome at the home, and the home's command its lock mode
  function void take_answers(int die);
    dual_forward open[int] = model.open_tag[die];
    foreach (open[tag])
    if (!open[tag].read && !watched(answers[die], open[tag])) answers[die].push_back(open[tag]);
    for (int index = 0; index < answers[die].size(); index++) begin
      dual_forward item = answers[die][index];
      if (item.answered && item.home_command != null) begin
        sync_command command = item.home_command;
        int outcome = -1;
        if (item.answer.error) outcome = OutcomeRejected;
        else begin
          case (item.answer.status.state)
            StatusGranted: outcome = OutcomeAtOnce;
            StatusWaiting: outcome = OutcomeQueued;
            StatusTimeout: outcome = OutcomeRefused;
            StatusIdle: outcome = OutcomeDone;
            default: ;
          endcase
        end
        if (outcome >= 0) hit_forward(int'(command.mode), int'(command.kind), outcome);
      end else if (!item.answered && !item.cut && still_open(die, item)) begin
        continue;
      end
      answers[die].delete(index);
      index--;
    end
  endfunction

  // Rejections at the requester's S1 and answers of its clean-up, each in its done cycle
  function void take_requester_outcomes(int die);
    sync_model requester = model.home[die];
    foreach (requester.finished[index]) begin
      sync_command command = requester.finished[index];
      if (!command.forward || !command.done) continue;
      if (command.done_time == model.now && command.outcome == "rejected SyncErrPeerDown") begin
        hit_forward(NoMode, int'(command.kind), OutcomePeerDown);
        if (fallen[die] && command.s1_time == fall[die] + 1) hit_race(PeerRaceS1AfterFallPeerDown);
      end
      if (command.done_time == model.now && command.outcome == "rejected SyncErrThreadWaiting")
        hit_forward(NoMode, int'(command.kind), OutcomeThreadWaiting);
      if (command.done_time == model.now + 1 &&
          command.outcome == "answered SLVERR by the requester's clean-up") begin
        hit_forward(NoMode, int'(command.kind), OutcomeCleanup);
        hit_race(PeerRaceEntryAnsweredByCleanup);
        if (command.s1_time == model.now) hit_race(PeerRaceS1InFallCycleAnswered);
      end
    end
  endfunction

  function void take_reads(int die);
    dual_forward waiting[$] = model.reads[die];
    foreach (waiting[index])
    if (!watched(reads[die], waiting[index])) reads[die].push_back(waiting[index]);
    for (int index = 0; index < reads[die].size(); index++) begin
      dual_forward item = reads[die][index];
      if (item.cut) hit_forward(NoMode, StatusRead, OutcomeCleanup);
      else if (item.no_entry) hit_forward(NoMode, StatusRead, OutcomePeerDown);
      else if (item.answered) hit_forward(NoMode, StatusRead, OutcomeDone);
      else if (watched(waiting, item)) continue;
      reads[die].delete(index);
      index--;
    end
  endfunction

  // LINK

  function dual_link_state_e link_state(int die, const ref dual_sample_t sample);
    if (!sample.rst_n[die]) return LinkInReset;
    if (!sample.alive_out[die]) return LinkAliveLow;
    if (model.flag_now[die]) return LinkCleaning;
    if (model.link_up_now[die]) return LinkUp;
    if (sample.ready_out[die]) return LinkReady;
    return LinkAlive;
  endfunction

  function bit peer_state(int die);
    sync_model home = model.home[die];
    int first = model.num_threads();
    for (int node = first; node < home.num_nodes(); node++) if (home.linked[node]) return 1;
    for (int lock = 0; lock < int'(home.cfg.num_locks); lock++)
    if (home.holder[lock] >= first || (home.readers[lock] >> first) != 0) return 1;
    return 0;
  endfunction

  function bit peer_node_linked(int die);
    sync_model home = model.home[die];
    for (int node = model.num_threads(); node < home.num_nodes(); node++)
    if (home.linked[node]) return 1;
    return 0;
  endfunction

  function void count_race(int die, string name, dual_peer_race_e bin);
    int unsigned count = model.home[die].race_count(name);
    int unsigned previous = races_before[die].exists(name) ? races_before[die][name] : 0;
    if (count > previous) hit_race(bin);
    races_before[die][name] = count;
  endfunction

  // A die in reset
  function void reset_cycle(int die, const ref dual_sample_t sample);
    int other = NumDies - 1 - die;
    sync_time_t window = sync_time_t'(model.latency());
    reset_cycles[die]++;
    if (!have_last || !last.rst_n[die]) return;
    if (ever_up[die] && (!up_before[die] || !up_before[other])) hit_event(EventBackToBackResets);
    if (flag_before[die]) hit_event(EventResetDuringOwnCleanup);
    if (revokes_before[die] != 0) hit_race(PeerRaceRevocationPendingAtHomeReset);
    if (wake_seen[die] && model.now - wake_sent[die] < window)
      hit_race(PeerRaceWakeInFlightAtHomeReset);
    if (wake_seen[other] && model.now - wake_sent[other] < window)
      hit_race(PeerRaceWakeInFlightAtRequesterReset);
    own_reset[die] = 1;
    reset_cycles[die] = 1;
  endfunction

  // The fall of the peer's alive, as the package model takes it
  function void peer_fall(int die);
    fall[die] = model.now;
    fallen[die] = 1;
    peer_reset[die] = 1;
    if (open_before[die] != 0) hit_event(EventHomeResetWithOpenEntries);
    if (peer_state(die)) hit_event(EventRequesterResetWithPeerState);
    if (peer_node_linked(die)) hit_race(PeerRaceQueuedPeerNodeDropped);
    if (remembered_before[die]) hit_race(PeerRaceCleanupAfterRememberedWake);
    if (intake_before[die] != 0) hit_race(PeerRaceIntakeDroppedAtFall);
    if (at_home_before[die] != 0) hit_race(PeerRaceAnswersFlushedAtFall);
  endfunction

  function void link_cycle(int die, const ref dual_sample_t sample);
    sync_model home = model.home[die];
    dual_link_state_e state = link_state(die, sample);
    die_index   = die;
    state_index = int'(state);
    link_state_cg.sample();
    if (!sample.rst_n[die]) begin
      reset_cycle(die, sample);
      up_before[die] = 0;
      return;
    end
    if (have_last && !last.rst_n[die] && reset_cycles[die] < int'(model.latency()) && ever_up[die])
      hit_event(EventResetShorterThanLatency);
    if (have_last && last.rst_n[die] && last.alive_in[die] && !sample.alive_in[die] &&
        model.now > model.side[die].probe.reset_end)
      peer_fall(die);

    // Link up at the die
    if (model.link_up_now[die] && !up_before[die]) begin
      if (!ever_up[die]) hit_event(EventUpAtStart);
      else if (own_reset[die]) hit_event(EventUpAfterOwnReset);
      else if (peer_reset[die]) hit_event(EventUpAfterPeerReset);
      ever_up[die] = 1;
      own_reset[die] = 0;
      peer_reset[die] = 0;
    end
    up_before[die] = model.link_up_now[die];

    // Home side of a clean-up
    if (model.flag_now[die] && home.s1_peer) hit_race(PeerRaceForwardedS1WithFlagSet);
    if (home.revoke_now != null) begin
      if (home.readers[home.revoke_now.index][home.revoke_now.thread])
        hit_race(PeerRaceReaderRevoked);
      else hit_race(PeerRaceHolderRevoked);
    end
    begin
      string started = "revoked, hand-off started";
      int unsigned count = home.outcomes.exists(started) ? home.outcomes[started] : 0;
      if (count > handoffs_before[die]) hit_race(PeerRaceRevocationStartedHandoff);
      handoffs_before[die] = count;
    end
  endfunction

  // CYCLE

  function void sample_cycle(const ref dual_sample_t sample);
    for (int die = 0; die < NumDies; die++) begin
      sync_model home = model.home[die];
      link_cycle(die, sample);
      take_answers(die);
      take_requester_outcomes(die);
      take_reads(die);
      count_race(die, "peer-busy thread woken by the requester's clean-up",
                 PeerRaceBusyThreadWoken);
      count_race(die, "peer wake before its WAITING answer", PeerRaceRememberedWake);
      count_race(die, "peer-busy kept by a WAITING answer", PeerRaceBusyKeptByWaiting);
      count_race(die, "forwarded command dropped at S0", PeerRaceForwardedDroppedAtS0);
      count_race(die, "bit-15 command waiting for a forward-table entry",
                 PeerRaceCommandWaitingForEntry);

      // State that the next cycle's reset or fall may find
      open_before[die] = model.open_tag[die].size() + home.forwarded_out.size();
      intake_before[die] = home.port_cmds[sync_model::LinkSource].size();
      at_home_before[die] = model.at_home[die].size();
      revokes_before[die] = home.revokes.size();
      flag_before[die] = model.flag_now[die];
      remembered_before[die] = 0;
      for (int thread = 0; thread < NumThreads; thread++)
      if (model.busy_command[die][thread] != null && model.early_wake[die][thread])
        remembered_before[die] = 1;
      if (sample.wake_out[die] != '0) begin
        wake_sent[die] = model.now;
        wake_seen[die] = 1;
      end
      if (!sample.rst_n[die]) begin
        answers[die].delete();
        reads[die].delete();
      end
    end
    last = sample;
    have_last = 1;
  endfunction
endclass
