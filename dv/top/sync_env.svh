typedef enum int {
  EventData,
  EventResponse,
  EventReadData
} sync_event_kind_e;

typedef struct {
  sync_event_kind_e kind;
  bfa_axi_txn       txn;
  sync_time_t       cycle;
} sync_event_t;

// Takes the status reads that offset bit 15 sends to the peer die
virtual class sync_forwarder;
  pure virtual function void read_accepted(bfa_axi_txn txn, sync_time_t cycle);
  pure virtual function void read_data(bfa_axi_txn txn, sync_time_t cycle);
endclass

// Watches the sync side of the unit and runs its reference model cycle by cycle
class sync_env extends bfa_axi_observer;
  localparam int unsigned NumThreads = 128;
  bfa_cfg_t cfg = BfaDefaultCfg;
  bfa_env env;
  virtual sync_probe_if probe;
  sync_model model;
  sync_scoreboard board;
  sync_coverage coverage;
  sync_thread threads[NumThreads];
  sync_forwarder forwarder;  // set on a dual die

  sync_time_t now;
  bit in_reset;
  sync_event_t events[$];
  bfa_axi_txn reads[$];
  sync_time_t read_times[$];
  int unsigned settle_limit = 20000;

  function new(bfa_env harness);
    env = harness;
    probe = harness.probe;
    coverage = new();
    model = new();
    model.coverage = coverage;
    board = new(model);
    foreach (threads[thread]) threads[thread] = new(this, thread);
    foreach (env.axi[port]) env.axi[port].observers.push_back(this);
  endfunction

  // DECODE

  function bit in_sync(bit [AddrWidth-1:0] addr);
    return addr >= cfg.sync_base && addr < cfg.sync_base + cfg.sync_size;
  endfunction

  // On a dual die a command with offset bit 15 goes down the lane too, except ARRIVE
  function bit is_command(bfa_axi_txn txn);
    bit [AddrWidth-1:0] offset = txn.addr - cfg.sync_base;
    bit peer_bit_ok = !offset[15] ||
        (cfg.peer_threads != 0 && offset[SyncKindLsb+:SyncKindWidth] != SyncArrive);
    return txn.write && in_sync(
        txn.addr
    ) && txn.len == 0 && txn.size == 4 && txn.addr[3:0] == 0 && txn.atop[5:4] == AtopNone &&
        txn.wstrb.size() != 0 && txn.wstrb[0] == '1 && peer_bit_ok &&
        offset[SyncKindLsb+:SyncKindWidth] != '1;
  endfunction

  // A status read of the thread's word at the peer die
  function bit to_peer(bfa_axi_txn txn);
    bit [AddrWidth-1:0] offset = txn.addr - cfg.sync_base;
    if (cfg.peer_threads == 0 || forwarder == null || txn.write || !in_sync(txn.addr)) return 0;
    return offset[15] && is_status_read(txn);
  endfunction

  function bit is_status_read(bfa_axi_txn txn);
    return !txn.write && in_sync(txn.addr) && txn.len == 0 && txn.size >= 2 && txn.size <= 4;
  endfunction

  function bit in_atomic(bit [AddrWidth-1:0] addr);
    return addr >= cfg.atomic_base && addr < cfg.atomic_base + cfg.atomic_size;
  endfunction

  function sync_command decode_command(bfa_axi_txn txn, sync_time_t data_time);
    sync_command command = new();
    bit [AddrWidth-1:0] offset = txn.addr - cfg.sync_base;
    command.txn = txn;
    command.port = txn.port;
    command.thread = int'(txn.user);
    command.kind = bfa_sync_kind_e'(offset[SyncKindLsb+:SyncKindWidth]);
    command.index = int'(offset[SyncIndexLsb+:8]);
    command.deadline = txn.wdata[0][63:0];
    command.level = txn.wdata[0][SyncPriorityLsb+:2];
    command.sense = txn.wdata[0][SyncSenseBit];
    command.forward = cfg.peer_threads != 0 && offset[15];
    command.data_time = data_time;
    return command;
  endfunction

  // OBSERVER
  // Handshakes are stamped with the timebase of their cycle and handled one cycle later, when
  // the model has settled that cycle.

  function void push(sync_event_kind_e kind, bfa_axi_txn txn);
    events.push_back('{kind: kind, txn: txn, cycle: probe.timebase});
  endfunction

  // A refused transaction is captured within 4 cycles of the handshake that completes it, and
  // perhaps from its first handshake on
  function void port_error(bfa_axi_txn txn, longint cycle);
    bfa_err_class_e err_class;
    bit [3:0] code;
    sync_time_t first = probe.timebase - sync_time_t'(cycle - txn.addr_cycle);
    if (!env.model.error_code(txn, err_class, code)) return;
    model.log_error(err_class, code, 8'(txn.port), txn.addr, first, probe.timebase);
  endfunction

  virtual function void data_complete(bfa_axi_txn txn, int beat, longint cycle);
    if (beat != txn.beats() - 1) return;
    if (is_command(txn)) push(EventData, txn);
    else port_error(txn, cycle);
  endfunction

  virtual function void write_response(bfa_axi_txn txn, longint cycle);
    if (is_command(txn)) push(EventResponse, txn);
  endfunction

  virtual function void read_accepted(bfa_axi_txn txn, longint cycle);
    if (to_peer(txn)) begin
      forwarder.read_accepted(txn, probe.timebase);
    end else if (is_status_read(txn)) begin
      reads.push_back(txn);
      read_times.push_back(probe.timebase);
    end else begin
      port_error(txn, cycle);
    end
  endfunction

  virtual function void read_beat(bfa_axi_txn txn, int beat, longint cycle);
    if (to_peer(txn)) forwarder.read_data(txn, probe.timebase);
    else if (is_status_read(txn)) push(EventReadData, txn);
  endfunction

  function void handle(sync_event_t event_item);
    case (event_item.kind)
      EventData: model.add_command(decode_command(event_item.txn, event_item.cycle));
      EventResponse: board.check_response(event_item.txn, event_item.cycle);
      default: begin
        foreach (reads[index]) begin
          if (reads[index] == event_item.txn) begin
            board.check_status_read(event_item.txn, read_times[index], event_item.cycle);
            reads.delete(index);
            read_times.delete(index);
            break;
          end
        end
      end
    endcase
  endfunction

  // CYCLE

  function sync_sample_t sample_probe();
    sync_sample_t sample;
    sample.timebase = probe.timebase;
    sample.reset_end = probe.reset_end;
    sample.rst_n = probe.rst_n;
    sample.wake = probe.wake;
    sample.irq = probe.irq;
    sample.apb_req = probe.apb_req;
    sample.apb_rsp = probe.apb_rsp;
    sample.lock_valid = probe.lock_valid;
    sample.lock_ready = probe.lock_ready;
    sample.lock_cmd = probe.lock_cmd;
    sample.barrier_valid = probe.barrier_valid;
    sample.barrier_ready = probe.barrier_ready;
    sample.barrier_cmd = probe.barrier_cmd;
    sample.revoke_valid = probe.revoke_valid === 1'b1;
    sample.revoke_ready = probe.revoke_ready === 1'b1;
    sample.revoke_lock = int'(probe.revoke_lock);
    sample.revoke_node = int'(probe.revoke_node);
    return sample;
  endfunction

  function void step();
    sync_sample_t sample = sample_probe();
    now = sample.timebase;
    while (events.size() != 0 && events[0].cycle < now) handle(events.pop_front());

    if (!sample.rst_n && !in_reset) begin
      foreach (threads[thread]) threads[thread].forget();
      board.forget_claims();
      reads.delete();
      read_times.delete();
    end
    in_reset = !sample.rst_n;

    model.step(sample);
    board.check_wakes(sample);
    foreach (threads[thread]) begin
      if (!sample.wake[thread]) continue;
      threads[thread].wake_pending = 1;
      threads[thread].wakes++;
      threads[thread].last_wake = now;
    end
  endfunction

  task automatic run();
    forever begin
      @(posedge probe.clk);
      step();
    end
  endtask

  // HELPERS FOR TESTS

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge probe.clk);
  endtask

  function sync_time_t timebase();
    return probe.timebase;
  endfunction

  // Waits until no command, hand-off, wake or release is in flight
  task automatic wait_settled();
    int waited = 0;
    while (!model.settled() && waited < settle_limit) begin
      @(posedge probe.clk);
      waited++;
    end
    bfa_report::check(model.settled(), $sformatf(
                      "sync side still busy after %0d cycles", settle_limit));
    wait_cycles(2);
  endtask

  task automatic apb_write(bit [15:0] addr, bit [31:0] data, output bit error);
    env.apb.write(addr, data, error);
  endtask

  task automatic apb_read(bit [15:0] addr, output bit [31:0] data, output bit error);
    env.apb.read(addr, data, error);
  endtask

  // A write with its own strobes, which the driver otherwise sets all
  task automatic apb_write_strobes(bit [15:0] addr, bit [31:0] data, bit [3:0] strobes,
                                   output bit error);
    bit [31:0] unused;
    bit aborted;
    env.apb.transfer(1, addr, data, unused, error, aborted, strobes);
  endtask

  static function bit [31:0] lock_config(bfa_lock_mode_e mode, int mutex = 0,
                                         int initial_count = 0);
    return {16'(initial_count), 8'(mutex), 5'b0, mode};
  endfunction

  task automatic set_lock_mode(int lock, bfa_lock_mode_e mode, int mutex = 0,
                               int initial_count = 0);
    bit error;
    apb_write(16'(RegLockModeBase + 4 * lock), lock_config(mode, mutex, initial_count), error);
    bfa_report::check(!error, $sformatf("lock %0d: mode write refused", lock));
  endtask

  task automatic set_semaphore(int lock, int initial_count);
    set_lock_mode(lock, LockSemaphore, 0, initial_count);
  endtask

  task automatic set_condition(int lock, int mutex);
    set_lock_mode(lock, LockCondition, mutex, 0);
  endtask

  // LockCount, checked by the model
  task automatic read_lock_count(int lock, output int count);
    bit [31:0] data;
    bit error;
    apb_read(16'(RegLockCountBase + 4 * lock), data, error);
    count = int'(data[15:0]);
  endtask

  function bit [15:0] barrier_reg(int barrier, bit [4:0] offset);
    return RegBarrierBase + 16'(RegBarrierStride * barrier) + 16'(offset);
  endfunction

  static function bit [31:0] barrier_config(bit enable, bit timed, int participants);
    return {enable, timed, 22'b0, 8'(participants)};
  endfunction

  task automatic set_barrier(int barrier, bit enable, bit timed, int participants,
                             sync_time_t release_time = 0, sync_time_t period = 0);
    bit error;
    bit any_error = 0;
    apb_write(barrier_reg(barrier, RegBarrierReleaseLow), release_time[31:0], error);
    any_error |= error;
    apb_write(barrier_reg(barrier, RegBarrierReleaseHigh), release_time[63:32], error);
    any_error |= error;
    apb_write(barrier_reg(barrier, RegBarrierPeriodLow), period[31:0], error);
    any_error |= error;
    apb_write(barrier_reg(barrier, RegBarrierPeriodHigh), period[63:32], error);
    any_error |= error;
    apb_write(barrier_reg(barrier, RegBarrierConfig), barrier_config(enable, timed, participants),
              error);
    any_error |= error;
    bfa_report::check(!any_error, $sformatf("barrier %0d: configuration refused", barrier));
  endtask

  task automatic read_status_reg(int thread, output bfa_status_t value);
    bit [31:0] data;
    bit error;
    apb_read(16'(RegStatusBase + 4 * thread), data, error);
    value = data;
  endtask

  // A sync command sent as it is, without the thread's wake handling
  task automatic raw_command(int thread, bfa_sync_kind_e kind, int index,
                             sync_time_t deadline = NoDeadline, bit [1:0] level = 0,
                             bit sense_value = 0);
    bit [1:0] resp;
    bit lost;
    threads[thread].command(kind, index, deadline, level, sense_value, resp, lost);
  endtask

  // Issues a command without waiting for it
  function bfa_axi_txn post(int thread, bfa_sync_kind_e kind, int index,
                            sync_time_t deadline = NoDeadline, bit [1:0] level = 0,
                            bit sense_value = 0, int port = -1);
    bfa_axi_txn txn = threads[thread].command_txn(kind, index, deadline, level, sense_value);
    txn.addr_delay = 0;
    txn.data_delay[0] = 0;
    if (port < 0) port = threads[thread].port;
    if (!env.axi[port].try_issue(txn))
      bfa_report::fail($sformatf("port %0d: no free ID for thread %0d", port, thread));
    return txn;
  endfunction

  task automatic wait_threads_idle();
    bit any;
    do begin
      any = 0;
      foreach (threads[thread]) any |= threads[thread].busy;
      if (any) @(posedge probe.clk);
    end while (any);
  endtask

  // END OF TEST

  // Reads every error register once the last error has had time to show, and fails when the
  // model could not check one of them
  task automatic check_error_registers();
    bit [15:0] registers[6] = '{
        RegErrStatus,
        RegErrEnable,
        RegErrCount,
        RegErrInfo,
        RegErrAddrLow,
        RegErrAddrHigh
    };
    int unsigned checked = model.error_reads_checked;
    int waited = 0;
    if (!probe.rst_n) begin
      bfa_report::fail("the test ended in reset, so the error registers were not read");
      return;
    end
    while ((model.error_log.size() != 0 || !probe.rst_n) && waited < settle_limit) begin
      @(posedge probe.clk);
      waited++;
    end
    wait_cycles(2);
    foreach (registers[index]) begin
      bit [31:0] data;
      bit error;
      apb_read(registers[index], data, error);
    end
    wait_cycles(2);
    bfa_report::check(model.error_reads_checked == checked + 6, $sformatf(
                      "only %0d of the 6 error registers were checked at the end",
                      model.error_reads_checked - checked
                      ));
    bfa_report::figure($sformatf(
                       "errors: %0d captured, %0d to %0d counted, %0d possible records",
                       model.error_serial,
                       model.count_low,
                       model.count_high,
                       model.record_options.size()
                       ));
  endtask

  function void report();
    string text = "";
    board.report();
    foreach (model.races[name]) text = {text, $sformatf(" %s=%0d", name, model.races[name])};
    bfa_report::figure($sformatf("sync races:%s", text));
    text = "";
    foreach (model.outcomes[name]) text = {text, $sformatf(" %s=%0d,", name, model.outcomes[name])};
    bfa_report::figure($sformatf("sync outcomes:%s", text));
    text = "";
    foreach (model.errors_seen[name])
    text = {text, $sformatf(" %s=%0d", name, model.errors_seen[name])};
    if (text != "") bfa_report::figure($sformatf("sync rejections:%s", text));
  endfunction

  task automatic finish();
    wait_threads_idle();
    wait_settled();
    env.finish();
  endtask

  // Run by the environment at the end of every test, after the memory checks
  task automatic final_checks();
    wait_settled();
    check_error_registers();
    board.final_checks();
    report();
  endtask
endclass
