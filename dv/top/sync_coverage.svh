// Design-review cases of the sync side, by bin of sync_review_cg
typedef enum int {
  ReviewQueuedExpiringWithinTwo,
  ReviewReleaseBesideWalks,
  ReviewUnlinkerTookHeldAcquireNode,
  ReviewReaderRunWokenTogether,
  ReviewReaderWriterReleaseRejected,
  ReviewReleaseAsWalkEnded,
  ReviewGrantedAfterInsertPastSkips,
  ReviewArriveHeldBehindAcquire,
  ReviewBarrierStateReadAfterArrive,
  ReviewBarrierStateReadAtRelease,
  ReviewErrorReadAfterRefusal,
  ReviewSemaphoreAcquireDuringWalk,
  ReviewWaitAfterHandoffGrant,
  ReviewWaitExpiredBetweenCycles,
  ReviewWalkersCountedWithMove,
  ReviewArriveHeldBehindWait
} sync_review_case_e;

// Races of semaphores and condition variables, by bin of cv_race_cg
typedef enum int {
  RaceSemaphoreAcquireDuringWalk,
  RaceSemaphoreAcquireAsWalkEnded,
  RaceSemaphoreWalkEndedWithoutGrant,
  RaceSemaphorePostHeld,
  RaceSemaphoreCountZero,
  RaceSemaphoreCountMax,
  RaceSemaphoreGrantedByWalk,
  RaceWaitReleasedIntoHandoff,
  RaceWaitExpiredBetweenCycles,
  RaceWaitExpiresBeforeQueueing,
  RaceSignalWithoutWaiter,
  RaceSignalSkippedExpiringHead,
  RaceMoveSkippedExpired,
  RaceMovedExpiringBeforeRequeue,
  RaceMovedExpiredInRequeue,
  RaceMovedGrantedAtRequeue,
  RaceMovedQueuedOnMutex,
  RaceMovedTimeoutOnMutex,
  RaceMoveHeld,
  RaceRequeueHeld,
  RaceSecondWaitCycleHeld,
  RaceMutexReadHeld,
  RaceArriveHeldBehindWait,
  RaceMutexCommandBesideRequeue,
  RaceBroadcastMovedOver100,
  RaceWalkersCountedWithMove,
  RaceModeWriteBusyCount,
  RaceModeWriteBusyMutex,
  RaceModeWriteBusyMove,
  RaceResetOnCondition,
  RaceResetOnSemaphore,
  RaceResetDuringRequeue,
  RaceSemaphorePostAtHeadDeadline,
  RaceMovedExpiredOnMutexQueue
} sync_cv_race_e;

class sync_coverage;
  int command_code;
  int error_code;
  int mode;
  int skips;
  int by_unlinker;
  int race_index;
  int review_index;
  int cv_race_index;

  // Lock mode by command kind and outcome. The outcome is 0 granted at once, 1 queued or
  // arrived, 2 refused at once (deadline passed), 3 released, posted, signalled or broadcast,
  // and 4 rejected.
  covergroup command_cg;
    command_cp: coverpoint command_code {
      bins fifo_acquire_at_once = {(int'(LockFifo) * 8 + int'(SyncAcquire)) * 8 + 0};
      bins fifo_acquire_queued = {(int'(LockFifo) * 8 + int'(SyncAcquire)) * 8 + 1};
      bins fifo_acquire_refused = {(int'(LockFifo) * 8 + int'(SyncAcquire)) * 8 + 2};
      bins fifo_acquire_rejected = {(int'(LockFifo) * 8 + int'(SyncAcquire)) * 8 + 4};
      bins fifo_acquire_shared_rejected = {(int'(LockFifo) * 8 + int'(SyncAcquireShared)) * 8 + 4};
      bins fifo_release = {(int'(LockFifo) * 8 + int'(SyncRelease)) * 8 + 3};
      bins fifo_release_rejected = {(int'(LockFifo) * 8 + int'(SyncRelease)) * 8 + 4};
      bins priority_acquire_at_once = {(int'(LockPriority) * 8 + int'(SyncAcquire)) * 8 + 0};
      bins priority_acquire_queued = {(int'(LockPriority) * 8 + int'(SyncAcquire)) * 8 + 1};
      bins priority_acquire_refused = {(int'(LockPriority) * 8 + int'(SyncAcquire)) * 8 + 2};
      bins priority_acquire_rejected = {(int'(LockPriority) * 8 + int'(SyncAcquire)) * 8 + 4};
      bins priority_acquire_shared_rejected = {
          (int'(LockPriority) * 8 + int'(SyncAcquireShared)) * 8 + 4
      };
      bins priority_release = {(int'(LockPriority) * 8 + int'(SyncRelease)) * 8 + 3};
      bins priority_release_rejected = {(int'(LockPriority) * 8 + int'(SyncRelease)) * 8 + 4};
      bins reader_writer_acquire_at_once = {(int'(LockReaderWriter) * 8 + int'(SyncAcquire)) * 8 + 0};
      bins reader_writer_acquire_queued = {(int'(LockReaderWriter) * 8 + int'(SyncAcquire)) * 8 + 1};
      bins reader_writer_acquire_refused = {(int'(LockReaderWriter) * 8 + int'(SyncAcquire)) * 8 + 2};
      bins reader_writer_acquire_rejected = {
          (int'(LockReaderWriter) * 8 + int'(SyncAcquire)) * 8 + 4
      };
      bins reader_writer_acquire_shared_at_once = {
          (int'(LockReaderWriter) * 8 + int'(SyncAcquireShared)) * 8 + 0
      };
      bins reader_writer_acquire_shared_queued = {
          (int'(LockReaderWriter) * 8 + int'(SyncAcquireShared)) * 8 + 1
      };
      bins reader_writer_acquire_shared_refused = {
          (int'(LockReaderWriter) * 8 + int'(SyncAcquireShared)) * 8 + 2
      };
      bins reader_writer_acquire_shared_rejected = {
          (int'(LockReaderWriter) * 8 + int'(SyncAcquireShared)) * 8 + 4
      };
      bins reader_writer_release = {(int'(LockReaderWriter) * 8 + int'(SyncRelease)) * 8 + 3};
      bins reader_writer_release_rejected = {
          (int'(LockReaderWriter) * 8 + int'(SyncRelease)) * 8 + 4
      };
      bins fifo_wait_rejected = {(int'(LockFifo) * 8 + int'(SyncWait)) * 8 + 4};
      bins fifo_signal_rejected = {(int'(LockFifo) * 8 + int'(SyncSignal)) * 8 + 4};
      bins fifo_broadcast_rejected = {(int'(LockFifo) * 8 + int'(SyncBroadcast)) * 8 + 4};
      bins priority_wait_rejected = {(int'(LockPriority) * 8 + int'(SyncWait)) * 8 + 4};
      bins priority_signal_rejected = {(int'(LockPriority) * 8 + int'(SyncSignal)) * 8 + 4};
      bins priority_broadcast_rejected = {(int'(LockPriority) * 8 + int'(SyncBroadcast)) * 8 + 4};
      bins reader_writer_wait_rejected = {(int'(LockReaderWriter) * 8 + int'(SyncWait)) * 8 + 4};
      bins reader_writer_signal_rejected = {(int'(LockReaderWriter) * 8 + int'(SyncSignal)) * 8 + 4};
      bins reader_writer_broadcast_rejected = {(int'(LockReaderWriter) * 8 + int'(SyncBroadcast)) * 8 + 4};
      bins semaphore_acquire_at_once = {(int'(LockSemaphore) * 8 + int'(SyncAcquire)) * 8 + 0};
      bins semaphore_acquire_queued = {(int'(LockSemaphore) * 8 + int'(SyncAcquire)) * 8 + 1};
      bins semaphore_acquire_refused = {(int'(LockSemaphore) * 8 + int'(SyncAcquire)) * 8 + 2};
      bins semaphore_acquire_rejected = {(int'(LockSemaphore) * 8 + int'(SyncAcquire)) * 8 + 4};
      bins semaphore_acquire_shared_rejected = {(int'(LockSemaphore) * 8 + int'(SyncAcquireShared)) * 8 + 4};
      bins semaphore_release = {(int'(LockSemaphore) * 8 + int'(SyncRelease)) * 8 + 3};
      bins semaphore_release_rejected = {(int'(LockSemaphore) * 8 + int'(SyncRelease)) * 8 + 4};
      bins semaphore_wait_rejected = {(int'(LockSemaphore) * 8 + int'(SyncWait)) * 8 + 4};
      bins semaphore_signal_rejected = {(int'(LockSemaphore) * 8 + int'(SyncSignal)) * 8 + 4};
      bins semaphore_broadcast_rejected = {(int'(LockSemaphore) * 8 + int'(SyncBroadcast)) * 8 + 4};
      bins condition_acquire_rejected = {(int'(LockCondition) * 8 + int'(SyncAcquire)) * 8 + 4};
      bins condition_acquire_shared_rejected = {(int'(LockCondition) * 8 + int'(SyncAcquireShared)) * 8 + 4};
      bins condition_release_rejected = {(int'(LockCondition) * 8 + int'(SyncRelease)) * 8 + 4};
      bins condition_wait_queued = {(int'(LockCondition) * 8 + int'(SyncWait)) * 8 + 1};
      bins condition_wait_refused = {(int'(LockCondition) * 8 + int'(SyncWait)) * 8 + 2};
      bins condition_wait_rejected = {(int'(LockCondition) * 8 + int'(SyncWait)) * 8 + 4};
      bins condition_signal = {(int'(LockCondition) * 8 + int'(SyncSignal)) * 8 + 3};
      bins condition_signal_rejected = {(int'(LockCondition) * 8 + int'(SyncSignal)) * 8 + 4};
      bins condition_broadcast = {(int'(LockCondition) * 8 + int'(SyncBroadcast)) * 8 + 3};
      bins condition_broadcast_rejected = {(int'(LockCondition) * 8 + int'(SyncBroadcast)) * 8 + 4};
      bins barrier_arrive = {(int'(LockFifo) * 8 + int'(SyncArrive)) * 8 + 1};
      bins barrier_arrive_rejected = {(int'(LockFifo) * 8 + int'(SyncArrive)) * 8 + 4};
    }
  endgroup

  // Bad thread numbers cannot reach the top, whose thread field has exactly num_threads values
  covergroup error_cg;
    error_cp: coverpoint error_code {
      bins not_holder_release = {int'(SyncErrNotHolder) * 8 + int'(SyncRelease)};
      bins already_held_acquire = {int'(SyncErrAlreadyHeld) * 8 + int'(SyncAcquire)};
      bins already_held_acquire_shared = {int'(SyncErrAlreadyHeld) * 8 + int'(SyncAcquireShared)};
      bins thread_waiting_acquire = {int'(SyncErrThreadWaiting) * 8 + int'(SyncAcquire)};
      bins thread_waiting_acquire_shared = {
          int'(SyncErrThreadWaiting) * 8 + int'(SyncAcquireShared)
      };
      bins thread_waiting_release = {int'(SyncErrThreadWaiting) * 8 + int'(SyncRelease)};
      bins thread_waiting_arrive = {int'(SyncErrThreadWaiting) * 8 + int'(SyncArrive)};
      bins shared_exclusive_acquire_shared = {
          int'(SyncErrSharedExclusive) * 8 + int'(SyncAcquireShared)
      };
      bins barrier_sense_arrive = {int'(SyncErrBarrierSense) * 8 + int'(SyncArrive)};
      bins barrier_disabled_arrive = {int'(SyncErrBarrierDisabled) * 8 + int'(SyncArrive)};
      bins not_holder_wait = {int'(SyncErrNotHolder) * 8 + int'(SyncWait)};
      bins thread_waiting_wait = {int'(SyncErrThreadWaiting) * 8 + int'(SyncWait)};
      bins thread_waiting_signal = {int'(SyncErrThreadWaiting) * 8 + int'(SyncSignal)};
      bins thread_waiting_broadcast = {int'(SyncErrThreadWaiting) * 8 + int'(SyncBroadcast)};
      bins wrong_mode_acquire = {int'(SyncErrWrongMode) * 8 + int'(SyncAcquire)};
      bins wrong_mode_release = {int'(SyncErrWrongMode) * 8 + int'(SyncRelease)};
      bins wrong_mode_wait = {int'(SyncErrWrongMode) * 8 + int'(SyncWait)};
      bins wrong_mode_signal = {int'(SyncErrWrongMode) * 8 + int'(SyncSignal)};
      bins wrong_mode_broadcast = {int'(SyncErrWrongMode) * 8 + int'(SyncBroadcast)};
      bins count_overflow_release = {int'(SyncErrCountOverflow) * 8 + int'(SyncRelease)};
      bins bad_index_arrive = {int'(SyncErrBadIndex) * 8 + int'(SyncArrive)};
    }
  endgroup

  covergroup handoff_cg;
    mode_cp: coverpoint mode {
      bins fifo = {LockFifo};
      bins priority_levels = {LockPriority};
      bins reader_writer = {LockReaderWriter};
      bins semaphore = {LockSemaphore};
    }
    skips_cp: coverpoint skips {
      bins none = {0}; bins one = {1}; bins few = {[2 : 3]}; bins many = {[4 : 127]};
    }
    origin_cp: coverpoint by_unlinker {bins by_release = {0}; bins unlinker = {1};}
    mode_skips: cross mode_cp, skips_cp;
  endgroup

  covergroup race_cg;
    race_cp: coverpoint race_index {
      bins release_at_head_deadline_minus_3 = {0};
      bins release_at_head_deadline_minus_2 = {1};
      bins release_at_head_deadline_plus_0 = {2};
      bins release_at_head_deadline_plus_2 = {3};
      bins expire_all_threads = {4};
      bins reset_with_threads_waiting = {5};
      bins queued_expiring_within_two = {6};
      bins three_walkers_counted = {7};
      bins held_at_s0_walkers = {8};
      bins held_at_s0_own_node = {9};
      bins unlinker_took_held_acquire_node = {10};
      bins release_with_own_node_linked = {11};
      bins reader_run_woken_together = {12};
      bins expired_reader_left_with_run = {13};
      bins writer_blocked_by_readers = {14};
      bins inserted_ahead_of_walk = {15};
      bins queued_during_walk = {16};
      bins granted_as_walk_ended = {17};
      bins granted_past_expired_nodes = {18};
      bins runs_merged = {19};
      bins unlinker_started_handoff = {20};
      bins unlinker_stopped_by_walkers = {21};
      bins unlinker_with_several_candidates = {22};
      bins wake_over_write = {23};
      bins lock_mode_write_busy = {24};
      bins barrier_write_busy = {25};
      bins lock_mode_write_busy_at_access = {26};
      bins barrier_write_busy_at_access = {27};
      bins timed_release_at_r = {28};
      bins timed_release_at_arrival = {29};
      bins counting_release = {30};
      bins arrived_while_release_pending = {31};
      bins two_episodes_pending = {32};
      bins sense_release_still_pending = {33};
      bins closing_arrive_in_release_cycle = {34};
    }
  endgroup

  covergroup cv_race_cg;
    cv_race_cp: coverpoint cv_race_index {
      bins semaphore_acquire_during_walk = {RaceSemaphoreAcquireDuringWalk};
      bins semaphore_acquire_as_walk_ended = {RaceSemaphoreAcquireAsWalkEnded};
      bins semaphore_walk_ended_without_grant = {RaceSemaphoreWalkEndedWithoutGrant};
      bins semaphore_post_held = {RaceSemaphorePostHeld};
      bins semaphore_count_zero = {RaceSemaphoreCountZero};
      bins semaphore_count_max = {RaceSemaphoreCountMax};
      bins semaphore_granted_by_walk = {RaceSemaphoreGrantedByWalk};
      bins wait_released_into_handoff = {RaceWaitReleasedIntoHandoff};
      bins wait_expired_between_cycles = {RaceWaitExpiredBetweenCycles};
      bins wait_expires_before_queueing = {RaceWaitExpiresBeforeQueueing};
      bins signal_without_waiter = {RaceSignalWithoutWaiter};
      bins signal_skipped_expiring_head = {RaceSignalSkippedExpiringHead};
      bins move_skipped_expired = {RaceMoveSkippedExpired};
      bins moved_expiring_before_requeue = {RaceMovedExpiringBeforeRequeue};
      bins moved_expired_in_requeue = {RaceMovedExpiredInRequeue};
      bins moved_granted_at_requeue = {RaceMovedGrantedAtRequeue};
      bins moved_queued_on_mutex = {RaceMovedQueuedOnMutex};
      bins moved_timeout_on_mutex = {RaceMovedTimeoutOnMutex};
      bins held_by_move = {RaceMoveHeld};
      bins held_by_requeue = {RaceRequeueHeld};
      bins held_in_second_wait_cycle = {RaceSecondWaitCycleHeld};
      bins held_for_mutex_read = {RaceMutexReadHeld};
      bins arrive_held_behind_wait = {RaceArriveHeldBehindWait};
      bins mutex_command_beside_requeue = {RaceMutexCommandBesideRequeue};
      bins broadcast_moved_over_100 = {RaceBroadcastMovedOver100};
      bins walkers_counted_with_move = {RaceWalkersCountedWithMove};
      bins lock_mode_write_busy_count = {RaceModeWriteBusyCount};
      bins lock_mode_write_busy_mutex = {RaceModeWriteBusyMutex};
      bins lock_mode_write_busy_move = {RaceModeWriteBusyMove};
      bins reset_with_threads_on_condition = {RaceResetOnCondition};
      bins reset_with_threads_on_semaphore = {RaceResetOnSemaphore};
      bins reset_during_requeue = {RaceResetDuringRequeue};
      bins semaphore_post_at_head_deadline = {RaceSemaphorePostAtHeadDeadline};
      bins moved_expired_on_mutex_queue = {RaceMovedExpiredOnMutexQueue};
    }
  endgroup

  covergroup sync_review_cg;
    review_cp: coverpoint review_index {
      bins dr09_queued_expiring_within_two = {ReviewQueuedExpiringWithinTwo};
      bins dr10_release_beside_walks = {ReviewReleaseBesideWalks};
      bins dr11_unlinker_took_held_acquire_node = {ReviewUnlinkerTookHeldAcquireNode};
      bins dr12_reader_run_woken_together = {ReviewReaderRunWokenTogether};
      bins dr14_reader_writer_release_rejected = {ReviewReaderWriterReleaseRejected};
      bins dr30_release_as_walk_ended = {ReviewReleaseAsWalkEnded};
      bins dr31_granted_after_insert_past_skips = {ReviewGrantedAfterInsertPastSkips};
      bins dr35_arrive_held_behind_acquire = {ReviewArriveHeldBehindAcquire};
      bins dr36_barrier_state_read_after_arrive = {ReviewBarrierStateReadAfterArrive};
      bins dr36_barrier_state_read_at_release = {ReviewBarrierStateReadAtRelease};
      bins dr37_error_read_after_refusal = {ReviewErrorReadAfterRefusal};
      bins cv01_semaphore_acquire_during_walk = {ReviewSemaphoreAcquireDuringWalk};
      bins cv02_wait_after_handoff_grant = {ReviewWaitAfterHandoffGrant};
      bins cv03_wait_expired_between_cycles = {ReviewWaitExpiredBetweenCycles};
      bins cv04_walkers_counted_with_move = {ReviewWalkersCountedWithMove};
      bins cv05_arrive_held_behind_wait = {ReviewArriveHeldBehindWait};
    }
  endgroup

  function new();
    command_cg = new();
    error_cg = new();
    handoff_cg = new();
    race_cg = new();
    cv_race_cg = new();
    sync_review_cg = new();
  endfunction

  function void hit_review(sync_review_case_e name);
    review_index = int'(name);
    sync_review_cg.sample();
  endfunction

  function void sample_command(bfa_lock_mode_e lock_mode, bfa_sync_kind_e command_kind,
                               int command_outcome);
    // ARRIVE has no lock, so its mode is left out
    bfa_lock_mode_e counted = (command_kind == SyncArrive) ? LockFifo : lock_mode;
    command_code = (int'(counted) * 8 + int'(command_kind)) * 8 + command_outcome;
    command_cg.sample();
    if (lock_mode == LockReaderWriter && command_kind == SyncRelease && command_outcome == 4)
      hit_review(ReviewReaderWriterReleaseRejected);
  endfunction

  function void sample_error(bfa_sync_error_e code, bfa_sync_kind_e command_kind);
    error_code = int'(code) * 8 + int'(command_kind);
    error_cg.sample();
  endfunction

  function void sample_handoff(bfa_lock_mode_e lock_mode, int walk_skips, bit unlinker);
    mode = int'(lock_mode);
    skips = walk_skips;
    by_unlinker = int'(unlinker);
    handoff_cg.sample();
  endfunction

  // Races and settled cases that the tests must reach, by their bins in race_cg, and the
  // design-review cases among them
  function void sample_race(string name);
    sample_review(name);
    if (sample_cv_race(name)) return;
    case (name)
      "release_at_head_deadline_minus_3": race_index = 0;
      "release_at_head_deadline_minus_2": race_index = 1;
      "release_at_head_deadline_plus_0": race_index = 2;
      "release_at_head_deadline_plus_2": race_index = 3;
      "expire_all_threads": race_index = 4;
      "reset_with_threads_waiting": race_index = 5;
      "queued_expiring_within_two": race_index = 6;
      "three_walkers_counted": race_index = 7;
      "held at S0 (walkers)": race_index = 8;
      "held at S0 (own node)": race_index = 9;
      "unlinker_took_held_acquire_node": race_index = 10;
      "release_with_own_node_linked": race_index = 11;
      "reader_run_woken_together": race_index = 12;
      "expired_reader_left_with_run": race_index = 13;
      "writer_blocked_by_readers": race_index = 14;
      "inserted_ahead_of_walk": race_index = 15;
      "queued_during_walk": race_index = 16;
      "granted_as_walk_ended": race_index = 17;
      "granted_past_expired_nodes": race_index = 18;
      "runs_merged": race_index = 19;
      "unlinker_started_handoff": race_index = 20;
      "unlinker_stopped_by_walkers": race_index = 21;
      "unlinker_with_several_candidates": race_index = 22;
      "wake_over_write": race_index = 23;
      "lock_mode_write_busy": race_index = 24;
      "barrier_write_busy": race_index = 25;
      "lock_mode_write_busy_at_access": race_index = 26;
      "barrier_write_busy_at_access": race_index = 27;
      "timed_release_at_r": race_index = 28;
      "timed_release_at_arrival": race_index = 29;
      "counting_release": race_index = 30;
      "arrived_while_release_pending": race_index = 31;
      "two_episodes_pending": race_index = 32;
      "sense_release_still_pending": race_index = 33;
      "closing_arrive_in_release_cycle": race_index = 34;
      default: return;
    endcase
    race_cg.sample();
  endfunction

  // Races of semaphores and condition variables, by their bins in cv_race_cg. Returns 0 for
  // any other name.
  function bit sample_cv_race(string name);
    case (name)
      "semaphore_acquire_during_walk": cv_race_index = int'(RaceSemaphoreAcquireDuringWalk);
      "semaphore_acquire_as_walk_ended": cv_race_index = int'(RaceSemaphoreAcquireAsWalkEnded);
      "semaphore_walk_ended_without_grant":
      cv_race_index = int'(RaceSemaphoreWalkEndedWithoutGrant);
      "held at S0 (semaphore post)": cv_race_index = int'(RaceSemaphorePostHeld);
      "semaphore_count_zero": cv_race_index = int'(RaceSemaphoreCountZero);
      "semaphore_count_max": cv_race_index = int'(RaceSemaphoreCountMax);
      "semaphore_granted_by_walk": cv_race_index = int'(RaceSemaphoreGrantedByWalk);
      "wait_released_into_handoff": cv_race_index = int'(RaceWaitReleasedIntoHandoff);
      "wait_expired_between_cycles": cv_race_index = int'(RaceWaitExpiredBetweenCycles);
      "wait_expires_before_queueing": cv_race_index = int'(RaceWaitExpiresBeforeQueueing);
      "signal_without_waiter": cv_race_index = int'(RaceSignalWithoutWaiter);
      "signal_skipped_expiring_head": cv_race_index = int'(RaceSignalSkippedExpiringHead);
      "move_skipped_expired": cv_race_index = int'(RaceMoveSkippedExpired);
      "moved_expiring_before_requeue": cv_race_index = int'(RaceMovedExpiringBeforeRequeue);
      "moved_expired_in_requeue": cv_race_index = int'(RaceMovedExpiredInRequeue);
      "moved_granted_at_requeue": cv_race_index = int'(RaceMovedGrantedAtRequeue);
      "moved_queued_on_mutex": cv_race_index = int'(RaceMovedQueuedOnMutex);
      "moved_timeout_on_mutex": cv_race_index = int'(RaceMovedTimeoutOnMutex);
      "held at S0 (move)": cv_race_index = int'(RaceMoveHeld);
      "held at S0 (requeue)": cv_race_index = int'(RaceRequeueHeld);
      "held at S0 (second WAIT cycle)": cv_race_index = int'(RaceSecondWaitCycleHeld);
      "held at S0 (mutex read)": cv_race_index = int'(RaceMutexReadHeld);
      "held at S0 (own WAIT)": cv_race_index = int'(RaceArriveHeldBehindWait);
      "mutex_command_beside_requeue": cv_race_index = int'(RaceMutexCommandBesideRequeue);
      "broadcast_moved_over_100": cv_race_index = int'(RaceBroadcastMovedOver100);
      "walkers_counted_with_move": cv_race_index = int'(RaceWalkersCountedWithMove);
      "lock_mode_write_busy_count": cv_race_index = int'(RaceModeWriteBusyCount);
      "lock_mode_write_busy_mutex": cv_race_index = int'(RaceModeWriteBusyMutex);
      "lock_mode_write_busy_move": cv_race_index = int'(RaceModeWriteBusyMove);
      "reset_with_threads_on_condition": cv_race_index = int'(RaceResetOnCondition);
      "reset_with_threads_on_semaphore": cv_race_index = int'(RaceResetOnSemaphore);
      "reset_during_requeue": cv_race_index = int'(RaceResetDuringRequeue);
      "semaphore_post_at_head_deadline": cv_race_index = int'(RaceSemaphorePostAtHeadDeadline);
      "moved_expired_on_mutex_queue": cv_race_index = int'(RaceMovedExpiredOnMutexQueue);
      default: return 0;
    endcase
    cv_race_cg.sample();
    return 1;
  endfunction

  // Three walkers counted means a release in S1 while two hand-offs make visits
  function void sample_review(string name);
    case (name)
      "queued_expiring_within_two": hit_review(ReviewQueuedExpiringWithinTwo);
      "three_walkers_counted": hit_review(ReviewReleaseBesideWalks);
      "unlinker_took_held_acquire_node": hit_review(ReviewUnlinkerTookHeldAcquireNode);
      "reader_run_woken_together": hit_review(ReviewReaderRunWokenTogether);
      "release_as_walk_ended": hit_review(ReviewReleaseAsWalkEnded);
      "granted_after_insert_past_skips": hit_review(ReviewGrantedAfterInsertPastSkips);
      "held at S0 (own acquire in S1)": hit_review(ReviewArriveHeldBehindAcquire);
      "barrier_state_read_after_arrive": hit_review(ReviewBarrierStateReadAfterArrive);
      "barrier_state_read_at_release": hit_review(ReviewBarrierStateReadAtRelease);
      "error_read_after_refusal": hit_review(ReviewErrorReadAfterRefusal);
      "semaphore_acquire_during_walk": hit_review(ReviewSemaphoreAcquireDuringWalk);
      "wait_expired_between_cycles": hit_review(ReviewWaitExpiredBetweenCycles);
      "walkers_counted_with_move": hit_review(ReviewWalkersCountedWithMove);
      "held at S0 (own WAIT)": hit_review(ReviewArriveHeldBehindWait);
      default: ;
    endcase
  endfunction
endclass
