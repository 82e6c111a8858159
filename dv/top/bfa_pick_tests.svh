// A late operation meets the last queued operation of a tracker entry. One to three atomics
// on a missing line queue behind its fill, and one more operation to the line is sent at
// every offset around the fill, on the word of the last queued operation or on another. When
// the last one issues, as the fill or as a replay, the pick made a cycle ahead names an entry
// whose list has just emptied, and the late operation joins in that cycle or in the next.
class bfa_last_replay_join extends bfa_directed_test;
  localparam int Offsets = 16;
  int rounds = 6 * Offsets;
  sync_time_t executed_seen[$];

  function new();
    min_checks = 300;
    required_cases = '{
        "join as the last fill issues, other word",
        "join as the last fill issues, same word",
        "join after the last fill issues, other word",
        "join after the last fill issues, same word",
        "join as the last replay issues, other word",
        "join as the last replay issues, same word",
        "join after the last replay issues, other word",
        "join after the last replay issues, same word"
    };
  endfunction

  // W cycles of the memory pipeline
  task automatic watch_execution();
    forever begin
      @(posedge bench.unit.clk);
      if (bench.unit.rst_n && bench.unit.executed) executed_seen.push_back(bench.unit.timebase);
    end
  endtask

  function bfa_axi_txn add_op(bfa_env env, int port, bit [AddrWidth-1:0] addr);
    return env.axi[port].make_atomic({AtopLoad, 1'b0, AtomicAdd}, addr, 3'd3,
                                     '{bfa_traffic::random_beat()});
  endfunction

  task automatic round(bfa_env env, int number);
    bit [AddrWidth-1:0] line_addr = atomic_address('h7_0000 + 64 * number);
    line_addr_t line = line_of(line_addr);
    int queued = 1 + number % 3;
    int offset = (number / 3) % Offsets;
    bit same_word = number >= 3 * Offsets;
    int late_word = same_word ? queued - 1 : 3;
    int accept_mark = accept_seen.size();
    int req_mark = req_seen.size();
    int executed_mark = executed_seen.size();
    int accepted[$];
    sync_time_t executed[$];
    sync_time_t last_issue;
    sync_time_t late_k;
    string last_kind = choose(queued == 1, "fill", "replay");
    string word_kind = choose(same_word, "same word", "other word");
    bfa_axi_txn txns[$];
    bfa_axi_txn late;

    @(negedge env.unit.clk);
    for (int index = 0; index < queued; index++) begin
      bfa_axi_txn txn = add_op(env, index, line_addr + AddrWidth'(16 * index));
      txn.addr_delay = index;
      txn.data_delay = '{0};
      env.axi[index].send(txn);
      txns.push_back(txn);
    end
    // Timed from the acquire, because the port takes several cycles to reach D and the late
    // operation must arrive before the last replay issues
    while (find_req(req_mark, CohAcquireUnique, line) < 0) @(posedge env.unit.clk);
    if (offset > 0) sync.wait_cycles(offset);

    // The upper half of the word, so that a same-word operation meets the interlock
    late = add_op(env, 3, line_addr + AddrWidth'(16 * late_word + 8));
    late.data_delay = '{0};
    env.axi[3].send(late);
    txns.push_back(late);
    wait_txns(txns);
    sync.wait_cycles(4);

    // Nothing else runs, so the W cycles of the round are those of its operations in
    // acceptance order
    for (int index = accept_mark; index < accept_seen.size(); index++)
      if (accept_seen[index].request.op.line == line) accepted.push_back(index);
    for (int index = executed_mark; index < executed_seen.size(); index++)
      executed.push_back(executed_seen[index]);
    if (!bfa_report::holds(
            accepted.size() == queued + 1 && executed.size() == queued + 1,
            $sformatf(
                "round %0d: %0d operations accepted and %0d executed, expected %0d",
                number,
                accepted.size(),
                executed.size(),
                queued + 1)
        ))
      return;
    bfa_report::check(accept_seen[accepted[queued]].port == 3, $sformatf(
                      "round %0d: the late operation was not accepted last", number));

    // A fill or replay issues five cycles before its W, and an operation that flows reaches
    // K two cycles after its acceptance
    last_issue = executed[queued-1] - 5;
    late_k = accept_seen[accepted[queued]].cycle + 2;
    if (late_k == last_issue) reach({"join as the last ", last_kind, " issues, ", word_kind});
    if (late_k == last_issue + 1)
      reach({"join after the last ", last_kind, " issues, ", word_kind});
  endtask

  virtual task scenario(bfa_env env);
    void'($value$plusargs("rounds=%d", rounds));
    exact_ports();
    env.set_backpressure(100, 0);
    env.home.latency = 12;
    fork
      watch_execution();
    join_none
    for (int number = 0; number < rounds; number++) round(env, number);
  endtask
endclass

class bfa_pick_tests;
  static function bfa_test create(string name);
    case (name)
      "top_last_replay_join": begin
        bfa_last_replay_join test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
