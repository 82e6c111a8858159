// One operation between its acceptance and its execution
class bfa_storm_pending;
  longint accepted;
  int unsigned older;  // Q of the progress bound
endclass

// Waits of memory operations under a snoop storm, checked against the progress bound under
// snoops and the snoop input's limit, with the figures of the storm
class bfa_wait_meter extends bfa_cycle_observer;
  bfa_env env;
  bfa_cfg_t cfg = BfaDefaultCfg;
  longint slack;  // G of the progress bound
  bit bounded = 1;  // the home keeps req and ack ready, as the bound requires
  longint answer_limit;  // cycles from a snoop's handshake on snp to its answer's on ack
  int open_limit;  // snoops open at the unit, every ack entry and the port's buffer

  // STATE
  bfa_storm_pending pending[int][$];  // per tag, in acceptance order
  int unsigned accepted_total;
  int unsigned executed_total;
  int unsigned queue_floor;  // operations the D queue holds at least, at the start of a cycle
  bit snoop_in_t;  // a snoop taken at the snoop input in the cycle before holds T
  bit [3:0] entered_late;  // per port, a write or atomic waits at the head of its queue
  int open_snoops;
  longint snoop_taken_at[int];  // per snoop number

  // FIGURES
  longint accept_max;
  longint accept_total;
  longint execute_max;
  longint execute_total;
  int unsigned execute_count;
  real bound_share_max;  // largest wait as a share of its bound
  longint response_max;
  longint response_total;
  int unsigned response_count;
  int unsigned pipe_snoops;
  int unsigned waits_during_snoops;  // snoop taken at the port while an operation waited
  int unsigned stalls_during_snoops;  // the same with no operation accepted in that cycle
  int unsigned limit_cycles;  // cycles in which the snoop input's limit applied
  int open_snoops_max;
  longint answer_max;
  int unsigned assumption_breaks;

  function new(bfa_env bench);
    env = bench;
    slack = longint'(cfg.num_trackers) *
        (longint'(cfg.ack_queue_depth) + 4 * longint'(cfg.write_clean_credits) + 48) +
        6 * longint'(cfg.num_lines) + 2 * longint'(cfg.ack_queue_depth) +
        longint'(cfg.write_clean_credits) + 64;
    answer_limit = 2 * longint'(cfg.num_lines) + longint'(cfg.ack_queue_depth) + 36;
    open_limit = int'(cfg.ack_queue_depth) + 2;
  endfunction

  // Stamps count 16-bit cycles from the first cycle after reset
  function longint waited_since_stamp(bit [StampWidth-1:0] stamp, longint cycle);
    return (cycle - env.model.stamp_origin - longint'(stamp)) & 64'hFFFF;
  endfunction

  function longint bound(bfa_storm_pending op, longint home_wait);
    return op.accepted + (longint'(op.older) + 1) * (home_wait + slack);
  endfunction

  // EVENTS OF ONE CYCLE

  virtual function void cycle_done(longint cycle);
    virtual bfa_unit_bus unit = env.unit;
    virtual bfa_coh_bus coh = env.home.vif;
    longint home_wait = env.home.answer_wait(cycle);

    if (bounded && (!coh.req_ready || !coh.ack_ready)) assumption_breaks++;
    if (coh.snp_valid && coh.snp_ready) sample_snoop(unit.accept);
    count_open_snoops(coh.snp_valid && coh.snp_ready,
                      coh.ack_valid && coh.ack_ready && coh.ack.kind != AckCompAck);
    time_answers(cycle);
    if (unit.executed) executed(unit.executed_tag, cycle, home_wait);
    for (int port = 0; port < 4; port++)
    if (unit.accept[port]) accepted(port, unit.accept_req[port], cycle);
    snoop_input(unit.snoop_taken, unit.accept != '0, unit.offer != '0 && unit.ready == '0);
    note_heads(cycle);
    if (bounded && cycle % 16 == 0) check_overdue(cycle, home_wait);
  endfunction

  function void accepted(int port, bfa_mem_req_t request, longint cycle);
    bfa_storm_pending op = new();
    longint wait_cycles = waited_since_stamp(request.stamp, cycle);
    accept_total += wait_cycles;
    if (wait_cycles > accept_max) accept_max = wait_cycles;
    op.accepted = cycle;
    op.older = accepted_total - executed_total;
    pending[int'(request.tag)].push_back(op);
    accepted_total++;
  endfunction

  // The beats of a write burst share one tag, and beats on two lines may execute in either
  // order. The execution is given the beat whose bound ends first, because a miss there is a
  // miss whatever the order.
  function void executed(bfa_mem_tag_t tag, longint cycle, longint home_wait);
    int chosen = 0;
    bfa_storm_pending op;
    longint wait_cycles;
    executed_total++;
    if (!pending.exists(int'(tag)) || pending[int'(tag)].size() == 0) begin
      bfa_report::fail(
          $sformatf(
          "execution for port %0d slot %0d, which has no operation accepted", tag.port, tag.slot));
      return;
    end
    for (int index = 1; index < pending[int'(tag)].size(); index++)
    if (bound(pending[int'(tag)][index], home_wait) < bound(pending[int'(tag)][chosen], home_wait))
      chosen = index;
    op = pending[int'(tag)][chosen];
    pending[int'(tag)].delete(chosen);
    wait_cycles = cycle - op.accepted;
    execute_count++;
    execute_total += wait_cycles;
    if (wait_cycles > execute_max) execute_max = wait_cycles;
    if (real'(wait_cycles) / real'(bound(op, home_wait) - op.accepted) > bound_share_max)
      bound_share_max = real'(wait_cycles) / real'(bound(op, home_wait) - op.accepted);
    if (bounded)
      bfa_report::check(cycle <= bound(op, home_wait), $sformatf(
                        "port %0d slot %0d: accepted in cycle %0d with %0d older operations, executed in %0d, after the bound %0d (H %0d)",
                        tag.port,
                        tag.slot,
                        op.accepted,
                        op.older,
                        cycle,
                        bound(
                            op, home_wait
                        ),
                        home_wait
                        ));
  endfunction

  // An operation still waiting past its bound fails before it executes, if it ever does
  function void check_overdue(longint cycle, longint home_wait);
    foreach (pending[tag]) begin
      for (int index = 0; index < pending[tag].size(); index++) begin
        bfa_storm_pending op = pending[tag][index];
        if (cycle <= bound(op, home_wait)) continue;
        bfa_report::fail($sformatf(
                         "tag %0d: accepted in cycle %0d with %0d older operations, not executed by %0d, bound %0d",
                         tag,
                         op.accepted,
                         op.older,
                         cycle,
                         bound(
                             op, home_wait
                         )
                         ));
        op.accepted = cycle;  // one failure per bound, not one per check
      end
    end
  endfunction

  // The snoop input takes no snoop in a cycle that starts with a snoop in T and an operation in
  // the D queue. The bench knows only a floor on the D queue: an operation accepted in cycle c
  // is there at the start of c + 1, T takes at most one per cycle and none while a snoop holds
  // it, and a cycle in which a port offers and none is ready starts with the queue full.
  function void snoop_input(bit taken, bit accepted_now, bit queue_full);
    if (taken) pipe_snoops++;
    if (queue_full) queue_floor = 2;
    if (snoop_in_t && queue_floor != 0) begin
      limit_cycles++;
      bfa_report::check(!taken, $sformatf(
                        "snoop input took a snoop while a snoop held T and the D queue held at least %0d operations",
                        queue_floor
                        ));
    end
    if (!snoop_in_t && queue_floor != 0) queue_floor--;
    if (accepted_now) queue_floor++;
    snoop_in_t = taken;
  endfunction

  // A snoop is open at the unit from its handshake on snp to the cycle before its answer's
  // handshake on ack
  function void count_open_snoops(bit taken, bit answered);
    open_snoops += int'(taken) - int'(answered);
    if (open_snoops > open_snoops_max) open_snoops_max = open_snoops;
    bfa_report::check(open_snoops <= open_limit, $sformatf(
                      "%0d snoops open at the unit, at most %0d can be", open_snoops, open_limit));
  endfunction

  // Every snoop is answered in time while the home keeps req and ack ready
  function void time_answers(longint cycle);
    virtual bfa_coh_bus coh = env.home.vif;
    if (coh.snp_valid && coh.snp_ready) snoop_taken_at[int'(coh.snp.snoop)] = cycle;
    if (!coh.ack_valid || !coh.ack_ready || coh.ack.kind == AckCompAck) return;
    if (!snoop_taken_at.exists(int'(coh.ack.snoop))) begin
      bfa_report::fail($sformatf("answer to snoop %0d, which was not taken", coh.ack.snoop));
      return;
    end
    if (cycle - snoop_taken_at[int'(coh.ack.snoop)] > answer_max)
      answer_max = cycle - snoop_taken_at[int'(coh.ack.snoop)];
    if (bounded)
      bfa_report::check(cycle - snoop_taken_at[int'(coh.ack.snoop)] <= answer_limit, $sformatf(
                        "snoop %0d taken in cycle %0d and answered in %0d, bound %0d cycles",
                        coh.ack.snoop,
                        snoop_taken_at[int'(coh.ack.snoop)],
                        cycle,
                        answer_limit
                        ));
    snoop_taken_at.delete(int'(coh.ack.snoop));
  endfunction

  // Writes and atomics in their port queue and not accepted by the end of this cycle
  function void note_heads(longint cycle);
    for (int port = 0; port < 4; port++)
    entered_late[port] = env.model.expected_writes[port].size() != 0 &&
        env.model.expected_writes[port][0].stamp <= cycle;
  endfunction

  // A snoop taken at the port while an operation that waited since the cycle before is still
  // not accepted
  function void sample_snoop(bit [3:0] accept);
    if ((entered_late & ~accept) == '0) return;
    waits_during_snoops++;
    if (accept == '0) stalls_during_snoops++;
    env.coverage.hit_review(ReviewOperationWaitsDuringSnoops);
  endfunction

  virtual function void completed(bfa_axi_txn txn);
    longint start;
    longint finish;
    if (txn.access != AccessMemory) return;
    start = txn.write ? txn.data_cycle[txn.data_cycle.size()-1] : txn.addr_cycle;
    if (txn.write && txn.addr_cycle > start) start = txn.addr_cycle;
    finish = txn.b_cycle;
    foreach (txn.r_cycle[beat]) if (txn.r_cycle[beat] > finish) finish = txn.r_cycle[beat];
    response_count++;
    response_total += finish - start;
    if (finish - start > response_max) response_max = finish - start;
  endfunction

  static function real mean(longint total, longint count);
    return count == 0 ? 0.0 : real'(total) / real'(count);
  endfunction

  function void report();
    int unsigned left = 0;
    foreach (pending[tag]) left += pending[tag].size();
    bfa_report::check(left == 0, $sformatf("%0d accepted operations never executed", left));
    bfa_report::check(
        assumption_breaks == 0, $sformatf(
        "home held req or ack back in %0d cycles, outside the bound's terms", assumption_breaks));
    bfa_report::figure($sformatf(
                       "waits: port queue to acceptance at most %0d (mean %.2f, %0d operations), acceptance to execution at most %0d (mean %.2f), at most %.3f of its bound (G %0d, H %0d%s), data to response at most %0d (mean %.2f, %0d transactions)",
                       accept_max,
                       mean(
                           accept_total, longint'(accepted_total)
                       ),
                       accepted_total,
                       execute_max,
                       mean(
                           execute_total, longint'(execute_count)
                       ),
                       bound_share_max,
                       slack,
                       env.home.answer_wait_max,
                       choose(
                           bounded, "", ", not checked because the home holds req or ack back"
                       ),
                       response_max,
                       mean(
                           response_total, longint'(response_count)
                       ),
                       response_count
                       ));
    bfa_report::figure($sformatf(
                       "snoop input: %0d snoops, %0d cycles under its limit, at most %0d snoops open at the unit, answers at most %0d cycles after the snoop (bound %0d); snoops taken at the port while an operation waited: %0d, %0d of them with none accepted",
                       pipe_snoops,
                       limit_cycles,
                       open_snoops_max,
                       answer_max,
                       answer_limit,
                       waits_during_snoops,
                       stalls_during_snoops
                       ));
  endfunction
endclass

// The home snoops in every cycle that its rules allow, lines of the ports' traffic and lines
// that no port uses, while all four ports send hits, primary and secondary misses and
// atomics on write-back and write-through pages. The storm lasts until every transaction has
// been answered, so a unit that lets snoops starve operations never ends it.
class bfa_snoop_storm extends bfa_mem_test;
  int storm_cycles = 5000;  // of traffic, after which the ports only finish what they sent
  int warmup_cycles = 300;
  int depth = 8;
  bit stop;
  bfa_wait_meter meter;

  function new();
    min_checks = 3000;
  endfunction

  task automatic traffic_port(bfa_env env, int port, bfa_traffic traffic);
    bfa_axi_manager manager = env.axi[port];
    while (!stop) begin
      bfa_axi_txn txn = traffic.next();
      while (manager.outstanding() >= depth && !stop) @(posedge manager.vif.clk);
      if (!stop) manager.send(txn);
    end
  endtask

  virtual task run(bfa_env env);
    bfa_traffic  traffic;
    int unsigned taken_before;
    int unsigned cycles_before;
    int unsigned offered_before;
    int unsigned starved_before;
    int unsigned accepted_before;
    int unsigned pipe_before;
    int unsigned taken;
    int unsigned cycles;
    int unsigned snoops_in;
    int unsigned accepted;
    void'($value$plusargs("storm_cycles=%d", storm_cycles));
    void'($value$plusargs("depth=%d", depth));
    env.home.latency = 20;
    void'($value$plusargs("storm_seen=%d", env.home.storm_seen_percent));
    void'($value$plusargs("latency=%d", env.home.latency));
    void'($value$plusargs("req_ready=%d", env.home.req_ready_percent));
    void'($value$plusargs("ack_ready=%d", env.home.ack_ready_percent));

    // Hot lines on pages 0 to 2 give hits and secondary misses, cold lines on pages 8 to 13
    // primary misses, and pages 1, 9 and 11 write through
    traffic = new(env.model, 9, 360);
    traffic.hot_percent = 60;
    traffic.refused_weight = 0;
    traffic.gap_max = 1;
    env.set_page_mode(1, 1);
    env.set_page_mode(9, 1);
    env.set_page_mode(11, 1);
    for (int line = 0; line < 96; line++)
      env.home.storm_lines.push_back(traffic.line_at(64 + line / 64, line % 64));

    env.set_backpressure(100, 1);
    meter = new(env);
    meter.bounded = env.home.req_ready_percent >= 100 && env.home.ack_ready_percent >= 100;
    env.cycle_observers.push_back(meter);
    foreach (env.axi[port]) env.axi[port].observers.push_back(meter);

    fork
      traffic_port(env, 0, traffic);
      traffic_port(env, 1, traffic);
      traffic_port(env, 2, traffic);
      traffic_port(env, 3, traffic);
      begin
        env.wait_cycles(warmup_cycles);
        taken_before = env.home.storm_taken;
        cycles_before = env.home.storm_cycles;
        offered_before = env.home.storm_offered;
        starved_before = env.home.storm_starved;
        accepted_before = env.model.accepted_count;
        pipe_before = meter.pipe_snoops;
        env.home.storm = 1;
        env.wait_cycles(storm_cycles);
        stop = 1;
        foreach (env.axi[port]) env.axi[port].wait_idle();
        env.home.storm = 0;
      end
    join
    taken = env.home.storm_taken - taken_before;
    cycles = env.home.storm_cycles - cycles_before;
    snoops_in = meter.pipe_snoops - pipe_before;
    accepted = env.model.accepted_count - accepted_before;
    bfa_report::figure($sformatf(
                       "storm: %0d cycles, a snoop offered in %0d, %0d taken at the port (%.3f per cycle) and %0d at the snoop input (%.3f), %0d cycles with no line or number free, %0d operations accepted (%.3f per cycle)",
                       cycles,
                       env.home.storm_offered - offered_before,
                       taken,
                       bfa_wait_meter::mean(
                           longint'(taken), longint'(cycles)
                       ),
                       snoops_in,
                       bfa_wait_meter::mean(
                           longint'(snoops_in), longint'(cycles)
                       ),
                       env.home.storm_starved - starved_before,
                       accepted,
                       bfa_wait_meter::mean(
                           longint'(accepted), longint'(cycles)
                       )
                       ));
    bfa_report::check(cycles >= 4000, $sformatf("storm lasted only %0d cycles", cycles));
    env.finish();
    meter.report();
  endtask
endclass

class bfa_storm_tests;
  static function bfa_test create(string name);
    case (name)
      "top_snoop_storm": begin
        bfa_snoop_storm test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
