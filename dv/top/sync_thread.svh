// A hardware thread as the cores run it, with the sticky wake-pending bit
class sync_thread;
  sync_env env;
  int number;
  int port;
  bit wake_pending;
  int unsigned wakes;
  sync_time_t last_wake;
  bit napping;
  bit sleeping;
  bit sense[64];
  int held_lock = -1;
  bit held_shared;
  int gap_max = 2;
  int nap_max;  // cycles between reading WAITING and going to sleep
  int unsigned granted;
  int unsigned timeouts;
  int unsigned rejections;
  int unsigned episodes;
  bit busy;

  function new(sync_env owner, int thread);
    env = owner;
    number = thread;
    port = number % 4;
  endfunction

  function void forget();
    foreach (sense[barrier]) sense[barrier] = 0;
    held_lock = -1;
  endfunction

  // TRANSACTIONS

  function bfa_axi_txn command_txn(bfa_sync_kind_e kind, int index,
                                   sync_time_t deadline = NoDeadline, bit [1:0] level = 0,
                                   bit sense_value = 0, bit peer = 0);
    bfa_axi_txn txn = new();
    beat_data_t data = {$urandom, $urandom, $urandom, $urandom};
    bit [15:0] offset = {peer, kind, 8'(index), 4'b0};
    txn.write = 1;
    txn.addr = env.cfg.sync_base + AddrWidth'(offset);
    txn.size = 3'd4;
    txn.burst = $urandom_range(3) == 0 ? BurstFixed : BurstIncr;
    txn.user = UserWidth'(number);
    data[63:0] = deadline;
    data[65:64] = level;
    data[66] = sense_value;
    txn.wdata.push_back(data);
    txn.wstrb.push_back('1);
    txn.addr_delay = $urandom_range(gap_max);
    txn.data_delay.push_back($urandom_range(gap_max));
    return txn;
  endfunction

  task automatic send(bfa_axi_txn txn, output bit lost);
    env.env.axi[port].send(txn);
    env.env.axi[port].wait_done(txn);
    lost = txn.dropped;
  endtask

  task automatic command(bfa_sync_kind_e kind, int index, sync_time_t deadline, bit [1:0] level,
                         bit sense_value, output bit [1:0] resp, output bit lost,
                         input bit peer = 0);
    bfa_axi_txn txn = command_txn(kind, index, deadline, level, sense_value, peer);
    send(txn, lost);
    resp = txn.bresp;
  endtask

  // Any address in the aperture. On a dual die offset bit 15 picks the word at the peer.
  task automatic read_status(output bfa_status_t value, output bit lost, input bit peer = 0);
    bfa_axi_txn txn = new();
    bit [15:0] offset = 16'($urandom_range(16'hFFFF));
    if (env.cfg.peer_threads != 0) offset[15] = peer;
    txn.addr = env.cfg.sync_base + AddrWidth'(offset);
    txn.size = 3'($urandom_range(4, 2));
    txn.user = UserWidth'(number);
    txn.addr_delay = $urandom_range(gap_max);
    send(txn, lost);
    value = lost || txn.rdata.size() == 0 ? '0 : txn.rdata[0][31:0];
  endtask

  // The reset wake could set the bit again right after it is cleared, so a wait starts only
  // after the first cycle after reset
  task automatic clear_wake_pending();
    while (!env.probe.rst_n || env.probe.timebase == env.probe.reset_end) @(posedge env.probe.clk);
    wake_pending = 0;
  endtask

  task automatic sleep();
    sleeping = 1;
    while (!wake_pending) @(posedge env.probe.clk);
    sleeping = 0;
  endtask

  // After B: sleep while WAITING and no wake has come, then read the outcome
  task automatic outcome(output bfa_status_t value, output bit lost);
    read_status(value, lost);
    if (lost || value.state != StatusWaiting) return;
    napping = 1;
    if (nap_max > 0) repeat ($urandom_range(nap_max)) @(posedge env.probe.clk);
    napping = 0;
    sleep();
    read_status(value, lost);
    if (!lost && value.state == StatusWaiting)
      bfa_report::fail($sformatf("thread %0d still reads WAITING after its wake", number));
  endtask

  // LOCKS AND SEMAPHORES

  task automatic acquire(int lock, bit shared, sync_time_t deadline, bit [1:0] level,
                         output bfa_status_t value, output bit lost);
    bit [1:0] resp;
    busy = 1;
    clear_wake_pending();
    command(shared ? SyncAcquireShared : SyncAcquire, lock, deadline, level, 0, resp, lost);
    if (!lost) outcome(value, lost);
    if (!lost) begin
      case (value.state)
        StatusGranted: begin
          granted++;
          if (int'(value.index) == lock) begin
            held_lock   = lock;
            held_shared = value.shared;
            // Units of a semaphore are not exclusive
            if (env.model.lock_mode[lock] != LockSemaphore)
              env.board.claim(number, lock, value.shared);
          end
        end
        StatusTimeout: timeouts++;
        StatusError: rejections++;
        default: ;
      endcase
    end
    busy = 0;
  endtask

  task automatic release_lock(output bfa_status_t value, output bit lost);
    bit [1:0] resp;
    int lock = held_lock;
    busy = 1;
    env.board.unclaim(number, lock);
    held_lock = -1;
    command(SyncRelease, lock, NoDeadline, 0, 0, resp, lost);
    value = '0;
    if (!lost && $urandom_range(3) == 0) read_status(value, lost);
    busy = 0;
  endtask

  // Posts one unit to a semaphore, which needs no hold
  task automatic post_semaphore(int lock, output bit [1:0] resp, output bit lost);
    busy = 1;
    command(SyncRelease, lock, NoDeadline, 0, 0, resp, lost);
    busy = 0;
  endtask

  // CONDITION VARIABLES

  // Gives up the mutex it holds and sleeps on the condition variable. It returns holding the
  // mutex again when the value reads GRANTED, and still holding it after a refusal or rejection.
  task automatic wait_on(int condition, sync_time_t deadline, bit [1:0] level,
                         output bfa_status_t value, output bit lost);
    bit [1:0] resp;
    int mutex = held_lock;
    busy = 1;
    if (mutex >= 0) env.board.unclaim(number, mutex);
    held_lock = -1;
    clear_wake_pending();
    command(SyncWait, condition, deadline, level, 0, resp, lost);
    if (!lost) outcome(value, lost);
    if (!lost) begin
      bit kept = 0;
      case (value.state)
        StatusGranted: begin
          granted++;
          held_lock   = int'(value.index);
          held_shared = 0;
          env.board.claim(number, held_lock, 0);
        end
        StatusTimeout: begin
          timeouts++;
          // A refusal at once sends no wake, a timeout after queueing does
          kept = !wake_pending;
        end
        StatusError: begin
          rejections++;
          kept = 1;
        end
        default: ;
      endcase
      if (kept && mutex >= 0) begin
        held_lock   = mutex;
        held_shared = 0;
        env.board.claim(number, mutex, 0);
      end
    end
    busy = 0;
  endtask

  task automatic signal(int condition, bit broadcast, output bfa_status_t value, output bit lost);
    bit [1:0] resp;
    busy = 1;
    command(broadcast ? SyncBroadcast : SyncSignal, condition, NoDeadline, 0, 0, resp, lost);
    value = '0;
    if (!lost && $urandom_range(1) == 0) read_status(value, lost);
    busy = 0;
  endtask

  // BARRIERS

  task automatic arrive(int barrier, output bfa_status_t value, output bit lost);
    bit [1:0] resp;
    busy = 1;
    clear_wake_pending();
    command(SyncArrive, barrier, NoDeadline, 0, sense[barrier], resp, lost);
    if (!lost) outcome(value, lost);
    if (!lost && value.state == StatusReleased) begin
      sense[barrier] = !sense[barrier];
      episodes++;
    end else if (!lost && value.state == StatusError) begin
      rejections++;
    end
    busy = 0;
  endtask
endclass
