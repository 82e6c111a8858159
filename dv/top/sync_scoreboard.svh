class sync_scoreboard;
  sync_model model;
  localparam int unsigned LateWindow = 64;

  sync_wake late[$];  // predicted wakes that did not come, kept to measure how late they are
  int unsigned wakes_checked;
  int unsigned statuses_checked;
  int unsigned responses_checked;
  int unsigned handoff_figures[string];  // by skipped nodes and measured delay
  int unsigned handoffs;
  int unsigned handoff_misses;
  int longest_skip;
  int unsigned unlinker_handoffs;
  int unsigned move_grants;  // granted at the requeue S1 of a SIGNAL or BROADCAST
  int unsigned most_woken;  // wake lines high in one cycle, outside reset
  int unsigned barrier_wakes;
  int unsigned timeout_wakes;

  // Holds that threads learned from GRANTED statuses
  int claimed_by[256];
  bit [127:0] shared_claims[256];

  function new(sync_model predictor);
    model = predictor;
    foreach (claimed_by[lock]) claimed_by[lock] = -1;
  endfunction

  // WAKE LINES

  virtual function void record_handoff(sync_wake wake, sync_time_t seen);
    longint delay = longint'(seen - wake.origin);
    longint expected = longint'(wake.skips) + (wake.by_unlinker ? 3 : wake.by_move ? 6 : 4) +
        longint'(wake.link_delay);
    string origin = choose(wake.by_unlinker, "unlinker", choose(wake.by_move, "move", "release"));
    string key = $sformatf("%s k=%0d delay=%0d", origin, wake.skips, delay);
    bfa_report::note($sformatf(
                     "hand-off on lock %0d to thread %0d: %s at %0d, wake at %0d, k=%0d, delay %0d",
                     wake.lock,
                     wake.thread,
                     origin,
                     wake.origin,
                     seen,
                     wake.skips,
                     delay
                     ));
    if (handoff_figures.exists(key)) handoff_figures[key]++;
    else handoff_figures[key] = 1;
    if (wake.by_unlinker) unlinker_handoffs++;
    else if (wake.by_move) move_grants++;
    else handoffs++;
    if (wake.skips > longest_skip) longest_skip = wake.skips;
    if (delay != expected) begin
      handoff_misses++;
      bfa_report::fail($sformatf(
                       "hand-off to thread %0d on lock %0d: wake %0d cycles after the %s at %0d, expected %0d (k=%0d)",
                       wake.thread,
                       wake.lock,
                       delay,
                       origin,
                       wake.origin,
                       expected,
                       wake.skips
                       ));
    end
  endfunction

  function void check_wakes(const ref sync_sample_t sample);
    bit [127:0] seen = sample.wake;
    bit [127:0] extra;
    if (!sample.rst_n || model.first_cycle) begin
      bfa_report::check(
          &seen, $sformatf(
          "wake_o %032h at %0d, expected all ones in and right after reset", seen, sample.timebase
          ));
      late.delete();
      return;
    end
    if ($countones(seen) > most_woken) most_woken = $countones(seen);

    // Late wakes show up first, so their delay is measured
    extra = seen & ~model.expected_wake[127:0];
    for (int index = 0; index < late.size(); index++) begin
      sync_wake wake = late[index];
      if (extra[wake.thread]) begin
        bfa_report::fail(
            $sformatf("wake of %s came %0d cycles late", wake.describe(), sample.timebase - wake.due
            ));
        if (wake.kind == WakeGrant) record_handoff(wake, sample.timebase);
        extra[wake.thread] = 0;
        late.delete(index);
        index--;
      end else if (sample.timebase - wake.due > sync_time_t'(LateWindow)) begin
        late.delete(index);
        index--;
      end
    end

    foreach (model.woken[index]) begin
      sync_wake wake = model.woken[index];
      // Peer nodes wake on the link, which the package model checks
      if (wake.thread >= int'(model.cfg.num_threads)) continue;
      if (seen[wake.thread]) begin
        wakes_checked++;
        bfa_report::pass();
        case (wake.kind)
          WakeGrant: record_handoff(wake, sample.timebase);
          WakeTimeout: timeout_wakes++;
          default: barrier_wakes++;
        endcase
      end else begin
        bfa_report::fail($sformatf("expected wake of %s, wake_o low", wake.describe()));
        late.push_back(wake);
      end
    end

    for (int thread = 0; thread < 128; thread++) begin
      bit early = 0;
      if (!extra[thread]) continue;
      foreach (model.plan[index]) begin
        if (model.plan[index].thread == thread && !early) begin
          early = 1;
          bfa_report::fail($sformatf(
                           "wake of %s came %0d cycles early",
                           model.plan[index].describe(),
                           model.plan[index].due - sample.timebase
                           ));
          if (model.plan[index].kind == WakeGrant)
            record_handoff(model.plan[index], sample.timebase);
        end
      end
      if (!early)
        bfa_report::fail($sformatf(
                         "unexpected wake of thread %0d at %0d (status %s)",
                         thread,
                         sample.timebase,
                         sync_model::status_text(
                             model.status[thread]
                         )
                         ));
    end
  endfunction

  // RESPONSES AND STATUS READS

  function sync_command find(bfa_axi_txn txn);
    foreach (model.finished[index])
    if (model.finished[index].txn == txn) return model.finished[index];
    foreach (model.port_cmds[port])
    for (int index = 0; index < model.port_cmds[port].size(); index++)
    if (model.port_cmds[port][index].txn == txn) return model.port_cmds[port][index];
    return null;
  endfunction

  function void check_response(bfa_axi_txn txn, sync_time_t seen);
    sync_command command = find(txn);
    if (command == null) begin
      bfa_report::fail($sformatf("%s: B for a sync command the model does not know", txn.describe()
                       ));
      return;
    end
    if (command.b_seen) bfa_report::fail($sformatf("%s: second B", command.describe()));
    command.b_seen = 1;
    if (!command.done) begin
      bfa_report::fail($sformatf(
                       "%s: B at %0d before the command was %s",
                       command.describe(),
                       seen,
                       choose(
                           command.accepted, "done", "accepted"
                       )
                       ));
      return;
    end
    responses_checked++;
    bfa_report::check(seen > command.done_time, $sformatf(
                      "%s: B at %0d, done only at %0d", command.describe(), seen, command.done_time
                      ));
    bfa_report::check(txn.bresp == command.expected_resp, $sformatf(
                      "%s: BRESP %0d, expected %0d (%s)",
                      command.describe(),
                      txn.bresp,
                      command.expected_resp,
                      command.outcome
                      ));
    foreach (model.finished[index]) begin
      if (model.finished[index] == command) begin
        model.finished.delete(index);
        break;
      end
    end
  endfunction

  function void check_status_read(bfa_axi_txn txn, sync_time_t first, sync_time_t last);
    bfa_status_t values[$];
    bfa_status_t word = txn.rdata[0][31:0];
    int thread = int'(txn.user);
    bit found = 0;
    string text = "";
    if (!bfa_report::holds(
            txn.rresp[0] == RespOkay,
            $sformatf(
                "%s: status read answered %0d", txn.describe(), txn.rresp[0])
        ))
      return;
    bfa_report::check(txn.rdata[0] == {4{txn.rdata[0][31:0]}}, $sformatf(
                      "%s: status not in all four lanes (%032h)", txn.describe(), txn.rdata[0]));
    model.status_window(thread, first, last, values);
    foreach (values[index]) begin
      if (values[index] == word) found = 1;
      text = {text, choose(index == 0, "", " or "), sync_model::status_text(values[index])};
    end
    statuses_checked++;
    bfa_report::check(found, $sformatf(
                      "thread %0d status read between %0d and %0d returned %s, expected %s",
                      thread,
                      first,
                      last,
                      sync_model::status_text(
                          word
                      ),
                      text
                      ));
  endfunction

  // HOLDS SEEN BY THE THREADS

  function void claim(int thread, int lock, bit shared);
    if (shared) begin
      bfa_report::check(claimed_by[lock] < 0, $sformatf(
                        "thread %0d reads a reader hold of lock %0d that thread %0d holds as writer",
                        thread,
                        lock,
                        claimed_by[lock]
                        ));
      shared_claims[lock][thread] = 1;
    end else begin
      bfa_report::check(claimed_by[lock] < 0 && shared_claims[lock] == 0, $sformatf(
                        "thread %0d reads GRANTED on lock %0d, held by %s",
                        thread,
                        lock,
                        claimed_by[lock] >= 0 ? $sformatf(
                            "thread %0d", claimed_by[lock]
                        ) : "readers"
                        ));
      claimed_by[lock] = thread;
    end
  endfunction

  function void unclaim(int thread, int lock);
    if (claimed_by[lock] == thread) claimed_by[lock] = -1;
    shared_claims[lock][thread] = 0;
  endfunction

  function void forget_claims();
    foreach (claimed_by[lock]) begin
      claimed_by[lock] = -1;
      shared_claims[lock] = '0;
    end
  endfunction

  // END OF TEST

  function void final_checks();
    int unsigned open = 0;
    foreach (model.finished[index]) begin
      if (model.finished[index].b_seen || model.finished[index].outcome == "lost in reset")
        continue;
      open++;
      if (open <= 4) bfa_report::note($sformatf("no B: %s", model.finished[index].describe()));
    end
    bfa_report::check(open == 0, $sformatf("%0d sync commands never got their B", open));
    bfa_report::check(model.plan.size() == 0, $sformatf(
                      "%0d predicted wakes still outstanding at the end", model.plan.size()));
    foreach (model.timeout_armed[thread])
    bfa_report::check(!model.timeout_armed[thread], $sformatf(
                      "thread %0d still queued at the end", thread));
  endfunction

  function void report();
    bfa_report::figure($sformatf(
                       "sync: %0d commands, %0d wakes, %0d status reads, %0d responses checked",
                       model.commands,
                       wakes_checked,
                       statuses_checked,
                       responses_checked
                       ));
    bfa_report::figure($sformatf(
                       "sync: %0d hand-offs after a release (%0d off target), %0d after the unlinker, %0d after a move, %0d timeouts, %0d barrier wakes, at most %0d wake lines in one cycle",
                       handoffs,
                       handoff_misses,
                       unlinker_handoffs,
                       move_grants,
                       timeout_wakes,
                       barrier_wakes,
                       most_woken
                       ));
    foreach (handoff_figures[key])
    bfa_report::figure($sformatf("  hand-off %s: %0d", key, handoff_figures[key]));
  endfunction
endclass
