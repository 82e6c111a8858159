// Offset bit 15 of the sync aperture on a single die: every command with it set is refused as a
// malformed sync write, and a status read with it set reads the thread's own word
class sync_peer_bit_refused extends sync_test;
  localparam int Lock = 21;
  localparam int Condition = 22;
  localparam int Barrier = 5;

  function new();
    min_checks = 60;
  endfunction

  task automatic refused_command(int thread, bfa_sync_kind_e kind, int index);
    bit [1:0] resp;
    bit lost;
    bfa_status_t earlier;
    bfa_status_t later;  // read back over APB
    sync.read_status_reg(thread, earlier);
    sync.threads[thread].command(kind, index, NoDeadline, 0, 0, resp, lost, 1);
    bfa_report::check(!lost && resp == RespSlverr, $sformatf(
                      "thread %0d %s %0d with bit 15: BRESP %0d, expected SLVERR",
                      thread,
                      kind.name(),
                      index,
                      resp
                      ));
    sync.read_status_reg(thread, later);
    bfa_report::check(later == earlier, $sformatf(
                      "thread %0d %s with bit 15 changed the status from %s to %s",
                      thread,
                      kind.name(),
                      sync_model::status_text(
                          earlier
                      ),
                      sync_model::status_text(
                          later
                      )
                      ));
  endtask

  // A status read at an address with bit 15 set, checked by the scoreboard as any status read
  task automatic peer_bit_read(int thread, output bfa_status_t value);
    bfa_axi_txn txn = new();
    bit [15:0] offset = 16'h8000 | 16'($urandom_range(16'h7FFF));
    txn.addr = sync.cfg.sync_base + AddrWidth'(offset);
    txn.size = 3'($urandom_range(4, 2));
    txn.user = UserWidth'(thread);
    sync.env.axi[sync.threads[thread].port].send(txn);
    sync.env.axi[sync.threads[thread].port].wait_done(txn);
    bfa_report::check(txn.rresp.size() == 1 && txn.rresp[0] == RespOkay, $sformatf(
                      "thread %0d status read with bit 15: not a single OKAY beat", thread));
    value = txn.rdata.size() == 0 ? '0 : txn.rdata[0][31:0];
  endtask

  virtual task body(bfa_env env);
    bfa_sync_kind_e kinds[7] = '{
        SyncAcquire,
        SyncAcquireShared,
        SyncRelease,
        SyncArrive,
        SyncWait,
        SyncSignal,
        SyncBroadcast
    };
    bfa_status_t value;
    sync.set_lock_mode(Lock, LockReaderWriter);
    sync.set_condition(Condition, Lock + 2);
    sync.set_barrier(Barrier, 1, 0, 1);

    // From threads with no command yet, whose words read RESET
    foreach (kinds[index]) begin
      int target = kinds[index] == SyncArrive ? Barrier : sync_command::on_condition(
          kinds[index]
      ) ? Condition : Lock;
      refused_command(10 + index, kinds[index], target);
      peer_bit_read(10 + index, value);
      bfa_report::check(value.state == StatusReset, $sformatf(
                        "thread %0d reads %s after a refused command, expected RESET",
                        10 + index,
                        sync_model::status_text(
                            value
                        )
                        ));
    end

    // The lock and the barrier are untouched: a plain ACQUIRE is granted at once and the
    // barrier of one releases a plain ARRIVE
    acquire_check(30, Lock, StatusGranted);
    begin
      bfa_status_t arrived;
      bit lost;
      sync.threads[31].arrive(Barrier, arrived, lost);
      bfa_report::check(!lost && arrived.state == StatusReleased, $sformatf(
                        "ARRIVE after refused ones: %s", sync_model::status_text(arrived)));
    end

    // A holder's RELEASE with bit 15 leaves the lock held, so another thread's try-lock fails
    refused_command(30, SyncRelease, Lock);
    acquire_check(32, Lock, StatusTimeout, 0, now());
    peer_bit_read(30, value);
    bfa_report::check(value.state == StatusGranted && int'(value.index) == Lock, $sformatf(
                      "holder reads %s through bit 15, expected its own GRANTED word",
                      sync_model::status_text(
                          value
                      )
                      ));

    // Refused commands from a waiting thread change nothing either
    waiter(33, Lock, 0, NoDeadline, 0, 4);
    foreach (kinds[index]) begin
      int target = kinds[index] == SyncArrive ? Barrier : sync_command::on_condition(
          kinds[index]
      ) ? Condition : Lock;
      refused_command(33, kinds[index], target);
    end
    release_thread(30);
  endtask
endclass

class sync_peer_bit_tests;
  static function bfa_test create(string name);
    case (name)
      "sync_peer_bit_refused": begin
        sync_peer_bit_refused test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
