// A change that the home made to a line while the unit did not hold it
class bfa_line_change;
  line_mask_t mask;
  line_data_t data;
  longint     cycle;
endclass

// One way the home's changes can interleave with the line's operations
class bfa_line_universe;
  int         insert_at[$];  // per change, the number of operations ahead of it
  line_data_t pre      [$];  // prior operation i, with the changes placed at i
  line_data_t post     [$];  // after operation i
  line_data_t tail;

  function bfa_line_universe copy();
    bfa_line_universe other = new();
    other.insert_at = insert_at;
    other.pre = pre;
    other.post = post;
    other.tail = tail;
    return other;
  endfunction

  function bit same(bfa_line_universe other);
    if (tail != other.tail || pre.size() != other.pre.size()) return 0;
    foreach (pre[index]) if (pre[index] != other.pre[index]) return 0;
    return 1;
  endfunction

  // State after the first `length` operations, with or without the changes placed there
  function line_data_t state(int length, bit with_changes, line_data_t base);
    if (with_changes) return (length < pre.size()) ? pre[length] : tail;
    if (length == 0) return base;
    return post[length-1];
  endfunction
endclass

// Everything the model knows of one line since reset
class bfa_line_record;
  static int unsigned universe_limit                                                    = 64;

  line_addr_t         line;
  line_data_t         base;
  bfa_mem_op          ops                                                          [$];
  bfa_line_change     changes                                                      [$];
  bfa_line_universe   universes                                                    [$];
  int                 executed;  // operations known to have executed
  int                 clean_cursor;  // operations already matched to a WRITE_CLEAN

  function new(line_addr_t address, line_data_t data);
    bfa_line_universe universe = new();
    line = address;
    base = data;
    universe.tail = data;
    universes.push_back(universe);
  endfunction

  function void append(bfa_mem_op op);
    beat_data_t unused;
    op.index = ops.size();
    ops.push_back(op);
    foreach (universes[index]) begin
      bfa_line_universe universe = universes[index];
      universe.pre.push_back(universe.tail);
      universe.tail = op.apply(universe.tail, unused);
      universe.post.push_back(universe.tail);
    end
  endfunction

  function void replay(bfa_line_universe universe);
    line_data_t state = base;
    beat_data_t unused;
    universe.pre.delete();
    universe.post.delete();
    for (int index = 0; index <= ops.size(); index++) begin
      foreach (changes[change]) begin
        if (universe.insert_at[change] == index)
          for (int byte_index = 0; byte_index < LineBytes; byte_index++)
          if (changes[change].mask[byte_index])
            state[byte_index*8+:8] = changes[change].data[byte_index*8+:8];
      end
      if (index == ops.size()) break;
      universe.pre.push_back(state);
      state = ops[index].apply(state, unused);
      universe.post.push_back(state);
    end
    universe.tail = state;
  endfunction

  // The home changed the line, whose contents it held as `prior`. Returns 0 when no
  // order of the operations explains `prior`.
  function bit add_change(bfa_line_change change, line_data_t prior);
    bfa_line_universe grown[$];
    changes.push_back(change);
    foreach (universes[index]) begin
      for (int length = executed; length <= ops.size(); length++) begin
        if (universes[index].state(length, 1, base) == prior) begin
          bfa_line_universe universe = universes[index].copy();
          universe.insert_at.push_back(length);
          replay(universe);
          grown.push_back(universe);
        end
      end
    end
    if (grown.size() == 0) begin
      changes.pop_back();
      return 0;
    end
    universes = grown;
    merge();
    return 1;
  endfunction

  function void merge();
    bfa_line_universe kept[$];
    foreach (universes[index]) begin
      bit duplicate = 0;
      foreach (kept[other]) if (kept[other].same(universes[index])) duplicate = 1;
      if (!duplicate) kept.push_back(universes[index]);
    end
    if (kept.size() > universe_limit) begin
      bfa_report::fail($sformatf(
                       "line %010h: %0d possible orders of the home's changes", line, kept.size()));
      kept = kept[0:universe_limit-1];
    end
    universes = kept;
  endfunction

  function void keep(bit agrees[$]);
    bfa_line_universe kept[$];
    foreach (universes[index]) if (agrees[index]) kept.push_back(universes[index]);
    universes = kept;
  endfunction

  // An operation returned `observed` on `lanes` of its word
  function bit check_result(bfa_mem_op op, beat_data_t observed, beat_strb_t lanes,
                            output beat_data_t expected);
    bit agrees  [$];
    bit any = 0;
    expected = '0;
    foreach (universes[index]) begin
      beat_data_t value = universes[index].pre[op.index][op.word*128+:128];
      bit equal = 1;
      for (int lane = 0; lane < 16; lane++)
      if (lanes[lane] && value[lane*8+:8] != observed[lane*8+:8]) equal = 0;
      agrees.push_back(equal);
      if (index == 0 || equal) expected = value;
      any |= equal;
    end
    if (any) keep(agrees);
    return any;
  endfunction

  // Bounds on the prefix that a read window allows: every operation stamped up to
  // `accepted` is in it and none stamped at or after `returned`
  function void window(longint accepted, longint returned, output int first, output int last);
    first = 0;
    last  = 0;
    foreach (ops[index]) begin
      if (ops[index].stamp <= accepted) first = index + 1;
      if (ops[index].stamp < returned) last = index + 1;
    end
  endfunction

  function bit changes_at(bfa_line_universe universe, int length, longint accepted,
                          longint returned, output bit allow_with, output bit allow_without);
    bit found = 0;
    allow_with = 1;
    allow_without = 1;
    foreach (changes[change]) begin
      if (universe.insert_at[change] != length) continue;
      found = 1;
      if (changes[change].cycle >= returned) allow_with = 0;
      if (changes[change].cycle <= accepted) allow_without = 0;
    end
    return found;
  endfunction

  // A read saw `observed`. Returns the positions (2 * length + with changes) that match in
  // the first universe left, or an empty list when none does.
  function void check_read(longint accepted, longint returned, int word, beat_data_t observed,
                           beat_strb_t lanes, output int positions[$]);
    bit agrees[$];
    int first;
    int last;
    positions.delete();
    window(accepted, returned, first, last);
    foreach (universes[index]) begin
      bfa_line_universe universe = universes[index];
      int found[$];
      for (int length = first; length <= last; length++) begin
        bit allow_with;
        bit allow_without;
        bit placed = changes_at(universe, length, accepted, returned, allow_with, allow_without);
        for (int with_changes = 0; with_changes < 2; with_changes++) begin
          line_data_t state;
          beat_data_t value;
          bit equal = 1;
          if (with_changes == 1 && !(placed && allow_with)) continue;
          if (with_changes == 0 && placed && !allow_without) continue;
          state = universe.state(length, with_changes == 1, base);
          value = state[word*128+:128];
          for (int lane = 0; lane < 16; lane++)
          if (lanes[lane] && value[lane*8+:8] != observed[lane*8+:8]) equal = 0;
          if (equal) found.push_back(2 * length + with_changes);
        end
      end
      agrees.push_back(found.size() != 0);
      if (found.size() != 0 && positions.size() == 0) positions = found;
    end
    if (positions.size() != 0) keep(agrees);
  endfunction

  // The whole line left the unit as `data` (eviction or snoop response)
  function bit check_line(line_data_t data);
    bit agrees[$];
    bit any = 0;
    int shortest = ops.size();
    foreach (universes[index]) begin
      bit equal = 0;
      for (int length = executed; length <= ops.size(); length++) begin
        if (universes[index].state(
                length, 1, base
            ) == data || universes[index].state(
                length, 0, base
            ) == data) begin
          equal = 1;
          if (length < shortest) shortest = length;
        end
      end
      agrees.push_back(equal);
      any |= equal;
    end
    if (any) begin
      keep(agrees);
      if (shortest > executed) executed = shortest;
    end
    return any;
  endfunction

  function void mark_executed(bfa_mem_op op);
    op.executed = 1;
    if (op.index + 1 > executed) executed = op.index + 1;
  endfunction

  // Final contents, when every universe left agrees
  function bit final_state(output line_data_t data);
    data = universes[0].tail;
    foreach (universes[index]) if (universes[index].tail != data) return 0;
    return 1;
  endfunction
endclass

// Where a read beat fell, kept until the port's earlier reads have been checked
class bfa_read_mark;
  line_addr_t line;
  int         positions                                                [$];
  bit         checked;
  bit         counted;  // reads outside the atomic region take no part
endclass

class bfa_mem_model extends bfa_axi_observer;
  bfa_cfg_t cfg = BfaDefaultCfg;
  bfa_home home;
  bfa_line_record lines[line_addr_t];
  bfa_mem_op txn_ops[string];  // atomic of each transaction
  bfa_mem_op write_ops[string][$];  // beats of each plain write
  bfa_read_mark read_marks[4][$];  // per port, in AR order and beat order
  bfa_read_mark marks_of[string][$];
  int last_position[4][line_addr_t];
  bfa_mem_op expected_writes[4][$];  // per port, for the acceptance probe
  longint last_accept_stamp = -1;
  int last_accept_port;
  int unsigned operations;
  int unsigned reads_checked;
  int unsigned atomics_checked;
  int unsigned accepted_count;  // operations taken by the dispatcher
  int unsigned executed_count;  // cycles with an operation in its W stage
  bit check_acceptance = 1;
  longint stamp_origin;  // first cycle after reset, where the unit's stamps start
  bit page_through[int];
  longint page_changed[int];
  longint page_history[int][$];  // every change of each page's attribute
  localparam longint PageSettleCycles = 4;
  longint now;

  function new(bfa_home home_model);
    home = home_model;
  endfunction

  static function string key(bfa_axi_txn txn);
    return $sformatf("%0d.%0d", txn.port, txn.serial);
  endfunction

  function bfa_line_record record(line_addr_t line);
    if (!lines.exists(line)) lines[line] = new(line, home.peek(line));
    return lines[line];
  endfunction

  function void reset();
    lines.delete();
    txn_ops.delete();
    write_ops.delete();
    marks_of.delete();
    for (int port = 0; port < 4; port++) begin
      read_marks[port].delete();
      last_position[port].delete();
      expected_writes[port].delete();
    end
    last_accept_stamp = -1;
    page_through.delete();
    page_changed.delete();
    page_history.delete();
  endfunction

  // PAGES

  function void set_page(int page, bit through, longint cycle);
    page_through[page] = through;
    page_changed[page] = cycle;
    page_history[page].push_back(cycle);
    if (bfa_report::verbosity > 1)
      bfa_report::note($sformatf(
                       "page %0d set to %s in cycle %0d",
                       page,
                       choose(
                           through, "write-through", "write-back"
                       ),
                       cycle
                       ));
  endfunction

  // An operation stamped before a change of its page's attribute may issue on either side of
  // it, unless its response came before the change. One stamped a few cycles after the change
  // issues after it and takes the new attribute, which add_op has already given it.
  function bit mode_unsure(bfa_mem_op op);
    int page = page_of(op.line);
    if (!page_history.exists(page)) return 0;
    for (int index = 0; index < page_history[page].size(); index++) begin
      longint change = page_history[page][index];
      longint distance = op.stamp - change;
      if (op.answer_cycle >= 0 && op.answer_cycle <= change) continue;
      if (distance <= PageSettleCycles && distance > -2000) return 1;
    end
    return 0;
  endfunction

  function int page_of(line_addr_t line);
    bit [AddrWidth-1:0] offset = {line, 6'b0} - cfg.atomic_base;
    return int'(offset >> PageOffsetWidth);
  endfunction

  // Whether an operation writes a byte in every universe, or in at least one
  function void writes_in(bfa_line_record record_of_line, int index, output bit in_all,
                          output bit in_any);
    in_all = 1;
    in_any = 0;
    foreach (record_of_line.universes[universe]) begin
      bit wrote = record_of_line.ops[index].writes_bytes(
          record_of_line.universes[universe].pre[index]
      );
      in_all &= wrote;
      in_any |= wrote;
    end
  endfunction

  // Each WRITE_CLEAN belongs to the next operation of its line that can send one. Operations
  // read the page attribute when they issue, so either mode is accepted for a while after a
  // change. An operation that writes no byte sends none, and one whose outcome depends on a
  // free order may or may not.
  function void write_clean(line_addr_t line, line_mask_t mask, line_data_t data);
    bfa_line_record record_of_line = record(line);
    if (bfa_report::verbosity > 1)
      bfa_report::note($sformatf("WRITE_CLEAN line %010h mask %016h in cycle %0d", line, mask, now
                       ));
    for (int index = record_of_line.clean_cursor; index < record_of_line.ops.size(); index++) begin
      bfa_mem_op op = record_of_line.ops[index];
      bit unsure = mode_unsure(op);
      bit equal = 0;
      bit in_all;
      bit in_any;
      if (!op.through && !unsure) continue;
      writes_in(record_of_line, index, in_all, in_any);
      if (!in_any) continue;
      if (!in_all) unsure = 1;
      if (op.line_mask() == mask) begin
        foreach (record_of_line.universes[universe]) begin
          line_data_t after = record_of_line.universes[universe].post[index];
          bit same = op.writes_bytes(record_of_line.universes[universe].pre[index]);
          for (int position = 0; position < LineBytes; position++)
          if (mask[position] && after[position*8+:8] != data[position*8+:8]) same = 0;
          equal |= same;
        end
      end
      if (equal) begin
        bfa_report::pass();
        record_of_line.clean_cursor = index + 1;
        return;
      end
      if (!unsure) begin
        line_data_t after = record_of_line.universes[0].post[index];
        bfa_report::fail($sformatf(
                         "%s stamp %0d (strobes %04h, %s) on a write-through page: WRITE_CLEAN mask %016h data %032h, expected mask %016h data %032h",
                         op.describe(),
                         op.stamp,
                         op.strb,
                         record_of_line.universes[0].pre[index] == after ? "no change" : "changed",
                         mask,
                         data[op.word*128+:128],
                         op.line_mask(),
                         after[op.word*128+:128]
                         ));
        record_of_line.clean_cursor = index + 1;
      end
    end
    bfa_report::fail($sformatf(
                     "WRITE_CLEAN of line %010h, mask %016h, matches no operation", line, mask));
  endfunction

  // Every write on a steady write-through page has sent its WRITE_CLEAN
  function void check_write_cleans();
    foreach (lines[line]) begin
      for (int index = lines[line].clean_cursor; index < lines[line].ops.size(); index++) begin
        bfa_mem_op op = lines[line].ops[index];
        bit in_all;
        bit in_any;
        writes_in(lines[line], index, in_all, in_any);
        if (op.through && !mode_unsure(op) && in_all) begin
          bfa_report::fail($sformatf("%s on a write-through page sent no WRITE_CLEAN", op.describe()
                           ));
          break;
        end
      end
    end
  endfunction

  function bit ops_waiting(line_addr_t line);
    return lines.exists(line) && lines[line].executed < lines[line].ops.size();
  endfunction

  // DECODE

  function bit in_atomic(bit [AddrWidth-1:0] addr);
    return addr >= cfg.atomic_base && addr < cfg.atomic_base + cfg.atomic_size;
  endfunction

  function bit in_sync(bit [AddrWidth-1:0] addr);
    return addr >= cfg.sync_base && addr < cfg.sync_base + cfg.sync_size;
  endfunction

  // ACCESS code of an atomic in the atomic region, or 0 when it is well formed. The checks
  // run in the order the specification gives.
  static function bit [3:0] atomic_fault(bfa_axi_txn txn);
    longint unsigned bytes = longint'(1) << txn.size;
    longint unsigned addr = 64'(txn.addr);
    if (txn.atop[5:4] == 2'b11 && txn.atop[3:1] != 3'b000) return AccessErrAtomicType;
    if (txn.atop == AtopCompare) begin
      longint unsigned total = bytes * (longint'(txn.len) + 1);
      bit upper;
      if (!((txn.len == 0 && txn.size >= 1 && txn.size <= 4) || (txn.len == 1 && txn.size == 4)))
        return AccessErrAtomicSize;
      if (addr % (total / 2) != 0) return AccessErrAtomicAlign;
      upper = (addr % total) >= (total / 2);
      return txn.burst == (upper ? BurstWrap : BurstIncr) ? 4'd0 : AccessErrAtomicBurst;
    end
    if (txn.len != 0 || txn.size > 3) return AccessErrAtomicSize;
    if (addr % bytes != 0) return AccessErrAtomicAlign;
    return txn.burst == BurstIncr ? 4'd0 : AccessErrAtomicBurst;
  endfunction

  static function bit well_formed(bfa_axi_txn txn);
    return atomic_fault(txn) == 0;
  endfunction

  // A plain burst that breaks a rule the unit checks
  static function bit burst_fault(bfa_axi_txn txn);
    if (txn.size > 4 || txn.burst == 2'd3) return 1;
    if (txn.burst != BurstWrap) return 0;
    if (!(txn.len inside {8'd1, 8'd3, 8'd7, 8'd15})) return 1;
    return txn.addr % (AddrWidth'(1) << txn.size) != 0;
  endfunction

  static function int failed_r_beats(bfa_axi_txn txn);
    if (!txn.expects_r()) return 0;
    if (txn.atop == AtopCompare) return (int'(txn.len) + 2) / 2;
    return int'(txn.len) + 1;
  endfunction

  function bit sync_command(bfa_axi_txn txn);
    bit [AddrWidth-1:0] offset = txn.addr - cfg.sync_base;
    if (txn.len != 0 || txn.size != 4 || txn.addr[3:0] != 0 || txn.atop[5:4] != AtopNone) return 0;
    if (txn.wstrb.size() == 0 || txn.wstrb[0] != '1) return 0;
    // On a dual die bit 15 forwards every command but ARRIVE
    if (offset[15] && (cfg.peer_threads == 0 || offset[SyncKindLsb+:SyncKindWidth] == SyncArrive))
      return 0;
    return offset[SyncKindLsb+:SyncKindWidth] != '1;
  endfunction

  function void decode(bfa_axi_txn txn);
    if (txn.access >= 0) return;
    if (!in_atomic(txn.addr) && !in_sync(txn.addr)) begin
      txn.access = AccessUnmapped;
      txn.expected_resp = RespDecerr;
      txn.expected_r_beats = txn.write ? failed_r_beats(txn) : int'(txn.len) + 1;
    end else if (in_sync(txn.addr)) begin
      if (txn.write ? sync_command(txn) : (txn.len == 0 && txn.size >= 2 && txn.size <= 4)) begin
        txn.access = AccessSync;
        txn.expected_resp = RespOkay;
        txn.expected_r_beats = txn.write ? 0 : 1;
      end else begin
        txn.access = AccessSyncRefused;
        txn.expected_resp = RespSlverr;
        txn.expected_r_beats = txn.write ? failed_r_beats(txn) : int'(txn.len) + 1;
      end
    end else if (txn.is_atomic() ? !well_formed(txn) : burst_fault(txn)) begin
      txn.access = AccessMalformed;
      txn.expected_resp = RespSlverr;
      txn.expected_r_beats = txn.write ? failed_r_beats(txn) : int'(txn.len) + 1;
    end else begin
      txn.access = AccessMemory;
      txn.expected_resp = RespOkay;
      txn.expected_r_beats = txn.write ? (txn.expects_r() ? 1 : 0) : int'(txn.len) + 1;
    end
  endfunction

  // Error class and code that a refused transaction raises. Returns 0 for one that is not
  // refused.
  function bit error_code(bfa_axi_txn txn, output bfa_err_class_e err_class, output bit [3:0] code);
    decode(txn);
    err_class = ErrClassAccess;
    code = '0;
    case (txn.access)
      AccessUnmapped: begin
        err_class = ErrClassDecode;
        code = txn.write ? DecodeErrWrite : DecodeErrRead;
      end
      AccessSyncRefused: begin
        if (!txn.write) code = AccessErrSyncRead;
        else if (txn.atop[5:4] != AtopNone) code = AccessErrSyncAtomic;
        else code = AccessErrSyncWrite;
      end
      AccessMalformed: code = txn.is_atomic() ? atomic_fault(txn) : AccessErrBurstRule;
      default: return 0;
    endcase
    return 1;
  endfunction

  // OPERATIONS

  function bfa_mem_op write_beat_op(bfa_axi_txn txn, int beat);
    bfa_mem_op op = new();
    bit [AddrWidth-1:0] addr = bfa_axi_math::beat_address(txn, beat);
    op.kind   = MemWrite;
    op.line   = addr[AddrWidth-1:LineOffsetWidth];
    op.word   = int'(addr[5:4]);
    op.offset = int'(addr[3:0]);
    op.target = bfa_axi_math::beat_lanes(addr, txn.size);
    op.strb   = txn.wstrb[beat];
    op.data   = txn.wdata[beat];
    return op;
  endfunction

  function bfa_mem_op atomic_op(bfa_axi_txn txn);
    bfa_mem_op op = new();
    op.line = txn.addr[AddrWidth-1:LineOffsetWidth];
    op.word = int'(txn.addr[5:4]);
    op.offset = int'(txn.addr[3:0]);
    op.atomic_op = bfa_atomic_op_e'(txn.atop[2:0]);
    op.big_endian = txn.atop[3];
    case (txn.atop[5:4])
      AtopStore: op.kind = MemAtomicStore;
      AtopLoad:  op.kind = MemAtomicLoad;
      default:   op.kind = (txn.atop == AtopSwap) ? MemAtomicSwap : MemAtomicCompare;
    endcase

    if (op.kind != MemAtomicCompare) begin
      op.bytes = 1 << txn.size;
      op.data  = txn.wdata[0];
    end else if (txn.len == 1) begin
      op.bytes = 16;
      op.offset = 0;
      // The first beat of either burst type is at AWADDR, which holds the compare value
      op.compare = txn.wdata[0];
      op.data = txn.wdata[1];
    end else begin
      int total = 1 << txn.size;
      int container = (op.offset / total) * total;
      int other = (op.offset == container) ? container + total / 2 : container;
      op.bytes = total / 2;
      op.compare = txn.wdata[0];
      op.data = '0;
      for (int index = 0; index < op.bytes; index++)
      op.data[(op.offset+index)*8+:8] = txn.wdata[0][(other+index)*8+:8];
    end
    op.target = bfa_axi_math::range_lanes(op.offset, op.bytes);
    return op;
  endfunction

  function void add_op(bfa_axi_txn txn, bfa_mem_op op, int beat, longint cycle);
    int page = page_of(op.line);
    op.stamp = cycle + 1;
    op.through = page_through.exists(page) && page_through[page];
    op.port = txn.port;
    op.beat = beat;
    op.txn = txn;
    record(op.line).append(op);
    if (bfa_report::verbosity > 1) begin
      line_data_t after = lines[op.line].universes[0].tail;
      bfa_report::note($sformatf(
                       "op %s stamp %0d port %0d beat %0d lanes %04h data %032h -> %032h (%s)",
                       op.describe(),
                       op.stamp,
                       op.port,
                       beat,
                       op.target,
                       op.data,
                       after[op.word*128+:128],
                       txn.describe()
                       ));
    end
    expected_writes[txn.port].push_back(op);
    operations++;
  endfunction

  // OBSERVER

  virtual function void data_complete(bfa_axi_txn txn, int beat, longint cycle);
    now = cycle;
    decode(txn);
    if (txn.access != AccessMemory) return;
    if (!txn.is_atomic()) begin
      bfa_mem_op op = write_beat_op(txn, beat);
      add_op(txn, op, beat, cycle);
      write_ops[key(txn)].push_back(op);
    end else if (beat == txn.beats() - 1) begin
      bfa_mem_op op = atomic_op(txn);
      add_op(txn, op, beat, cycle);
      txn_ops[key(txn)] = op;
    end
  endfunction

  virtual function void read_accepted(bfa_axi_txn txn, longint cycle);
    decode(txn);
    if (txn.access != AccessMemory) return;
    for (int beat = 0; beat < txn.beats(); beat++) begin
      bfa_read_mark mark = new();
      bit [AddrWidth-1:0] addr = bfa_axi_math::beat_address(txn, beat);
      mark.line = addr[AddrWidth-1:LineOffsetWidth];
      mark.counted = 1;
      read_marks[txn.port].push_back(mark);
      marks_of[key(txn)].push_back(mark);
    end
  endfunction

  virtual function void write_response(bfa_axi_txn txn, longint cycle);
    string name = key(txn);
    decode(txn);
    if (txn.access == AccessSync) return;
    bfa_report::check(txn.bresp == txn.expected_resp, $sformatf(
                      "%s: BRESP %0d, expected %0d", txn.describe(), txn.bresp, txn.expected_resp));
    if (txn.access != AccessMemory) return;
    if (write_ops.exists(name)) begin
      bfa_mem_op beats[$] = write_ops[name];
      foreach (beats[index]) begin
        lines[beats[index].line].mark_executed(beats[index]);
        beats[index].answered(cycle);
      end
      write_ops.delete(name);
    end
    if (txn_ops.exists(name)) begin
      lines[txn_ops[name].line].mark_executed(txn_ops[name]);
      txn_ops[name].answered(cycle);
      if (!txn.expects_r()) txn_ops.delete(name);
    end
  endfunction

  virtual function void read_beat(bfa_axi_txn txn, int beat, longint cycle);
    string name = key(txn);
    decode(txn);
    if (txn.access == AccessSync) return;
    if (!bfa_report::holds(
            txn.rresp[beat] == txn.expected_resp,
            $sformatf(
                "%s: RRESP %0d on beat %0d, expected %0d",
                txn.describe(),
                txn.rresp[beat],
                beat,
                txn.expected_resp)
        ))
      return;
    if (txn.access != AccessMemory) begin
      bfa_report::check(txn.rdata[beat] == '0, $sformatf(
                        "%s: RDATA not zero on a refused beat", txn.describe()));
      return;
    end
    if (txn.write) check_atomic_result(txn, beat, cycle);
    else check_read_beat(txn, beat, cycle);
  endfunction

  function void check_atomic_result(bfa_axi_txn txn, int beat, longint cycle);
    string name = key(txn);
    bfa_mem_op op;
    beat_data_t expected;
    if (!txn_ops.exists(name)) begin
      bfa_report::fail($sformatf("%s: R prior the atomic completed its data", txn.describe()));
      return;
    end
    op = txn_ops[name];
    lines[op.line].mark_executed(op);
    op.answered(cycle);
    if (lines[op.line].check_result(op, txn.rdata[beat], op.target, expected)) begin
      atomics_checked++;
      bfa_report::pass();
    end else begin
      bfa_report::fail($sformatf(
                       "%s: returned %032h, expected %032h on lanes %04h",
                       txn.describe(),
                       txn.rdata[beat],
                       expected,
                       op.target
                       ));
    end
    if (txn.b_seen) txn_ops.delete(name);
  endfunction

  function void check_read_beat(bfa_axi_txn txn, int beat, longint cycle);
    bit [AddrWidth-1:0] addr = bfa_axi_math::beat_address(txn, beat);
    beat_strb_t lanes = bfa_axi_math::beat_lanes(addr, txn.size);
    bfa_line_record line = record(addr[AddrWidth-1:LineOffsetWidth]);
    bfa_read_mark mark = marks_of[key(txn)][beat];
    int positions[$];
    line.check_read(txn.addr_cycle, cycle, int'(addr[5:4]), txn.rdata[beat], lanes, positions);
    if (positions.size() == 0) begin
      line_data_t latest = line.universes[0].tail;
      bfa_report::fail($sformatf(
                       "%s: beat %0d read %032h at %011h, which the line never held between cycles %0d and %0d (now %032h)",
                       txn.describe(),
                       beat,
                       txn.rdata[beat],
                       addr,
                       txn.addr_cycle,
                       cycle,
                       latest[addr[5:4]*128+:128]
                       ));
      mark.counted = 0;
    end else begin
      reads_checked++;
      bfa_report::pass();
    end
    mark.positions = positions;
    mark.checked   = 1;
    drain_marks(txn.port);
  endfunction

  // Reads of one port see each line move forward only
  function void drain_marks(int port);
    while (read_marks[port].size() != 0 && read_marks[port][0].checked) begin
      bfa_read_mark mark = read_marks[port].pop_front();
      int floor = last_position[port].exists(mark.line) ? last_position[port][mark.line] : 0;
      int chosen = -1;
      if (!mark.counted || lines[mark.line].universes.size() != 1) continue;
      foreach (mark.positions[index])
      if (mark.positions[index] >= floor && chosen < 0) chosen = mark.positions[index];
      if (chosen < 0) begin
        bfa_report::fail(
            $sformatf(
            "port %0d: a read of line %010h went back in the line's order", port, mark.line));
      end else begin
        last_position[port][mark.line] = chosen;
        bfa_report::pass();
      end
    end
  endfunction

  virtual function void completed(bfa_axi_txn txn);
    string name = key(txn);
    decode(txn);
    if (txn.write && txn.expects_r() && txn.access != AccessSync)
      bfa_report::check(
          txn.rdata.size() == txn.expected_r_beats, $sformatf(
          "%s: %0d R beats, expected %0d", txn.describe(), txn.rdata.size(), txn.expected_r_beats));
    if (marks_of.exists(name)) marks_of.delete(name);
  endfunction

  // ACCEPTANCE PROBE

  function void accepted(int port, bfa_mem_req_t request, longint cycle);
    longint stamp = longint'(request.stamp);
    accepted_count++;
    if (!check_acceptance) return;
    if (last_accept_stamp >= 0) begin
      longint ahead = (stamp - last_accept_stamp) & 64'hFFFF;
      bit later = (ahead != 0 && ahead < 64'h8000) || (ahead == 0 && port > last_accept_port);
      bfa_report::check(later || (ahead == 0 && port == last_accept_port), $sformatf(
                        "dispatcher took port %0d stamp %04h after port %0d stamp %04h",
                        port,
                        stamp,
                        last_accept_port,
                        last_accept_stamp
                        ));
    end
    last_accept_stamp = stamp;
    last_accept_port  = port;

    if (request.op.kind != MemRead) begin
      bfa_mem_op expected;
      if (expected_writes[port].size() == 0) begin
        bfa_report::fail($sformatf(
                         "dispatcher took a %s from port %0d that the port never completed",
                         request.op.kind.name(),
                         port
                         ));
        return;
      end
      expected = expected_writes[port].pop_front();
      bfa_report::check(
          ((expected.stamp - stamp_origin) & 64'hFFFF) == stamp && expected.line == request.op.line &&
                        expected.word == int'(request.op.word) && expected.kind == request.op.kind,
          $sformatf(
          "dispatcher took %s stamp %04h from port %0d, expected %s stamp %04h",
          request.op.kind.name(),
          stamp,
          port,
          expected.describe(),
          (expected.stamp - stamp_origin) & 64'hFFFF
          ));
    end
  endfunction

  // COHERENCE EVIDENCE

  function void line_left(line_addr_t line, line_data_t data, string how);
    bfa_line_record record_of_line = record(line);
    bfa_report::check(record_of_line.check_line(data), $sformatf(
                      "line %010h left the unit by %s holding data that no order of its operations gives",
                      line,
                      how
                      ));
  endfunction

  function void home_changed(line_addr_t line, line_data_t prior, line_mask_t mask,
                             line_data_t after, longint cycle);
    bfa_line_change change = new();
    bfa_line_record record_of_line;
    if (!lines.exists(line)) lines[line] = new(line, prior);
    record_of_line = lines[line];
    change.mask = mask;
    change.data = after;
    change.cycle = cycle;
    if (!record_of_line.add_change(change, prior)) begin
      bfa_report::fail(
          $sformatf(
          "line %010h: the home held data that no order of the line's operations gives", line));
      bfa_report::note($sformatf(
                       "home %0128h, base %0128h, %0d operations, %0d executed, now %0128h",
                       prior,
                       record_of_line.base,
                       record_of_line.ops.size(),
                       record_of_line.executed,
                       record_of_line.universes[0].tail
                       ));
    end else begin
      bfa_report::pass();
    end
  endfunction
endclass
