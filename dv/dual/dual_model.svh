// One message on the link: a bit-15 command that its requester's S1 passed on, or a bit-15
// status read
class dual_forward;
  int requester;
  bit read;
  sync_command command;  // at the requester
  bfa_axi_txn txn;  // of a read
  int thread;
  sync_time_t ar_time;  // of a read
  sync_entry entry;  // of a read, taken after the lane's in some cycle from AR + 1
  bit no_entry;  // a read that found the link down, and returns the RESET word

  bit sent;
  sync_time_t sent_time;
  int tag = -1;
  sync_time_t arrive_time;
  sync_command home_command;
  bfa_fwd_rsp_t home_answer;
  bit answered;
  bfa_fwd_rsp_t answer;
  bit cut;  // open at the requester's clean-up

  function string describe();
    if (read)
      return $sformatf(
          "die %0d thread %0d bit-15 status read (AR at %0d)", requester, thread, ar_time
      );
    return $sformatf("die %0d %s", requester, command.describe());
  endfunction
endclass

// Link ports of both dies in one cycle, sampled at the edge that ends it
typedef struct {
  sync_time_t   timebase;
  bit           rst_n[2];
  bit           req_out_fire[2];
  bfa_fwd_req_t req_out[2];
  bit           req_in_fire[2];
  bfa_fwd_req_t req_in[2];
  bit           rsp_out_fire[2];
  bfa_fwd_rsp_t rsp_out[2];
  bit           rsp_in_fire[2];
  bfa_fwd_rsp_t rsp_in[2];
  bit [127:0]   wake_out[2];
  bit [127:0]   wake_in[2];
  bit           known[2];
  bit           alive_out[2];
  bit           ready_out[2];
  bit           alive_in[2];
  bit           ready_in[2];
} dual_sample_t;

// The status reads that offset bit 15 sends to the peer die
class dual_requester extends sync_forwarder;
  dual_model package_model;
  int die;

  function new(dual_model owner, int number);
    package_model = owner;
    die = number;
  endfunction

  virtual function void read_accepted(bfa_axi_txn txn, sync_time_t cycle);
    package_model.read_accepted(die, txn, cycle);
  endfunction

  virtual function void read_data(bfa_axi_txn txn, sync_time_t cycle);
    package_model.read_data(die, txn, cycle);
  endfunction
endclass

// The package: each home's lock model with both node sets, and on top of them the forward
// tables, peer-busy bits, peer wakes, link levels and the clean-ups after a reset of either die
class dual_model;
  localparam int unsigned NumDies = 2;
  localparam int unsigned NumThreads = 128;
  // Alive stays low for twice the largest adapter latency and two more cycles after a reset. The
  // largest latency is 16 at the dual-die configuration, which the package does not carry yet.
  localparam int unsigned LinkLatencyMax = 16;
  localparam int unsigned AliveHold = 2 * LinkLatencyMax + 2;

  sync_env side[NumDies];
  sync_model home[NumDies];
  dual_requester requester[NumDies];
  virtual dual_link_if link;
  sync_time_t now;
  dual_sample_t last;  // the cycle before
  bit have_last;

  // LINK LEVELS
  bit link_up_now[NumDies];  // the link is up at that die in this cycle
  bit ready_low_seen[NumDies];  // the peer's ready has been low since the die's alive rose
  bit flag_prev[NumDies];  // peer-down flag in the cycle before
  bit flag_now[NumDies];  // in this cycle
  bit flag_next[NumDies];

  // REQUESTER
  dual_forward open_tag[NumDies][int];  // on the link, by tag
  dual_forward reads[NumDies][$];  // bit-15 status reads from AR to R
  bit early_wake[NumDies][NumThreads];  // fwd_wake_i before the answer of the peer-busy command
  sync_command busy_command[NumDies][NumThreads];

  // HOME
  dual_forward in_flight[NumDies][$];  // toward that die, in link order
  dual_forward at_home[NumDies][int];  // taken, answer not yet sent, by tag
  bit [NumThreads-1:0] fwd_wake_due[NumDies];
  sync_wake wake_info[NumDies][NumThreads][$];  // peer wakes of that home on their way
  bit cleanup_started[NumDies];
  sync_time_t revoke_progress[NumDies];
  int revokes_left[NumDies];

  // FIGURES
  int unsigned forwarded;
  int unsigned answers_checked;
  int unsigned answers_taken;
  int unsigned reads_checked;
  int unsigned peer_wakes;
  int unsigned dropped_messages;
  int unsigned requester_cleanups;
  int unsigned home_cleanups;
  int unsigned revocations;

  function new(sync_env sides[NumDies], virtual dual_link_if link_bus);
    link = link_bus;
    for (int die = 0; die < NumDies; die++) begin
      side[die] = sides[die];
      home[die] = sides[die].model;
      requester[die] = new(this, die);
      side[die].forwarder = requester[die];
    end
  endfunction

  function int unsigned latency();
    return link.latency;
  endfunction

  function int num_threads();
    return int'(home[0].cfg.num_threads);
  endfunction

  // STATUS READS WITH BIT 15

  function void read_accepted(int die, bfa_axi_txn txn, sync_time_t cycle);
    dual_forward item = new();
    item.requester = die;
    item.read = 1;
    item.txn = txn;
    item.thread = int'(txn.user);
    item.ar_time = cycle;
    reads[die].push_back(item);
  endfunction

  function void read_data(int die, bfa_axi_txn txn, sync_time_t cycle);
    dual_forward item = null;
    bfa_status_t word;
    bit [1:0] resp;
    string expected;
    bit matched;
    for (int index = 0; index < reads[die].size(); index++) begin
      if (reads[die][index].txn != txn) continue;
      item = reads[die][index];
      reads[die].delete(index);
      break;
    end
    if (item == null) begin
      bfa_report::fail(
          $sformatf("die %0d: R of %s that the model did not see accepted", die, txn.describe()));
      return;
    end
    word = txn.rdata[txn.rdata.size()-1][31:0];
    resp = txn.rresp[txn.rresp.size()-1];
    reads_checked++;

    // The port may answer a read in the first cycle of the link being down, which the model
    // has not stepped yet when the R beat is seen
    if (item.entry == null && !item.no_entry && now + 1 == cycle && item.ar_time < cycle &&
        !link_up_now[die])
      item.no_entry = 1;
    bfa_report::check(txn.rdata[txn.rdata.size()-1] == {4{word}}, $sformatf(
                      "%s: status not in all four lanes", item.describe()));
    if (item.cut) begin
      matched  = word == 0 && resp == RespSlverr;
      expected = "zero with SLVERR, its entry answered by the clean-up";
    end else if (item.answered) begin
      matched = word == item.answer.status && resp == RespOkay;
      expected =
          $sformatf("%s with OKAY, as answered", sync_model::status_text(item.answer.status));
    end else if (item.no_entry) begin
      matched  = word == 0 && resp == RespOkay;
      expected = "RESET with OKAY, the link being down";
    end else begin
      matched  = 0;
      expected = item.entry == null ? "an entry first" : "its answer first";
    end
    bfa_report::check(matched, $sformatf(
                      "%s: R at %0d reads %s with RRESP %0d, expected %s",
                      item.describe(),
                      cycle,
                      sync_model::status_text(
                          word
                      ),
                      resp,
                      expected
                      ));
  endfunction

  // After the lane, each port's oldest waiting read takes a free entry in AR order, equal cycles in
  // port order, and no waiting read takes one while the link is down
  function void serve_reads(int die);
    dual_forward offered[sync_model::NumPorts];
    for (int index = 0; index < reads[die].size(); index++) begin
      dual_forward item = reads[die][index];
      if (item.entry != null || item.no_entry || item.ar_time >= now) continue;
      if (!link_up_now[die]) begin
        item.no_entry = 1;
        continue;
      end
      if (offered[item.txn.port] == null) offered[item.txn.port] = item;
    end

    while (home[die].entries_free() > 0) begin
      int pick = -1;
      foreach (offered[port])
      if (offered[port] != null && (pick < 0 || offered[port].ar_time < offered[pick].ar_time))
        pick = port;
      if (pick < 0) break;
      offered[pick].entry = home[die].take_entry();
      offered[pick] = null;
    end
  endfunction

  // REQUESTER

  function bit same_request(dual_forward item, bfa_fwd_req_t seen);
    sync_command command = item.command;
    bit same = seen.read == item.read && int'(seen.thread) == item.thread;
    if (item.read) return same;
    same &= seen.kind == command.kind && int'(seen.index) == command.index;
    if (command.kind inside {SyncAcquire, SyncAcquireShared, SyncWait})
      same &= seen.deadline == command.deadline;
    if (command.kind inside {SyncAcquire, SyncWait}) same &= seen.level == command.level;
    return same;
  endfunction

  // Commands leave in their S1 order, and reads take any place between them
  function void request_sent(int die, bfa_fwd_req_t seen);
    dual_forward item = null;
    if (!link_up_now[die])
      bfa_report::fail($sformatf("die %0d: fwd req at %0d while its link is down", die, now));
    if (seen.read) begin
      for (int index = 0; index < reads[die].size(); index++) begin
        if (reads[die][index].sent || reads[die][index].entry == null ||
            int'(seen.thread) != reads[die][index].thread)
          continue;
        item = reads[die][index];
        break;
      end
    end else if (home[die].forwarded_out.size() != 0) begin
      item = new();
      item.requester = die;
      item.command = home[die].forwarded_out.pop_front();
      item.thread = item.command.thread;
      if (!same_request(item, seen))
        bfa_report::fail($sformatf(
                         "die %0d: fwd req at %0d (thread %0d %s %0d), expected %s in S1 order",
                         die,
                         now,
                         seen.thread,
                         seen.kind.name(),
                         seen.index,
                         item.command.describe()
                         ));
    end
    if (item == null && seen.read) begin
      string found_down = "";
      foreach (reads[die][index])
      if (reads[die][index].no_entry && reads[die][index].thread == int'(seen.thread))
        found_down = $sformatf(
            " (the one with AR at %0d found the link down)", reads[die][index].ar_time
        );
      bfa_report::fail($sformatf(
                       "die %0d: fwd req at %0d carries a status read of thread %0d, but none of its reads holds an entry%s",
                       die,
                       now,
                       seen.thread,
                       found_down
                       ));
      return;
    end
    if (item == null) begin
      bfa_report::fail($sformatf(
                       "die %0d: fwd req at %0d (thread %0d %s %0d, read %0d) that S1 did not pass on",
                       die,
                       now,
                       seen.thread,
                       seen.kind.name(),
                       seen.index,
                       seen.read
                       ));
      return;
    end
    if (open_tag[die].exists(int'(seen.tag)))
      bfa_report::fail($sformatf(
                       "die %0d: tag %0d reused at %0d while %s is open",
                       die,
                       seen.tag,
                       now,
                       open_tag[die][int'(seen.tag)].describe()
                       ));
    item.sent = 1;
    item.sent_time = now;
    item.tag = int'(seen.tag);
    if (!item.read) item.command.tag = item.tag;
    open_tag[die][item.tag] = item;
    in_flight[NumDies-1-die].push_back(item);
    forwarded++;
  endfunction

  function bit may_queue(sync_command command);
    return command.kind inside {SyncAcquire, SyncAcquireShared, SyncWait};
  endfunction

  function void answer_taken(int die, bfa_fwd_rsp_t seen);
    dual_forward item;
    if (!link_up_now[die]) begin
      dropped_messages++;
      home[die].race("answer dropped while the link is down");
      return;
    end
    if (!open_tag[die].exists(int'(seen.tag))) begin
      bfa_report::fail(
          $sformatf(
          "die %0d: fwd rsp at %0d with tag %0d, which has no open entry", die, now, seen.tag));
      return;
    end
    item = open_tag[die][int'(seen.tag)];
    open_tag[die].delete(int'(seen.tag));
    item.answered = 1;
    item.answer   = seen;
    answers_taken++;
    bfa_report::check(seen == item.home_answer, $sformatf(
                      "%s: answer %0d %s taken at %0d, the home sent %0d %s",
                      item.describe(),
                      seen.error,
                      sync_model::status_text(
                          seen.status
                      ),
                      now,
                      item.home_answer.error,
                      sync_model::status_text(
                          item.home_answer.status
                      )
                      ));
    if (item.read) begin
      item.entry.free_from = now + 2;
      return;
    end
    begin
      sync_command command = item.command;
      int thread = command.thread;
      command.done = 1;
      command.done_time = now + 1;
      command.expected_resp = seen.error ? RespSlverr : RespOkay;
      command.outcome = $sformatf("answered %s%s", seen.error ? "error, " : "",
                                  sync_model::status_text(seen.status));
      command.entry.free_from = now + 2;

      // One wait per thread: WAITING keeps the bit until the thread's fwd_wake_i pulse
      if (may_queue(command) && busy_command[die][thread] == command) begin
        if (early_wake[die][thread] || seen.status.state != StatusWaiting || seen.error) begin
          if (early_wake[die][thread]) home[die].race("peer wake before its WAITING answer");
          home[die].peer_clear_from[thread] = now + 2;
          busy_command[die][thread] = null;
        end else begin
          home[die].race("peer-busy kept by a WAITING answer");
        end
      end
    end
  endfunction

  // HOME

  function void request_taken(int die, bfa_fwd_req_t seen);
    dual_forward item;
    if (in_flight[die].size() == 0) begin
      bfa_report::fail($sformatf(
                       "die %0d: fwd req taken at %0d with nothing in flight toward it", die, now));
      return;
    end
    item = in_flight[die].pop_front();
    if (!same_request(item, seen) || int'(seen.tag) != item.tag)
      bfa_report::fail(
          $sformatf(
          "die %0d: fwd req taken at %0d is not the next in flight, %s", die, now, item.describe()
          ));
    if (!link_up_now[die]) begin
      dropped_messages++;
      home[die].race("forwarded message dropped while the link is down");
      return;
    end
    item.arrive_time = now;
    at_home[die][item.tag] = item;
    if (item.read) return;
    begin
      sync_command command = new();
      sync_command origin = item.command;
      command.port = int'(sync_model::LinkSource);
      command.peer = 1;
      command.thread = num_threads() + origin.thread;
      command.kind = origin.kind;
      command.index = origin.index;
      command.deadline = origin.deadline;
      command.level = origin.level;
      command.sense = origin.sense;
      command.data_time = now;
      item.home_command = command;
      home[die].add_command(command);
    end
  endfunction

  function void answer_sent(int die, bfa_fwd_rsp_t seen);
    dual_forward item;
    if (!link_up_now[die])
      bfa_report::fail($sformatf("die %0d: fwd rsp sent at %0d while its link is down", die, now));
    if (!at_home[die].exists(int'(seen.tag))) begin
      bfa_report::fail(
          $sformatf(
          "die %0d: fwd rsp sent at %0d with tag %0d, which it was not asked", die, now, seen.tag));
      return;
    end
    item = at_home[die][int'(seen.tag)];
    at_home[die].delete(int'(seen.tag));
    item.home_answer = seen;
    answers_checked++;
    if (item.read) begin
      bfa_status_t values[$];
      bit found = 0;
      home[die].status_window(num_threads() + item.thread, item.arrive_time + 1, now, values);
      foreach (values[index]) if (values[index] == seen.status) found = 1;
      bfa_report::check(!seen.error && found && now > item.arrive_time, $sformatf(
                        "die %0d: answer at %0d to %s is %0d %s, not the word of node %0d since %0d",
                        die,
                        now,
                        item.describe(),
                        seen.error,
                        sync_model::status_text(
                            seen.status
                        ),
                        num_threads() + item.thread,
                        item.arrive_time + 1
                        ));
      return;
    end
    begin
      sync_command command = item.home_command;
      if (!command.done) begin
        bfa_report::fail($sformatf(
                         "die %0d: answer at %0d to %s before its S1", die, now, item.describe()));
        return;
      end
      command.b_seen = 1;
      bfa_report::check(
          now > command.done_time && seen.error == (command.expected_resp == RespSlverr) &&
                        seen.status == command.result,
          $sformatf(
          "die %0d: answer at %0d to %s is %0d %s, expected %0d %s (%s at %0d)",
          die,
          now,
          item.describe(),
          seen.error,
          sync_model::status_text(
              seen.status
          ),
          command.expected_resp == RespSlverr,
          sync_model::status_text(
              command.result
          ),
          command.outcome,
          command.done_time
          ));
    end
  endfunction

  // PEER WAKES
  // A peer node woken at its home in cycle c is on fwd_wake_o in c + 1, on the requester's
  // fwd_wake_i in c + 1 + L, and on its wake_o in c + 2 + L while the requester's link is up

  function void check_fwd_wake(int die, const ref dual_sample_t sample);
    bit [NumThreads-1:0] expected = fwd_wake_due[die];
    fwd_wake_due[die] = '0;
    if (sample.wake_out[die] != expected)
      bfa_report::fail($sformatf(
                       "die %0d: fwd_wake_o %032h at %0d, expected %032h",
                       die,
                       sample.wake_out[die],
                       now,
                       expected
                       ));
    foreach (home[die].woken[index]) begin
      sync_wake wake = home[die].woken[index];
      int thread = wake.thread - num_threads();
      if (thread < 0 || flag_next[die]) continue;
      fwd_wake_due[die][thread] = 1;
      wake_info[die][thread].push_back(wake);
    end
  endfunction

  function void take_peer_wakes(int die, const ref dual_sample_t sample);
    int other = NumDies - 1 - die;
    for (int thread = 0; thread < NumThreads; thread++) begin
      sync_wake origin = null;
      if (!sample.wake_in[die][thread]) continue;
      if (wake_info[other][thread].size() != 0) origin = wake_info[other][thread].pop_front();
      if (!link_up_now[die]) begin
        home[die].race("fwd_wake_i ignored while the link is down");
        continue;
      end
      begin
        sync_wake remote = new();
        remote.thread = thread;
        remote.due = now + 1;
        remote.kind = WakeGrant;
        remote.remote = 1;
        remote.link_delay = int'(latency()) + 2;
        if (origin != null) begin
          remote.kind = origin.kind;
          remote.status = origin.status;
          remote.lock = origin.lock;
          remote.origin = origin.origin;
          remote.by_unlinker = origin.by_unlinker;
          remote.by_move = origin.by_move;
          remote.skips = origin.skips;
          remote.link_delay = int'(now + 1 - origin.due);
          bfa_report::check(now + 1 - origin.due == sync_time_t'(latency()) + 2, $sformatf(
                            "die %0d thread %0d: peer wake at %0d, %0d cycles after its home's cycle, expected L + 2 = %0d",
                            die,
                            thread,
                            now + 1,
                            now + 1 - origin.due,
                            latency() + 2
                            ));
        end else begin
          remote.kind = WakeTimeout;
        end
        home[die].plan.push_back(remote);
        peer_wakes++;
      end

      // The pulse ends a peer wait, or is remembered until the answer
      if (busy_command[die][thread] != null) begin
        if (!busy_command[die][thread].done || busy_command[die][thread].done_time > now) begin
          early_wake[die][thread] = 1;
        end else begin
          home[die].peer_clear_from[thread] = now + 1;
          busy_command[die][thread] = null;
        end
      end
    end
  endfunction

  // Peer-busy bits set by the S1 of this cycle belong to the command just passed on
  function void note_busy(int die);
    sync_command command;
    if (home[die].forwarded_out.size() == 0) return;
    command = home[die].forwarded_out[$];
    if (command.s1_time != now || !may_queue(command)) return;
    busy_command[die][command.thread] = command;
    early_wake[die][command.thread]   = 0;
  endfunction

  // LOSS OF THE PEER

  // In f + 1 every open entry is answered, and threads still peer-busy in f + 2 wake then
  function int requester_cleanup(int die, sync_time_t fall);
    int answered = 0;
    sync_model model = home[die];
    requester_cleanups++;
    while (model.forwarded_out.size() != 0) begin
      dual_forward item = new();
      item.requester = die;
      item.command = model.forwarded_out.pop_front();
      item.thread = item.command.thread;
      cut(item, fall);
      answered++;
    end
    begin
      dual_forward entries[int] = open_tag[die];
      foreach (entries[tag]) begin
        if (entries[tag].read) continue;
        cut(entries[tag], fall);
        answered++;
      end
    end
    open_tag[die].delete();

    // Every read holding an entry is answered, and the others will find the link down
    for (int index = 0; index < reads[die].size(); index++) begin
      dual_forward item = reads[die][index];
      if (item.answered || item.no_entry) continue;
      if (item.entry == null) begin
        item.no_entry = 1;
      end else begin
        cut(item, fall);
        answered++;
      end
    end
    for (int index = 0; index < reads[die].size(); index++)
    if (reads[die][index].sent && !reads[die][index].answered) reads[die][index].cut = 1;
    for (int thread = 0; thread < NumThreads; thread++) begin
      bit busy = model.peer_busy[thread] && fall + 2 >= model.peer_set_from[thread] &&
          fall + 2 < model.peer_clear_from[thread];
      // A remembered pulse has already reached wake_o
      if (busy && !early_wake[die][thread]) begin
        sync_wake wake = new();
        wake.thread = thread;
        wake.due = fall + 2;
        wake.kind = WakeTimeout;
        wake.remote = 1;
        model.plan.push_back(wake);
        model.race("peer-busy thread woken by the requester's clean-up");
      end
      if (model.peer_clear_from[thread] > fall + 2) model.peer_clear_from[thread] = fall + 2;
      busy_command[die][thread] = null;
      early_wake[die][thread]   = 0;
    end
    return answered;
  endfunction

  function void cut(dual_forward item, sync_time_t fall);
    item.cut = 1;
    if (item.read) begin
      item.entry.free_from = fall + 2;
      return;
    end
    item.command.done = 1;
    item.command.done_time = fall + 1;
    item.command.expected_resp = RespSlverr;
    item.command.outcome = "answered SLVERR by the requester's clean-up";
    item.command.entry.free_from = fall + 2;
  endfunction

  // From f + 1 the intake, the answer FIFO and fwd_wake_o are stopped and every peer node is
  // expired. A fall while a clean-up runs joins it.
  function void home_cleanup(int die, sync_time_t fall, int answered);
    sync_model model = home[die];
    if (flag_next[die]) begin
      model.race("second fall of alive joins the clean-up");
      return;
    end
    home_cleanups++;
    flag_next[die] = 1;
    cleanup_started[die] = 0;
    model.link_flush = 1;
    for (int index = 0; index < model.port_cmds[sync_model::LinkSource].size(); index++) begin
      model.port_cmds[sync_model::LinkSource][index].outcome = "dropped by the peer's loss";
      model.port_cmds[sync_model::LinkSource][index].b_seen  = 1;
    end
    model.port_cmds[sync_model::LinkSource].delete();
    foreach (model.finished[index])
    if (model.finished[index].peer) model.finished[index].b_seen = 1;
    if (model.s1_cmd != null && model.s1_cmd.peer) model.s1_cmd.b_seen = 1;
    at_home[die].delete();
    in_flight[die].delete();
    fwd_wake_due[die] = '0;
    for (int thread = 0; thread < NumThreads; thread++) wake_info[die][thread].delete();
    model.drop_peer_nodes();
    // Its address counts the bit-15 commands that the requester's clean-up answered with SLVERR
    model.log_window(ErrClassPeer, 4'(SyncErrPeerReset), 8'd0, 44'(answered), fall + 1, fall + 5);
    model.trace("peer-down flag set");
  endfunction

  // g: the first cycle after f whose S1 holds no forwarded command
  function void cleanup_progress(int die);
    sync_model model = home[die];
    if (!flag_now[die]) return;
    if (!cleanup_started[die]) begin
      if (model.s1_peer) return;
      cleanup_started[die] = 1;
      for (int node = num_threads(); node < model.num_nodes(); node++) model.write_next(node, '0);
      model.queue_revocations();
      revoke_progress[die] = now;
      revokes_left[die] = model.revokes.size();
      model.trace("peer clean-up started");
    end
    if (model.revokes.size() != revokes_left[die]) begin
      revocations += revokes_left[die] - model.revokes.size();
      revokes_left[die] = model.revokes.size();
      revoke_progress[die] = now;
    end else if (model.revokes.size() != 0 && now > revoke_progress[die] + sync_time_t'(model.cfg.num_locks)) begin
      bfa_report::fail($sformatf(
                       "die %0d: revocation of lock %0d by node %0d not accepted by %0d",
                       die,
                       model.revokes[0].index,
                       model.revokes[0].thread,
                       now
                       ));
      revoke_progress[die] = now;
    end

    // e: nothing of the peer left
    if (model.peer_clean()) begin
      flag_next[die]   = 0;
      model.link_flush = 0;
      for (int node = num_threads(); node < model.num_nodes(); node++) model.dropped[node] = 0;
      model.trace("peer clean-up ended");
    end
  endfunction

  // LinkStatus of the next cycle: the inputs as they are now, the rest as it will be
  function bit [31:0] link_status_next(int die, const ref dual_sample_t sample);
    sync_model model = home[die];
    bit next_s1_peer = (model.s1_cmd != null && model.s1_cmd.peer && !model.s1_cmd.revoke) ||
        (model.wait_second != null && model.wait_second.peer);
    bit [31:0] value = '0;
    value[0] = sample.alive_in[die];
    value[1] = sample.ready_in[die];
    value[2] = sample.alive_out[die] && sample.alive_in[die] && !flag_now[die];
    value[3] = link_up_now[die];
    value[4] = flag_next[die];
    value[5] = flag_next[die] && (cleanup_started[die] || !next_s1_peer);
    return value;
  endfunction

  // CYCLE

  function void sample_link(ref dual_sample_t sample);
    sample.timebase = link.timebase;
    for (int die = 0; die < NumDies; die++) begin
      sample.rst_n[die] = link.rst_n[die] === 1'b1;
      sample.known[die] = !$isunknown(
          {
            link.req_valid_out[die],
            link.rsp_valid_out[die],
            link.wake_out[die],
            link.alive_out[die],
            link.ready_out[die],
            link.req_ready_out[die],
            link.rsp_ready_out[die]
          }
      );
      sample.req_out_fire[die] = link.req_valid_out[die] === 1'b1 && link.req_ready_in[die] === 1'b1;
      sample.req_out[die] = link.req_out[die];
      sample.req_in_fire[die] = link.req_valid_in[die] === 1'b1 && link.req_ready_out[die] === 1'b1;
      sample.req_in[die] = link.req_in[die];
      sample.rsp_out_fire[die] = link.rsp_valid_out[die] === 1'b1 && link.rsp_ready_in[die] === 1'b1;
      sample.rsp_out[die] = link.rsp_out[die];
      sample.rsp_in_fire[die] = link.rsp_valid_in[die] === 1'b1 && link.rsp_ready_out[die] === 1'b1;
      sample.rsp_in[die] = link.rsp_in[die];
      sample.wake_out[die] = link.wake_out[die];
      sample.wake_in[die] = link.wake_in[die];
      sample.alive_out[die] = link.alive_out[die] === 1'b1;
      sample.ready_out[die] = link.ready_out[die] === 1'b1;
      sample.alive_in[die] = link.alive_in[die] === 1'b1;
      sample.ready_in[die] = link.ready_in[die] === 1'b1;
    end
  endfunction

  function void forget_die(int die);
    open_tag[die].delete();
    reads[die].delete();
    at_home[die].delete();
    in_flight[die].delete();
    fwd_wake_due[die] = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      busy_command[die][thread] = null;
      early_wake[die][thread]   = 0;
      wake_info[die][thread].delete();
    end
    link_up_now[die] = 0;
    ready_low_seen[die] = 0;
    flag_prev[die] = 0;
    flag_now[die] = 0;
    flag_next[die] = 0;
    cleanup_started[die] = 0;
  endfunction

  // Runs after both dies' sync models have taken the same cycle
  function void step(const ref dual_sample_t sample);
    now = sample.timebase;
    for (int die = 0; die < NumDies; die++) begin
      sync_time_t first = side[die].probe.reset_end;  // first cycle after the die's reset
      if (!sample.rst_n[die]) begin
        forget_die(die);
        continue;
      end
      flag_prev[die] = flag_now[die];
      flag_now[die]  = flag_next[die];
      if (!sample.known[die]) begin
        bfa_report::fail($sformatf("die %0d: link outputs unknown at %0d", die, now));
        continue;
      end

      // Levels
      bfa_report::check(sample.alive_out[die] == (now >= first + sync_time_t'(AliveHold)),
                        $sformatf(
                        "die %0d: link_alive_o %0d at %0d, the first cycle after reset being %0d",
                        die,
                        sample.alive_out[die],
                        now,
                        first
                        ));
      if (have_last) begin
        bit ready = last.alive_out[die] && last.alive_in[die] && !flag_prev[die];
        bfa_report::check(sample.ready_out[die] == ready, $sformatf(
                          "die %0d: link_ready_o %0d at %0d, expected %0d (peer alive %0d, peer-down flag %0d before)",
                          die,
                          sample.ready_out[die],
                          now,
                          ready,
                          last.alive_in[die],
                          flag_prev[die]
                          ));
      end

      // Wakes, then handshakes, so that a pulse in the cycle of its answer is remembered
      check_fwd_wake(die, sample);
      take_peer_wakes(die, sample);
      if (sample.req_out_fire[die]) request_sent(die, sample.req_out[die]);
      if (sample.req_in_fire[die]) request_taken(die, sample.req_in[die]);
      if (sample.rsp_out_fire[die]) answer_sent(die, sample.rsp_out[die]);
      if (sample.rsp_in_fire[die]) answer_taken(die, sample.rsp_in[die]);
      note_busy(die);
      serve_reads(die);

      // Clean-ups: the end of one comes before a fall in the same cycle
      cleanup_progress(die);
      if (have_last && last.rst_n[die] && last.alive_in[die] && !sample.alive_in[die] && now > first) begin
        home_cleanup(die, now, requester_cleanup(die, now));
      end

      // The link is up in the next cycle when both readies are high now and the peer's has
      // been low since this die's alive rose
      link_up_now[die] = sample.ready_out[die] && sample.ready_in[die] && ready_low_seen[die];
      if (sample.alive_out[die] && !sample.ready_in[die]) ready_low_seen[die] = 1;
      home[die].link_up = link_up_now[die];
      home[die].link_status = link_status_next(die, sample);
    end
    last = sample;
    have_last = 1;
  endfunction

  // Nothing on the link or waiting for it
  function bit settled();
    for (int die = 0; die < NumDies; die++) begin
      if (open_tag[die].size() != 0 || reads[die].size() != 0) return 0;
      if (at_home[die].size() != 0 || in_flight[die].size() != 0) return 0;
      if (home[die].forwarded_out.size() != 0 || flag_next[die]) return 0;
    end
    return 1;
  endfunction

  function void final_checks();
    for (int die = 0; die < NumDies; die++) begin
      bfa_report::check(open_tag[die].size() == 0 && home[die].forwarded_out.size() == 0, $sformatf(
                        "die %0d: %0d bit-15 commands never sent and %0d messages never answered",
                        die,
                        home[die].forwarded_out.size(),
                        open_tag[die].size()
                        ));
      bfa_report::check(
          at_home[die].size() == 0, $sformatf(
          "die %0d: %0d forwarded messages never answered by the home", die, at_home[die].size()));
    end
    bfa_report::figure($sformatf(
                       "link: latency %0d, %0d forwarded, %0d answers sent and %0d taken, %0d bit-15 reads, %0d peer wakes, %0d dropped while down, %0d requester and %0d home clean-ups, %0d revocations",
                       latency(),
                       forwarded,
                       answers_checked,
                       answers_taken,
                       reads_checked,
                       peer_wakes,
                       dropped_messages,
                       requester_cleanups,
                       home_cleanups,
                       revocations
                       ));
  endfunction
endclass
