// Self-checking testbench of the atomic ALU against a byte-level model of the AXI5 operations.
module tb_bfa_atomic_alu;
  import bfa_pkg::*;
  import bfa_mem_pkg::*;

  localparam int unsigned RandomOps = 80000;
  localparam int unsigned ChecksMin = 75000;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned ReportsMax = 10;
  localparam int unsigned ResetAt = 30000;  // random operation that meets a reset
  localparam int unsigned WordBytes = 16;

  typedef logic [7:0] word_bytes_t[WordBytes];

  typedef struct {
    bfa_alu_op_t          op;
    logic [DataWidth-1:0] operand;
    logic [DataWidth-1:0] compare;
    logic [DataWidth-1:0] old;
  } stimulus_t;

  typedef struct {
    logic [DataWidth-1:0] new_word;
    logic [StrbWidth-1:0] mask;
    logic [DataWidth-1:0] result;
  } outcome_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  // DEVICE UNDER TEST
  logic                        a_valid;
  bfa_alu_op_t                 a_op;
  logic        [DataWidth-1:0] a_operand;
  logic        [DataWidth-1:0] a_compare;
  logic        [DataWidth-1:0] a_old;
  logic                        a_forward;
  logic                        x2_valid;
  logic        [DataWidth-1:0] x2_new;
  logic        [StrbWidth-1:0] x2_wmask;
  logic        [DataWidth-1:0] x2_result;

  bfa_atomic_alu dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .a_valid_i  (a_valid),
      .a_op_i     (a_op),
      .a_operand_i(a_operand),
      .a_compare_i(a_compare),
      .a_old_i    (a_old),
      .a_forward_i(a_forward),
      .x2_valid_o (x2_valid),
      .x2_new_o   (x2_new),
      .x2_wmask_o (x2_wmask),
      .x2_result_o(x2_result)
  );

  // REFERENCE MODEL
  // Memory holds byte address a of the word at index a. An n-byte operand at address A is
  // the integer whose least significant byte is at A (little endian) or at A + n - 1 (big
  // endian), as the AXI5 atomic definitions put it.
  function automatic word_bytes_t to_bytes(input logic [DataWidth-1:0] word);
    word_bytes_t bytes;
    for (int address = 0; address < WordBytes; address++) bytes[address] = word[address*8+:8];
    return bytes;
  endfunction

  function automatic logic [DataWidth-1:0] from_bytes(input word_bytes_t bytes);
    logic [DataWidth-1:0] word;
    for (int address = 0; address < WordBytes; address++) word[address*8+:8] = bytes[address];
    return word;
  endfunction

  function automatic int significance(input int index, input int size_bytes, input bit big);
    return big ? size_bytes - 1 - index : index;
  endfunction

  function automatic longint unsigned load_value(input word_bytes_t bytes, input int address,
                                                 input int size_bytes, input bit big);
    longint unsigned value = 0;
    for (int index = 0; index < size_bytes; index++) begin
      value |= longint'(bytes[address+index]) << (8 * significance(index, size_bytes, big));
    end
    return value;
  endfunction

  function automatic void store_value(inout word_bytes_t bytes, input int address,
                                      input int size_bytes, input bit big,
                                      input longint unsigned value);
    for (int index = 0; index < size_bytes; index++) begin
      bytes[address+index] = 8'(value >> (8 * significance(index, size_bytes, big)));
    end
  endfunction

  function automatic longint signed as_signed(input longint unsigned value, input int size_bytes);
    int shift = 64 - 8 * size_bytes;
    return longint'(value << shift) >>> shift;
  endfunction

  function automatic outcome_t model(input stimulus_t stimulus);
    outcome_t        outcome;
    word_bytes_t     memory;
    word_bytes_t     data;
    word_bytes_t     comparand;
    word_bytes_t     written;
    int              address;
    int              size_bytes;
    bit              big;
    bit              equal;
    longint unsigned memory_value;
    longint unsigned data_value;
    longint unsigned value;

    memory = to_bytes(stimulus.old);
    data = to_bytes(stimulus.operand);
    comparand = to_bytes(stimulus.compare);
    written = memory;
    address = int'(stimulus.op.offset);
    size_bytes = 1 << stimulus.op.size;
    big = stimulus.op.big_endian;
    outcome.mask = '0;

    case (stimulus.op.kind)
      MemWrite: begin
        for (int lane = 0; lane < WordBytes; lane++) begin
          if (stimulus.op.strb[lane]) written[lane] = data[lane];
        end
        outcome.mask = stimulus.op.strb;
      end
      MemAtomicSwap: begin
        for (int index = 0; index < size_bytes; index++) begin
          written[address+index] = data[address+index];
          outcome.mask[address+index] = 1'b1;
        end
      end
      MemAtomicCompare: begin
        equal = 1'b1;
        for (int index = 0; index < size_bytes; index++) begin
          if (memory[address+index] != comparand[address+index]) equal = 1'b0;
        end
        if (equal) begin
          for (int index = 0; index < size_bytes; index++) begin
            written[address+index] = data[address+index];
            outcome.mask[address+index] = 1'b1;
          end
        end
      end
      MemAtomicStore, MemAtomicLoad: begin
        memory_value = load_value(memory, address, size_bytes, big);
        data_value   = load_value(data, address, size_bytes, big);
        case (stimulus.op.atomic_op)
          AtomicAdd: value = memory_value + data_value;
          AtomicClr: value = memory_value & ~data_value;
          AtomicEor: value = memory_value ^ data_value;
          AtomicSet: value = memory_value | data_value;
          AtomicSmax:
          value = as_signed(memory_value, size_bytes) > as_signed(data_value, size_bytes) ?
              memory_value : data_value;
          AtomicSmin:
          value = as_signed(memory_value, size_bytes) < as_signed(data_value, size_bytes) ?
              memory_value : data_value;
          AtomicUmax: value = memory_value > data_value ? memory_value : data_value;
          default: value = memory_value < data_value ? memory_value : data_value;
        endcase
        store_value(written, address, size_bytes, big, value);
        for (int index = 0; index < size_bytes; index++) outcome.mask[address+index] = 1'b1;
      end
      default: ;
    endcase

    outcome.new_word = from_bytes(written);
    outcome.result   = stimulus.old;
    return outcome;
  endfunction

  // STIMULUS HELPERS
  function automatic logic [DataWidth-1:0] random_word();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic logic [StrbWidth-1:0] target_lanes(input int address, input int size_bytes);
    logic [StrbWidth-1:0] lanes = '0;
    for (int index = 0; index < size_bytes; index++) lanes[address+index] = 1'b1;
    return lanes;
  endfunction

  // Edge values of an n-byte operand: zero, one, all ones, signed limits, half carries
  function automatic longint unsigned edge_value(input int choice, input int size_bytes);
    longint unsigned all_ones = (size_bytes == 8) ? '1 : (64'd1 << (8 * size_bytes)) - 1;
    longint unsigned sign_bit = 64'd1 << (8 * size_bytes - 1);
    case (choice)
      0: return 0;
      1: return 1;
      2: return all_ones;
      3: return sign_bit;
      4: return sign_bit - 1;
      5: return sign_bit + 1;
      6: return all_ones & 64'h0000_0000_FFFF_FFFF;
      7: return all_ones & 64'hFFFF_FFFF_0000_0000;
      8: return all_ones & 64'h0000_0001_0000_0000;
      9: return all_ones & 64'h8000_0000_0000_0000;
      default: return all_ones & {$urandom(), $urandom()};
    endcase
  endfunction

  localparam int unsigned EdgeChoices = 11;

  function automatic stimulus_t atomic_stimulus(
      input bfa_mem_kind_e kind, input bfa_atomic_op_e atomic_op, input int size, input int address,
      input bit big, input longint unsigned memory_value, input longint unsigned data_value);
    stimulus_t   stimulus;
    word_bytes_t memory;
    word_bytes_t data;
    memory = to_bytes(random_word());
    data   = to_bytes(random_word());
    store_value(memory, address, 1 << size, big, memory_value);
    store_value(data, address, 1 << size, big, data_value);
    stimulus.op = '{
        kind: kind,
        atomic_op: atomic_op,
        big_endian: big,
        size: 3'(size),
        offset: 4'(address),
        strb: target_lanes(address, 1 << size)
    };
    stimulus.old = from_bytes(memory);
    stimulus.operand = from_bytes(data);
    stimulus.compare = random_word();
    return stimulus;
  endfunction

  // Compare value equal to memory, or with one target byte changed when miss_index >= 0
  function automatic stimulus_t compare_stimulus(input int size, input int address,
                                                 input int miss_index);
    stimulus_t   stimulus;
    word_bytes_t comparand;
    stimulus.old = random_word();
    stimulus.operand = random_word();
    comparand = to_bytes(random_word());
    for (int index = 0; index < (1 << size); index++) begin
      comparand[address+index] = stimulus.old[(address+index)*8+:8];
    end
    if (miss_index >= 0) comparand[address+miss_index] ^= 8'(1 << $urandom_range(0, 7));
    stimulus.compare = from_bytes(comparand);
    stimulus.op = '{
        kind: MemAtomicCompare,
        atomic_op: bfa_atomic_op_e'($urandom_range(0, 7)),
        big_endian: 1'($urandom()),
        size: 3'(size),
        offset: 4'(address),
        strb: target_lanes(address, 1 << size)
    };
    return stimulus;
  endfunction

  function automatic stimulus_t plain_stimulus(input bfa_mem_kind_e kind,
                                               input logic [StrbWidth-1:0] strb);
    stimulus_t stimulus;
    stimulus.old = random_word();
    stimulus.operand = random_word();
    stimulus.compare = random_word();
    stimulus.op = '{
        kind: kind,
        atomic_op: bfa_atomic_op_e'($urandom_range(0, 7)),
        big_endian: 1'($urandom()),
        size: 3'($urandom_range(0, 4)),
        offset: 4'($urandom_range(0, 15)),
        strb: strb
    };
    return stimulus;
  endfunction

  function automatic stimulus_t random_stimulus();
    int size;
    int address;
    bit big;
    bfa_mem_kind_e kind;
    bfa_atomic_op_e atomic_op;

    case ($urandom_range(
        0, 11
    ))
      0: return plain_stimulus(MemRead, 16'($urandom()));
      1: return plain_stimulus(MemWrite, 16'($urandom()));
      2, 3: begin
        size = $urandom_range(0, 4);
        address = $urandom_range(0, (16 >> size) - 1) << size;
        return compare_stimulus(
            size, address, $urandom_range(0, 1) == 0 ? -1 : $urandom_range(0, (1 << size) - 1)
        );
      end
      default: begin
        kind = $urandom_range(0, 7) == 0 ?
            MemAtomicSwap : ($urandom_range(0, 1) == 0 ? MemAtomicStore : MemAtomicLoad);
        atomic_op = bfa_atomic_op_e'($urandom_range(0, 7));
        size = $urandom_range(0, 3);
        address = $urandom_range(0, (16 >> size) - 1) << size;
        big = 1'($urandom());
        return atomic_stimulus(
            kind,
            atomic_op,
            size,
            address,
            big,
            edge_value(
                $urandom_range(0, EdgeChoices - 1), 1 << size
            ),
            edge_value(
                $urandom_range(0, EdgeChoices - 1), 1 << size)
        );
      end
    endcase
  endfunction

  // DIRECTED LIST
  localparam logic [StrbWidth-1:0] DirectedStrobes[6] = '{
      16'hFFFF,
      16'h0000,
      16'h0001,
      16'h8000,
      16'h00F0,
      16'hA5A5
  };

  stimulus_t directed[$];

  // Carries across the 32-bit halves and signed limits, as memory and operand pairs
  localparam int unsigned HalfPairs = 7;
  localparam logic [63:0] HalfMemory[HalfPairs] = '{
      64'h0000_0000_FFFF_FFFF,
      64'hFFFF_FFFF_FFFF_FFFF,
      64'h1234_5678_8000_0000,
      64'h8000_0000_0000_0000,
      64'h0000_0001_0000_0000,
      64'hFFFF_FFFF_0000_0000,
      64'h5555_0000_1234_5678
  };
  localparam logic [63:0] HalfOperand[HalfPairs] = '{
      64'h0000_0000_0000_0001,
      64'h0000_0000_0000_0001,
      64'h0000_0001_8000_0000,
      64'h7FFF_FFFF_FFFF_FFFF,
      64'h0000_0000_FFFF_FFFF,
      64'hFFFF_FFFF_0000_0001,
      64'h5555_0000_1234_5678
  };

  // Each list walks one flat index, which keeps Verilator from unrolling the nests
  task automatic build_directed();
    int             kind;
    bfa_atomic_op_e atomic_op;
    int             size;
    int             address;
    bit             big;
    int             pair;
    int             miss;

    // Every atomic operation, size, byte order and offset, on edge value pairs
    for (int index = 0; index < 2 * 8 * 4 * 16 * 2 * 6; index++) begin
      pair = index % 6;
      big = 1'((index / 6) % 2);
      address = (index / 12) % 16;
      size = (index / 192) % 4;
      atomic_op = bfa_atomic_op_e'((index / 768) % 8);
      kind = index / 6144;
      if (address % (1 << size) == 0) begin
        directed.push_back(atomic_stimulus(
                           kind == 0 ? MemAtomicStore : MemAtomicLoad,
                           atomic_op,
                           size,
                           address,
                           big,
                           edge_value(
                               pair == 5 ? 3 : pair, 1 << size
                           ),
                           edge_value(
                               pair == 5 ? 4 : EdgeChoices - 1 - pair, 1 << size)
                           ));
      end
    end

    // Carry and signed limits at 4 and 8 bytes
    for (int index = 0; index < 2 * 2 * 4 * 8 * HalfPairs; index++) begin
      pair = index % HalfPairs;
      atomic_op = bfa_atomic_op_e'((index / HalfPairs) % 8);
      address = 4 * ((index / (8 * HalfPairs)) % 4);
      size = 2 + (index / (32 * HalfPairs)) % 2;
      big = 1'(index / (64 * HalfPairs));
      if (address % (1 << size) == 0) begin
        directed.push_back(
            atomic_stimulus(
            MemAtomicLoad, atomic_op, size, address, big, HalfMemory[pair], HalfOperand[pair]));
      end
    end

    // Swap at every size and offset
    for (int index = 0; index < 4 * 16; index++) begin
      size = index / 16;
      address = index % 16;
      if (address % (1 << size) == 0) begin
        directed.push_back(atomic_stimulus(
                           MemAtomicSwap,
                           AtomicAdd,
                           size,
                           address,
                           1'(size & 1),
                           edge_value(
                               EdgeChoices - 1, 1 << size
                           ),
                           edge_value(
                               EdgeChoices - 1, 1 << size)
                           ));
      end
    end

    // Compare: a match, and a miss on each target byte, at every size up to 16 bytes
    for (int index = 0; index < 5 * 16 * 17; index++) begin
      miss = index % 17 - 1;
      address = (index / 17) % 16;
      size = index / (16 * 17);
      if (address % (1 << size) == 0 && miss < (1 << size)) begin
        directed.push_back(compare_stimulus(size, address, miss));
      end
    end

    // Plain accesses
    foreach (DirectedStrobes[index]) begin
      directed.push_back(plain_stimulus(MemWrite, DirectedStrobes[index]));
      directed.push_back(plain_stimulus(MemRead, DirectedStrobes[index]));
    end
  endtask

  // DRIVER AND CHECKER
  // Inputs change on the falling edge, and the outcome of the operation driven at one
  // falling edge is checked two falling edges later. An operation may be told that the one
  // two ahead of it writes its word. It then gets a stale old word, and the model works on
  // the old word with that operation's writes merged in, as the pipeline would see it.
  typedef struct {
    bit        valid;
    stimulus_t stimulus;
    outcome_t  outcome;
  } record_t;

  int unsigned checks;
  int unsigned errors;
  int unsigned issued;
  int unsigned forwarded;
  record_t     in_x1;
  record_t     in_x2;
  int unsigned reset_cycles;

  function automatic logic [DataWidth-1:0] merge_lanes(input logic [DataWidth-1:0] base,
                                                       input logic [DataWidth-1:0] update,
                                                       input logic [StrbWidth-1:0] mask);
    logic [DataWidth-1:0] merged;
    for (int lane = 0; lane < StrbWidth; lane++) begin
      merged[lane*8+:8] = mask[lane] ? update[lane*8+:8] : base[lane*8+:8];
    end
    return merged;
  endfunction

  task automatic check_outputs();
    if (!rst_n) begin
      if (x2_valid !== 1'b0 || x2_wmask !== '0) begin
        errors++;
        $error("valid or mask high in reset");
      end
      return;
    end
    if (x2_valid !== in_x2.valid) begin
      errors++;
      if (errors <= ReportsMax) $error("x2 valid %b, expected %b", x2_valid, in_x2.valid);
      return;
    end
    if (!in_x2.valid) begin
      if (x2_wmask !== '0) begin
        errors++;
        if (errors <= ReportsMax) $error("mask %h while idle", x2_wmask);
      end
      return;
    end
    checks++;
    if (x2_new !== in_x2.outcome.new_word || x2_wmask !== in_x2.outcome.mask ||
        x2_result !== in_x2.outcome.result) begin
      errors++;
      if (errors <= ReportsMax) begin
        $error(
            "op %p\n  operand %h compare %h old %h\n  new %h mask %h result %h\n  expected new %h mask %h result %h",
            in_x2.stimulus.op, in_x2.stimulus.operand, in_x2.stimulus.compare, in_x2.stimulus.old,
            x2_new, x2_wmask, x2_result, in_x2.outcome.new_word, in_x2.outcome.mask,
            in_x2.outcome.result);
      end
    end
  endtask

  task automatic drive(input bit valid, input stimulus_t stimulus);
    record_t   driven;
    stimulus_t effective;
    a_valid   = valid;
    a_forward = 1'b0;
    effective = stimulus;
    if (valid) begin
      // The operation in X2 is the one two ahead of this one
      if (in_x2.valid && rst_n && $urandom_range(0, 2) == 0) begin
        a_forward = 1'b1;
        forwarded++;
        effective.old = merge_lanes(stimulus.old, in_x2.outcome.new_word, in_x2.outcome.mask);
      end
      a_op = stimulus.op;
      a_operand = stimulus.operand;
      a_compare = stimulus.compare;
      a_old = stimulus.old;
      issued++;
    end else begin
      a_op = '0;
      a_operand = 'x;
      a_compare = 'x;
      a_old = 'x;
    end
    driven.valid = valid && rst_n;
    driven.stimulus = effective;
    if (driven.valid) driven.outcome = model(effective);
    in_x2 = in_x1;
    in_x1 = driven;
    if (!rst_n) begin
      in_x1.valid = 1'b0;
      in_x2.valid = 1'b0;
    end
  endtask

  task automatic step(input bit valid, input stimulus_t stimulus);
    check_outputs();
    drive(valid, stimulus);
    @(negedge clk);
  endtask

  initial begin
    stimulus_t idle;
    idle = '{op: '0, operand: '0, compare: '0, old: '0};
    checks = 0;
    errors = 0;
    issued = 0;
    forwarded = 0;
    reset_cycles = 0;
    in_x1 = '{valid: 1'b0, stimulus: idle, outcome: '{default: '0}};
    in_x2 = in_x1;
    a_valid = 1'b0;
    a_forward = 1'b0;
    a_op = '0;
    a_operand = '0;
    a_compare = '0;
    a_old = '0;
    build_directed();

    // Reset, with the first operation in the first cycle after it
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check_outputs();
    rst_n = 1'b1;

    // Directed, back to back
    while (directed.size() != 0) step(1'b1, directed.pop_front());
    $display("%0d directed operations", issued);

    // Random, mostly back to back, with one reset in the middle of traffic
    for (int unsigned count = 0; count < RandomOps; count++) begin
      if (count == ResetAt) begin
        // Reset lands with operations in A, X1 and X2, and the one after it starts at once
        step(1'b1, random_stimulus());
        check_outputs();
        rst_n = 1'b0;
        reset_cycles++;
        drive(1'b1, random_stimulus());
        @(negedge clk);
        check_outputs();
        drive(1'b1, random_stimulus());
        @(negedge clk);
        check_outputs();
        rst_n = 1'b1;
        drive(1'b0, idle);
        @(negedge clk);
      end
      if ($urandom_range(0, 9) == 0) step(1'b0, idle);
      else step(1'b1, random_stimulus());
    end
    step(1'b0, idle);
    step(1'b0, idle);
    check_outputs();

    $display("%0d operations issued, %0d checked, %0d forwarded, %0d errors, %0d resets in traffic",
             issued, checks, forwarded, errors, reset_cycles);
    if (errors != 0) begin
      $fatal(1, "%0d of %0d checks failed", errors, checks);
    end else if (checks < ChecksMin || forwarded < ChecksMin / 8) begin
      $fatal(1, "only %0d checks, at least %0d needed", checks, ChecksMin);
    end else begin
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
