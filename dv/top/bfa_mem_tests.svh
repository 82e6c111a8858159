virtual class bfa_test;
  int unsigned min_checks = 1;
  pure virtual task run(bfa_env env);
endclass

// Weighted random traffic for the memory side
class bfa_traffic;
  bfa_cfg_t cfg = BfaDefaultCfg;
  bfa_mem_model model;
  line_addr_t hot_lines[$];
  line_addr_t cold_lines[$];
  int hot_percent = 80;

  // Weights of the kinds of transaction
  int read_weight = 25;
  int write_weight = 25;
  int store_weight = 12;
  int load_weight = 12;
  int swap_weight = 6;
  int compare_weight = 12;
  int refused_weight = 3;
  int gap_max = 2;
  int exclusive_percent = 5;
  bit wide_upper_compare = 1;  // 32-byte AtomicCompare at the upper half (WRAP)

  function new(bfa_mem_model memory_model, int hot, int cold, int first_page = 0);
    model = memory_model;
    void'($value$plusargs("compare_weight=%d", compare_weight));
    void'($value$plusargs("refused_weight=%d", refused_weight));
    if ($test$plusargs("no_wide_upper_compare")) wide_upper_compare = 0;
    for (int index = 0; index < hot; index++)
      hot_lines.push_back(line_at(first_page + index % 3, index));
    for (int index = 0; index < cold; index++)
      cold_lines.push_back(line_at(first_page + 8 + index / 64, index % 64));
  endfunction

  function line_addr_t line_at(int page, int line_in_page);
    bit [AddrWidth-1:0] addr = cfg.atomic_base + AddrWidth'(page * 4096 + line_in_page * 64);
    return addr[AddrWidth-1:LineOffsetWidth];
  endfunction

  function bit [AddrWidth-1:0] pick_line_address();
    line_addr_t line;
    if (cold_lines.size() == 0 || $urandom_range(99) < hot_percent)
      line = hot_lines[$urandom_range(hot_lines.size()-1)];
    else line = cold_lines[$urandom_range(cold_lines.size()-1)];
    return {line, 6'b0};
  endfunction

  static function beat_data_t random_beat();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function beat_strb_t random_strobe();
    case ($urandom_range(
        9
    ))
      0: return '0;
      1, 2, 3: return beat_strb_t'($urandom);
      default: return '1;
    endcase
  endfunction

  // The word the model expects now, a likely compare value
  function beat_data_t current_word(bit [AddrWidth-1:0] addr);
    line_addr_t line = addr[AddrWidth-1:LineOffsetWidth];
    line_data_t data;
    if (model.lines.exists(line)) data = model.lines[line].universes[0].tail;
    else data = model.home.peek(line);
    return data[addr[5:4]*128+:128];
  endfunction

  function int pick_kind();
    int total = read_weight + write_weight + store_weight + load_weight + swap_weight + compare_weight + refused_weight;
    int draw = $urandom_range(total - 1);
    int weights[7] = '{
        read_weight,
        write_weight,
        store_weight,
        load_weight,
        swap_weight,
        compare_weight,
        refused_weight
    };
    foreach (weights[kind]) begin
      if (draw < weights[kind]) return kind;
      draw -= weights[kind];
    end
    return 0;
  endfunction

  function void delays(bfa_axi_txn txn);
    txn.addr_delay = gap_max == 0 ? 0 : $urandom_range(gap_max);
    txn.data_delay.delete();
    for (int beat = 0; beat < txn.beats(); beat++)
    txn.data_delay.push_back(gap_max == 0 ? 0 : $urandom_range(gap_max));
  endfunction

  // A plain burst that stays inside its 4 KB page
  function void plain_shape(bfa_axi_txn txn, bit [AddrWidth-1:0] line_addr);
    int bytes;
    int beats;
    txn.size = 3'($urandom_range(4));
    bytes = 1 << txn.size;
    case ($urandom_range(
        5
    ))
      0: begin
        int offset = int'($urandom_range(63)) / bytes * bytes;
        txn.burst = BurstWrap;
        beats = 2 << $urandom_range(3);
        txn.addr = line_addr + AddrWidth'(offset);
      end
      1: begin
        txn.burst = BurstFixed;
        beats = $urandom_range(4, 1);
        txn.addr = line_addr + AddrWidth'($urandom_range(63));
      end
      default: begin
        int room;
        txn.burst = BurstIncr;
        txn.addr = line_addr + AddrWidth'($urandom_range(63));
        room = (4096 - int'(txn.addr % 4096) + bytes - 1) / bytes;
        beats = $urandom_range(4, 1);
        if ($urandom_range(9) == 0) beats = $urandom_range(16, 1);
        if (beats > room) beats = room;
      end
    endcase
    txn.len = 8'(beats - 1);
  endfunction

  function bfa_axi_txn next();
    bfa_axi_txn txn = new();
    bit [AddrWidth-1:0] line_addr = pick_line_address();
    int kind = pick_kind();
    txn.lock = ($urandom_range(99) < exclusive_percent);
    case (kind)
      0: plain_shape(txn, line_addr);
      1: begin
        txn.write = 1;
        plain_shape(txn, line_addr);
        for (int beat = 0; beat < txn.beats(); beat++) begin
          txn.wdata.push_back(random_beat());
          txn.wstrb.push_back(random_strobe());
        end
      end
      2, 3, 4: begin
        int offset;
        txn.write = 1;
        txn.size = 3'($urandom_range(3));
        offset = int'($urandom_range(63)) >> txn.size << txn.size;
        txn.addr = line_addr + AddrWidth'(offset);
        if (kind == 4) txn.atop = AtopSwap;
        else txn.atop = {(kind == 2) ? AtopStore : AtopLoad, 1'($urandom), 3'($urandom)};
        txn.wdata.push_back(random_beat());
      end
      5: compare_shape(txn, line_addr);
      default: refused_shape(txn, line_addr);
    endcase
    delays(txn);
    return txn;
  endfunction

  function void compare_shape(bfa_axi_txn txn, bit [AddrWidth-1:0] line_addr);
    int total;
    bit upper = 1'($urandom);
    bit match = ($urandom_range(99) < 60);
    txn.write = 1;
    txn.atop = AtopCompare;
    total = 2 << $urandom_range(4);
    if (total == 32) begin
      beat_data_t current;
      if (!wide_upper_compare) upper = 0;
      txn.size  = 4;
      txn.len   = 1;
      txn.addr  = line_addr + AddrWidth'($urandom_range(1) * 32 + (upper ? 16 : 0));
      current   = current_word(txn.addr);
      txn.burst = upper ? BurstWrap : BurstIncr;
      txn.wdata.push_back(match ? current : random_beat());
      txn.wdata.push_back(random_beat());
    end else begin
      beat_data_t beat = random_beat();
      beat_data_t current;
      int place;
      int offset;
      txn.size = 3'($clog2(total));
      txn.len = 0;
      place = int'($urandom_range(63)) / total * total + (upper ? total / 2 : 0);
      txn.addr = line_addr + AddrWidth'(place);
      txn.burst = upper ? BurstWrap : BurstIncr;
      current = current_word(txn.addr);
      offset = int'(txn.addr[3:0]);
      if (match)
        for (int index = 0; index < total / 2; index++)
        beat[(offset+index)*8+:8] = current[(offset+index)*8+:8];
      txn.wdata.push_back(beat);
    end
  endfunction

  // Unmapped addresses, malformed atomics and refused sync aperture accesses
  function void refused_shape(bfa_axi_txn txn, bit [AddrWidth-1:0] line_addr);
    case ($urandom_range(
        5
    ))
      0: begin
        plain_shape(txn, 44'h000_2000_0000 + AddrWidth'(line_addr[11:0]));
        txn.write = 1'($urandom);
        if (txn.write)
          for (int beat = 0; beat < txn.beats(); beat++) txn.wdata.push_back(random_beat());
      end
      1: begin
        txn.write = 1;
        txn.atop  = {AtopLoad, 1'b0, 3'($urandom)};
        txn.size  = 3'd2;
        txn.addr  = line_addr + 1;
        txn.wdata.push_back(random_beat());
      end
      2: begin
        txn.write = 1;
        txn.atop  = AtopSwap;
        txn.size  = 3'd4;
        txn.addr  = line_addr;
        txn.wdata.push_back(random_beat());
      end
      3: begin
        txn.write = 1;
        txn.atop  = AtopCompare;
        txn.size  = 3'd2;
        txn.addr  = line_addr + 4;
        txn.burst = BurstIncr;
        txn.wdata.push_back(random_beat());
      end
      4: begin
        txn.addr = cfg.sync_base + AddrWidth'(16 * $urandom_range(255));
        txn.len  = 8'($urandom_range(3, 1));
        txn.size = 3'd4;
      end
      default: begin
        txn.write = 1;
        txn.addr  = cfg.sync_base + AddrWidth'(16 * $urandom_range(255));
        txn.size  = 3'd4;
        txn.wdata.push_back(random_beat());
        txn.wstrb.push_back(16'h00FF);
      end
    endcase
  endfunction
endclass

// Base of the memory tests
class bfa_mem_test extends bfa_test;
  bfa_cfg_t cfg = BfaDefaultCfg;

  function bit [AddrWidth-1:0] atomic_address(int offset);
    return cfg.atomic_base + AddrWidth'(offset);
  endfunction

  static function beat_data_t bytes_at(int lane, bit [7:0] values[$]);
    beat_data_t beat = '0;
    foreach (values[index]) beat[(lane+index)*8+:8] = values[index];
    return beat;
  endfunction

  static function bit [127:0] lanes_of(beat_data_t beat, int lane, int bytes);
    bit [127:0] value = '0;
    for (int index = 0; index < bytes; index++) value[index*8+:8] = beat[(lane+index)*8+:8];
    return value;
  endfunction

  // Keeps `depth` transactions in flight on one port
  task automatic random_port(bfa_env env, int port, bfa_traffic traffic, int count, int depth);
    bfa_axi_manager manager = env.axi[port];
    for (int index = 0; index < count; index++) begin
      bfa_axi_txn txn = traffic.next();
      while (manager.outstanding() >= depth) @(posedge manager.vif.clk);
      manager.send(txn);
    end
  endtask

  virtual task run(bfa_env env);
  endtask
endclass

class bfa_mem_smoke extends bfa_mem_test;
  function new();
    min_checks = 20;
  endfunction

  virtual task run(bfa_env env);
    bfa_axi_manager manager = env.axi[0];
    beat_data_t data[$];
    bit [1:0] resp;
    bit [1:0] responses[$];
    beat_data_t rdata;
    bit [AddrWidth-1:0] addr = atomic_address('h100);

    // Whole line written and read back
    for (int beat = 0; beat < 4; beat++) data.push_back(bfa_traffic::random_beat());
    manager.write(addr, data, resp);
    bfa_report::check(resp == RespOkay, "smoke: line write not OKAY");
    manager.read(addr, data, responses, 4);

    // Each atomic type once
    manager.atomic({AtopStore, 1'b0, AtomicAdd}, addr, 3'd3, '{bfa_traffic::random_beat()}, resp,
                   rdata);
    manager.atomic({AtopLoad, 1'b0, AtomicEor}, addr + 8, 3'd2, '{bfa_traffic::random_beat()}, resp,
                   rdata);
    manager.atomic(AtopSwap, addr + 16, 3'd3, '{bfa_traffic::random_beat()}, resp, rdata);
    manager.atomic(AtopCompare, addr + 32, 3'd4,
                   '{bfa_traffic::random_beat(), bfa_traffic::random_beat()}, resp, rdata);

    // Narrow and unaligned reads of the result
    manager.read(addr + 3, data, responses, 3, 3'd1);
    manager.read(addr + 'h38, data, responses, 4, 3'd3, BurstWrap);
    env.finish();
  endtask
endclass

class bfa_mem_random extends bfa_mem_test;
  int count = 600;

  function new();
    min_checks = 2000;
  endfunction

  virtual task run(bfa_env env);
    bfa_traffic traffic[4];
    int ports = 4;
    int depth = 8;
    int ready = 75;
    int gap = 2;
    void'($value$plusargs("count=%d", count));
    void'($value$plusargs("ports=%d", ports));
    void'($value$plusargs("depth=%d", depth));
    void'($value$plusargs("ready=%d", ready));
    void'($value$plusargs("gap=%d", gap));
    env.set_backpressure(ready, gap);
    env.home.latency = 30;
    env.home.req_ready_percent = 70;
    env.home.ack_ready_percent = 70;
    env.home.rsp_gap_max = 3;
    env.home.snoop_per_mille = 20;
    env.home.change_per_mille = 4;
    void'($value$plusargs("snoops=%d", env.home.snoop_per_mille));
    void'($value$plusargs("changes=%d", env.home.change_per_mille));
    for (int port = 0; port < 4; port++) begin
      traffic[port] = new(env.model, 12, 120);
      traffic[port].hot_lines = traffic[0].hot_lines;
      traffic[port].cold_lines = traffic[0].cold_lines;
      traffic[port].gap_max = gap;
    end
    // Hot pages 0 and 2 write through, page 1 turns write-through half way
    if (!$test$plusargs("write_back")) begin
      env.set_page_mode(0, 1);
      env.set_page_mode(2, 1);
    end
    fork
      env.poll_errors();
    join_none
    fork
      begin
        env.wait_cycles(count * 2);
        if (!$test$plusargs("write_back")) env.set_page_mode(1, 1);
      end
      if (ports > 0) random_port(env, 0, traffic[0], count, depth);
      if (ports > 1) random_port(env, 1, traffic[1], count, depth);
      if (ports > 2) random_port(env, 2, traffic[2], count, depth);
      if (ports > 3) random_port(env, 3, traffic[3], count, depth);
    join
    env.polling = 0;
    env.finish();
  endtask
endclass

class bfa_mem_atomics extends bfa_mem_test;
  function new();
    min_checks = 3000;
  endfunction

  // Plain write of `values` from `addr` on, with strobes on those bytes only
  task automatic poke(bfa_env env, bit [AddrWidth-1:0] addr, bit [7:0] values[$]);
    bit [1:0] resp;
    beat_data_t data = bytes_at(int'(addr[3:0]), values);
    beat_strb_t strb = '0;
    foreach (values[index]) strb[int'(addr[3:0])+index] = 1'b1;
    env.axi[0].write({addr[AddrWidth-1:4], 4'b0}, '{data}, resp, '{strb});
  endtask

  task automatic peek_bytes(bfa_env env, bit [AddrWidth-1:0] addr, int bytes,
                            output bit [127:0] value);
    beat_data_t data[$];
    bit [1:0] responses[$];
    env.axi[1].read({addr[AddrWidth-1:4], 4'b0}, data, responses);
    value = lanes_of(data[0], int'(addr[3:0]), bytes);
  endtask

  static function bit [127:0] pack(bit [7:0] values[$]);
    bit [127:0] value = '0;
    foreach (values[index]) value[index*8+:8] = values[index];
    return value;
  endfunction

  // One row of the specification's table of worked examples. `wdata` lists the W bytes
  // in address order from lane `lane`.
  task automatic example(bfa_env env, string name, bit [5:0] atop, int offset, bit [2:0] size,
                         bit [1:0] burst, int lane, bit [7:0] wdata[$], int target,
                         bit [7:0] prior[$], bit [7:0] after[$], bit [7:0] returned[$]);
    bit [AddrWidth-1:0] addr = atomic_address(offset);
    bit [AddrWidth-1:0] target_addr = atomic_address(target);
    bfa_axi_txn txn;
    bit [127:0] value;
    poke(env, target_addr, prior);
    txn = env.axi[0].make_atomic(atop, addr, size, '{bytes_at(lane, wdata)}, burst);
    env.axi[0].run(txn);
    bfa_report::check(txn.bresp == RespOkay, $sformatf("%s: BRESP %0d", name, txn.bresp));
    if (returned.size() != 0)
      bfa_report::check(txn.rdata.size() == 1 && lanes_of(txn.rdata[0], target % 16, returned.size()
                        ) == pack(returned), $sformatf(
                        "%s: returned %032h", name, txn.rdata.size() != 0 ? txn.rdata[0] : '0));
    peek_bytes(env, target_addr, after.size(), value);
    bfa_report::check(value == pack(after), $sformatf(
                      "%s: memory holds %0h, expected %0h", name, value, pack(after)));
  endtask

  task automatic worked_examples(bfa_env env);
    bit [7:0] none[$];
    beat_data_t compare_value = bfa_traffic::random_beat();
    beat_data_t swap_value = bfa_traffic::random_beat();
    bfa_axi_txn txn;
    bit [127:0] value;
    bit [1:0] resp;

    example(env, "ADD little endian", 6'h20, 'h104, 3'd2, BurstIncr, 4,
            '{8'h01, 8'h00, 8'h00, 8'h00}, 'h104, '{8'hFF, 8'hFF, 8'hFF, 8'h7F},
            '{8'h00, 8'h00, 8'h00, 8'h80}, '{8'hFF, 8'hFF, 8'hFF, 8'h7F});
    example(env, "ADD big endian", 6'h28, 'h104, 3'd2, BurstIncr, 4, '{8'h00, 8'h00, 8'h00, 8'h01},
            'h104, '{8'h00, 8'h00, 8'h00, 8'hFF}, '{8'h00, 8'h00, 8'h01, 8'h00},
            '{8'h00, 8'h00, 8'h00, 8'hFF});
    example(env, "SMAX store", 6'h14, 'h102, 3'd1, BurstIncr, 2, '{8'h01, 8'h00}, 'h102,
            '{8'h00, 8'h80}, '{8'h01, 8'h00}, none);
    example(env, "UMAX store", 6'h16, 'h102, 3'd1, BurstIncr, 2, '{8'h01, 8'h00}, 'h102,
            '{8'h00, 8'h80}, '{8'h00, 8'h80}, none);
    example(env, "SMIN big endian", 6'h2D, 'h108, 3'd3, BurstIncr, 8,
            '{8'hFF, 8'hFF, 8'hFF, 8'hFF, 8'hFF, 8'hFF, 8'hFF, 8'hFE}, 'h108,
            '{8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h05},
            '{8'hFF, 8'hFF, 8'hFF, 8'hFF, 8'hFF, 8'hFF, 8'hFF, 8'hFE},
            '{8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h05});
    example(env, "CLR", 6'h21, 'h101, 3'd0, BurstIncr, 1, '{8'h30}, 'h101, '{8'hF0}, '{8'hC0},
            '{8'hF0});
    example(env, "EOR with the big-endian bit", 6'h1A, 'h100, 3'd1, BurstIncr, 0, '{8'hFF, 8'h00},
            'h100, '{8'h0F, 8'hF0}, '{8'hF0, 8'hF0}, none);
    example(env, "SET", 6'h23, 'h100, 3'd2, BurstIncr, 0, '{8'h00, 8'h00, 8'h00, 8'h80}, 'h100,
            '{8'h01, 8'h00, 8'h00, 8'h00}, '{8'h01, 8'h00, 8'h00, 8'h80},
            '{8'h01, 8'h00, 8'h00, 8'h00});
    example(env, "Swap", 6'h30, 'h100, 3'd3, BurstIncr, 0,
            '{8'hA1, 8'hA2, 8'hA3, 8'hA4, 8'hA5, 8'hA6, 8'hA7, 8'hA8}, 'h100,
            '{8'h11, 8'h22, 8'h33, 8'h44, 8'h55, 8'h66, 8'h77, 8'h88},
            '{8'hA1, 8'hA2, 8'hA3, 8'hA4, 8'hA5, 8'hA6, 8'hA7, 8'hA8},
            '{8'h11, 8'h22, 8'h33, 8'h44, 8'h55, 8'h66, 8'h77, 8'h88});
    example(env, "Compare of 1 byte, upper half", 6'h31, 'h101, 3'd1, BurstWrap, 0, '{8'h5A, 8'h77},
            'h101, '{8'h77}, '{8'h5A}, '{8'h77});
    example(env, "Compare of 2 bytes, no match", 6'h31, 'h104, 3'd2, BurstIncr, 4,
            '{8'h35, 8'h12, 8'h00, 8'h00}, 'h104, '{8'h34, 8'h12}, '{8'h34, 8'h12},
            '{8'h34, 8'h12});
    example(env, "Compare of 4 bytes, upper half", 6'h31, 'h10C, 3'd3, BurstWrap, 8,
            '{8'h01, 8'h02, 8'h03, 8'h04, 8'hAA, 8'hBB, 8'hCC, 8'hDD}, 'h10C,
            '{8'hAA, 8'hBB, 8'hCC, 8'hDD}, '{8'h01, 8'h02, 8'h03, 8'h04},
            '{8'hAA, 8'hBB, 8'hCC, 8'hDD});

    // 32-byte compares: lower half matching, upper half off by one byte, upper half matching
    for (int placement = 0; placement < 3; placement++) begin
      bit upper = (placement != 0);
      bit match = (placement != 1);
      bit [AddrWidth-1:0] addr = atomic_address(upper ? 'h110 : 'h100);
      beat_data_t memory_value = compare_value;
      int flipped = $urandom_range(15);
      if (!match) memory_value[8*flipped+:8] ^= 8'h01;
      env.axi[0].write(addr, '{memory_value}, resp);
      txn = env.axi[0].make_atomic(AtopCompare, addr, 3'd4, '{compare_value, swap_value},
                                   upper ? BurstWrap : BurstIncr);
      env.axi[0].run(txn);
      bfa_report::check(txn.rdata.size() == 1 && txn.rdata[0] == memory_value, $sformatf(
                        "32-byte compare at %011h returned %032h, memory held %032h",
                        addr,
                        txn.rdata.size() != 0 ? txn.rdata[0] : '0,
                        memory_value
                        ));
      peek_bytes(env, addr, 16, value);
      bfa_report::check(value == (match ? swap_value : memory_value), $sformatf(
                        "32-byte compare at %011h (%s half, %s) left %032h",
                        addr,
                        upper ? "upper" : "lower",
                        match ? "match" : "no match",
                        value
                        ));
    end
  endtask

  // Every operation, size, byte order and offset, checked against the model
  task automatic sweep(bfa_env env);
    bfa_traffic traffic = new(env.model, 4, 0);
    bfa_axi_txn txns[$];
    int port = 0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int op = 0; op < 8; op++) begin
        for (int big_endian = 0; big_endian < 2; big_endian++) begin
          for (int size = 0; size < 4; size++) begin
            for (int offset = 0; offset < 16; offset += (1 << size)) begin
              bfa_axi_txn txn;
              bit [5:0] atop;
              bit [AddrWidth-1:0] addr = atomic_address(
                  'h2000 + 64 * ((op * 2 + big_endian) % 4) + 16 * size + offset
              );
              beat_data_t operand = bfa_traffic::random_beat();
              if (kind == 2 && (op != 0 || big_endian != 0)) continue;
              atop = (kind == 2) ? AtopSwap : {kind == 0 ? AtopStore : AtopLoad, 1'(big_endian), 3'(op)};
              operand = special_values(operand, offset, 1 << size);
              txn = env.axi[port].make_atomic(atop, addr, 3'(size), '{operand});
              while (env.axi[port].outstanding() >= 4) @(posedge env.unit.clk);
              env.axi[port].send(txn);
              txns.push_back(txn);
              port = (port + 1) % 4;
              if ($urandom_range(3) == 0) refresh(env, port, addr);
            end
          end
        end
      end
    end

    // Compares of every size in both halves, matching or not
    for (int total = 2; total <= 32; total *= 2) begin
      for (int place = 0; place < 64; place += total / 2) begin
        for (int match = 0; match < 2; match++) begin
          bfa_axi_txn txn = new();
          bit upper = (place % total) != 0;
          bit [AddrWidth-1:0] line_addr = atomic_address('h2400 + 64 * (total % 5));
          txn.write = 1;
          txn.atop  = AtopCompare;
          if (total == 32) begin
            beat_data_t current;
            int word_offset = place / 16 * 16;
            txn.addr = line_addr + AddrWidth'(word_offset);
            txn.size = 3'd4;
            txn.len = 1;
            current = traffic.current_word(txn.addr);
            txn.burst = txn.addr[4] ? BurstWrap : BurstIncr;
            txn.wdata = txn.addr[4] ?
            '{bfa_traffic::random_beat(), match == 1 ? current : bfa_traffic::random_beat()}
            :
            '{match == 1 ? current : bfa_traffic::random_beat(), bfa_traffic::random_beat()};
            if (place % 16 != 0) continue;
          end else begin
            beat_data_t beat = bfa_traffic::random_beat();
            beat_data_t current;
            txn.addr  = line_addr + AddrWidth'(place);
            txn.size  = 3'($clog2(total));
            txn.burst = upper ? BurstWrap : BurstIncr;
            current   = traffic.current_word(txn.addr);
            if (match == 1)
              for (int index = 0; index < total / 2; index++)
              beat[(int'(txn.addr[3:0])+index)*8+:8] = current[(int'(txn.addr[3:0])+index)*8+:8];
            txn.wdata.push_back(beat);
          end
          env.axi[0].run(txn);
          txns.push_back(txn);
        end
      end
    end
    foreach (txns[index]) env.axi[txns[index].port].wait_done(txns[index]);
  endtask

  // Operands at the edges of the signed and unsigned ranges
  static function beat_data_t special_values(beat_data_t operand, int offset, int bytes);
    beat_data_t value = operand;
    int pick = $urandom_range(7);
    for (int index = 0; index < bytes; index++) begin
      bit [7:0] fill;
      case (pick)
        0: fill = 8'h00;
        1: fill = 8'hFF;
        2: fill = (index == bytes - 1) ? 8'h80 : 8'h00;
        3: fill = (index == bytes - 1) ? 8'h7F : 8'hFF;
        4: fill = (index == 0) ? 8'h01 : 8'h00;
        default: fill = value[(offset+index)*8+:8];
      endcase
      value[(offset+index)*8+:8] = fill;
    end
    return value;
  endfunction

  // Rewrites the word with edge values now and then, so the memory side sees them too
  task automatic refresh(bfa_env env, int port, bit [AddrWidth-1:0] addr);
    bfa_axi_txn txn;
    beat_data_t data = special_values(bfa_traffic::random_beat(), 0, 8);
    data = special_values(data, 8, 8);
    txn  = env.axi[port].make_write({addr[AddrWidth-1:4], 4'b0}, '{data});
    env.axi[port].send(txn);
  endtask

  // A 32-byte AtomicCompare at the upper half of its container (WRAP) meets a plain write to
  // the same line.
  // The skew between their data-complete cycles runs from -3 to 3 on either pair of ports.
  task automatic compare_meets_write(bfa_env env);
    bfa_traffic traffic = new(env.model, 1, 0);
    for (int round = 0; round < 56; round++) begin
      int skew = round % 7 - 3;
      int compare_port = (round / 7) % 4;
      int write_port = (compare_port + 1 + round / 28) % 4;
      bit same_word = (round % 2 == 0);
      bit [AddrWidth-1:0] line_addr = atomic_address('h3000 + 64 * (round % 3));
      bit [AddrWidth-1:0] compare_addr = line_addr + 16;
      bfa_axi_txn compare;
      bfa_axi_txn write;
      beat_data_t current = traffic.current_word(compare_addr);
      compare = env.axi[compare_port].make_atomic(
          AtopCompare, compare_addr, 3'd4, '{current, bfa_traffic::random_beat()}, BurstWrap);
      write = env.axi[write_port].make_write(same_word ? compare_addr : line_addr + 32,
                                             '{bfa_traffic::random_beat()}, '{16'hFFFF});
      compare.data_delay = '{0, skew > 0 ? skew : 0};
      write.data_delay = '{skew < 0 ? -skew : 0};
      env.axi[compare_port].send(compare);
      env.axi[write_port].send(write);
      env.axi[compare_port].wait_done(compare);
      env.axi[write_port].wait_done(write);
      env.wait_cycles($urandom_range(3));
    end
  endtask

  virtual task run(bfa_env env);
    env.set_backpressure(100, 0);
    foreach (env.axi[port]) env.axi[port].w_after_aw_percent = 0;
    worked_examples(env);
    sweep(env);
    env.set_backpressure(80, 1);
    compare_meets_write(env);
    env.finish();
  endtask
endclass

class bfa_mem_reset extends bfa_mem_test;
  bit stop;

  function new();
    min_checks = 2000;
  endfunction

  task automatic traffic_port(bfa_env env, int port, bfa_traffic traffic);
    bfa_axi_manager manager = env.axi[port];
    while (!stop) begin
      bfa_axi_txn txn = traffic.next();
      while (manager.outstanding() >= 8 && !stop) @(posedge manager.vif.clk);
      if (!stop) manager.send(txn);
    end
  endtask

  // One access per port, held during reset and presented in the first cycle after it
  function bfa_axi_txn first_access(bfa_env env, int port, int round);
    bit [AddrWidth-1:0] addr = atomic_address('h5000 + 64 * port + 16 * (round % 4));
    bfa_axi_txn txn;
    case ((port + round) % 3)
      0: txn = env.axi[port].make_write(addr, '{bfa_traffic::random_beat()});
      1: txn = env.axi[port].make_read(addr, 2);
      default:
      txn = env.axi[port].make_atomic({AtopLoad, 1'b0, AtomicAdd}, addr, 3'd3,
                                      '{bfa_traffic::random_beat()});
    endcase
    txn.data_delay = '{0};
    return txn;
  endfunction

  virtual task run(bfa_env env);
    bfa_traffic traffic = new(env.model, 10, 80);
    env.set_backpressure(80, 2);
    env.home.latency = 25;
    env.home.snoop_per_mille = 20;
    env.home.change_per_mille = 3;
    fork
      env.poll_errors(120);
    join_none
    for (int round = 0; round < 4; round++) begin
      bfa_axi_txn first[4];
      stop = 0;
      fork
        traffic_port(env, 0, traffic);
        traffic_port(env, 1, traffic);
        traffic_port(env, 2, traffic);
        traffic_port(env, 3, traffic);
        begin
          env.wait_cycles($urandom_range(900, 300));
          stop = 1;
        end
      join

      // Reset while transactions are in flight
      env.assert_reset();
      foreach (first[port]) begin
        first[port] = first_access(env, port, round);
        void'(env.axi[port].try_issue(first[port]));
      end
      env.release_reset($urandom_range(6, 1));
      foreach (first[port]) begin
        env.axi[port].wait_done(first[port]);
        bfa_report::check(env.taken_after_reset(first[port].addr_cycle), $sformatf(
                          "%s: address taken in cycle %0d, expected the second after reset (first %0d)",
                          first[port].describe(),
                          first[port].addr_cycle,
                          env.first_cycle
                          ));
      end
    end
    env.polling = 0;
    env.finish();
  endtask
endclass

class bfa_mem_snoop_race extends bfa_mem_test;
  int next_line;
  bit shared_write_only;

  function new(bit shared_write = 0);
    shared_write_only = shared_write;
    min_checks = 500;
  endfunction

  // A line that no earlier round touched, so its first access is a primary miss
  function bit [AddrWidth-1:0] fresh_line();
    next_line++;
    return atomic_address('h8_0000 + 64 * next_line);
  endfunction

  // An operation that always changes the word it hits
  function bfa_axi_txn changing_op(bfa_env env, int port, bit [AddrWidth-1:0] line_addr, int index);
    int offset = 16 * (index % 4) + 8 * ((index / 4) % 2);
    bit [AddrWidth-1:0] addr = line_addr + AddrWidth'(offset);
    beat_data_t operand = '0;
    operand[(int'(addr[3:0]))*8+:8] = 8'(index + 1);
    case (index % 3)
      0: return env.axi[port].make_atomic({AtopStore, 1'b0, AtomicAdd}, addr, 3'd3, '{operand});
      1: return env.axi[port].make_atomic({AtopLoad, 1'b0, AtomicEor}, addr, 3'd2, '{operand});
      default:
      return env.axi[port].make_write({addr[AddrWidth-1:4], 4'b0}, '{bfa_traffic::random_beat()});
    endcase
  endfunction

  task automatic wait_all(bfa_env env, bfa_axi_txn txns[$]);
    foreach (txns[index]) env.axi[txns[index].port].wait_done(txns[index]);
  endtask

  // A snoop lands between two secondary operations of one miss
  task automatic between_secondaries(bfa_env env, int round);
    bit [AddrWidth-1:0] line_addr = fresh_line();
    line_addr_t line = line_addr[AddrWidth-1:LineOffsetWidth];
    line_data_t initial_data = env.home.peek(line);
    bfa_home_snoop snoop;
    bfa_axi_txn txns[$];
    int count = 2 + round % 7;
    snoop = env.home.snoop_after_comp_ack(line, (round % 2 == 1) ? SnpShared : SnpInvalidate,
                                          (round / 2) % 3);
    for (int index = 0; index < count; index++) begin
      bfa_axi_txn txn = changing_op(env, index % 4, line_addr, index);
      env.axi[index%4].send(txn);
      txns.push_back(txn);
    end
    wait_all(env, txns);
    while (!env.home.snoop_done(snoop)) @(posedge env.unit.clk);
    bfa_report::check(snoop.answer inside {AckRspIData, AckRspSData}, $sformatf(
                      "round %0d: snoop after COMP_ACK answered %s", round, snoop.answer.name()));
    bfa_report::check(
        env.home.peek(line) != initial_data, $sformatf(
        "round %0d: the snoop was answered before any operation of the ownership", round));
  endtask

  // A snoop to a line whose acquire still waits in req is answered RSP_I
  task automatic acquire_waiting(bfa_env env, int round);
    bit [AddrWidth-1:0] line_addr = fresh_line();
    line_addr_t line = line_addr[AddrWidth-1:LineOffsetWidth];
    bfa_home_snoop snoop;
    bfa_axi_txn txns[$];
    env.home.req_ready_percent = 0;
    for (int index = 0; index < 3; index++) begin
      bfa_axi_txn txn = changing_op(env, index, line_addr, index + round);
      env.axi[index].send(txn);
      txns.push_back(txn);
    end
    while (!env.unit.clk || !env.home.vif.req_valid) @(posedge env.unit.clk);
    snoop = env.home.request_snoop(line, (round % 2 == 1) ? SnpShared : SnpInvalidate);
    while (!env.home.snoop_done(snoop)) @(posedge env.unit.clk);
    bfa_report::check(
        snoop.answer == AckRspI, $sformatf(
        "round %0d: snoop of a line whose acquire waits answered %s", round, snoop.answer.name()));
    env.home.req_ready_percent = 100;
    wait_all(env, txns);
  endtask

  // SNP_SHARED takes a line that has operations in flight, then writes to it follow
  task automatic shared_then_write(bfa_env env, int round);
    bit [AddrWidth-1:0] line_addr = atomic_address('h9_0000 + 64 * (round % 4));
    line_addr_t line = line_addr[AddrWidth-1:LineOffsetWidth];
    bfa_axi_txn txns[$];
    bfa_home_snoop snoop;
    bfa_axi_txn warm = env.axi[0].make_read(line_addr, 4);
    env.axi[0].run(warm);
    for (int index = 0; index < 4 + round % 4; index++) begin
      bfa_axi_txn txn = changing_op(env, index % 2, line_addr, index);
      env.axi[index%2].send(txn);
      txns.push_back(txn);
    end
    env.wait_cycles(round % 5);
    snoop = env.home.request_snoop(line, SnpShared);
    env.wait_cycles(round % 3);
    for (int index = 0; index < 4; index++) begin
      bfa_axi_txn txn = env.axi[2+index%2].make_write(
          line_addr + AddrWidth'(16 * index), '{bfa_traffic::random_beat()}
      );
      env.axi[2+index%2].send(txn);
      txns.push_back(txn);
      if (index == 1) begin
        bfa_axi_txn read = env.axi[1].make_read(line_addr, 4);
        env.axi[1].send(read);
        txns.push_back(read);
      end
    end
    wait_all(env, txns);
    while (!env.home.snoop_done(snoop)) @(posedge env.unit.clk);
  endtask

  virtual task run(bfa_env env);
    env.set_backpressure(100, 0);
    env.home.latency = 40;
    if (shared_write_only) begin
      for (int round = 0; round < 40; round++) shared_then_write(env, round);
    end else begin
      for (int round = 0; round < 24; round++) between_secondaries(env, round);
      for (int round = 0; round < 8; round++) acquire_waiting(env, round);
      for (int round = 0; round < 12; round++) shared_then_write(env, round);
    end
    env.finish();
  endtask
endclass

// Rates of the atomic path, measured where the specification's table of targets says
class bfa_mem_throughput extends bfa_mem_test;
  string part = "all";
  bit stop;

  function new(string which = "all");
    part = which;
    min_checks = 200;
  endfunction

  // Each port walks its own list of addresses in order, so two operations accepted back to
  // back never hit one word unless the list holds a single word
  task automatic stream(bfa_env env, int port, bit [AddrWidth-1:0] addresses[$], int depth);
    bfa_axi_manager manager = env.axi[port];
    int index = 0;
    while (!stop) begin
      bfa_axi_txn txn;
      beat_data_t operand = bfa_traffic::random_beat();
      txn = manager.make_atomic({AtopLoad, 1'b0, AtomicAdd}, addresses[index%addresses.size()],
                                3'd3, '{operand});
      index++;
      while (manager.outstanding() >= depth && !stop) @(posedge manager.vif.clk);
      if (!stop) manager.send(txn);
    end
  endtask

  function int unsigned events(bfa_env env, bit acquires);
    return acquires ? env.home.acquires : env.model.executed_count;
  endfunction

  task automatic measure(bfa_env env, string name, real target, bit [AddrWidth-1:0] addresses[4][$],
                         int depth, bit acquires, int warmup, int window);
    int unsigned start;
    real rate;
    stop = 0;
    fork
      stream(env, 0, addresses[0], depth);
      stream(env, 1, addresses[1], depth);
      stream(env, 2, addresses[2], depth);
      stream(env, 3, addresses[3], depth);
      begin
        env.wait_cycles(warmup);
        start = events(env, acquires);
        env.wait_cycles(window);
        rate = real'(events(env, acquires) - start) / real'(window);
        stop = 1;
      end
    join
    env.drain();
    bfa_report::figure($sformatf("make test: %s %.3f per cycle (at least %.3f)", name, rate, target
                       ));
    bfa_report::check(rate >= target, $sformatf(
                      "%s: %.3f per cycle, target %.3f", name, rate, target));
  endtask

  task automatic owned_lines(bfa_env env);
    bit [AddrWidth-1:0] addresses[4][$];
    bfa_axi_txn warm[$];
    for (int line = 0; line < 48; line++) begin
      bfa_axi_txn txn = env.axi[line%4].make_read(atomic_address('hA_0000 + 64 * line), 4);
      env.axi[line%4].send(txn);
      warm.push_back(txn);
      for (int word = 0; word < 4; word++) begin
        int offset = 64 * line + 16 * word + 8 * (line % 2);
        addresses[line%4].push_back(atomic_address('hA_0000 + offset));
      end
    end
    foreach (warm[index]) env.axi[warm[index].port].wait_done(warm[index]);
    measure(env, "owned-line atomics", 0.99, addresses, 16, 0, 300, 2000);
  endtask

  task automatic one_word(bfa_env env);
    bit [AddrWidth-1:0] addresses[4][$];
    foreach (addresses[port]) addresses[port].push_back(atomic_address('hB_0040));
    measure(env, "single-word atomics", 0.495, addresses, 16, 0, 300, 2000);
  endtask

  // Every operation goes to a line that no earlier part of the test touched
  task automatic primary_misses(bfa_env env, string name, int first_line);
    bit [AddrWidth-1:0] addresses[4][$];
    for (int line = 0; line < 3000; line++)
      addresses[line%4].push_back(atomic_address(64 * (first_line + line)));
    env.home.latency = 80;
    measure(env, name, 0.35, addresses, 24, 1, 400, 2400);
  endtask

  virtual task run(bfa_env env);
    env.set_backpressure(100, 0);
    foreach (env.axi[port]) env.axi[port].w_after_aw_percent = 0;
    env.home.rsp_gap_max = 0;
    case (part)
      "same_word": one_word(env);
      "misses_wb": primary_misses(env, "misses on write-back pages", 'h800);
      "misses_wt": begin
        env.set_all_pages(1);
        primary_misses(env, "misses on write-through pages", 'h800);
      end
      default: begin
        owned_lines(env);
        one_word(env);
        primary_misses(env, "misses on write-back pages", 'h800);
        env.set_all_pages(1);
        primary_misses(env, "misses on write-through pages", 'h2000);
      end
    endcase
    env.finish();
  endtask
endclass

// Constant traffic over more lines than the unit holds, with writes to every line, so
// lines are picked as victims while operations to them are in flight
class bfa_victim_race extends bfa_mem_test;
  function new();
    min_checks = 3000;
  endfunction

  virtual task run(bfa_env env);
    bfa_traffic traffic = new(env.model, 72, 0);
    traffic.read_weight = 10;
    traffic.write_weight = 40;
    traffic.refused_weight = 0;
    env.set_backpressure(90, 1);
    env.home.latency = 12;
    env.home.snoop_per_mille = 40;
    fork
      random_port(env, 0, traffic, 700, 12);
      random_port(env, 1, traffic, 700, 12);
      random_port(env, 2, traffic, 700, 12);
      random_port(env, 3, traffic, 700, 12);
    join
    env.finish();
  endtask
endclass

// An operation to a line arrives at every offset around the cycle in which the tracker
// entry of that line replays its last queued operation
class bfa_release_join_race extends bfa_mem_test;
  function new();
    min_checks = 300;
  endfunction

  virtual task run(bfa_env env);
    env.set_backpressure(100, 0);
    env.home.latency = 30;
    for (int delta = -2; delta < 18; delta++) begin
      for (int queued = 1; queued <= 3; queued++) begin
        bit [AddrWidth-1:0] line_addr = atomic_address('hC_0000 + 64 * ((delta + 2) * 4 + queued));
        line_addr_t line = line_addr[AddrWidth-1:LineOffsetWidth];
        bfa_axi_txn txns[$];
        bfa_axi_txn late;
        for (int index = 0; index < queued; index++) begin
          bfa_axi_txn txn = env.axi[index].make_atomic(
              {
                AtopLoad, 1'b0, AtomicAdd
              },
              line_addr + AddrWidth'(16 * index),
              3'd3,
              '{bfa_traffic::random_beat()}
          );
          env.axi[index].send(txn);
          txns.push_back(txn);
        end
        while (!env.home.data_cycle.exists(line)) @(posedge env.unit.clk);
        if (delta > 0) env.wait_cycles(delta);
        late = env.axi[3].make_atomic({AtopLoad, 1'b0, AtomicAdd}, line_addr + 8, 3'd3,
                                      '{bfa_traffic::random_beat()});
        env.axi[3].send(late);
        txns.push_back(late);
        foreach (txns[index]) env.axi[txns[index].port].wait_done(txns[index]);
      end
    end
    env.finish();
  endtask
endclass

// Every port hammers one line while the home snoops it as often as it may
class bfa_snoop_hammer extends bfa_mem_test;
  bit stop;

  function new();
    min_checks = 1000;
  endfunction

  virtual task run(bfa_env env);
    bfa_traffic traffic = new(env.model, 1, 0);
    line_addr_t line = traffic.hot_lines[0];
    traffic.refused_weight = 0;
    traffic.gap_max = 0;
    env.set_backpressure(100, 0);
    env.home.latency = 10;
    fork
      random_port(env, 0, traffic, 400, 16);
      random_port(env, 1, traffic, 400, 16);
      random_port(env, 2, traffic, 400, 16);
      random_port(env, 3, traffic, 400, 16);
      while (!stop) begin
        bfa_home_snoop snoop = env.home.request_snoop(
            line, $urandom_range(1) == 1 ? SnpShared : SnpInvalidate
        );
        while (!env.home.snoop_done(snoop) && !stop) @(posedge env.unit.clk);
        env.wait_cycles($urandom_range(4));
      end
      begin
        while (env.axi[0].issued < 400 || env.axi[1].issued < 400 || env.axi[2].issued < 400 ||
               env.axi[3].issued < 400)
        @(posedge env.unit.clk);
        foreach (env.axi[port]) env.axi[port].wait_idle();
        stop = 1;
      end
    join
    env.finish();
  endtask
endclass

// Whole-line write bursts to write-through pages while the home holds req back, and a page
// that turns write-through while writes to it are in flight. Each WRITE_CLEAN is checked
// against the reference as it arrives, and the home's memory at the end.
class bfa_write_through_burst extends bfa_mem_test;
  function new();
    min_checks = 400;
  endfunction

  virtual task run(bfa_env env);
    env.set_backpressure(90, 1);
    env.home.latency = 20;
    env.home.req_ready_percent = 30;
    env.set_page_mode(16, 1);
    for (int round = 0; round < 48; round++) begin
      bfa_axi_txn txns[$];
      bit [AddrWidth-1:0] line_addr = atomic_address(16 * 4096 + 64 * (round % 6));
      for (int port = 0; port < 4; port++) begin
        beat_data_t data[$];
        beat_strb_t strb[$];
        bfa_axi_txn txn;
        for (int beat = 0; beat < 4; beat++) begin
          data.push_back(bfa_traffic::random_beat());
          strb.push_back($urandom_range(3) == 0 ? 16'($urandom) : 16'hFFFF);
        end
        // Ports 2 and 3 write the next page, which turns write-through half way
        txn = env.axi[port].make_write(line_addr + AddrWidth'(port >= 2 ? 4096 : 0), data, strb);
        env.axi[port].send(txn);
        txns.push_back(txn);
      end
      if (round == 24) env.set_page_mode(17, 1);
      foreach (txns[index]) env.axi[txns[index].port].wait_done(txns[index]);
    end
    env.finish();
  endtask
endclass

class bfa_mem_tests;
  static function bfa_test create(string name);
    case (name)
      "mem_smoke": begin
        bfa_mem_smoke test = new();
        return test;
      end
      "mem_random": begin
        bfa_mem_random test = new();
        return test;
      end
      "mem_atomics": begin
        bfa_mem_atomics test = new();
        return test;
      end
      "mem_reset": begin
        bfa_mem_reset test = new();
        return test;
      end
      "mem_snoop_race": begin
        bfa_mem_snoop_race test = new();
        return test;
      end
      "mem_throughput": begin
        bfa_mem_throughput test = new();
        return test;
      end
      "top_miss_rate_wb": begin
        bfa_mem_throughput test = new("misses_wb");
        return test;
      end
      "top_miss_rate_wt": begin
        bfa_mem_throughput test = new("misses_wt");
        return test;
      end
      "top_same_word_rate": begin
        bfa_mem_throughput test = new("same_word");
        return test;
      end
      "top_snoop_shared_write": begin
        bfa_mem_snoop_race test = new(1);
        return test;
      end
      "top_victim_race": begin
        bfa_victim_race test = new();
        return test;
      end
      "top_release_join_race": begin
        bfa_release_join_race test = new();
        return test;
      end
      "top_snoop_hammer": begin
        bfa_snoop_hammer test = new();
        return test;
      end
      "top_write_through_burst": begin
        bfa_write_through_burst test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction
endclass
