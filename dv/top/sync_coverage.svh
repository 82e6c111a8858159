class sync_coverage;
  int command_code;
  int error_code;
  int mode;
  int skips;
  int by_unlinker;
  int race_index;

  // Races and settled cases that the tests must reach, in the order of race_cg's bins
  static string race_names[$] = '{
      "release_at_head_deadline_minus_3",
      "release_at_head_deadline_minus_2",
      "release_at_head_deadline_plus_0",
      "release_at_head_deadline_plus_2",
      "expire_all_threads",
      "reset_with_threads_waiting",
      "queued_expiring_within_two",
      "three_walkers_counted",
      "held at S0 (walkers)",
      "held at S0 (own node)",
      "unlinker_took_held_acquire_node",
      "release_with_own_node_linked",
      "reader_run_woken_together",
      "expired_reader_left_with_run",
      "writer_blocked_by_readers",
      "inserted_ahead_of_walk",
      "queued_during_walk",
      "granted_as_walk_ended",
      "granted_past_expired_nodes",
      "runs_merged",
      "unlinker_started_handoff",
      "unlinker_stopped_by_walkers",
      "unlinker_with_several_candidates",
      "wake_over_write",
      "lock_mode_write_busy",
      "barrier_write_busy",
      "lock_mode_write_busy_at_access",
      "barrier_write_busy_at_access",
      "timed_release_at_r",
      "timed_release_at_arrival",
      "counting_release",
      "arrived_while_release_pending",
      "two_episodes_pending",
      "sense_release_still_pending",
      "closing_arrive_in_release_cycle"
  };

  // Lock mode by command kind and outcome. The outcome is 0 granted at once, 1 queued or
  // arrived, 2 refused at once (deadline passed), 3 released and 4 rejected.
  covergroup command_cg;
    command_cp: coverpoint command_code {
      bins fifo_acquire_at_once = {(int'(LockFifo) * 4 + int'(SyncAcquire)) * 8 + 0};
      bins fifo_acquire_queued = {(int'(LockFifo) * 4 + int'(SyncAcquire)) * 8 + 1};
      bins fifo_acquire_refused = {(int'(LockFifo) * 4 + int'(SyncAcquire)) * 8 + 2};
      bins fifo_acquire_rejected = {(int'(LockFifo) * 4 + int'(SyncAcquire)) * 8 + 4};
      bins fifo_acquire_shared_rejected = {(int'(LockFifo) * 4 + int'(SyncAcquireShared)) * 8 + 4};
      bins fifo_release = {(int'(LockFifo) * 4 + int'(SyncRelease)) * 8 + 3};
      bins fifo_release_rejected = {(int'(LockFifo) * 4 + int'(SyncRelease)) * 8 + 4};
      bins priority_acquire_at_once = {(int'(LockPriority) * 4 + int'(SyncAcquire)) * 8 + 0};
      bins priority_acquire_queued = {(int'(LockPriority) * 4 + int'(SyncAcquire)) * 8 + 1};
      bins priority_acquire_refused = {(int'(LockPriority) * 4 + int'(SyncAcquire)) * 8 + 2};
      bins priority_acquire_rejected = {(int'(LockPriority) * 4 + int'(SyncAcquire)) * 8 + 4};
      bins priority_acquire_shared_rejected = {
          (int'(LockPriority) * 4 + int'(SyncAcquireShared)) * 8 + 4
      };
      bins priority_release = {(int'(LockPriority) * 4 + int'(SyncRelease)) * 8 + 3};
      bins priority_release_rejected = {(int'(LockPriority) * 4 + int'(SyncRelease)) * 8 + 4};
      bins reader_writer_acquire_at_once = {(int'(LockReaderWriter) * 4 + int'(SyncAcquire)) * 8 + 0};
      bins reader_writer_acquire_queued = {(int'(LockReaderWriter) * 4 + int'(SyncAcquire)) * 8 + 1};
      bins reader_writer_acquire_refused = {(int'(LockReaderWriter) * 4 + int'(SyncAcquire)) * 8 + 2};
      bins reader_writer_acquire_rejected = {
          (int'(LockReaderWriter) * 4 + int'(SyncAcquire)) * 8 + 4
      };
      bins reader_writer_acquire_shared_at_once = {
          (int'(LockReaderWriter) * 4 + int'(SyncAcquireShared)) * 8 + 0
      };
      bins reader_writer_acquire_shared_queued = {
          (int'(LockReaderWriter) * 4 + int'(SyncAcquireShared)) * 8 + 1
      };
      bins reader_writer_acquire_shared_refused = {
          (int'(LockReaderWriter) * 4 + int'(SyncAcquireShared)) * 8 + 2
      };
      bins reader_writer_acquire_shared_rejected = {
          (int'(LockReaderWriter) * 4 + int'(SyncAcquireShared)) * 8 + 4
      };
      bins reader_writer_release = {(int'(LockReaderWriter) * 4 + int'(SyncRelease)) * 8 + 3};
      bins reader_writer_release_rejected = {
          (int'(LockReaderWriter) * 4 + int'(SyncRelease)) * 8 + 4
      };
      bins barrier_arrive = {(int'(LockFifo) * 4 + int'(SyncArrive)) * 8 + 1};
      bins barrier_arrive_rejected = {(int'(LockFifo) * 4 + int'(SyncArrive)) * 8 + 4};
    }
  endgroup

  // Bad thread numbers cannot reach the top, whose thread field has exactly num_threads values
  covergroup error_cg;
    error_cp: coverpoint error_code {
      bins not_holder_release = {int'(SyncErrNotHolder) * 4 + int'(SyncRelease)};
      bins already_held_acquire = {int'(SyncErrAlreadyHeld) * 4 + int'(SyncAcquire)};
      bins already_held_acquire_shared = {int'(SyncErrAlreadyHeld) * 4 + int'(SyncAcquireShared)};
      bins thread_waiting_acquire = {int'(SyncErrThreadWaiting) * 4 + int'(SyncAcquire)};
      bins thread_waiting_acquire_shared = {
          int'(SyncErrThreadWaiting) * 4 + int'(SyncAcquireShared)
      };
      bins thread_waiting_release = {int'(SyncErrThreadWaiting) * 4 + int'(SyncRelease)};
      bins thread_waiting_arrive = {int'(SyncErrThreadWaiting) * 4 + int'(SyncArrive)};
      bins shared_exclusive_acquire_shared = {
          int'(SyncErrSharedExclusive) * 4 + int'(SyncAcquireShared)
      };
      bins barrier_sense_arrive = {int'(SyncErrBarrierSense) * 4 + int'(SyncArrive)};
      bins barrier_disabled_arrive = {int'(SyncErrBarrierDisabled) * 4 + int'(SyncArrive)};
      bins bad_index_arrive = {int'(SyncErrBadIndex) * 4 + int'(SyncArrive)};
    }
  endgroup

  covergroup handoff_cg;
    mode_cp: coverpoint mode {
      bins fifo = {LockFifo};
      bins priority_levels = {LockPriority};
      bins reader_writer = {LockReaderWriter};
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

  function new();
    command_cg = new();
    error_cg = new();
    handoff_cg = new();
    race_cg = new();
  endfunction

  function void sample_command(bfa_lock_mode_e lock_mode, bfa_sync_kind_e command_kind,
                               int command_outcome);
    // ARRIVE has no lock, so its mode is left out
    bfa_lock_mode_e counted = (command_kind == SyncArrive) ? LockFifo : lock_mode;
    command_code = (int'(counted) * 4 + int'(command_kind)) * 8 + command_outcome;
    command_cg.sample();
  endfunction

  function void sample_error(bfa_sync_error_e code, bfa_sync_kind_e command_kind);
    error_code = int'(code) * 4 + int'(command_kind);
    error_cg.sample();
  endfunction

  function void sample_handoff(bfa_lock_mode_e lock_mode, int walk_skips, bit unlinker);
    mode = int'(lock_mode);
    skips = walk_skips;
    by_unlinker = int'(unlinker);
    handoff_cg.sample();
  endfunction

  function void sample_race(string name);
    foreach (race_names[index]) begin
      if (race_names[index] == name) begin
        race_index = index;
        race_cg.sample();
      end
    end
  endfunction
endclass
