// Handshakes on the coherence port and at the dispatcher, stamped with the timebase of their
// cycle
typedef struct {
  sync_time_t   cycle;
  bfa_coh_req_t message;
} bfa_req_seen_t;

typedef struct {
  sync_time_t   cycle;
  bfa_coh_rsp_t message;
} bfa_rsp_seen_t;

typedef struct {
  sync_time_t   cycle;
  bfa_coh_ack_t message;
} bfa_ack_seen_t;

typedef struct {
  sync_time_t   cycle;
  int           port;
  bfa_mem_req_t request;
} bfa_accept_seen_t;

// Commands taken by the lock engine or the barrier unit
typedef struct {
  sync_time_t    cycle;
  bfa_sync_cmd_t command;
} bfa_sync_seen_t;

// Base of the directed tests. Each names the cases it must reach, and fails when one of
// them was never reached.
class bfa_directed_test extends sync_test;
  bfa_cfg_t cfg = BfaDefaultCfg;
  bfa_env bench;
  string required_cases[$];
  int unsigned reached[string];

  bfa_req_seen_t req_seen[$];
  bfa_rsp_seen_t rsp_seen[$];
  bfa_ack_seen_t ack_seen[$];
  bfa_accept_seen_t accept_seen[$];
  bfa_sync_seen_t sync_seen[$];

  virtual task run(bfa_env env);
    string text = "";
    super.run(env);
    foreach (reached[name]) text = {text, $sformatf(" %s=%0d,", name, reached[name])};
    bfa_report::figure($sformatf("directed cases:%s", text));
    foreach (required_cases[index])
      bfa_report::check(reached.exists(required_cases[index]), $sformatf(
                        "case not reached: %s", required_cases[index]));
  endtask

  virtual task body(bfa_env env);
    bench = env;
    fork
      watch();
    join_none
    scenario(env);
  endtask

  virtual task scenario(bfa_env env);
  endtask

  function void reach(string name);
    if (reached.exists(name)) reached[name]++;
    else reached[name] = 1;
  endfunction

  // MONITOR

  task automatic watch();
    virtual bfa_coh_bus  coh = bench.home.vif;
    virtual bfa_unit_bus unit = bench.unit;
    forever begin
      sync_time_t cycle;
      @(posedge unit.clk);
      if (!unit.rst_n) continue;
      cycle = unit.timebase;
      if (coh.req_valid && coh.req_ready)
        req_seen.push_back(bfa_req_seen_t'{cycle: cycle, message: coh.req});
      if (coh.rsp_valid && coh.rsp_ready)
        rsp_seen.push_back(bfa_rsp_seen_t'{cycle: cycle, message: coh.rsp});
      if (coh.ack_valid && coh.ack_ready)
        ack_seen.push_back(bfa_ack_seen_t'{cycle: cycle, message: coh.ack});
      for (int port = 0; port < 4; port++)
      if (unit.accept[port])
        accept_seen.push_back(bfa_accept_seen_t
'{cycle: cycle, port: port, request: unit.accept_req[port]});
      if (sync.probe.lock_valid && sync.probe.lock_ready)
        sync_seen.push_back(bfa_sync_seen_t'{cycle: cycle, command: sync.probe.lock_cmd});
      if (sync.probe.barrier_valid && sync.probe.barrier_ready)
        sync_seen.push_back(bfa_sync_seen_t'{cycle: cycle, command: sync.probe.barrier_cmd});
    end
  endtask

  // Index of the first entry from `first` on, or -1
  function int find_req(int first, bfa_coh_req_e kind, line_addr_t line);
    for (int index = first; index < req_seen.size(); index++)
    if (req_seen[index].message.kind == kind && req_seen[index].message.line == line) return index;
    return -1;
  endfunction

  function int find_accept(int first, bfa_mem_kind_e kind, line_addr_t line);
    for (int index = first; index < accept_seen.size(); index++)
    if (accept_seen[index].request.op.kind == kind && accept_seen[index].request.op.line == line)
      return index;
    return -1;
  endfunction

  // Acceptance cycle of a thread's command, or all ones
  function sync_time_t sync_accepted(int thread, bfa_sync_kind_e kind, int index);
    foreach (sync_seen[position])
    if (int'(sync_seen[position].command.thread) == thread && sync_seen[position].command.kind == kind &&
        int'(sync_seen[position].command.index) == index)
      return sync_seen[position].cycle;
    return '1;
  endfunction

  // DATA_UNIQUE that answers the acquire at `acquire`, or -1
  function int find_fill(int first, int acquire);
    for (int index = first; index < rsp_seen.size(); index++)
    if (rsp_seen[index].cycle > req_seen[acquire].cycle &&
        rsp_seen[index].message.tracker == req_seen[acquire].message.tracker)
      return index;
    return -1;
  endfunction

  // HELPERS

  function bit [AddrWidth-1:0] atomic_address(int offset);
    return cfg.atomic_base + AddrWidth'(offset);
  endfunction

  static function line_addr_t line_of(bit [AddrWidth-1:0] addr);
    return addr[AddrWidth-1:LineOffsetWidth];
  endfunction

  // The line as the model predicts it now
  function line_data_t model_line(line_addr_t line);
    if (bench.model.lines.exists(line)) return bench.model.lines[line].universes[0].tail;
    return bench.home.peek(line);
  endfunction

  function beat_data_t model_word(bit [AddrWidth-1:0] addr);
    line_data_t data = model_line(line_of(addr));
    return data[addr[5:4]*128+:128];
  endfunction

  task automatic wait_txns(bfa_axi_txn txns[$]);
    foreach (txns[index]) bench.axi[txns[index].port].wait_done(txns[index]);
  endtask

  task automatic wait_snoop(bfa_home_snoop snoop);
    int waited = 0;
    while (!bench.home.snoop_done(
        snoop
    ) && waited < 5000) begin
      @(posedge bench.unit.clk);
      waited++;
    end
    bfa_report::check(bench.home.snoop_done(snoop), $sformatf(
                      "snoop of line %010h not answered", snoop.line));
  endtask

  // The data-complete cycle of a write or atomic
  static function longint data_complete(bfa_axi_txn txn);
    longint last = txn.addr_cycle;
    foreach (txn.data_cycle[beat]) if (txn.data_cycle[beat] > last) last = txn.data_cycle[beat];
    return last;
  endfunction
endclass

// WRITE_CLEAN passed by an eviction. Line L is unique clean on a write-through page. With req
// held, a write to L queues its WRITE_CLEAN and a read miss then picks L as its clean victim.
// The eviction rides behind the WRITE_CLEAN, so the home applies the write before it drops its
// owner record.
class bfa_write_clean_victim extends bfa_directed_test;
  localparam int FillPage = 64;
  localparam int FreshPage = 65;
  int rounds = 24;

  function new();
    min_checks = 300;
    required_cases = '{"write clean queued ahead of the clean eviction of its line"};
  endfunction

  // Lines the unit holds, oldest acquire first
  line_addr_t held[$];
  int absorbed;

  function void absorb();
    for (; absorbed < req_seen.size(); absorbed++) begin
      bfa_coh_req_t message = req_seen[absorbed].message;
      if (message.kind != CohAcquireUnique) continue;
      if (message.evict_valid)
        foreach (held[index])
        if (held[index] == message.evict_line) begin
          held.delete(index);
          break;
        end
      held.push_back(message.line);
    end
  endfunction

  // The head of req while the home holds it back
  function bit clean_at_head(line_addr_t line);
    virtual bfa_coh_bus coh = bench.home.vif;
    return coh.req_valid && coh.req.kind == CohWriteClean && coh.req.line == line;
  endfunction

  task automatic round(bfa_env env, int number);
    line_addr_t victim = held[0];
    int word = number % 4;
    bit [AddrWidth-1:0] victim_addr = {victim, 6'b0} + AddrWidth'(16 * word);
    bit [AddrWidth-1:0] fresh_addr = atomic_address(FreshPage * 4096 + 64 * number);
    line_addr_t fresh = line_of(fresh_addr);
    int mark = req_seen.size();
    int accept_mark = accept_seen.size();
    int waited = 0;
    int clean;
    int acquire;
    bit queued_together = 0;
    bfa_axi_txn write;
    bfa_axi_txn read;

    env.home.req_ready_percent = 0;
    sync.wait_cycles(2);
    write = env.axi[number%4].make_write(victim_addr, '{bfa_traffic::random_beat()}, '{16'hFFFF});
    env.axi[number%4].send(write);
    while (!write.done && waited < 200) begin
      @(posedge env.unit.clk);
      waited++;
    end

    read = env.axi[(number+1)%4].make_read(fresh_addr, 1);
    env.axi[(number+1)%4].send(read);
    waited = 0;
    while (find_accept(
        accept_mark, MemRead, fresh
    ) < 0 && waited < 200) begin
      @(posedge env.unit.clk);
      waited++;
    end
    // The miss has passed K well before req opens again
    sync.wait_cycles(20);
    @(negedge env.unit.clk);
    queued_together = clean_at_head(victim) && find_accept(accept_mark, MemRead, fresh) >= 0;
    env.home.req_ready_percent = 100;
    env.axi[write.port].wait_done(write);
    env.axi[read.port].wait_done(read);
    sync.wait_cycles(4);

    clean   = find_req(mark, CohWriteClean, victim);
    acquire = find_req(mark, CohAcquireUnique, fresh);
    bfa_report::check(clean >= 0, $sformatf(
                      "round %0d: no WRITE_CLEAN for line %010h", number, victim));
    if (!bfa_report::holds(
            acquire >= 0, $sformatf("round %0d: no ACQUIRE_UNIQUE for line %010h", number, fresh)
        ))
      return;
    if (req_seen[acquire].message.evict_valid && req_seen[acquire].message.evict_line == victim) begin
      bfa_report::check(
          !req_seen[acquire].message.evict_dirty, $sformatf(
          "round %0d: line %010h evicted dirty from a write-through page", number, victim));
      bfa_report::check(
          clean >= 0 && clean < acquire, $sformatf(
          "round %0d: the eviction of line %010h left before its WRITE_CLEAN", number, victim));
      if (queued_together && clean >= 0)
        reach("write clean queued ahead of the clean eviction of its line");
    end else if (req_seen[acquire].message.evict_valid) begin
      bfa_report::note(
          $sformatf(
          "round %0d: victim %010h, not %010h", number, req_seen[acquire].message.evict_line, victim
          ));
    end
    bfa_report::check(env.home.peek(victim) == model_line(victim), $sformatf(
                      "round %0d: home holds line %010h as %0128h, model %0128h",
                      number,
                      victim,
                      env.home.peek(
                          victim
                      ),
                      model_line(
                          victim
                      )
                      ));
    absorb();
  endtask

  virtual task scenario(bfa_env env);
    bfa_axi_txn fills[$];
    void'($value$plusargs("rounds=%d", rounds));
    exact_ports();
    env.set_backpressure(100, 0);
    env.home.latency = 8;
    env.set_page_mode(FillPage, 1);
    env.set_page_mode(FreshPage, 1);
    // Operations near a change of page attribute may take either mode, so let that window pass
    sync.wait_cycles(2100);

    // Fill every line of the store, unique clean
    for (int line = 0; line < cfg.num_lines; line++) begin
      bfa_axi_txn txn = env.axi[line%4].make_read(atomic_address(FillPage * 4096 + 64 * line), 4);
      env.axi[line%4].send(txn);
      fills.push_back(txn);
    end
    wait_txns(fills);
    sync.wait_cycles(4);
    absorb();

    for (int number = 0; number < rounds; number++) round(env, number);
  endtask
endclass

// Replay reads a line before its fill. Operations on two words of a missing line, from two
// ports in consecutive cycles, wait on one tracker entry. The fill executes the first and the
// replay of the second must see the filled line.
class bfa_fill_replay_next_word extends bfa_directed_test;
  int rounds = 36;

  function new();
    min_checks = 200;
    required_cases = '{"replay of another word behind a fill"};
  endfunction

  virtual task scenario(bfa_env env);
    void'($value$plusargs("rounds=%d", rounds));
    exact_ports();
    env.set_backpressure(100, 0);
    for (int number = 0; number < rounds; number++) begin
      bit [AddrWidth-1:0] line_addr = atomic_address('h6_0000 + 64 * number);
      line_addr_t line = line_of(line_addr);
      int count = 2 + number % 3;
      int mark = req_seen.size();
      int accept_mark = accept_seen.size();
      int first_word = number % 4;
      int acquire;
      int fill;
      int before_fill = 0;
      bit [3:0] words = '0;
      bfa_axi_txn txns[$];
      bfa_axi_txn check;

      env.home.latency = 10 + 10 * (number % 3);
      @(negedge env.unit.clk);
      for (int index = 0; index < count; index++) begin
        int port = (number + index) % 4;
        int word = (first_word + index) % 4;
        int half = (number / 4) % 2;
        bit [AddrWidth-1:0] addr = line_addr + AddrWidth'(16 * word + 8 * half);
        bfa_axi_txn txn = env.axi[port].make_atomic(
            {AtopLoad, 1'b0, AtomicAdd}, addr, 3'd3, '{bfa_traffic::random_beat()}
        );
        // One cycle apart, so the second operation arrives while the first is in T or K
        txn.addr_delay = index;
        txn.data_delay = '{0};
        env.axi[port].send(txn);
        txns.push_back(txn);
      end
      wait_txns(txns);
      check = env.axi[(number+2)%4].make_read(line_addr, 4);
      env.axi[(number+2)%4].run(check);

      acquire = find_req(mark, CohAcquireUnique, line);
      if (!bfa_report::holds(
              acquire >= 0, $sformatf("round %0d: line %010h never acquired", number, line)
          ))
        continue;
      fill = find_fill(0, acquire);
      if (!bfa_report::holds(fill >= 0, $sformatf("round %0d: no DATA_UNIQUE seen", number)))
        continue;
      for (int index = accept_mark; index < accept_seen.size(); index++) begin
        if (accept_seen[index].request.op.line != line ||
            accept_seen[index].request.op.kind != MemAtomicLoad)
          continue;
        if (accept_seen[index].cycle < rsp_seen[fill].cycle) begin
          before_fill++;
          words[accept_seen[index].request.op.word] = 1'b1;
        end
      end
      if (before_fill == count && $countones(
              words
          ) >= 2 && find_req(
              acquire + 1, CohAcquireUnique, line
          ) < 0)
        reach("replay of another word behind a fill");
    end
  endtask
endclass

// Fill passes an older hit. Line L is shared. A read of L hits while the issue stage is busy with
// fills of other lines, and a write of L right behind it misses and re-acquires the line, which
// the home answers at once. The read is older, so it must return the line without the write.
class bfa_shared_read_before_fill extends bfa_directed_test;
  int rounds = 48;
  longint unloaded_latency;

  function new();
    min_checks = 300;
    required_cases = '{"shared read delayed with a write miss of its line behind it"};
  endfunction

  // Cycles from AR to R of a read hit on an idle unit
  task automatic measure_hit(bfa_env env);
    bfa_axi_txn warm = env.axi[2].make_read(atomic_address('h7_F000), 1);
    bfa_axi_txn hit = env.axi[2].make_read(atomic_address('h7_F000), 1);
    env.axi[2].run(warm);
    sync.wait_cycles(10);
    env.axi[2].run(hit);
    unloaded_latency = hit.r_cycle[0] - hit.addr_cycle;
    bfa_report::figure($sformatf("read hit from AR to R: %0d cycles", unloaded_latency));
  endtask

  virtual task scenario(bfa_env env);
    void'($value$plusargs("rounds=%d", rounds));
    exact_ports();
    env.set_backpressure(100, 0);
    env.home.latency = 0;
    measure_hit(env);
    for (int number = 0; number < rounds; number++) begin
      bit [AddrWidth-1:0] addr = atomic_address('h7_0000 + 64 * number);
      line_addr_t line = line_of(addr);
      int busy_lines = 2 + number % 3;
      int accept_mark;
      int mark;
      int read_index;
      int write_index;
      bfa_home_snoop snoop;
      bfa_axi_txn txns[$];
      bfa_axi_txn read;
      bfa_axi_txn write;
      beat_data_t old_word;

      // L unique clean, then shared
      read = env.axi[0].make_read(addr, 4);
      env.axi[0].run(read);
      snoop = env.home.request_snoop(line, SnpShared);
      wait_snoop(snoop);
      bfa_report::check(
          snoop.answer == AckRspSData, $sformatf(
          "round %0d: SNP_SHARED of an owned line answered %s", number, snoop.answer.name()));
      sync.wait_cycles(4);

      // Fills and replays of other lines keep the issue stage busy
      env.home.latency = number % 3;
      mark = req_seen.size();
      accept_mark = accept_seen.size();
      @(negedge env.unit.clk);
      for (int busy = 0; busy < busy_lines; busy++) begin
        bit [AddrWidth-1:0] busy_addr = atomic_address('h7_8000 + 256 * number + 64 * busy);
        for (int word = 0; word < 3; word++) begin
          int port = (busy + word) % 2;
          bfa_axi_txn txn = env.axi[port].make_atomic(
              {
                AtopStore, 1'b0, AtomicAdd
              },
              busy_addr + AddrWidth'(16 * word),
              3'd3,
              '{bfa_traffic::random_beat()}
          );
          txn.addr_delay = 0;
          txn.data_delay = '{0};
          env.axi[port].send(txn);
          txns.push_back(txn);
        end
      end
      repeat (number % 9) @(negedge env.unit.clk);

      old_word = model_word(addr);
      read = env.axi[2].make_read(addr, 1);
      write = env.axi[3].make_write(addr, '{bfa_traffic::random_beat()}, '{16'hFFFF});
      read.addr_delay = 0;
      write.addr_delay = 1;
      write.data_delay = '{0};
      env.axi[2].send(read);
      env.axi[3].send(write);
      txns.push_back(read);
      txns.push_back(write);
      wait_txns(txns);
      env.home.latency = 0;

      read_index = find_accept(accept_mark, MemRead, line);
      write_index = find_accept(accept_mark, MemWrite, line);
      if (!bfa_report::holds(
              read_index >= 0 && write_index >= 0,
              $sformatf(
                  "round %0d: read or write of line %010h not seen at the dispatcher", number, line)
          ))
        continue;
      if (read_index < write_index) begin
        bfa_report::check(read.rdata[0] == old_word, $sformatf(
                          "round %0d: read accepted ahead of the write returned %032h, the line held %032h",
                          number,
                          read.rdata[0],
                          old_word
                          ));
        if (find_req(
                mark, CohAcquireUnique, line
            ) >= 0 && accept_seen[write_index].cycle - accept_seen[read_index].cycle <= 2 &&
                read.r_cycle[0] - read.addr_cycle > unloaded_latency)
          reach("shared read delayed with a write miss of its line behind it");
      end
    end
  endtask
endclass

// A LockMode write refused only by the Busy check of its access cycle. An ACQUIRE of a free lock
// is posted at a sweep of offsets around the APB write, so that in one of them the command is
// accepted by the lock engine in the first access cycle, after a setup cycle that saw the lock
// idle.
class bfa_mode_busy_at_access extends bfa_directed_test;
  function new();
    min_checks = 150;
    required_cases = '{"LockMode write refused by an ACQUIRE accepted in its access cycle"};
  endfunction

  virtual task scenario(bfa_env env);
    exact_ports();
    env.set_backpressure(100, 0);
    for (int repetition = 0; repetition < 2; repetition++) begin
      for (int offset = -3; offset <= 6; offset++) begin
        int number = repetition * 10 + offset + 3;
        int lock = 100 + number;
        int thread = 20 + number;
        bfa_lock_mode_e mode = number % 2 == 0 ? LockPriority : LockReaderWriter;
        sync_time_t setup;
        bit error;
        @(negedge env.unit.clk);
        fork
          begin
            if (offset < 0) repeat (-offset) @(negedge env.unit.clk);
            acquire_check(thread, lock, StatusGranted);
          end
          begin
            if (offset > 0) repeat (offset) @(negedge env.unit.clk);
            setup = now();
            sync.apb_write(16'(RegLockModeBase + 4 * lock), {29'b0, mode}, error);
          end
        join
        if (error && sync_accepted(thread, SyncAcquire, lock) == setup + 1)
          reach("LockMode write refused by an ACQUIRE accepted in its access cycle");
        release_thread(thread);
        sync.wait_settled();
      end
    end
  endtask
endclass

// A barrier write refused only by the Busy check of its access cycle, the ARRIVE that makes the
// barrier busy being accepted in that cycle
class bfa_barrier_busy_at_access extends bfa_directed_test;
  function new();
    min_checks = 150;
    required_cases = '{"barrier write refused by an ARRIVE accepted in its access cycle"};
  endfunction

  virtual task scenario(bfa_env env);
    exact_ports();
    env.set_backpressure(100, 0);
    for (int repetition = 0; repetition < 2; repetition++) begin
      for (int offset = -3; offset <= 6; offset++) begin
        int number = repetition * 10 + offset + 3;
        int barrier = 40 + number;
        int thread = 20 + number;
        bit timed = number % 2 == 1;
        sync_time_t setup;
        bit error;
        sync.set_barrier(barrier, 1, timed, 1, now(), 0);
        @(negedge env.unit.clk);
        fork
          begin
            bfa_status_t value;
            bit lost;
            if (offset < 0) repeat (-offset) @(negedge env.unit.clk);
            sync.threads[thread].arrive(barrier, value, lost);
            bfa_report::check(
                !lost && value.state == StatusReleased, $sformatf(
                "thread %0d at barrier %0d: %s", thread, barrier, sync_model::status_text(value)));
          end
          begin
            if (offset > 0) repeat (offset) @(negedge env.unit.clk);
            setup = now();
            sync.apb_write(sync.barrier_reg(barrier, RegBarrierConfig), sync_env::barrier_config(
                           1, timed, 1), error);
          end
        join
        if (error && sync_accepted(thread, SyncArrive, barrier) == setup + 1)
          reach("barrier write refused by an ARRIVE accepted in its access cycle");
        sync.wait_settled();
      end
    end
  endtask
endclass

// Reset alone in the middle of traffic on every interface: all four AXI ports, the coherence
// port with acquires and snoops open, APB in a transfer and threads asleep. Every port, the snoop
// channel and APB then present a transfer in the first cycle after reset.
class bfa_reset_everywhere extends bfa_directed_test;
  int rounds = 3;
  bit apb_stop;
  int apb_running;

  function new();
    min_checks = 1500;
    required_cases = '{
        "reset with every AXI port busy",
        "reset with an acquire open at the home",
        "reset with a snoop open",
        "reset in an APB transfer",
        "reset with threads asleep",
        "first-cycle access on every port",
        "first-cycle snoop",
        "first-cycle APB transfer"
    };
  endfunction

  // Back-to-back register reads
  task automatic apb_traffic(bfa_env env);
    apb_running++;
    fork
      begin
        while (!apb_stop) begin
          bit [31:0] data;
          bit error;
          case ($urandom_range(
              2
          ))
            0: env.apb.read(RegId, data, error);
            1: env.apb.read(16'(RegStatusBase + 4 * $urandom_range(127)), data, error);
            default: env.apb.read(16'(RegPageBase + 4 * $urandom_range(7)), data, error);
          endcase
        end
        apb_running--;
      end
    join_none
  endtask

  // A read whose setup phase is the first cycle after reset, following PREADY from there
  task automatic apb_first_read(bfa_env env, bit [15:0] addr, output bit [31:0] data,
                                output bit error, output bit in_first_cycle);
    bfa_apb_req_t req = '0;
    int waited = 0;
    while (env.apb.busy) @(posedge env.unit.clk);
    env.apb.busy = 1;
    do @(negedge env.unit.clk); while (!env.unit.rst_n);
    in_first_cycle = env.unit.timebase == sync.probe.reset_end;
    req.paddr = addr;
    req.psel = 1'b1;
    env.apb.vif.req <= req;
    @(posedge env.unit.clk);
    req.penable = 1'b1;
    env.apb.vif.req <= req;
    do begin
      @(posedge env.unit.clk);
      waited++;
    end while (!env.apb.vif.rsp.pready && waited < 100);
    bfa_report::check(env.apb.vif.rsp.pready, "APB transfer after reset never completed");
    data  = env.apb.vif.rsp.prdata;
    error = env.apb.vif.rsp.pslverr;
    env.apb.idle();
    env.apb.busy = 0;
  endtask

  function bit snoop_open(bfa_env env);
    foreach (env.home.snoop_by_number[number]) if (env.home.snoop_by_number[number].sent) return 1;
    return 0;
  endfunction

  function int threads_waiting();
    int count = 0;
    foreach (sync.model.waiting[thread]) count += int'(sync.model.waiting[thread]);
    return count;
  endfunction

  // Threads asleep on a lock and on a barrier when the reset comes
  task automatic put_to_sleep(int round);
    int members[$];
    sync.set_barrier(30, 1, 0, 60);
    acquire_check(0, 90, StatusGranted);
    for (int thread = 1; thread < 31; thread++) begin
      waiter_async(thread, 90, 0, thread % 3 == 0 ? now() + 100000 : NoDeadline, 0, 0);
      members.push_back(thread);
    end
    for (int thread = 31; thread < 61; thread++) barrier_worker(thread, 30, 1, 4);
    wait_all_queued(members);
  endtask

  task automatic reset_round(bfa_env env, int round);
    int unsigned wakes_before[128];
    bit waiting_before[128];
    bfa_axi_txn first[4];
    bfa_home_snoop snoop;
    line_addr_t snooped = line_of(atomic_address('hE_0000 + 64 * round));
    bit [31:0] data;
    bit error;
    bit apb_in_first;
    bit presented[4];
    bit snoop_presented;
    bit busy_ports;
    bit acquire_open;
    bit snoop_in_flight;
    bit apb_mid;
    int asleep;
    int waited = 0;

    put_to_sleep(round);
    start_traffic(env, 1, 6);
    apb_traffic(env);
    env.home.latency = 40;
    env.home.snoop_per_mille = 60;
    env.home.ack_ready_percent = 40;
    sync.wait_cycles(300);

    // Wait for a cycle in which everything is in flight. APB is taken in its setup phase, so the
    // reset lands in the transfer whatever point of the cycle it falls at.
    do begin
      @(negedge env.unit.clk);
      waited++;
      busy_ports = 1;
      foreach (env.axi[port]) busy_ports &= env.axi[port].outstanding() != 0;
      acquire_open = env.home.open_acquire.size() != 0;
      snoop_in_flight = snoop_open(env);
      apb_mid = env.apb.vif.req.psel && !env.apb.vif.req.penable;
      asleep = threads_waiting();
    end while (!(busy_ports && acquire_open && snoop_in_flight && apb_mid && asleep >= 40) &&
               waited < 20000);
    if (busy_ports) reach("reset with every AXI port busy");
    if (acquire_open) reach("reset with an acquire open at the home");
    if (snoop_in_flight) reach("reset with a snoop open");
    if (apb_mid) reach("reset in an APB transfer");
    if (asleep >= 40) reach("reset with threads asleep");
    foreach (wakes_before[thread]) begin
      wakes_before[thread]   = sync.threads[thread].wakes;
      waiting_before[thread] = sync.model.waiting[thread];
    end

    apb_stop = 1;
    traffic_stop = 1;
    env.home.snoop_per_mille = 0;
    env.home.change_per_mille = 0;
    // The reset falls 1 to 9 time units after the call, so the call follows an edge to keep the
    // reset off the next one. The APB transfer is then in its access phase.
    @(posedge env.unit.clk);
    env.assert_reset();

    // First transfers, presented in the first cycle after reset
    foreach (env.axi[port]) env.axi[port].w_after_aw_percent = 0;
    for (int port = 0; port < 4; port++) begin
      bit [AddrWidth-1:0] addr = atomic_address('hD_0000 + 256 * round + 64 * port);
      case (port)
        0: first[port] = env.axi[port].make_write(addr, '{bfa_traffic::random_beat()});
        1: first[port] = env.axi[port].make_read(addr, 2);
        2:
        first[port] = env.axi[port].make_atomic({AtopLoad, 1'b0, AtomicAdd}, addr, 3'd3,
                                                '{bfa_traffic::random_beat()});
        default: first[port] = sync.threads[123].command_txn(SyncAcquire, 95);
      endcase
      first[port].addr_delay = 0;
      first[port].data_delay = '{0};
      bfa_report::check(env.axi[port].try_issue(first[port]), $sformatf(
                        "port %0d: no ID for the first access", port));
    end
    snoop = env.home.request_snoop(snooped, SnpInvalidate);
    fork
      apb_first_read(env, 16'(RegStatusBase + 4 * 5), data, error, apb_in_first);
    join_none
    // Two edges in reset let an APB transfer cut by it end before the first cycle
    env.release_reset($urandom_range(6, 3));

    @(negedge env.unit.clk);
    foreach (presented[port])
      presented[port] = env.axi[port].vif.aw_valid || env.axi[port].vif.ar_valid;
    snoop_presented = env.home.vif.snp_valid && env.home.vif.snp.line == snooped;
    if (presented[0] && presented[1] && presented[2] && presented[3])
      reach("first-cycle access on every port");
    if (snoop_presented) reach("first-cycle snoop");

    foreach (first[port]) env.axi[port].wait_done(first[port]);
    wait_snoop(snoop);
    bfa_report::check(snoop.answer == AckRspI, $sformatf(
                      "snoop of line %010h in the first cycle after reset answered %s",
                      snooped,
                      snoop.answer.name()
                      ));
    while (env.apb.busy) @(posedge env.unit.clk);
    bfa_report::check(!error && data == '0, $sformatf(
                      "APB read of status 5 after reset returned %08h, PSLVERR %0d", data, error));
    if (apb_in_first) reach("first-cycle APB transfer");

    // Every sleeper wakes with the reset
    wait_running();
    foreach (waiting_before[thread])
      if (waiting_before[thread])
        bfa_report::check(sync.threads[thread].wakes > wakes_before[thread], $sformatf(
                          "thread %0d slept through the reset", thread));
    while (traffic_running != 0 || apb_running != 0) @(posedge env.unit.clk);
    traffic_stop = 0;
    apb_stop = 0;
    env.home.ack_ready_percent = 100;

    // The lock taken in the first cycle is free again before the next round
    sync.raw_command(123, SyncRelease, 95);
    sync.wait_settled();
  endtask

  virtual task scenario(bfa_env env);
    void'($value$plusargs("rounds=%d", rounds));
    env.set_backpressure(80, 2);
    for (int round = 0; round < rounds; round++) reset_round(env, round);
  endtask
endclass

// A snoop lands between two secondary operations on one line. The home snoops the line zero to
// two cycles after the COMP_ACK of a miss with several queued operations, so the snoop parks on
// the draining entry and the rest re-acquire the line.
class bfa_snoop_between_secondaries extends bfa_directed_test;
  int rounds = 36;

  function new();
    min_checks = 300;
    required_cases = '{
        "snoop between secondaries, SNP_INVALIDATE",
        "snoop between secondaries, SNP_SHARED"
    };
  endfunction

  function bfa_axi_txn changing_op(bfa_env env, int port, bit [AddrWidth-1:0] line_addr, int index);
    int word = index % 4;
    int half = (index / 4) % 2;
    bit [AddrWidth-1:0] addr = line_addr + AddrWidth'(16 * word + 8 * half);
    beat_data_t operand = '0;
    operand[(int'(addr[3:0]))*8+:8] = 8'(index + 1);
    if (index % 2 == 0)
      return env.axi[port].make_atomic({AtopLoad, 1'b0, AtomicAdd}, addr, 3'd3, '{operand});
    return env.axi[port].make_atomic({AtopLoad, 1'b0, AtomicEor}, addr, 3'd2, '{operand});
  endfunction

  virtual task scenario(bfa_env env);
    void'($value$plusargs("rounds=%d", rounds));
    exact_ports();
    env.set_backpressure(100, 0);
    env.home.latency = 30;
    for (int number = 0; number < rounds; number++) begin
      bit [AddrWidth-1:0] line_addr = atomic_address('hF_0000 + 64 * number);
      line_addr_t line = line_of(line_addr);
      bfa_snp_e kind = number % 2 == 1 ? SnpShared : SnpInvalidate;
      int count = 10 + number % 7;
      int mark = req_seen.size();
      int ack_mark = ack_seen.size();
      int accept_mark = accept_seen.size();
      int acquire;
      int reacquire;
      int fill;
      int answer = -1;
      int prefix = -1;
      int queued = 0;
      bfa_home_snoop snoop;
      bfa_axi_txn txns[$];
      bfa_line_record record;

      snoop = env.home.snoop_after_comp_ack(line, kind, (number / 2) % 3);
      @(negedge env.unit.clk);
      for (int index = 0; index < count; index++) begin
        bfa_axi_txn txn = changing_op(env, index % 4, line_addr, index);
        txn.addr_delay = index / 4;
        txn.data_delay = '{0};
        env.axi[index%4].send(txn);
        txns.push_back(txn);
      end
      wait_txns(txns);
      wait_snoop(snoop);

      acquire = find_req(mark, CohAcquireUnique, line);
      if (!bfa_report::holds(
              acquire >= 0, $sformatf("round %0d: line %010h never acquired", number, line)
          ))
        continue;
      fill = find_fill(0, acquire);
      reacquire = find_req(acquire + 1, CohAcquireUnique, line);
      for (int index = ack_mark; index < ack_seen.size(); index++)
      if (ack_seen[index].message.kind inside {AckRspIData, AckRspSData} &&
          ack_seen[index].message.snoop == snoop.number)
        answer = index;
      if (!bfa_report::holds(
              answer >= 0,
              $sformatf(
                  "round %0d: snoop after COMP_ACK answered %s", number, snoop.answer.name())
          ))
        continue;
      for (int index = accept_mark; index < accept_seen.size(); index++)
      if (accept_seen[index].request.op.line == line && fill >= 0 &&
          accept_seen[index].cycle < rsp_seen[fill].cycle)
        queued++;

      // How many of the operations the snoop response holds
      record = env.model.lines[line];
      for (int length = record.ops.size(); length >= 0; length--)
      if (record.universes[0].state(length, 0, record.base) == ack_seen[answer].message.data)
        prefix = length;
      bfa_report::check(
          prefix >= 1, $sformatf(
          "round %0d: the snoop was answered before any operation of the ownership", number));
      if (prefix >= 1 && prefix < count) begin
        if (bfa_report::holds(
                reacquire >= 0 && reacquire > acquire,
                $sformatf(
                    "round %0d: %0d operations left after the snoop and no new ACQUIRE_UNIQUE",
                    number,
                    count - prefix)
            )) begin
          bfa_report::check(
              !req_seen[reacquire].message.evict_valid &&
                                req_seen[reacquire].message.tracker == req_seen[acquire].message.tracker,
              $sformatf("round %0d: the re-acquire changed tracker or carried an eviction", number
              ));
          if (queued == count && prefix >= 2)
            reach({
                  "snoop between secondaries, ",
                  choose(kind == SnpShared, "SNP_SHARED", "SNP_INVALIDATE")
                  });
        end
      end
    end
  endtask
endclass

// A two-beat AtomicCompare meets a plain write to the same line, with the skew between their
// data-complete cycles swept from -3 to 3. AXI5 gives AtomicCompare no endianness, so the
// compare runs with the compare value in the lower half (INCR), in the upper half (WRAP), and
// with AWATOP[3] set, which the specification refuses as a reserved type.
class bfa_compare_meets_write extends bfa_directed_test;
  localparam bit [5:0] CompareBigEndianBit = 6'b111001;

  function new();
    min_checks = 300;
    required_cases = '{
        "two-beat compare INCR met a write to its word",
        "two-beat compare WRAP met a write to its word",
        "two-beat compare with AWATOP[3] set met a write to its word"
    };
  endfunction

  virtual task scenario(bfa_env env);
    string names[3] = '{"INCR", "WRAP", "with AWATOP[3] set"};
    int number = 0;
    exact_ports();
    env.set_backpressure(100, 0);
    env.home.latency = 12;
    for (int variant = 0; variant < 3; variant++) begin
      for (int skew = -3; skew <= 3; skew++) begin
        for (int same_word = 0; same_word < 2; same_word++) begin
          // Every other pair goes to a line not yet held, so both queue behind one miss
          bit fresh = (number / 2) % 2 == 1;
          bit [AddrWidth-1:0] line_addr = fresh ? atomic_address(
              'hC_8000 + 64 * number
          ) : atomic_address(
              'hC_0000 + 64 * (number % 3)
          );
          int container = 32 * ((number / 4) % 2);
          int half = variant == 0 ? 0 : 16;
          int other = (container + 32) % 64;
          bit [AddrWidth-1:0] compare_addr = line_addr + AddrWidth'(container + half);
          bit [AddrWidth-1:0] write_addr = same_word == 1 ? compare_addr : line_addr + AddrWidth'(other);
          int compare_port = (number / 2) % 4;
          int write_port = (number + 1 + number / 4) % 4;
          bit match = (number % 3) != 2;
          bit [5:0] atop = variant == 2 ? CompareBigEndianBit : AtopCompare;
          int accept_mark = accept_seen.size();
          bfa_axi_txn compare;
          bfa_axi_txn write;
          bfa_axi_txn check;
          longint compare_done;
          longint write_done;
          beat_data_t compare_value;

          if (write_port == compare_port) write_port = (write_port + 1) % 4;
          compare_value = match ? model_word(compare_addr) : bfa_traffic::random_beat();
          compare = env.axi[compare_port].make_atomic(
              atop,
              compare_addr,
              3'd4,
              '{compare_value, bfa_traffic::random_beat()},
              variant == 0 ? BurstIncr : BurstWrap
          );
          write = env.axi[write_port].make_write(write_addr, '{bfa_traffic::random_beat()},
                                                 '{16'hFFFF});
          compare.addr_delay = 0;
          write.addr_delay = 0;
          compare.data_delay = '{0, skew > 0 ? skew : 0};
          write.data_delay = '{skew < 0 ? -skew : 0};
          @(negedge env.unit.clk);
          env.axi[compare_port].send(compare);
          env.axi[write_port].send(write);
          env.axi[compare_port].wait_done(compare);
          env.axi[write_port].wait_done(write);
          check = env.axi[(write_port+1)%4].make_read(line_addr, 4);
          env.axi[(write_port+1)%4].run(check);

          compare_done = data_complete(compare);
          write_done   = data_complete(write);
          if (variant == 2) begin
            bfa_report::check(compare.bresp == RespSlverr, $sformatf(
                              "AtomicCompare with AWATOP %06b answered %0d", atop, compare.bresp));
          end
          if (same_word == 1 && compare_done - write_done <= 1 && write_done - compare_done <= 1) begin
            // A refused compare never reaches the dispatcher, a well-formed one meets the write there
            if (variant == 2 || find_accept(
                    accept_mark, MemAtomicCompare, line_of(line_addr)
                ) >= 0 && find_accept(
                    accept_mark, MemWrite, line_of(line_addr)
                ) >= 0)
              reach($sformatf("two-beat compare %s met a write to its word", names[variant]));
          end
          number++;
          sync.wait_cycles($urandom_range(3));
        end
      end
    end
  endtask
endclass

class bfa_directed_tests;
  static function bfa_test create(string name);
    case (name)
      "top_write_clean_victim": begin
        bfa_write_clean_victim test = new();
        return test;
      end
      "top_fill_replay_next_word": begin
        bfa_fill_replay_next_word test = new();
        return test;
      end
      "top_shared_read_before_fill": begin
        bfa_shared_read_before_fill test = new();
        return test;
      end
      "top_mode_busy_at_access": begin
        bfa_mode_busy_at_access test = new();
        return test;
      end
      "top_barrier_busy_at_access": begin
        bfa_barrier_busy_at_access test = new();
        return test;
      end
      "top_reset_everywhere": begin
        bfa_reset_everywhere test = new();
        return test;
      end
      "top_snoop_between_secondaries": begin
        bfa_snoop_between_secondaries test = new();
        return test;
      end
      "top_compare_meets_write": begin
        bfa_compare_meets_write test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
