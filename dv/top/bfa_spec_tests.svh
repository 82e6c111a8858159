// Shapes of AXI transaction that the specification refuses, decodes as unmapped or treats as
// odd but legal, each filled with random data and random strobes
class bfa_spec_shapes;
  static bfa_cfg_t cfg = BfaDefaultCfg;

  static function beat_strb_t any_strobe();
    case ($urandom_range(
        3
    ))
      0: return '0;
      1: return '1;
      default: return beat_strb_t'($urandom);
    endcase
  endfunction

  static function bfa_axi_txn make(bit write, bit [AddrWidth-1:0] addr, int len, bit [2:0] size,
                                   bit [1:0] burst, bit [5:0] atop = 6'h00);
    bfa_axi_txn txn = new();
    txn.write = write;
    txn.addr  = addr;
    txn.len   = 8'(len);
    txn.size  = size;
    txn.burst = burst;
    txn.atop  = atop;
    txn.lock  = ($urandom_range(9) == 0);
    txn.cache = 4'($urandom);
    txn.prot  = 3'($urandom);
    txn.qos   = 4'($urandom);
    txn.user  = 7'($urandom);
    if (write) begin
      for (int beat = 0; beat <= len; beat++) begin
        txn.wdata.push_back(bfa_traffic::random_beat());
        txn.wstrb.push_back(any_strobe());
      end
    end
    txn.addr_delay = $urandom_range(2);
    for (int beat = 0; beat <= len; beat++) txn.data_delay.push_back($urandom_range(2));
    return txn;
  endfunction

  // Start of the 512-byte block that holds `addr`, so a burst of up to 512 bytes stays in its page
  static function bit [AddrWidth-1:0] block(bit [AddrWidth-1:0] addr);
    return addr & ~AddrWidth'(511);
  endfunction

  static function bit [5:0] store_or_load();
    return {($urandom_range(1) == 1) ? AtopLoad : AtopStore, 1'($urandom), 3'($urandom)};
  endfunction

  static function bit [5:0] any_atomic();
    case ($urandom_range(
        3
    ))
      0: return {AtopStore, 1'($urandom), 3'($urandom)};
      1: return {AtopLoad, 1'($urandom), 3'($urandom)};
      2: return AtopSwap;
      default: return AtopCompare;
    endcase
  endfunction

  static function int pick(int values[$]);
    return values[$urandom_range(values.size()-1)];
  endfunction

  // PLAIN BURSTS THAT BREAK A CHECKED RULE

  static function bfa_axi_txn bad_burst(bit [AddrWidth-1:0] line_addr, bit write);
    case ($urandom_range(
        3
    ))
      0:
      return make(write, block(line_addr), $urandom_range(3), 3'($urandom_range(7, 5)), BurstIncr);
      1:
      return make(
          write,
          block(
              line_addr
          ) + AddrWidth'($urandom_range(
              3
          ) * 16),
          $urandom_range(
              3
          ),
          3'($urandom_range(
              4
          )),
          2'd3
      );
      2: begin
        // WRAP of a length other than 2, 4, 8 or 16 beats
        bit [2:0] size = 3'($urandom_range(4));
        return make(
            write,
            block(
                line_addr
            ) + AddrWidth'(16 * $urandom_range(
                3
            )),
            pick(
                '{0, 2, 4, 5, 6, 9, 12, 14}
            ),
            size,
            BurstWrap
        );
      end
      default: begin
        // WRAP not aligned to its size
        bit [2:0] size = 3'($urandom_range(4, 1));
        int skew = $urandom_range((1 << size) - 1, 1);
        return make(
            write,
            block(
                line_addr
            ) + AddrWidth'(16 * $urandom_range(
                3
            ) + skew),
            pick(
                '{1, 3, 7, 15}
            ),
            size,
            BurstWrap
        );
      end
    endcase
  endfunction

  // ATOMICS THAT BREAK A RULE, ONE OF EACH CODE

  static function bfa_axi_txn bad_atomic(bit [AddrWidth-1:0] line_addr);
    case ($urandom_range(
        9
    ))
      0: begin
        // Reserved type
        bit [2:0] size = 3'($urandom_range(3));
        return make(
            1,
            line_addr + AddrWidth'(8 * $urandom_range(
                7
            )),
            0,
            size,
            BurstIncr,
            {
              2'b11, 4'($urandom_range(15, 2))
            }
        );
      end
      1: return make(1, block(line_addr), 0, 3'($urandom_range(7, 4)), BurstIncr, store_or_load());
      2:
      return make(
          1, line_addr, $urandom_range(3, 1), 3'($urandom_range(3)), BurstIncr, store_or_load()
      );
      3: begin
        bit [2:0] size = 3'($urandom_range(3, 1));
        return make(
            1,
            line_addr + AddrWidth'($urandom_range(
                (1 << size) - 1, 1
            )),
            0,
            size,
            BurstIncr,
            ($urandom_range(
                2) == 0) ? AtopSwap : store_or_load()
        );
      end
      4:
      return make(
          1,
          line_addr + AddrWidth'(8 * $urandom_range(
              7
          )),
          0,
          3'($urandom_range(
              3
          )),
          2'(pick(
              '{int'(BurstFixed), int'(BurstWrap), 3}
          )),
          ($urandom_range(
              2) == 0) ? AtopSwap : store_or_load()
      );
      5: begin
        // AtomicCompare sizes: 1 byte, two narrow beats, or three or four beats
        case ($urandom_range(
            3
        ))
          0:
          return make(
              1, line_addr + AddrWidth'($urandom_range(63)), 0, 3'd0, BurstIncr, AtopCompare
          );
          1: return make(1, line_addr, 1, 3'($urandom_range(3)), BurstIncr, AtopCompare);
          2: return make(1, line_addr, $urandom_range(3, 2), 3'd4, BurstIncr, AtopCompare);
          default:
          return make(1, block(line_addr), 0, 3'($urandom_range(7, 5)), BurstIncr, AtopCompare);
        endcase
      end
      6: begin
        // AtomicCompare not aligned to half its size
        if ($urandom_range(1) == 1)
          return make(
              1, line_addr + AddrWidth'(pick('{4, 8, 20, 24})), 1, 3'd4, BurstIncr, AtopCompare
          );
        return make(1, line_addr + AddrWidth'(pick('{1, 3, 5})), 0, 3'd2, BurstIncr, AtopCompare);
      end
      7: begin
        // AtomicCompare with the burst type of the other half
        bit [2:0] size = 3'($urandom_range(4, 1));
        int total = 1 << size;
        bit upper = 1'($urandom);
        int place = int'($urandom_range(63)) / total * total + (upper ? total / 2 : 0);
        return make(
            1, line_addr + AddrWidth'(place), 0, size, upper ? BurstIncr : BurstWrap, AtopCompare
        );
      end
      8: begin
        bit upper = 1'($urandom);
        return make(
            1,
            line_addr + AddrWidth'(32 * $urandom_range(
                1
            ) + (upper ? 16 : 0)),
            1,
            3'd4,
            ($urandom_range(
                1
            ) == 1) ? BurstFixed : (upper ? BurstIncr : BurstWrap),
            AtopCompare
        );
      end
      default:
      return make(1, line_addr + AddrWidth'(16 * $urandom_range(3)), 0, 3'd4, BurstIncr, AtopSwap);
    endcase
  endfunction

  // SYNC APERTURE ACCESSES THAT ARE NEITHER A COMMAND NOR A STATUS READ

  static function bit [AddrWidth-1:0] sync_address();
    return cfg.sync_base + AddrWidth'(16 * $urandom_range(255));
  endfunction

  static function bfa_axi_txn bad_sync();
    bfa_axi_txn txn;
    case ($urandom_range(
        8
    ))
      0: return make(1, sync_address(), 0, 3'($urandom_range(3)), BurstIncr, any_atomic());
      1:
      return make(
          1, sync_address(), pick('{1, 3}), 3'd4, BurstIncr, {AtopLoad, 1'($urandom), 3'($urandom)}
      );
      2: return make(1, sync_address(), 1, 3'd4, BurstIncr, AtopCompare);
      3: begin
        // Offset bit 15 set or kind 7, a command in every other respect
        txn = make(
            1,
            sync_address() + AddrWidth'(16'h4000 * $urandom_range(
                3, 1
            ) + 16'h3000),
            0,
            3'd4,
            BurstIncr
        );
        txn.wstrb[0] = '1;
        return txn;
      end
      4: begin
        txn = make(1, sync_address() + AddrWidth'($urandom_range(15, 1)), 0, 3'd4, BurstIncr);
        txn.wstrb[0] = '1;
        return txn;
      end
      5: begin
        txn = make(1, sync_address(), 0, 3'($urandom_range(3)), BurstIncr);
        txn.wstrb[0] = '1;
        return txn;
      end
      6: begin
        txn = make(1, sync_address(), $urandom_range(2, 1), 3'd4, BurstIncr);
        foreach (txn.wstrb[beat]) txn.wstrb[beat] = '1;
        return txn;
      end
      7: begin
        txn = make(1, sync_address(), 0, 3'd4, BurstIncr);
        txn.wstrb[0] = beat_strb_t'($urandom_range(32'hFFFE));
        return txn;
      end
      default: begin
        if ($urandom_range(1) == 1)
          return make(0, sync_address(), $urandom_range(15, 1), 3'($urandom_range(4)), BurstIncr);
        return make(
            0,
            sync_address() + AddrWidth'($urandom_range(
                15
            )),
            0,
            3'(pick(
                '{0, 1, 5, 6, 7}
            )),
            BurstIncr
        );
      end
    endcase
  endfunction

  // ADDRESSES OUTSIDE BOTH APERTURES

  static function bit [AddrWidth-1:0] unmapped_address();
    bit [AddrWidth-1:0] bases[5] = '{
        cfg.atomic_base - AddrWidth'(4096),
        cfg.sync_base + cfg.sync_size,
        '0,
        44'hFFF_FFFF_F000,
        44'h000_8000_0000
    };
    return bases[$urandom_range(4)] + AddrWidth'(64 * $urandom_range(31));
  endfunction

  static function bfa_axi_txn unmapped();
    bit [AddrWidth-1:0] addr = unmapped_address();
    case ($urandom_range(
        4
    ))
      0: return make(0, addr, $urandom_range(15), 3'($urandom_range(4)), BurstIncr);
      1: return make(1, addr, $urandom_range(7), 3'($urandom_range(4)), BurstIncr);
      2: return make(1, addr, 0, 3'($urandom_range(3)), BurstIncr, any_atomic());
      3:
      return make(
          1, addr, $urandom_range(3, 1), 3'd3, BurstIncr, {AtopLoad, 1'($urandom), 3'($urandom)}
      );
      default: return make(1, addr, 1, 3'd4, BurstIncr, AtopCompare);
    endcase
  endfunction

  // LEGAL BUT UNUSUAL

  // A plain write whose AWATOP[3:0] is not zero, which the unit must treat as a plain write
  static function bfa_axi_txn atop_low_write(bit [AddrWidth-1:0] line_addr);
    bfa_axi_txn txn = make(
        1,
        line_addr + AddrWidth'(16 * $urandom_range(
            3
        )),
        $urandom_range(
            3
        ),
        3'd4,
        BurstIncr,
        {
          2'b00, 4'($urandom_range(15, 1))
        }
    );
    if (int'(txn.addr[5:4]) + int'(txn.len) > 3) txn.len = 8'(3 - int'(txn.addr[5:4]));
    while (txn.wdata.size() > int'(txn.len) + 1) begin
      void'(txn.wdata.pop_back());
      void'(txn.wstrb.pop_back());
      void'(txn.data_delay.pop_back());
    end
    return txn;
  endfunction

  // An atomic's operand comes from its lanes whatever the strobes say
  static function void scramble_strobes(bfa_axi_txn txn);
    if (!txn.is_atomic()) return;
    txn.wstrb.delete();
    foreach (txn.wdata[beat]) txn.wstrb.push_back(any_strobe());
  endfunction
endclass

// Base of the tests written from the interface specification
class bfa_spec_test extends bfa_directed_test;

  // Issues on `port` once fewer than `depth` transactions are open there
  task automatic issue(int port, bfa_axi_txn txn, int depth);
    bfa_axi_manager manager = bench.axi[port];
    while (manager.outstanding() >= depth) @(posedge manager.vif.clk);
    manager.send(txn);
  endtask

  // A response class of each transaction, to show that every kind was answered
  function string answer_name(bfa_axi_txn txn);
    bench.model.decode(txn);
    return $sformatf(
        "%s %s",
        choose(
            txn.write, choose(txn.is_atomic(), "atomic", "write"), "read"
        ),
        choose(
            txn.expected_resp == RespOkay,
            "okay",
            choose(
                txn.expected_resp == RespSlverr, "slverr", "decerr")
        )
    );
  endfunction
endclass

// Every refused, unmapped and odd shape of the specification's decode rules, on all four ports at
// once, among random traffic to the same lines. Atomics carry random strobes throughout.
class bfa_refused_access extends bfa_spec_test;
  int count_per_port = 160;

  function new();
    min_checks = 1500;
    required_cases = '{
        "read slverr",
        "write slverr",
        "atomic slverr",
        "read decerr",
        "write decerr",
        "atomic decerr",
        "atomic okay",
        "write okay",
        "read okay"
    };
  endfunction

  task automatic port_traffic(int port, bfa_traffic traffic);
    running++;
    fork
      begin
        for (int index = 0; index < count_per_port; index++) begin
          bfa_axi_txn txn;
          bit [AddrWidth-1:0] line_addr = traffic.pick_line_address();
          case ($urandom_range(
              11
          ))
            0: txn = bfa_spec_shapes::bad_burst(line_addr, 1'($urandom));
            1, 2: txn = bfa_spec_shapes::bad_atomic(line_addr);
            3: txn = bfa_spec_shapes::bad_sync();
            4: txn = bfa_spec_shapes::unmapped();
            5: txn = bfa_spec_shapes::atop_low_write(line_addr);
            default: txn = traffic.next();
          endcase
          bfa_spec_shapes::scramble_strobes(txn);
          issue(port, txn, 8);
          reach(answer_name(txn));
        end
        running--;
      end
    join_none
  endtask

  virtual task scenario(bfa_env env);
    void'($value$plusargs("count=%d", count_per_port));
    env.set_backpressure(80, 2);
    env.home.latency = 24;
    env.home.req_ready_percent = 80;
    env.home.snoop_per_mille = 10;
    env.set_page_mode(1, 1);
    fork
      env.poll_errors(40);
    join_none
    for (int port = 0; port < 4; port++) begin
      bfa_traffic traffic = new(env.model, 8, 24);
      traffic.gap_max = 1;
      traffic.refused_weight = 0;
      port_traffic(port, traffic);
    end
    wait_running();
    env.polling = 0;
  endtask
endclass

// Long INCR bursts, with more beats than a port has response slots, read and written on every
// port at once while atomics hit the same lines
class bfa_long_bursts extends bfa_spec_test;
  function new();
    min_checks = 3000;
    required_cases = '{
        "read of more beats than slots",
        "write of more beats than slots",
        "refused long burst"
    };
  endfunction

  task automatic port_traffic(int port, int rounds);
    running++;
    fork
      begin
        bfa_traffic traffic = new(bench.model, 4, 0, 4 * port);
        traffic.gap_max = 1;
        traffic.refused_weight = 0;
        for (int round = 0; round < rounds; round++) begin
          bfa_axi_txn txn;
          bit [2:0] size = 3'($urandom_range(4, 2));
          int page = 4 * ((port + round) % 4) + $urandom_range(1);
          bit [AddrWidth-1:0] page_addr = cfg.atomic_base + AddrWidth'(4096 * page);
          int room;
          int len;
          bit write = 1'($urandom);
          int offset = int'($urandom_range(1023)) >> size << size;
          bit [AddrWidth-1:0] start = page_addr + AddrWidth'(offset);
          room = (4096 - int'(start % 4096)) >> size;
          len  = $urandom_range(room > 256 ? 255 : room - 1, 16);
          if ($urandom_range(3) == 0) begin
            // The same burst refused, outside both apertures, in the sync aperture or with the
            // reserved burst type
            case ($urandom_range(
                2
            ))
              0: start = 44'h000_8000_0000 + (start & AddrWidth'(4095));
              1:
              start = cfg.sync_base + AddrWidth'(4096 * $urandom_range(15)) +
                  (start & AddrWidth'(4095));
              default: ;
            endcase
            txn = bfa_spec_shapes::make(
                write,
                start,
                len,
                size,
                (start == page_addr + (start & AddrWidth'(4095))) ? 2'd3 : BurstIncr
            );
            reach("refused long burst");
          end else begin
            txn = bfa_spec_shapes::make(write, start, len, size, BurstIncr);
          end
          if (write) foreach (txn.wstrb[beat]) if ($urandom_range(3) != 0) txn.wstrb[beat] = '1;
          foreach (txn.data_delay[beat])
          txn.data_delay[beat] = ($urandom_range(7) == 0) ? $urandom_range(3) : 0;
          if (len + 1 > 64)
            reach(choose(write, "write of more beats than slots", "read of more beats than slots"));
          issue(port, txn, 4);
          for (int extra = 0; extra < 3; extra++) begin
            bfa_axi_txn other = traffic.next();
            bfa_spec_shapes::scramble_strobes(other);
            issue(port, other, 4);
          end
        end
        running--;
      end
    join_none
  endtask

  virtual task scenario(bfa_env env);
    int rounds = 6;
    void'($value$plusargs("count=%d", rounds));
    env.set_backpressure(70, 1);
    env.home.latency = 30;
    env.home.snoop_per_mille = 5;
    env.set_page_mode(5, 1);
    for (int port = 0; port < 4; port++) port_traffic(port, rounds);
    wait_running();
  endtask
endclass

// Responses of one ID leave in request order, errors and sync commands included. Each port uses
// two IDs for everything, so fast error responses and sync answers queue behind slow misses.
class bfa_id_order extends bfa_spec_test;
  int count_per_port = 150;

  function new();
    min_checks = 1500;
    required_cases = '{
        "read okay",
        "write okay",
        "read slverr",
        "write slverr",
        "read decerr",
        "write decerr",
        "atomic okay",
        "sync command",
        "status read"
    };
  endfunction

  function bfa_axi_txn next_txn(int port, bfa_traffic traffic, output string kind);
    bfa_axi_txn txn;
    bit [AddrWidth-1:0] line_addr = traffic.pick_line_address();
    case ($urandom_range(
        9
    ))
      0: txn = bfa_spec_shapes::bad_burst(line_addr, 1'($urandom));
      1: txn = bfa_spec_shapes::unmapped();
      2: txn = bfa_spec_shapes::bad_sync();
      3: begin
        // Rejected RELEASE or a granted ACQUIRE and its RELEASE, on a lock of the thread's own
        int thread = 4 * $urandom_range(7) + port;
        bfa_sync_kind_e command = ($urandom_range(1) == 1) ? SyncAcquire : SyncRelease;
        txn = sync.threads[thread].command_txn(command, 128 + thread, NoDeadline);
        txn.burst = 2'($urandom);
        txn.lock = 1'($urandom);
        txn.cache = 4'($urandom);
        txn.prot = 3'($urandom);
        txn.qos = 4'($urandom);
        txn.atop = {2'b00, 4'($urandom)};
        kind = "sync command";
        return txn;
      end
      4: begin
        txn = bfa_spec_shapes::make(
            0,
            cfg.sync_base + AddrWidth'($urandom_range(
                32'hFFFF
            )),
            0,
            3'($urandom_range(
                4, 2
            )),
            2'($urandom)
        );
        kind = "status read";
        return txn;
      end
      default: txn = traffic.next();
    endcase
    bfa_spec_shapes::scramble_strobes(txn);
    kind = answer_name(txn);
    return txn;
  endfunction

  task automatic port_traffic(int port, bfa_traffic traffic);
    running++;
    fork
      begin
        for (int index = 0; index < count_per_port; index++) begin
          string kind;
          bfa_axi_txn txn = next_txn(port, traffic, kind);
          txn.auto_id = 0;
          txn.id = 8'($urandom_range(1));
          issue(port, txn, 12);
          reach(kind);
        end
        running--;
      end
    join_none
  endtask

  virtual task scenario(bfa_env env);
    void'($value$plusargs("count=%d", count_per_port));
    env.set_backpressure(85, 1);
    env.home.latency = 80;
    env.home.req_ready_percent = 80;
    env.home.ack_ready_percent = 80;
    for (int port = 0; port < 4; port++) begin
      // Mostly cold lines, so most memory operations are slow misses
      bfa_traffic traffic = new(env.model, 4, 96, 16);
      traffic.hot_percent = 20;
      traffic.gap_max = 0;
      traffic.refused_weight = 0;
      port_traffic(port, traffic);
    end
    wait_running();
  endtask
endclass

// Page attributes flip between write-back and write-through under traffic to those pages, with
// snoops, home changes and req held back. Every operation stamped after a flip must follow it.
class bfa_page_flip extends bfa_spec_test;
  int count_per_port = 400;
  bit stop_flips;

  function new();
    min_checks = 3000;
    required_cases = '{"flip to write-through", "flip to write-back"};
  endfunction

  task automatic flipper();
    int pages[5] = '{0, 1, 2, 8, 9};
    running++;
    fork
      begin
        while (!stop_flips) begin
          int page = pages[$urandom_range(4)];
          bit through = !(bench.model.page_through.exists(page) && bench.model.page_through[page]);
          repeat ($urandom_range(160, 30)) @(posedge bench.unit.clk);
          if (stop_flips) break;
          bench.set_page_mode(page, through);
          reach(choose(through, "flip to write-through", "flip to write-back"));
        end
        running--;
      end
    join_none
  endtask

  virtual task scenario(bfa_env env);
    bfa_traffic traffic[4];
    void'($value$plusargs("count=%d", count_per_port));
    env.set_backpressure(80, 2);
    env.home.latency = 30;
    env.home.req_ready_percent = 60;
    env.home.ack_ready_percent = 80;
    env.home.rsp_gap_max = 2;
    env.home.snoop_per_mille = 15;
    env.home.change_per_mille = 3;
    flipper();
    for (int port = 0; port < 4; port++) begin
      traffic[port] = new(env.model, 12, 100);
      traffic[port].hot_lines = traffic[0].hot_lines;
      traffic[port].cold_lines = traffic[0].cold_lines;
      traffic[port].refused_weight = 0;
      traffic[port].read_weight = 15;
    end
    fork
      random_port(0, traffic[0]);
      random_port(1, traffic[1]);
      random_port(2, traffic[2]);
      random_port(3, traffic[3]);
    join
    stop_flips = 1;
    wait_running();
  endtask

  task automatic random_port(int port, bfa_traffic traffic);
    for (int index = 0; index < count_per_port; index++) issue(port, traffic.next(), 8);
  endtask
endclass

// Atomics of every type, size, byte order and offset, plain writes and reads, all on two words
// from the four ports at once, with no gaps, while the home snoops both lines
class bfa_word_storm extends bfa_spec_test;
  int count_per_port = 300;
  bit [AddrWidth-1:0] words[2];

  function new();
    min_checks = 2000;
    required_cases = '{"store", "load", "swap", "compare", "wide compare", "write", "read"};
  endfunction

  function beat_data_t current(bit [AddrWidth-1:0] addr);
    line_data_t data = model_line(line_of(addr));
    return data[addr[5:4]*128+:128];
  endfunction

  function bfa_axi_txn storm_op(bit [AddrWidth-1:0] word_addr);
    bfa_axi_txn txn;
    bit [2:0] size = 3'($urandom_range(3));
    int offset = int'($urandom_range(15)) >> size << size;
    case ($urandom_range(
        9
    ))
      0, 1: begin
        bit [5:0] atop = {
          ($urandom_range(1) == 1) ? AtopLoad : AtopStore, 1'($urandom), 3'($urandom)
        };
        txn = bfa_spec_shapes::make(1, word_addr + AddrWidth'(offset), 0, size, BurstIncr, atop);
        reach(choose(atop[5:4] == AtopLoad, "load", "store"));
      end
      2: begin
        txn =
            bfa_spec_shapes::make(1, word_addr + AddrWidth'(offset), 0, size, BurstIncr, AtopSwap);
        reach("swap");
      end
      3, 4: begin
        int total = 2 << $urandom_range(3);
        bit upper = 1'($urandom);
        int place = int'($urandom_range(15)) / total * total + (upper ? total / 2 : 0);
        beat_data_t now_word = current(word_addr);
        txn = bfa_spec_shapes::make(
            1,
            word_addr + AddrWidth'(place),
            0,
            3'($clog2(
                total
            )),
            upper ? BurstWrap : BurstIncr,
            AtopCompare
        );
        if ($urandom_range(99) < 60)
          for (int index = 0; index < total / 2; index++)
          txn.wdata[0][(place+index)*8+:8] = now_word[(place+index)*8+:8];
        reach("compare");
      end
      5: begin
        // The 32-byte form, with AWADDR on this word so that beat 0 compares it
        bit upper = word_addr[4];
        txn = bfa_spec_shapes::make(1, word_addr, 1, 3'd4, upper ? BurstWrap : BurstIncr,
                                    AtopCompare);
        if ($urandom_range(99) < 60) txn.wdata[0] = current(word_addr);
        reach("wide compare");
      end
      6, 7: begin
        bit [2:0] width = 3'($urandom_range(4));
        int place = int'($urandom_range(15)) >> width << width;
        txn = bfa_spec_shapes::make(1, word_addr + AddrWidth'(place), 0, width, BurstIncr);
        reach("write");
      end
      default: begin
        bit [2:0] width = 3'($urandom_range(4));
        int place = int'($urandom_range(15)) >> width << width;
        txn = bfa_spec_shapes::make(0, word_addr + AddrWidth'(place), 0, width, BurstIncr);
        reach("read");
      end
    endcase
    foreach (txn.data_delay[beat]) txn.data_delay[beat] = 0;
    txn.addr_delay = 0;
    txn.lock = 0;
    return txn;
  endfunction

  task automatic port_traffic(int port);
    running++;
    fork
      begin
        for (int index = 0; index < count_per_port; index++)
        issue(port, storm_op(words[$urandom_range(1)]), 6);
        running--;
      end
    join_none
  endtask

  virtual task scenario(bfa_env env);
    void'($value$plusargs("count=%d", count_per_port));
    words[0] = atomic_address('h0_0010);
    words[1] = atomic_address('h0_1020);
    env.set_backpressure(90, 0);
    foreach (env.axi[port]) env.axi[port].w_after_aw_percent = 20;
    env.home.latency = 12;
    env.home.snoop_per_mille = 30;
    env.set_page_mode(1, 1);
    for (int port = 0; port < 4; port++) port_traffic(port);
    wait_running();
  endtask
endclass

// Coherence messages that the home must not send: DATA_UNIQUE for a tracker that is not
// acquiring, with the unit quiet and with another acquire open, and a second snoop to a line
// whose first snoop is still open at the unit. Each is taken, dropped and captured.
class bfa_protocol_errors extends bfa_spec_test;
  int rounds = 6;
  bit data_cases = 1;
  bit snoop_cases = 1;
  sync_time_t injected_at;
  bit duplicate;

  bit duplicate_cases;

  function new();
    min_checks = 200;
    if ($test$plusargs("data_only")) snoop_cases = 0;
    if ($test$plusargs("snoop_only")) data_cases = 0;
    if ($test$plusargs("duplicate_only")) begin
      data_cases = 0;
      snoop_cases = 0;
      duplicate_cases = 1;
      required_cases.push_back("duplicate data");
    end
    if (data_cases) required_cases = '{"data while quiet", "data beside an open acquire"};
    if (snoop_cases) required_cases.push_back("second snoop");
  endfunction

  // With ack held low the COMP_ACKs fill the ack queue, and fills then wait for a credit with
  // their data taken. A second DATA_UNIQUE for such a tracker is a duplicate.
  task automatic duplicate_data();
    bfa_axi_txn reads[$];
    bfa_coh_snp_t no_snoop = '0;
    int found = -1;
    bench.home.ack_ready_percent = 0;
    for (int index = 0; index < 120; index++) begin
      bfa_axi_txn txn = bench.axi[index%4].make_read(atomic_address('h4_0000 + 64 * index), 1);
      issue(index % 4, txn, 32);
      reads.push_back(txn);
    end
    sync.wait_cycles(400);
    foreach (reads[index]) begin
      line_addr_t line = line_of(reads[index].addr);
      if (found < 0 && !reads[index].done && bench.home.data_cycle.exists(
              line
          ) && bench.home.data_cycle[line] + 200 < bench.cycle)
        found = index;
    end
    if (found >= 0) begin
      line_addr_t line = line_of(reads[found].addr);
      int acquire = find_req(0, CohAcquireUnique, line);
      bfa_coh_rsp_t data_message = random_data(int'(req_seen[acquire].message.tracker));
      bench.home.injected_rsps.push_back(data_message);
      duplicate = 1;
      watch_injected(data_message, no_snoop, 0);
      duplicate = 0;
      reach("duplicate data");
    end
    sync.wait_cycles(20);
    bench.home.ack_ready_percent = 100;
    wait_txns(reads);
    read_errors();
  endtask

  // Logs each injected message with the sync model's error capture at its handshake
  task automatic watch_injected(bfa_coh_rsp_t data_message, bfa_coh_snp_t snoop_message,
                                bit is_snoop);
    virtual bfa_coh_bus coh = bench.home.vif;
    int waited = 0;
    forever begin
      @(posedge bench.unit.clk);
      waited++;
      if (waited > 2000) begin
        bfa_report::fail("an injected coherence message was never taken");
        return;
      end
      if (!is_snoop && coh.rsp_valid && coh.rsp_ready && coh.rsp == data_message) begin
        sync.model.log_error(
            ErrClassProtocol, duplicate ? ProtocolErrDataDuplicate : ProtocolErrDataNotAcquiring,
            8'(data_message.tracker), '0, sync.probe.timebase, sync.probe.timebase);
        injected_at = sync.probe.timebase;
        return;
      end
      if (is_snoop && coh.snp_valid && coh.snp_ready && coh.snp == snoop_message) begin
        sync.model.log_error(ErrClassProtocol, ProtocolErrSecondSnoop, 8'(snoop_message.snoop), {
                             snoop_message.line, 6'b0}, sync.probe.timebase, sync.probe.timebase);
        injected_at = sync.probe.timebase;
        return;
      end
    end
  endtask

  task automatic read_errors();
    bit [15:0] registers[5] = '{
        RegErrStatus,
        RegErrCount,
        RegErrInfo,
        RegErrAddrLow,
        RegErrAddrHigh
    };
    bit [31:0] data;
    bit error;
    sync.wait_cycles(8);
    foreach (registers[index]) bench.apb.read(registers[index], data, error);
    bench.apb.write(RegErrInfo, 32'h8000_0000, error);
    bench.apb.write(RegErrStatus, 32'h0000_001F, error);
  endtask

  task automatic touch(bit [AddrWidth-1:0] line_addr);
    bfa_axi_txn txns[$];
    for (int port = 0; port < 4; port++) begin
      bfa_axi_txn txn;
      if (port % 2 == 0)
        txn = bench.axi[port].make_write(
            line_addr + AddrWidth'(16 * port), '{bfa_traffic::random_beat()}
        );
      else txn = bench.axi[port].make_read(line_addr, 4);
      bench.axi[port].send(txn);
      txns.push_back(txn);
    end
    wait_txns(txns);
  endtask

  task automatic quiet();
    int waited = 0;
    while ((bench.home.open_acquire.size() != 0 || bench.home.answers.size() != 0) && waited < 2000) begin
      @(posedge bench.unit.clk);
      waited++;
    end
    sync.wait_cycles(20);
  endtask

  function bfa_coh_rsp_t random_data(int tracker);
    bfa_coh_rsp_t message;
    message.tracker = TrackerIdWidth'(tracker);
    for (int index = 0; index < LineWidth / 32; index++) message.data[index*32+:32] = $urandom;
    return message;
  endfunction

  virtual task scenario(bfa_env env);
    bfa_coh_snp_t no_snoop = '0;
    env.home.latency = 60;
    if (duplicate_cases) begin
      env.home.latency = 20;
      duplicate_data();
      return;
    end
    for (int round = 0; round < rounds; round++) begin
      bit [AddrWidth-1:0] line_addr = atomic_address(64 * (5 * round + 3));
      bit [AddrWidth-1:0] other_addr = atomic_address('h2_0000 + 64 * round);
      bfa_coh_rsp_t data_message;
      bfa_axi_txn miss;
      int waited;

      touch(line_addr);
      if (!data_cases) begin
        second_snoop(line_addr);
        continue;
      end

      // DATA_UNIQUE with every tracker idle
      quiet();
      data_message = random_data($urandom_range(31));
      env.home.injected_rsps.push_back(data_message);
      watch_injected(data_message, no_snoop, 0);
      reach("data while quiet");
      read_errors();
      touch(line_addr);

      // DATA_UNIQUE for another tracker while one acquire waits at the home
      quiet();
      miss = env.axi[round%4].make_read(other_addr, 1);
      env.axi[round%4].send(miss);
      waited = 0;
      while (!env.home.open_acquire.exists(
          line_of(other_addr)
      ) && waited < 500) begin
        @(posedge env.unit.clk);
        waited++;
      end
      if (env.home.open_acquire.exists(line_of(other_addr))) begin
        int tracker = int'(env.home.open_acquire[line_of(other_addr)].tracker);
        data_message = random_data((tracker + $urandom_range(31, 1)) % 32);
        env.home.injected_rsps.push_back(data_message);
        watch_injected(data_message, no_snoop, 0);
        reach("data beside an open acquire");
      end else begin
        bfa_report::fail($sformatf("the miss to %011h sent no ACQUIRE_UNIQUE", other_addr));
      end
      env.axi[round%4].wait_done(miss);
      read_errors();

      if (snoop_cases) second_snoop(line_addr);
    end
  endtask

  // A second snoop right behind the first, while the answer to the first is held on ack
  task automatic second_snoop(bit [AddrWidth-1:0] line_addr);
    bfa_coh_rsp_t no_data = '0;
    bfa_coh_snp_t snoop_message;
    bfa_home_snoop first;
    sync_time_t first_taken;
    int waited = 0;
    quiet();
    bench.home.ack_ready_percent = 0;
    first = bench.home.request_snoop(line_of(line_addr),
                                     ($urandom_range(1) == 1) ? SnpShared : SnpInvalidate);
    while (!first.sent && waited < 500) begin
      @(posedge bench.unit.clk);
      waited++;
    end
    first_taken = sync.probe.timebase;
    snoop_message.kind = ($urandom_range(1) == 1) ? SnpShared : SnpInvalidate;
    snoop_message.snoop = first.number + SnoopIdWidth'($urandom_range(100, 1));
    snoop_message.line = line_of(line_addr);
    bench.home.injected_snoops.push_back(snoop_message);
    watch_injected(no_data, snoop_message, 1);
    bfa_report::note($sformatf(
                     "second snoop %0d of line %010h (%s after %s) taken %0d cycles after the first",
                     snoop_message.snoop,
                     snoop_message.line,
                     snoop_message.kind.name(),
                     first.kind.name(),
                     injected_at - first_taken
                     ));
    reach("second snoop");
    sync.wait_cycles(20);
    bench.home.ack_ready_percent = 100;
    wait_snoop(first);
    read_errors();
    touch(line_addr);
  endtask
endclass

// Everything at once: memory traffic on the four ports, lock and barrier threads, rejected and
// malformed sync commands, back-to-back APB transfers with errors, and backpressure on every
// channel of the ports and the coherence port
class bfa_all_pressure extends bfa_spec_test;
  int iterations = 10;

  function new();
    min_checks = 4000;
    required_cases = '{"apb refused", "apb done", "bad sync command"};
  endfunction

  task automatic apb_hammer();
    running++;
    fork
      begin
        bit [31:0] data;
        bit error;
        bit [3:0] strobes;
        bit aborted;
        while (running > 1) begin
          int lock = $urandom_range(255);
          int barrier = $urandom_range(63);
          bit [15:0] addr;
          case ($urandom_range(
              9
          ))
            0: bench.apb.read(16'($urandom_range(32'h17FC) & 16'hFFFC), data, error);
            1: bench.apb.write(pick_read_only(), $urandom, error);
            2: begin
              addr = 16'(RegPageBase + 4 * $urandom_range(7));
              strobes = 4'($urandom_range(14));
              bench.apb.transfer(1, addr, $urandom, data, error, aborted, strobes);
            end
            3:
            bench.apb.write(16'(RegLockModeBase + 4 * lock), (lock < 200) ? sync.model.lock_config(
                            lock) : pick_mode(), error);
            4:
            bench.apb.write(sync.barrier_reg(barrier, RegBarrierConfig),
                            (barrier < 40 || barrier == StrayBarrier) ? sync_env::barrier_config(
                            sync.model.bar_enable[barrier],
                            sync.model.bar_timed[barrier],
                            int'(sync.model.bar_participants[barrier])
                            ) : sync_env::barrier_config(1, 1'($urandom), pick_count()), error);
            5: bench.apb.write(16'(RegErrStatus + 4 * $urandom_range(2)), $urandom, error);
            6: bench.apb.write(RegErrInfo, $urandom, error);
            7: bench.apb.read(16'(RegStatusBase + 4 * $urandom_range(127)), data, error);
            8: bench.apb.write(16'($urandom_range(32'hFFFF) | 16'h0001), $urandom, error);
            default:
            bench.apb.read(sync.barrier_reg(barrier, 5'(4 * $urandom_range(7))), data, error);
          endcase
          reach(choose(error, "apb refused", "apb done"));
        end
        running--;
      end
    join_none
  endtask

  function bit [15:0] pick_read_only();
    case ($urandom_range(
        4
    ))
      0: return RegId;
      1: return RegErrAddrLow;
      2: return RegErrAddrHigh;
      3: return 16'(RegStatusBase + 4 * $urandom_range(127));
      default: return sync.barrier_reg($urandom_range(63), RegBarrierState);
    endcase
  endfunction

  // FIFO, priority, reader-writer or a reserved mode
  function bit [31:0] pick_mode();
    int mode = $urandom_range(3);
    return 32'(mode == 3 ? $urandom_range(7, 5) : mode);
  endfunction

  function int pick_count();
    case ($urandom_range(
        2
    ))
      0: return 0;
      1: return $urandom_range(255, 129);
      default: return $urandom_range(128, 1);
    endcase
  endfunction

  // Commands that are always rejected: a barrier number past the configured ones, a shared
  // acquire of an exclusive lock and a release of a lock that is not held, from threads that
  // never wait
  task automatic stray_commands(int thread, int count);
    running++;
    fork
      begin
        bit [1:0] resp;
        bit lost;
        for (int index = 0; index < count; index++) begin
          repeat ($urandom_range(40, 5)) @(posedge sync.probe.clk);
          case ($urandom_range(
              2
          ))
            0:
            sync.threads[thread].command(SyncArrive, $urandom_range(255, 64), NoDeadline, 0,
                                         1'($urandom), resp, lost);
            1:
            sync.threads[thread].command(SyncAcquireShared, 64 + $urandom_range(63), NoDeadline, 0,
                                         0, resp, lost);
            default:
            sync.threads[thread].command(SyncRelease, 64 + $urandom_range(63), NoDeadline, 0, 0,
                                         resp, lost);
          endcase
          reach("bad sync command");
        end
        running--;
      end
    join_none
  endtask

  task automatic refused_sync_traffic(int port, int count);
    running++;
    fork
      begin
        for (int index = 0; index < count; index++) begin
          bfa_axi_txn txn;
          repeat ($urandom_range(30, 5)) @(posedge sync.probe.clk);
          txn = bfa_spec_shapes::bad_sync();
          issue(port, txn, 8);
        end
        running--;
      end
    join_none
  endtask

  virtual task scenario(bfa_env env);
    int locks[$] = '{5, 6, 7, 8, 9, 10};
    void'($value$plusargs("iterations=%d", iterations));
    env.set_backpressure(55, 3);
    env.home.latency = 40;
    env.home.req_ready_percent = 50;
    env.home.ack_ready_percent = 50;
    env.home.rsp_gap_max = 4;
    env.home.snoop_per_mille = 20;
    env.home.change_per_mille = 3;
    env.set_page_mode(1, 1);
    sync.set_lock_mode(7, LockPriority);
    sync.set_lock_mode(9, LockReaderWriter);
    sync.set_lock_mode(10, LockReaderWriter);
    sync.set_barrier(0, 1, 0, 6);
    sync.set_barrier(1, 1, 1, 4, now() + 300, 53);

    start_traffic(env, 3, 6);
    for (int thread = 0; thread < 40; thread++)
      lock_worker(thread, locks, iterations, 20, 30, 16, 4);
    for (int thread = 40; thread < 46; thread++) barrier_worker(thread, 0, iterations / 2, 30);
    for (int thread = 46; thread < 50; thread++) barrier_worker(thread, 1, iterations / 2, 30);
    for (int thread = 120; thread < 124; thread++) stray_commands(thread, iterations);
    for (int port = 0; port < 4; port++) refused_sync_traffic(port, iterations * 2);
    apb_hammer();
    wait_running();
    traffic_stop = 1;
    while (traffic_running != 0) @(posedge sync.probe.clk);
  endtask
endclass

// One manager at a time stops taking B and R for a long stretch, so its port fills every
// response slot and holds its request channels. The other ports must go on, their sync
// commands keep their exact timing, and the stalled port drains once it takes responses again.
class bfa_stalled_port extends bfa_spec_test;
  int stall_cycles = 800;

  function new();
    min_checks = 3000;
    required_cases = '{"port 0 stalled", "port 1 stalled", "port 2 stalled", "port 3 stalled"};
  endfunction

  virtual task scenario(bfa_env env);
    int locks[$] = '{20, 21, 22};
    env.set_backpressure(90, 1);
    env.home.latency = 30;
    env.home.snoop_per_mille = 8;
    sync.set_lock_mode(21, LockPriority);
    sync.set_lock_mode(22, LockReaderWriter);
    sync.set_barrier(2, 1, 0, 8);
    start_traffic(env, 1, 16);
    for (int thread = 0; thread < 24; thread++) lock_worker(thread, locks, 25, 12, 40, 8, 0);
    for (int thread = 24; thread < 32; thread++) barrier_worker(thread, 2, 15, 40);

    for (int port = 0; port < 4; port++) begin
      int unsigned at_stall[4];
      env.wait_cycles(300);
      env.axi[port].b_ready_percent = 0;
      env.axi[port].r_ready_percent = 0;
      foreach (env.axi[other]) at_stall[other] = env.axi[other].finished;
      env.wait_cycles(stall_cycles);
      foreach (env.axi[other]) begin
        int unsigned done = env.axi[other].finished - at_stall[other];
        if (other == port) continue;
        bfa_report::check(
            done >= 40, $sformatf(
            "port %0d finished %0d transactions while port %0d was stalled", other, done, port));
      end
      bfa_report::check(env.axi[port].finished - at_stall[port] <= 2, $sformatf(
                        "port %0d finished transactions without BREADY or RREADY", port));
      env.axi[port].b_ready_percent = 90;
      env.axi[port].r_ready_percent = 90;
      reach($sformatf("port %0d stalled", port));
    end
    env.wait_cycles(300);
    traffic_stop = 1;
    while (traffic_running != 0) @(posedge sync.probe.clk);
  endtask
endclass

// Lines set up in every way that should or should not leave them dirty, then evicted by a stream
// of misses to other lines. The eviction in each ACQUIRE_UNIQUE must say dirty exactly when an
// operation wrote a byte of the line on a write-back page since its fill.
class bfa_dirty_evictions extends bfa_spec_test;
  typedef struct {
    string name;
    bit [AddrWidth-1:0] addr;
    bit dirty;
  } dirty_case_t;

  dirty_case_t cases[$];

  function new();
    min_checks = 300;
  endfunction

  function bit [AddrWidth-1:0] page_line(int page, int line);
    return atomic_address(4096 * page + 64 * line);
  endfunction

  task automatic run_one(bfa_axi_txn txn);
    bench.axi[0].run(txn);
  endtask

  task automatic write_word(bit [AddrWidth-1:0] addr, beat_strb_t strb);
    bfa_axi_txn txn = bench.axi[0].make_write(addr, '{bfa_traffic::random_beat()}, '{strb});
    run_one(txn);
  endtask

  task automatic read_word(bit [AddrWidth-1:0] addr);
    run_one(bench.axi[0].make_read(addr, 1));
  endtask

  // AtomicCompare of 16 bytes in one beat (AWSIZE 4) whose compare value is the current word,
  // or differs from it in one byte
  task automatic compare_word(bit [AddrWidth-1:0] addr, bit match, bit same_value);
    beat_data_t now_word = model_word(addr);
    beat_data_t beat = now_word;
    bfa_axi_txn txn;
    // Compare value on the lower 8 bytes, swap value on the upper 8
    if (!match) beat[7:0] = ~beat[7:0];
    if (same_value) beat[127:64] = now_word[63:0];
    else beat[127:64] = {$urandom, $urandom};
    txn = bench.axi[0].make_atomic(AtopCompare, addr, 3'd4, '{beat});
    run_one(txn);
  endtask

  task automatic add_zero(bit [AddrWidth-1:0] addr);
    run_one(bench.axi[0].make_atomic({AtopStore, 1'b0, AtomicAdd}, addr, 3'd3, '{128'h0}));
  endtask

  function void expect_case(string name, bit [AddrWidth-1:0] addr, bit dirty);
    dirty_case_t item;
    item.name  = name;
    item.addr  = addr;
    item.dirty = dirty;
    cases.push_back(item);
    required_cases.push_back({"evicted: ", name});
  endfunction

  virtual task scenario(bfa_env env);
    bfa_axi_txn churn[$];
    env.home.latency = 10;
    env.set_page_mode(65, 1);
    env.set_page_mode(67, 1);

    // Read only since the fill
    read_word(page_line(64, 0));
    expect_case("read only", page_line(64, 0), 0);

    // Failed compares and a write with no strobe set write nothing
    read_word(page_line(64, 1));
    compare_word(page_line(64, 1), 0, 0);
    compare_word(page_line(64, 1) + 16, 0, 0);
    write_word(page_line(64, 1) + 32, '0);
    expect_case("failed compares and empty strobes", page_line(64, 1), 0);

    // A write that leaves the value as it was still counts as a write
    read_word(page_line(64, 2));
    add_zero(page_line(64, 2) + 8);
    expect_case("atomic add of zero", page_line(64, 2), 1);
    read_word(page_line(64, 3));
    compare_word(page_line(64, 3), 1, 1);
    expect_case("compare that writes the same value", page_line(64, 3), 1);

    // Plain write on a write-back page
    write_word(page_line(64, 4), '1);
    expect_case("write-back write", page_line(64, 4), 1);

    // Write-through writes leave the line clean
    write_word(page_line(65, 0), '1);
    add_zero(page_line(65, 0) + 16);
    compare_word(page_line(65, 0) + 32, 1, 0);
    expect_case("write-through writes", page_line(65, 0), 0);

    // Dirty before its page turns write-through, so it stays dirty
    write_word(page_line(66, 0), 16'h00F0);
    env.set_page_mode(66, 1);
    env.wait_cycles(10);
    write_word(page_line(66, 0) + 16, '1);
    expect_case("dirty, then write-through", page_line(66, 0), 1);

    // Written through, then the page turns write-back and the line is only read
    write_word(page_line(67, 0), '1);
    env.set_page_mode(67, 0);
    env.wait_cycles(10);
    read_word(page_line(67, 0) + 48);
    expect_case("write-through, then write-back read", page_line(67, 0), 0);

    // Misses to 256 other lines take every slot
    for (int index = 0; index < 256; index++) begin
      bfa_axi_txn txn = env.axi[index%4].make_read(page_line(80 + index / 64, index % 64), 1);
      issue(index % 4, txn, 16);
      churn.push_back(txn);
    end
    wait_txns(churn);

    foreach (cases[index]) begin
      line_addr_t line = line_of(cases[index].addr);
      foreach (req_seen[position]) begin
        bfa_coh_req_t message = req_seen[position].message;
        if (message.kind != CohAcquireUnique || !message.evict_valid || message.evict_line != line)
          continue;
        bfa_report::check(message.evict_dirty == cases[index].dirty, $sformatf(
                          "%s: line %010h evicted %s, expected %s",
                          cases[index].name,
                          line,
                          choose(
                              message.evict_dirty, "dirty", "clean"
                          ),
                          choose(
                              cases[index].dirty, "dirty", "clean"
                          )
                          ));
        reach({"evicted: ", cases[index].name});
        break;
      end
    end
  endtask
endclass

// A page attribute flips while each port sends a write or atomic to its own owned line of that
// page, the data completing from a few cycles before the flip to 20 cycles after it. Every
// operation stamped more than 4 cycles after the flip must follow the new attribute.
class bfa_page_flip_edge extends bfa_spec_test;
  int rounds = 48;

  function new();
    min_checks = 500;
    required_cases = '{"flip to write-through", "flip to write-back"};
  endfunction

  function bfa_axi_txn edge_op(bit [AddrWidth-1:0] line_addr);
    bfa_axi_txn txn;
    bit [2:0] size = 3'($urandom_range(3));
    int offset = int'($urandom_range(63)) >> size << size;
    case ($urandom_range(
        3
    ))
      0:
      txn = bfa_spec_shapes::make(
          1,
          line_addr + AddrWidth'(offset),
          0,
          size,
          BurstIncr,
          {
            AtopStore, 1'($urandom), 3'($urandom_range(7, 4))
          }
      );
      1:
      txn = bfa_spec_shapes::make(
          1,
          line_addr + AddrWidth'(offset),
          0,
          size,
          BurstIncr,
          {
            AtopLoad, 1'($urandom), 3'($urandom)
          }
      );
      2:
      txn = bfa_spec_shapes::make(1, line_addr + AddrWidth'(offset), 0, size, BurstIncr, AtopSwap);
      default: begin
        txn = bfa_spec_shapes::make(1, line_addr + AddrWidth'(16 * $urandom_range(3)), 0, 3'd4,
                                    BurstIncr);
        txn.wstrb[0] = '1;
      end
    endcase
    txn.addr_delay = 0;
    txn.data_delay[0] = 0;
    txn.lock = 0;
    return txn;
  endfunction

  bit stop_misses;

  // Misses to fresh lines keep the issue stage busy with victim reads, fills and replays, which
  // all go ahead of a hit waiting in K
  task automatic miss_stream(int port);
    running++;
    fork
      begin
        int index = 0;
        while (!stop_misses) begin
          bit [AddrWidth-1:0] addr = atomic_address(
              4096 * (32 + 8 * port + (index / 64) % 8) + 64 * (index % 64)
          );
          bfa_axi_txn txn;
          if (index % 3 == 0) txn = bfa_spec_shapes::make(1, addr, 0, 3'd4, BurstIncr);
          else txn = bfa_spec_shapes::make(0, addr, 0, 3'd4, BurstIncr);
          txn.addr_delay = 0;
          foreach (txn.data_delay[beat]) txn.data_delay[beat] = 0;
          issue(port, txn, 4);
          index++;
        end
        running--;
      end
    join_none
  endtask

  virtual task scenario(bfa_env env);
    int page = 3;
    bit [AddrWidth-1:0] lines[4];
    void'($value$plusargs("count=%d", rounds));
    if (!$test$plusargs("quiet_issue")) foreach (lines[port]) miss_stream(port);
    env.set_backpressure(100, 0);
    foreach (env.axi[port]) env.axi[port].w_after_aw_percent = 0;
    env.home.latency = 10;
    foreach (lines[port]) begin
      lines[port] = atomic_address(4096 * page + 64 * (5 * port + 1));
      env.axi[port].write(lines[port], '{bfa_traffic::random_beat()}, resp_unused);
    end
    for (int round = 0; round < rounds; round++) begin
      bit through = (round % 2 == 0);
      int skew = (round / 2) % 24;
      bfa_axi_txn txns[$];
      fork
        env.set_page_mode(page, through);
        begin
          env.wait_cycles(skew);
          foreach (lines[port]) begin
            bfa_axi_txn txn = edge_op(lines[port]);
            env.axi[port].send(txn);
            txns.push_back(txn);
          end
        end
      join
      wait_txns(txns);
      env.wait_cycles(8);
      reach(choose(through, "flip to write-through", "flip to write-back"));
    end
    stop_misses = 1;
  endtask

  bit [1:0] resp_unused;
endclass

class bfa_spec_tests;
  static function bfa_test create(string name);
    case (name)
      "top_refused_access": begin
        bfa_refused_access test = new();
        return test;
      end
      "top_long_bursts": begin
        bfa_long_bursts test = new();
        return test;
      end
      "top_id_order": begin
        bfa_id_order test = new();
        return test;
      end
      "top_page_flip": begin
        bfa_page_flip test = new();
        return test;
      end
      "top_word_storm": begin
        bfa_word_storm test = new();
        return test;
      end
      "top_protocol_errors": begin
        bfa_protocol_errors test = new();
        return test;
      end
      "top_page_flip_edge": begin
        bfa_page_flip_edge test = new();
        return test;
      end
      "top_dirty_evictions": begin
        bfa_dirty_evictions test = new();
        return test;
      end
      "top_stalled_port": begin
        bfa_stalled_port test = new();
        return test;
      end
      "top_all_pressure": begin
        bfa_all_pressure test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
