typedef enum int {
  AccessMemory,  // plain or well-formed atomic in the atomic region
  AccessMalformed,  // atomic refused with SLVERR
  AccessSync,  // sync command or status read, checked by the sync scoreboard
  AccessSyncRefused,  // other sync aperture access, SLVERR
  AccessUnmapped  // DECERR
} bfa_access_e;

// One beat operation on one 16-byte word
class bfa_mem_op;
  bfa_mem_kind_e kind;
  bfa_atomic_op_e atomic_op;
  bit big_endian;
  int bytes;  // operand bytes of an atomic
  line_addr_t line;
  int word;
  int offset;  // first byte of the target in the word
  beat_strb_t target;
  beat_strb_t strb;  // bytes written by a plain write
  beat_data_t data;  // write data, operand or swap value on the target lanes
  beat_data_t compare;
  longint stamp;
  int port;
  int beat;
  bfa_axi_txn txn;
  int index;  // place in its line's execution order
  bit executed;
  bit through;  // on a write-through page when its data completed
  longint answer_cycle = -1;  // first B or R that shows it executed

  function void answered(longint cycle);
    if (answer_cycle < 0) answer_cycle = cycle;
  endfunction

  function bit writes();
    return kind != MemRead;
  endfunction

  // An operation writes only when its byte mask after execution is not empty
  function bit writes_bytes(line_data_t prior);
    beat_data_t word_value = prior[word*128+:128];
    case (kind)
      MemRead:  return 0;
      MemWrite: return |(strb & target);
      MemAtomicCompare: begin
        for (int lane = 0; lane < 16; lane++)
        if (target[lane] && word_value[lane*8+:8] != compare[lane*8+:8]) return 0;
        return 1;
      end
      default:  return |target;
    endcase
  endfunction

  // Bytes that may change, as a line mask
  function line_mask_t line_mask();
    line_mask_t mask = '0;
    beat_strb_t lanes = (kind == MemWrite) ? (strb & target) : target;
    for (int lane = 0; lane < 16; lane++) if (lanes[lane]) mask[word*16+lane] = 1'b1;
    return mask;
  endfunction

  function string describe();
    return $sformatf("%s line %010h word %0d offset %0d", kind.name(), line, word, offset);
  endfunction

  // Executes on the line and returns the old word
  function line_data_t apply(line_data_t prior, output beat_data_t old_word);
    line_data_t after = prior;
    beat_data_t word_value = prior[word*128+:128];
    beat_data_t result = word_value;
    old_word = word_value;

    case (kind)
      MemRead: ;
      MemWrite: begin
        for (int lane = 0; lane < 16; lane++)
        if (strb[lane] && target[lane]) result[lane*8+:8] = data[lane*8+:8];
      end
      MemAtomicStore, MemAtomicLoad: result = arithmetic(word_value);
      MemAtomicSwap: begin
        for (int lane = 0; lane < 16; lane++) if (target[lane]) result[lane*8+:8] = data[lane*8+:8];
      end
      MemAtomicCompare: begin
        bit equal = 1;
        for (int lane = 0; lane < 16; lane++)
        if (target[lane] && word_value[lane*8+:8] != compare[lane*8+:8]) equal = 0;
        if (equal)
          for (int lane = 0; lane < 16; lane++)
          if (target[lane]) result[lane*8+:8] = data[lane*8+:8];
      end
      default: ;
    endcase
    after[word*128+:128] = result;
    return after;
  endfunction

  function beat_data_t arithmetic(beat_data_t word_value);
    bit [63:0] memory_operand = '0;
    bit [63:0] write_operand = '0;
    bit [63:0] value;
    bit [63:0] sign = 64'd1 << (bytes * 8 - 1);
    bit [63:0] width_mask = (bytes == 8) ? '1 : ((64'd1 << (bytes * 8)) - 1);
    beat_data_t result = word_value;

    // Operands as integers in the requested byte order
    for (int position = 0; position < bytes; position++) begin
      int shift = big_endian ? (bytes - 1 - position) * 8 : position * 8;
      memory_operand |= 64'(word_value[(offset+position)*8+:8]) << shift;
      write_operand |= 64'(data[(offset+position)*8+:8]) << shift;
    end

    case (atomic_op)
      AtomicAdd: value = (memory_operand + write_operand) & width_mask;
      AtomicClr: value = memory_operand & ~write_operand;
      AtomicEor: value = memory_operand ^ write_operand;
      AtomicSet: value = memory_operand | write_operand;
      AtomicSmax:
      value = signed_less(memory_operand, write_operand, sign) ? write_operand : memory_operand;
      AtomicSmin:
      value = signed_less(memory_operand, write_operand, sign) ? memory_operand : write_operand;
      AtomicUmax: value = (memory_operand < write_operand) ? write_operand : memory_operand;
      AtomicUmin: value = (memory_operand < write_operand) ? memory_operand : write_operand;
      default: value = memory_operand;
    endcase

    for (int position = 0; position < bytes; position++) begin
      int shift = big_endian ? (bytes - 1 - position) * 8 : position * 8;
      result[(offset+position)*8+:8] = 8'(value >> shift);
    end
    return result;
  endfunction

  static function bit signed_less(bit [63:0] left, bit [63:0] right, bit [63:0] sign);
    // Flipping the sign bit turns the signed order into the unsigned one
    return (left ^ sign) < (right ^ sign);
  endfunction
endclass

// AXI burst arithmetic
class bfa_axi_math;
  static function bit [AddrWidth-1:0] beat_address(bfa_axi_txn txn, int beat);
    longint unsigned bytes = longint'(1) << txn.size;
    longint unsigned beats = longint'(txn.len) + 1;
    longint unsigned start = 64'(txn.addr);
    longint unsigned boundary;
    case (txn.burst)
      BurstFixed: return txn.addr;
      BurstWrap: begin
        boundary = (start / (bytes * beats)) * (bytes * beats);
        return AddrWidth'(boundary + (start - boundary + beat * bytes) % (bytes * beats));
      end
      default: begin
        if (beat == 0) return txn.addr;
        return AddrWidth'((start / bytes) * bytes + beat * bytes);
      end
    endcase
  endfunction

  // Lanes from the address up to the end of its aligned container
  static function beat_strb_t beat_lanes(bit [AddrWidth-1:0] addr, bit [2:0] size);
    beat_strb_t lanes = '0;
    int bytes = 1 << size;
    int first = int'(addr[3:0]);
    int last = (first / bytes) * bytes + bytes - 1;
    for (int lane = first; lane <= last && lane < 16; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  static function beat_strb_t range_lanes(int first, int bytes);
    beat_strb_t lanes = '0;
    for (int lane = first; lane < first + bytes && lane < 16; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction
endclass
