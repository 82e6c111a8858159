typedef enum int {
  HomeNone,
  HomeOwner,
  HomeSharer
} bfa_home_record_e;

class bfa_home_acquire;
  line_addr_t line;
  bit [TrackerIdWidth-1:0] tracker;
  longint taken;
  longint held;  // cycles held behind a snoop of the line
  longint due;
  bit answered;
endclass

class bfa_home_snoop;
  bfa_snp_e kind;
  bit [SnoopIdWidth-1:0] number;
  line_addr_t line;
  longint cycle;
  bit sent;
  bit awaits_eviction;
  bit ops_waiting;  // the model had operations on the line not yet executed
  bfa_home_record_e record;
  longint not_before;
  bfa_ack_e answer;
  bit answered;
endclass

typedef class bfa_coverage;

class bfa_home;
  virtual bfa_coh_bus vif;
  bfa_mem_model model;
  bfa_coverage coverage;
  longint cycle;

  // KNOBS
  int latency = 20;
  int req_ready_percent = 100;
  int ack_ready_percent = 100;
  int rsp_gap_max;
  int snoop_per_mille;  // chance per cycle of a snoop of its own
  int change_per_mille;  // chance per cycle of changing a line the unit does not hold
  int shared_percent = 50;  // of its own snoops, SNP_SHARED
  bit storm;  // a snoop of its own in every cycle that the rules allow
  int storm_seen_percent = 50;  // of the storm's snoops, to lines the ports have used
  line_addr_t storm_lines[$];  // lines the ports never use, snooped by the storm

  // STATE
  line_data_t mem[line_addr_t];
  bfa_home_record_e record_of[line_addr_t];
  bfa_home_acquire open_acquire[line_addr_t];  // taken, COMP_ACK not yet seen
  bfa_home_acquire answers[$];  // DATA_UNIQUE to send, in req order
  bfa_home_snoop snoop_of_line[line_addr_t];
  bfa_home_snoop snoop_by_number[int];
  bfa_home_snoop snoop_queue[$];  // asked for by tests
  bfa_home_snoop snoop_presented;
  bfa_home_acquire answer_presented;
  bfa_home_snoop after_comp_ack[line_addr_t];  // armed by tests
  longint data_cycle[line_addr_t];  // last DATA_UNIQUE handshake of each line
  longint comp_ack_cycle[line_addr_t];
  line_addr_t lines_seen[$];
  bit line_seen[line_addr_t];
  int rsp_wait;
  int next_snoop;
  bfa_coh_rsp_t injected_rsps[$];  // messages the home must not send, for the error tests
  bfa_coh_snp_t injected_snoops[$];
  bit injected_rsp_presented;
  bit injected_snoop_presented;

  // FIGURES
  int unsigned acquires;
  int unsigned write_cleans;
  int unsigned write_cleans_dropped;
  int unsigned evictions;
  int unsigned snoops;
  int unsigned changes;
  int unsigned protocol_errors;
  longint answer_wait_max;  // longest own time from an ACQUIRE_UNIQUE handshake to its DATA_UNIQUE
  int unsigned storm_cycles;  // cycles out of reset with the storm on
  int unsigned storm_offered;  // of those, cycles with a storm snoop on snp
  int unsigned storm_taken;  // storm snoops taken by the unit
  int unsigned storm_starved;  // cycles in which no line or snoop number was free

  function new(virtual bfa_coh_bus bus);
    vif = bus;
  endfunction

  // MEMORY

  // Untouched lines hold random data, drawn once
  function line_data_t peek(line_addr_t line);
    if (!mem.exists(line)) begin
      line_data_t data;
      for (int index = 0; index < LineWidth / 32; index++) data[index*32+:32] = $urandom;
      mem[line] = data;
    end
    return mem[line];
  endfunction

  function bfa_home_record_e record(line_addr_t line);
    return record_of.exists(line) ? record_of[line] : HomeNone;
  endfunction

  function void note_line(line_addr_t line);
    if (!line_seen.exists(line)) begin
      line_seen[line] = 1;
      lines_seen.push_back(line);
    end
  endfunction

  function void violation(string message);
    protocol_errors++;
    bfa_report::fail($sformatf("coherence: %s", message));
  endfunction

  function bit snoop_in_flight(line_addr_t line);
    return snoop_of_line.exists(line) && snoop_of_line[line].sent && !snoop_of_line[line].answered;
  endfunction

  function bit line_busy(line_addr_t line);
    return open_acquire.exists(line) || snoop_of_line.exists(line);
  endfunction

  // CYCLE

  function void step(longint now);
    cycle = now;
    model.now = now;
    if (!vif.rst_n) begin
      drive();
      return;
    end
    if (coverage != null) coverage.sample_home(this);

    if (vif.rsp_valid && vif.rsp_ready) begin
      if (injected_rsp_presented) injected_rsp_presented = 0;
      else data_sent();
    end
    if (storm) begin
      storm_cycles++;
      if (vif.snp_valid && snoop_presented != null) storm_offered++;
      if (vif.snp_valid && vif.snp_ready && snoop_presented != null) storm_taken++;
    end
    if (vif.snp_valid && vif.snp_ready) begin
      if (injected_snoop_presented) injected_snoop_presented = 0;
      else snoop_sent();
    end
    if (vif.req_valid && vif.req_ready) take_req(vif.req);
    if (vif.ack_valid && vif.ack_ready) take_ack(vif.ack);

    drive();
  endfunction

  function void idle();
    vif.req_ready <= 1'b0;
    vif.ack_ready <= 1'b0;
    vif.rsp_valid <= 1'b0;
    vif.snp_valid <= 1'b0;
  endfunction

  // REQ CHANNEL

  function void take_req(bfa_coh_req_t message);
    if (message.kind == CohAcquireUnique) begin
      bfa_home_acquire acquire = new();
      acquires++;
      if (message.evict_valid) evict(message.evict_line, message.evict_dirty, message.data);
      // The unit may have answered a snoop of the line already, with the answer still on ack
      if (record(message.line) == HomeOwner && !snoop_in_flight(message.line))
        violation($sformatf("ACQUIRE_UNIQUE for line %010h, which the unit owns", message.line));
      if (open_acquire.exists(message.line))
        violation($sformatf("second ACQUIRE_UNIQUE open for line %010h", message.line));
      acquire.line = message.line;
      acquire.tracker = message.tracker;
      acquire.taken = cycle;
      acquire.due = cycle + longint'(latency);
      open_acquire[message.line] = acquire;
      answers.push_back(acquire);
      note_line(message.line);
    end else begin
      write_cleans++;
      model.write_clean(message.line, message.mask, message.data);
      if (record(message.line) == HomeOwner) begin
        line_data_t data = peek(message.line);
        for (int index = 0; index < LineBytes; index++)
        if (message.mask[index]) data[index*8+:8] = message.data[index*8+:8];
        mem[message.line] = data;
      end else begin
        write_cleans_dropped++;
      end
    end
  endfunction

  function void evict(line_addr_t line, bit dirty, line_data_t data);
    evictions++;
    if (bfa_report::verbosity > 1)
      bfa_report::note(
          $sformatf("home: eviction of line %010h, %s %0128h", line, dirty ? "dirty" : "clean", data
          ));
    if (record(line) != HomeOwner) begin
      violation($sformatf("eviction of line %010h, which the unit does not own", line));
      return;
    end
    if (dirty) begin
      model.line_left(line, data, "a dirty eviction");
      mem[line] = data;
    end else begin
      model.line_left(line, peek(line), "a clean eviction");
    end
    record_of[line] = HomeNone;
    if (snoop_of_line.exists(line) && snoop_of_line[line].awaits_eviction)
      close_snoop(snoop_of_line[line]);
  endfunction

  // RSP CHANNEL

  function void data_sent();
    bfa_home_acquire acquire = answer_presented;
    acquire.answered = 1;
    record_of[acquire.line] = HomeOwner;
    data_cycle[acquire.line] = cycle;
    if (cycle - acquire.taken - acquire.held > answer_wait_max)
      answer_wait_max = cycle - acquire.taken - acquire.held;
    answer_presented = null;
    rsp_wait = rsp_gap_max == 0 ? 0 : $urandom_range(rsp_gap_max);
  endfunction

  // ACK CHANNEL

  function void take_ack(bfa_coh_ack_t message);
    if (message.kind == AckCompAck) begin
      if (!open_acquire.exists(message.line) || !open_acquire[message.line].answered) begin
        violation($sformatf("COMP_ACK for line %010h with no answered acquire", message.line));
        return;
      end
      if (open_acquire[message.line].tracker != message.tracker)
        violation($sformatf(
                  "COMP_ACK for line %010h names tracker %0d, the acquire used %0d",
                  message.line,
                  message.tracker,
                  open_acquire[message.line].tracker
                  ));
      open_acquire.delete(message.line);
      comp_ack_cycle[message.line] = cycle;
      if (after_comp_ack.exists(message.line)) begin
        after_comp_ack[message.line].not_before = cycle + after_comp_ack[message.line].not_before;
        snoop_queue.push_back(after_comp_ack[message.line]);
        after_comp_ack.delete(message.line);
      end
      return;
    end
    snoop_response(message);
  endfunction

  function void snoop_response(bfa_coh_ack_t message);
    bfa_home_snoop snoop;
    bfa_home_record_e now;
    if (!snoop_by_number.exists(
            int'(message.snoop)
        ) || !snoop_by_number[int'(message.snoop)].sent ||
            snoop_by_number[int'(message.snoop)].awaits_eviction) begin
      violation($sformatf(
                "%s for snoop %0d, which is not waiting for one", message.kind.name(), message.snoop
                ));
      return;
    end
    snoop = snoop_by_number[int'(message.snoop)];
    snoop.answer = message.kind;
    snoop.answered = 1;
    now = record(snoop.line);
    if (coverage != null) coverage.sample_snoop(snoop, message.kind);

    if (snoop.kind == SnpInvalidate && !(message.kind inside {AckRspI, AckRspIData}) ||
        snoop.kind == SnpShared && message.kind == AckRspIData) begin
      violation($sformatf(
                "%s answers %s of line %010h", message.kind.name(), snoop.kind.name(), snoop.line));
      close_snoop(snoop);
      return;
    end

    case (message.kind)
      AckRspIData, AckRspSData: begin
        if (now != HomeOwner) begin
          violation(
              $sformatf(
              "%s for line %010h, which the unit does not own", message.kind.name(), snoop.line));
        end else begin
          model.line_left(snoop.line, message.data, "a snoop response");
          mem[snoop.line] = message.data;
          record_of[snoop.line] = (message.kind == AckRspSData) ? HomeSharer : HomeNone;
        end
        close_snoop(snoop);
      end
      AckRspS: begin
        if (now != HomeSharer)
          violation($sformatf(
                    "RSP_S for line %010h, which the unit %s",
                    snoop.line,
                    now == HomeOwner ? "owns" : "does not share"
                    ));
        close_snoop(snoop);
      end
      default: begin
        // A unit owner that answers RSP_I has chosen the line as victim, and its eviction is on the way
        if (now == HomeOwner) begin
          snoop.awaits_eviction = 1;
        end else begin
          record_of[snoop.line] = HomeNone;
          close_snoop(snoop);
        end
      end
    endcase
  endfunction

  function void close_snoop(bfa_home_snoop snoop);
    snoop_of_line.delete(snoop.line);
    snoop_by_number.delete(int'(snoop.number));
  endfunction

  // SNP CHANNEL

  function void snoop_sent();
    snoop_presented.sent = 1;
    snoops++;
    snoop_presented = null;
  endfunction

  // Queues a snoop that a test asks for. It goes out once the line has no open transaction.
  function bfa_home_snoop request_snoop(line_addr_t line, bfa_snp_e kind);
    bfa_home_snoop snoop = new();
    snoop.line = line;
    snoop.kind = kind;
    snoop_queue.push_back(snoop);
    return snoop;
  endfunction

  // Sends a snoop `delay` cycles after the next COMP_ACK of the line
  function bfa_home_snoop snoop_after_comp_ack(line_addr_t line, bfa_snp_e kind, int delay);
    bfa_home_snoop snoop = new();
    snoop.line = line;
    snoop.kind = kind;
    snoop.not_before = longint'(delay);
    after_comp_ack[line] = snoop;
    return snoop;
  endfunction

  function bit snoop_done(bfa_home_snoop snoop);
    return snoop.sent && !snoop_by_number.exists(int'(snoop.number)) ||
        snoop.sent && snoop_by_number[int'(snoop.number)] != snoop;
  endfunction

  function bit number_free(output bit [SnoopIdWidth-1:0] number);
    for (int attempt = 0; attempt < 256; attempt++) begin
      number = SnoopIdWidth'(next_snoop + attempt);
      if (!snoop_by_number.exists(int'(number))) begin
        next_snoop = int'(number) + 1;
        return 1;
      end
    end
    return 0;
  endfunction

  function void present_snoop(bfa_home_snoop snoop);
    bfa_coh_snp_t message;
    bit [SnoopIdWidth-1:0] number;
    void'(number_free(number));
    snoop.number = number;
    snoop.cycle = cycle;
    snoop.record = record(snoop.line);
    snoop.ops_waiting = model.ops_waiting(snoop.line);
    snoop_of_line[snoop.line] = snoop;
    snoop_by_number[int'(number)] = snoop;
    snoop_presented = snoop;
    message.kind = snoop.kind;
    message.snoop = number;
    message.line = snoop.line;
    vif.snp <= message;
  endfunction

  function bit choose_own_snoop(output bfa_home_snoop snoop);
    if (lines_seen.size() == 0 || snoop_by_number.size() >= 128) return 0;
    for (int attempt = 0; attempt < 4; attempt++) begin
      line_addr_t line = lines_seen[$urandom_range(lines_seen.size()-1)];
      if (line_busy(line)) continue;
      snoop = new();
      snoop.line = line;
      snoop.kind = ($urandom_range(99) < shared_percent) ? SnpShared : SnpInvalidate;
      return 1;
    end
    return 0;
  endfunction

  // The storm tries random lines first and then every line, so that it misses no cycle in
  // which some line and some snoop number are free
  function bit choose_storm_snoop(output bfa_home_snoop snoop);
    bit seen_first = ($urandom_range(99) < storm_seen_percent);
    if (snoop_by_number.size() >= 256) return 0;
    for (int turn = 0; turn < 2; turn++) begin
      bit seen = (turn == 0) == seen_first;
      int size = seen ? lines_seen.size() : storm_lines.size();
      int start;
      if (size == 0) continue;
      start = $urandom_range(size - 1);
      for (int index = 0; index < size; index++) begin
        line_addr_t line = seen ? lines_seen[(start+index)%size] : storm_lines[(start+index)%size];
        if (line_busy(line)) continue;
        snoop = new();
        snoop.line = line;
        snoop.kind = ($urandom_range(99) < shared_percent) ? SnpShared : SnpInvalidate;
        return 1;
      end
    end
    return 0;
  endfunction

  // A change that stands for another agent's write
  function void change_line();
    line_addr_t line;
    line_data_t prior;
    line_data_t after;
    line_mask_t mask = '0;
    int word;
    if (lines_seen.size() == 0) return;
    line = lines_seen[$urandom_range(lines_seen.size()-1)];
    if (line_busy(line) || record(line) != HomeNone) return;
    prior = peek(line);
    after = prior;
    word  = $urandom_range(3);
    for (int index = 0; index < 16; index++) begin
      if ($urandom_range(1) == 1) begin
        mask[word*16+index] = 1'b1;
        after[(word*16+index)*8+:8] = 8'($urandom);
      end
    end
    mem[line] = after;
    changes++;
    model.home_changed(line, prior, mask, after, cycle);
  endfunction

  function void drive();
    vif.req_ready <= ($urandom_range(99) < req_ready_percent);
    vif.ack_ready <= ($urandom_range(99) < ack_ready_percent);

    // Injected messages go out as soon as their channel is free
    if (answer_presented == null && !injected_rsp_presented && injected_rsps.size() != 0) begin
      vif.rsp <= injected_rsps.pop_front();
      injected_rsp_presented = 1;
    end
    if (snoop_presented == null && !injected_snoop_presented && injected_snoops.size() != 0) begin
      vif.snp <= injected_snoops.pop_front();
      injected_snoop_presented = 1;
    end

    foreach (answers[index]) if (snoop_of_line.exists(answers[index].line)) answers[index].held++;

    // DATA_UNIQUE in req order, each after the latency and after its line's snoop
    if (answer_presented == null && !injected_rsp_presented && answers.size() != 0 && answers[0].due <= cycle + 1 &&
        !snoop_of_line.exists(
            answers[0].line
        )) begin
      if (rsp_wait > 0) begin
        rsp_wait--;
      end else begin
        bfa_coh_rsp_t message;
        answer_presented = answers.pop_front();
        message.tracker = answer_presented.tracker;
        message.data = peek(answer_presented.line);
        if (bfa_report::verbosity > 1)
          bfa_report::note(
              $sformatf("home: DATA_UNIQUE line %010h %0128h", answer_presented.line, message.data
              ));
        vif.rsp <= message;
      end
    end
    vif.rsp_valid <= (answer_presented != null) || injected_rsp_presented;

    // Snoops, those of the tests first
    if (snoop_presented == null && !injected_snoop_presented && snoop_queue.size() != 0 && !line_busy(
            snoop_queue[0].line
        ) && snoop_queue[0].not_before <= cycle && snoop_by_number.size() < 256) begin
      present_snoop(snoop_queue.pop_front());
    end else if (snoop_presented == null && !injected_snoop_presented && storm) begin
      bfa_home_snoop snoop;
      if (choose_storm_snoop(snoop)) present_snoop(snoop);
      else storm_starved++;
    end else if (snoop_presented == null && !injected_snoop_presented && $urandom_range(
            999
        ) < snoop_per_mille) begin
      bfa_home_snoop snoop;
      if (choose_own_snoop(snoop)) present_snoop(snoop);
    end
    vif.snp_valid <= (snoop_presented != null) || injected_snoop_presented;

    if ($urandom_range(999) < change_per_mille) change_line();
  endfunction

  // The longest own time for DATA_UNIQUE so far, acquires still unanswered included. Cycles
  // in which a snoop of its line is open are not the home's own time.
  function longint answer_wait(longint now);
    longint longest = answer_wait_max;
    if (answer_presented != null && now - answer_presented.taken - answer_presented.held > longest)
      longest = now - answer_presented.taken - answer_presented.held;
    foreach (answers[index])
    if (now - answers[index].taken - answers[index].held > longest)
      longest = now - answers[index].taken - answers[index].held;
    return longest;
  endfunction

  // Lines the unit owns or shares, as the home records them
  function void held_lines(output line_addr_t held[$]);
    held.delete();
    foreach (record_of[line]) if (record_of[line] != HomeNone) held.push_back(line);
  endfunction

  // RESET

  // The unit's reset ends every open transaction. Memory stays.
  function void reset();
    record_of.delete();
    open_acquire.delete();
    answers.delete();
    snoop_of_line.delete();
    snoop_by_number.delete();
    snoop_queue.delete();
    after_comp_ack.delete();
    snoop_presented  = null;
    answer_presented = null;
    injected_rsps.delete();
    injected_snoops.delete();
    injected_rsp_presented   = 0;
    injected_snoop_presented = 0;
    idle();
  endfunction
endclass
