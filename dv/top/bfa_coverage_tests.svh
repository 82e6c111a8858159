// A two-beat AtomicCompare and a plain write meet on one line, the write arriving at every
// offset from a few cycles ahead of the compare's address to well after its second beat
class bfa_compare_write_race extends bfa_mem_test;
  function new();
    min_checks = 300;
  endfunction

  virtual task run(bfa_env env);
    int round = 0;
    env.set_backpressure(100, 0);
    env.home.latency = 16;
    for (int delta = -4; delta <= 12; delta++) begin
      for (int placement = 0; placement < 4; placement++) begin
        bit wrap = placement[0];
        bit other_half = placement[1];
        bit [AddrWidth-1:0] line_addr = atomic_address('hD_0000 + 64 * (round % 24));
        bit [AddrWidth-1:0] compare_addr = line_addr + (wrap ? 'h30 : 'h20);
        beat_data_t known[$];
        bit [1:0] resp;
        bfa_axi_txn compare;
        bfa_axi_txn write;
        round++;

        // The line holds known data, so that about half the compares succeed
        for (int beat = 0; beat < 4; beat++) known.push_back(bfa_traffic::random_beat());
        env.axi[2].write(line_addr, known, resp);
        compare = env.axi[0].make_atomic(
            AtopCompare,
            compare_addr,
            3'd4,
            '{
                $urandom_range(1) == 1 ? known[wrap?3 : 2] : bfa_traffic::random_beat(),
                bfa_traffic::random_beat()
            },
            wrap ? BurstWrap : BurstIncr
        );
        compare.data_delay = '{0, $urandom_range(3)};
        write = env.axi[1].make_write(line_addr + (other_half ? 'h0 : 'h20),
                                      '{bfa_traffic::random_beat()});

        fork
          begin
            if (delta < 0) env.wait_cycles(-delta);
            env.axi[0].send(compare);
          end
          begin
            if (delta > 0) env.wait_cycles(delta);
            env.axi[1].send(write);
          end
        join
        env.axi[0].wait_done(compare);
        env.axi[1].wait_done(write);
      end
    end
    env.finish();
  endtask
endclass

// Operations queue on a line that misses, and the home snoops the line a few cycles after the
// COMP_ACK of its fill, so the snoop lands while the tracker entry replays the rest
class bfa_snoop_between_ops extends bfa_mem_test;
  function new();
    min_checks = 300;
  endfunction

  virtual task run(bfa_env env);
    int round = 0;
    env.set_backpressure(100, 0);
    env.home.latency = 24;
    for (int delay = 0; delay < 6; delay++) begin
      for (int queued = 2; queued <= 8; queued += 2) begin
        bit [AddrWidth-1:0] line_addr = atomic_address('hE_0000 + 64 * round);
        line_addr_t line = line_addr[AddrWidth-1:LineOffsetWidth];
        bfa_axi_txn txns[$];
        bfa_home_snoop snoop;
        round++;

        snoop = env.home.snoop_after_comp_ack(line, (round % 2 == 1) ? SnpShared : SnpInvalidate,
                                              delay);
        for (int index = 0; index < queued; index++) begin
          int port = index % 4;
          bfa_axi_txn txn = env.axi[port].make_atomic(
              {
                AtopLoad, 1'b0, AtomicAdd
              },
              line_addr + AddrWidth'(8 * index),
              3'd3,
              '{bfa_traffic::random_beat()}
          );
          env.axi[port].send(txn);
          txns.push_back(txn);
        end
        foreach (txns[index]) env.axi[txns[index].port].wait_done(txns[index]);
        while (!env.home.snoop_done(snoop)) @(posedge env.unit.clk);
      end
    end
    env.finish();
  endtask
endclass

// Writes to write-through lines while the home holds req back and snoops the same lines, so
// WRITE_CLEANs wait in req while a snoop of their line is answered
class bfa_write_clean_snoop extends bfa_mem_test;
  bit stop;

  function new();
    min_checks = 400;
  endfunction

  virtual task run(bfa_env env);
    bfa_traffic traffic = new(env.model, 4, 0, 20);
    traffic.read_weight = 10;
    traffic.write_weight = 50;
    traffic.refused_weight = 0;
    env.set_backpressure(100, 0);
    env.home.latency = 12;
    env.home.req_ready_percent = 25;
    env.set_page_mode(20, 1);
    env.set_page_mode(21, 1);
    env.set_page_mode(22, 1);
    fork
      random_port(env, 0, traffic, 300, 8);
      random_port(env, 1, traffic, 300, 8);
      while (!stop) begin
        line_addr_t line = traffic.hot_lines[$urandom_range(traffic.hot_lines.size()-1)];
        bfa_home_snoop snoop = env.home.request_snoop(
            line, $urandom_range(1) == 1 ? SnpShared : SnpInvalidate
        );
        while (!env.home.snoop_done(snoop) && !stop) @(posedge env.unit.clk);
        env.wait_cycles($urandom_range(6));
      end
      begin
        while (env.axi[0].issued < 300 || env.axi[1].issued < 300) @(posedge env.unit.clk);
        env.axi[0].wait_idle();
        env.axi[1].wait_idle();
        stop = 1;
      end
    join
    env.finish();
  endtask
endclass

// Primary misses only, with COMP_ACK held back on ack, so a freed tracker number goes out in a
// new ACQUIRE_UNIQUE before the COMP_ACK of its previous use
class bfa_tracker_reuse extends bfa_mem_test;
  function new();
    min_checks = 400;
  endfunction

  virtual task run(bfa_env env);
    bfa_traffic traffic = new(env.model, 0, 256, 24);
    traffic.hot_percent = 0;
    traffic.refused_weight = 0;
    env.set_backpressure(100, 0);
    env.home.latency = 6;
    env.home.ack_ready_percent = 15;
    fork
      random_port(env, 0, traffic, 250, 16);
      random_port(env, 1, traffic, 250, 16);
      random_port(env, 2, traffic, 250, 16);
      random_port(env, 3, traffic, 250, 16);
    join
    env.finish();
  endtask
endclass

class bfa_coverage_tests;
  static function bfa_test create(string name);
    case (name)
      "top_compare_write_race": begin
        bfa_compare_write_race test = new();
        return test;
      end
      "top_snoop_between_ops": begin
        bfa_snoop_between_ops test = new();
        return test;
      end
      "top_write_clean_snoop": begin
        bfa_write_clean_snoop test = new();
        return test;
      end
      "top_tracker_reuse": begin
        bfa_tracker_reuse test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
