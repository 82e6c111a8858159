// Three-stage execute unit for plain and AXI5 atomic operations on one 16-byte word.
module bfa_atomic_alu
  import bfa_pkg::*;
  import bfa_mem_pkg::*;
#(
    // No field applies here, but every unit takes the configuration
    /* verilator lint_off UNUSEDPARAM */
    parameter bfa_cfg_t Cfg = BfaDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        a_valid_i,
    input bfa_alu_op_t                 a_op_i,
    input logic        [DataWidth-1:0] a_operand_i,
    input logic        [DataWidth-1:0] a_compare_i,
    input logic        [DataWidth-1:0] a_old_i,
    input logic                        a_forward_i,  // the operation in X2 writes this word

    output logic                 x2_valid_o,
    output logic [DataWidth-1:0] x2_new_o,
    output logic [StrbWidth-1:0] x2_wmask_o,
    output logic [DataWidth-1:0] x2_result_o
);

  localparam int unsigned ValueBytes = 8;
  localparam int unsigned ValueWidth = 64;
  localparam int unsigned HalfWidth = 32;
  localparam int unsigned LaneWidth = 4;
  localparam int unsigned ValueIndexWidth = 3;

  typedef enum logic [2:0] {
    ActionKeep,
    ActionReplace,
    ActionCompare,
    ActionClear,
    ActionToggle,
    ActionSet
  } lane_action_e;

  function automatic logic [DataWidth-1:0] merge_bytes(input logic [DataWidth-1:0] base,
                                                       input logic [DataWidth-1:0] update,
                                                       input logic [StrbWidth-1:0] mask);
    logic [DataWidth-1:0] merged;
    for (int lane = 0; lane < StrbWidth; lane++) begin
      merged[lane*8+:8] = mask[lane] ? update[lane*8+:8] : base[lane*8+:8];
    end
    return merged;
  endfunction

  // STAGE REGISTERS
  logic                                 x1_valid_q;
  bfa_mem_kind_e                        x1_kind_q;
  bfa_atomic_op_e                       x1_atomic_op_q;
  logic                                 x1_big_endian_q;
  logic           [      StrbWidth-1:0] x1_strb_q;
  logic                                 x1_arithmetic_q;
  lane_action_e                         x1_action_q;
  logic           [                2:0] x1_top_byte_q;
  logic           [      DataWidth-1:0] x1_operand_q;
  logic           [      DataWidth-1:0] x1_compare_q;
  logic           [      DataWidth-1:0] x1_old_q;
  logic           [     ValueWidth-1:0] x1_memory_value_q;
  logic           [     ValueWidth-1:0] x1_operand_value_q;
  logic                                 x1_late_q;  // merge the word written at W
  logic           [     ValueBytes-1:0] x1_take_value_q;  // memory value bytes taken from W

  logic                                 x2_valid_q;
  logic                                 x2_arithmetic_q;
  bfa_atomic_op_e                       x2_atomic_op_q;
  logic                                 x2_big_endian_q;
  logic           [                2:0] x2_top_byte_q;
  logic           [      StrbWidth-1:0] x2_strb_q;
  logic           [      StrbWidth-1:0] x2_wmask_q;
  logic           [     ValueWidth-1:0] x2_memory_value_q;
  logic           [     ValueWidth-1:0] x2_operand_value_q;
  logic           [      HalfWidth-1:0] x2_low_sum_q;
  logic                                 x2_carry_q;
  logic                                 x2_low_below_q;
  logic           [      DataWidth-1:0] x2_in_place_q;
  logic           [      DataWidth-1:0] x2_old_q;

  logic           [      DataWidth-1:0] w_new_q;
  logic           [      StrbWidth-1:0] w_wmask_q;
  logic           [     ValueWidth-1:0] w_value_q;  // result value, extended for the follower

  // A: DECODE
  logic                                 a_arithmetic;
  logic                                 a_signed;
  lane_action_e                         a_action;
  logic           [ValueIndexWidth-1:0] a_top_byte;  // operand bytes minus one

  assign a_arithmetic = op_arithmetic(a_op_i.kind, a_op_i.atomic_op);
  assign a_signed = a_op_i.atomic_op inside {AtomicSmax, AtomicSmin};
  assign a_top_byte = (ValueIndexWidth'(1) << a_op_i.size[1:0]) - ValueIndexWidth'(1);

  always_comb begin
    a_action = ActionKeep;
    unique case (a_op_i.kind)
      MemWrite, MemAtomicSwap: a_action = ActionReplace;
      MemAtomicCompare: a_action = ActionCompare;
      MemAtomicStore, MemAtomicLoad: begin
        unique case (a_op_i.atomic_op)
          AtomicClr: a_action = ActionClear;
          AtomicEor: a_action = ActionToggle;
          AtomicSet: a_action = ActionSet;
          default:   a_action = ActionKeep;
        endcase
      end
      default: a_action = ActionKeep;
    endcase
  end

  // A: EARLY FORWARD
  // The lanes that the operation in X2 writes in place are already in its registers.
  // Its arithmetic lanes still hold their old bytes here, and reach this operation in X1.
  logic [DataWidth-1:0] a_old;

  assign a_old = a_forward_i && x2_valid_q ? merge_bytes(
      a_old_i, x2_in_place_q, x2_wmask_q
  ) : a_old_i;

  // A: OPERAND GATHER
  // Value byte k of an operand sits at lane offset + k, or offset + n - 1 - k when big
  // endian. The offset is aligned to the size n, so both are an OR into the offset.
  logic [ValueWidth-1:0] a_memory_value;
  logic [ValueWidth-1:0] a_operand_value;

  always_comb begin
    logic [LaneWidth-1:0] lane;
    logic [LaneWidth-1:0] sign_lane;
    logic [          7:0] memory_fill;
    logic [          7:0] operand_fill;

    sign_lane = {a_op_i.offset[3], a_op_i.offset[2:0] | (a_op_i.big_endian ? 3'd0 : a_top_byte)};
    memory_fill = {8{a_signed && a_old[sign_lane*8+7]}};
    operand_fill = {8{a_signed && a_operand_i[sign_lane*8+7]}};

    for (int position = 0; position < ValueBytes; position++) begin
      lane = {
        a_op_i.offset[3],
        a_op_i.offset[2:0] | (a_op_i.big_endian ? a_top_byte ^ ValueIndexWidth'(position)
                                                : ValueIndexWidth'(position))
      };
      if (ValueIndexWidth'(position) <= a_top_byte) begin
        a_memory_value[position*8+:8]  = a_old[lane*8+:8];
        a_operand_value[position*8+:8] = a_operand_i[lane*8+:8];
      end else begin
        a_memory_value[position*8+:8]  = memory_fill;
        a_operand_value[position*8+:8] = operand_fill;
      end
    end
  end

  // Bytes of this operation's memory value that the one in X2 writes, from its result
  logic [ValueWidth-1:0] follower_value;
  logic [ValueBytes-1:0] follower_take;

  // A TO X1 REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x1_valid_q      <= 1'b0;
      x1_kind_q       <= MemRead;
      x1_atomic_op_q  <= AtomicAdd;
      x1_big_endian_q <= 1'b0;
      x1_strb_q       <= '0;
      x1_arithmetic_q <= 1'b0;
      x1_action_q     <= ActionKeep;
      x1_top_byte_q   <= '0;
      x1_late_q       <= 1'b0;
      x1_take_value_q <= '0;
    end else begin
      x1_valid_q <= a_valid_i;
      if (a_valid_i) begin
        x1_kind_q       <= a_op_i.kind;
        x1_atomic_op_q  <= a_op_i.atomic_op;
        x1_big_endian_q <= a_op_i.big_endian;
        x1_strb_q       <= a_op_i.strb;
        x1_arithmetic_q <= a_arithmetic;
        x1_action_q     <= a_action;
        x1_top_byte_q   <= a_top_byte;
        x1_late_q       <= a_forward_i && x2_valid_q;
        x1_take_value_q <= a_forward_i && x2_valid_q ? follower_take : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_i) begin
      x1_operand_q       <= a_operand_i;
      x1_compare_q       <= a_compare_i;
      x1_old_q           <= a_old;
      x1_memory_value_q  <= a_memory_value;
      x1_operand_value_q <= a_operand_value;
    end
  end

  // X1: LATE FORWARD
  // Only a register or the value taken from W feeds the adder, so X1 holds one carry chain.
  logic [ DataWidth-1:0] x1_old;
  logic [ValueWidth-1:0] x1_memory_value;

  assign x1_old = x1_late_q ? merge_bytes(x1_old_q, w_new_q, w_wmask_q) : x1_old_q;
  always_comb begin
    for (int position = 0; position < ValueBytes; position++) begin
      x1_memory_value[position*8+:8] = x1_take_value_q[position] ? w_value_q[position*8+:8] :
          x1_memory_value_q[position*8+:8];
    end
  end

  // X1: LOW HALF
  // The add and the compare run side by side, each one 32-bit prefix tree. The compare
  // is the borrow of memory minus operand.
  logic [HalfWidth-1:0] x1_low_sum;
  logic                 x1_low_carry;
  // The compare needs only the carry out
  // verilator lint_off UNUSEDSIGNAL
  logic [HalfWidth-1:0] x1_low_difference;
  // verilator lint_on UNUSEDSIGNAL
  logic                 x1_low_no_borrow;
  logic                 x1_low_below;

  bfa_prefix_add #(
      .Width(HalfWidth)
  ) u_low_add (
      .a_i    (x1_memory_value[HalfWidth-1:0]),
      .b_i    (x1_operand_value_q[HalfWidth-1:0]),
      .carry_i(1'b0),
      .sum_o  (x1_low_sum),
      .carry_o(x1_low_carry)
  );

  bfa_prefix_add #(
      .Width(HalfWidth)
  ) u_low_compare (
      .a_i    (x1_memory_value[HalfWidth-1:0]),
      .b_i    (~x1_operand_value_q[HalfWidth-1:0]),
      .carry_i(1'b1),
      .sum_o  (x1_low_difference),
      .carry_o(x1_low_no_borrow)
  );

  assign x1_low_below = !x1_low_no_borrow;

  // X1: COMPARE AND IN-PLACE LANES
  // Bitwise operations do not care about byte order or position, so they are done on
  // the lanes themselves. Arithmetic lanes keep the old bytes here and are replaced in X2.
  logic                 x1_match;
  logic [DataWidth-1:0] x1_in_place;
  logic [StrbWidth-1:0] x1_wmask;

  always_comb begin
    x1_match = 1'b1;
    for (int lane = 0; lane < StrbWidth; lane++) begin
      if (x1_strb_q[lane] && x1_compare_q[lane*8+:8] != x1_old[lane*8+:8]) begin
        x1_match = 1'b0;
      end
    end
  end

  always_comb begin
    x1_in_place = x1_old;
    for (int lane = 0; lane < StrbWidth; lane++) begin
      if (x1_strb_q[lane]) begin
        unique case (x1_action_q)
          ActionReplace: x1_in_place[lane*8+:8] = x1_operand_q[lane*8+:8];
          ActionCompare:
          x1_in_place[lane*8+:8] = x1_match ? x1_operand_q[lane*8+:8] : x1_old[lane*8+:8];
          ActionClear: x1_in_place[lane*8+:8] = x1_old[lane*8+:8] & ~x1_operand_q[lane*8+:8];
          ActionToggle: x1_in_place[lane*8+:8] = x1_old[lane*8+:8] ^ x1_operand_q[lane*8+:8];
          ActionSet: x1_in_place[lane*8+:8] = x1_old[lane*8+:8] | x1_operand_q[lane*8+:8];
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    x1_wmask = '0;
    if (x1_valid_q) begin
      unique case (x1_kind_q)
        MemWrite, MemAtomicStore, MemAtomicLoad, MemAtomicSwap: x1_wmask = x1_strb_q;
        MemAtomicCompare: x1_wmask = x1_match ? x1_strb_q : '0;
        default: x1_wmask = '0;
      endcase
    end
  end

  // X1 TO X2 REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x2_valid_q      <= 1'b0;
      x2_arithmetic_q <= 1'b0;
      x2_atomic_op_q  <= AtomicAdd;
      x2_big_endian_q <= 1'b0;
      x2_top_byte_q   <= '0;
      x2_strb_q       <= '0;
      x2_wmask_q      <= '0;
    end else begin
      x2_valid_q <= x1_valid_q;
      x2_wmask_q <= x1_wmask;
      if (x1_valid_q) begin
        x2_arithmetic_q <= x1_arithmetic_q;
        x2_atomic_op_q  <= x1_atomic_op_q;
        x2_big_endian_q <= x1_big_endian_q;
        x2_top_byte_q   <= x1_top_byte_q;
        x2_strb_q       <= x1_strb_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (x1_valid_q) begin
      x2_memory_value_q  <= x1_memory_value;
      x2_operand_value_q <= x1_operand_value_q;
      x2_low_sum_q       <= x1_low_sum;
      x2_carry_q         <= x1_low_carry;
      x2_low_below_q     <= x1_low_below;
      x2_in_place_q      <= x1_in_place;
      x2_old_q           <= x1_old;
    end
  end

  // X2: HIGH HALF
  logic [HalfWidth-1:0] x2_memory_high;
  logic [HalfWidth-1:0] x2_operand_high;
  logic [HalfWidth-1:0] x2_high_sum;
  // verilator lint_off UNUSEDSIGNAL
  logic                 x2_high_carry;  // the 64-bit sum wraps
  logic [HalfWidth-1:0] x2_high_difference;  // the compare needs only the carry out
  // verilator lint_on UNUSEDSIGNAL
  logic                 x2_flip;
  logic [HalfWidth-1:0] x2_memory_key;
  logic [HalfWidth-1:0] x2_operand_key;
  logic                 x2_high_no_borrow;
  logic                 x2_high_below;
  logic                 x2_high_equal;
  logic                 x2_memory_below;

  assign x2_memory_high  = x2_memory_value_q[ValueWidth-1:HalfWidth];
  assign x2_operand_high = x2_operand_value_q[ValueWidth-1:HalfWidth];

  bfa_prefix_add #(
      .Width(HalfWidth)
  ) u_high_add (
      .a_i    (x2_memory_high),
      .b_i    (x2_operand_high),
      .carry_i(x2_carry_q),
      .sum_o  (x2_high_sum),
      .carry_o(x2_high_carry)
  );

  // Flipping both sign bits turns the signed compare into an unsigned one
  assign x2_flip = x2_atomic_op_q inside {AtomicSmax, AtomicSmin};
  assign x2_memory_key = {x2_memory_high[HalfWidth-1] ^ x2_flip, x2_memory_high[HalfWidth-2:0]};
  assign x2_operand_key = {x2_operand_high[HalfWidth-1] ^ x2_flip, x2_operand_high[HalfWidth-2:0]};

  bfa_prefix_add #(
      .Width(HalfWidth)
  ) u_high_compare (
      .a_i    (x2_memory_key),
      .b_i    (~x2_operand_key),
      .carry_i(1'b1),
      .sum_o  (x2_high_difference),
      .carry_o(x2_high_no_borrow)
  );

  assign x2_high_below   = !x2_high_no_borrow;
  assign x2_high_equal   = x2_memory_high == x2_operand_high;
  assign x2_memory_below = x2_high_below || (x2_high_equal && x2_low_below_q);

  // X2: RESULT SELECT
  logic [ValueWidth-1:0] x2_value;

  always_comb begin
    unique case (x2_atomic_op_q)
      AtomicSmax, AtomicUmax: x2_value = x2_memory_below ? x2_operand_value_q : x2_memory_value_q;
      AtomicSmin, AtomicUmin: x2_value = x2_memory_below ? x2_memory_value_q : x2_operand_value_q;
      default: x2_value = {x2_high_sum, x2_low_sum_q};
    endcase
  end

  // X2: LANE PLACEMENT
  // Lane j takes value byte (j mod n), mirrored within the operand when big endian.
  always_comb begin
    logic [ValueIndexWidth-1:0] position;

    x2_new_o = x2_in_place_q;
    for (int lane = 0; lane < StrbWidth; lane++) begin
      position = (ValueIndexWidth'(lane) & x2_top_byte_q) ^
          (x2_big_endian_q ? x2_top_byte_q : ValueIndexWidth'(0));
      if (x2_arithmetic_q && x2_strb_q[lane]) begin
        x2_new_o[lane*8+:8] = x2_value[position*8+:8];
      end
    end
  end

  // X2: VALUE FOR THE FOLLOWER
  // The operation in A takes the bytes of its memory value that this one writes from its
  // result, placed as the follower gathers them, and the sign bytes too when its top byte
  // is one of them. Every select is known before the result arrives, so this runs beside
  // the lane placement.

  always_comb begin
    logic [      LaneWidth-1:0] lane;
    logic [ValueIndexWidth-1:0] source;
    logic [                7:0] fill;

    for (int position = 0; position < ValueBytes; position++) begin
      lane = {
        a_op_i.offset[3],
        a_op_i.offset[2:0] | (a_op_i.big_endian ? a_top_byte ^ ValueIndexWidth'(position)
                                                : ValueIndexWidth'(position))
      };
      source = (lane[ValueIndexWidth-1:0] & x2_top_byte_q) ^
          (x2_big_endian_q ? x2_top_byte_q : ValueIndexWidth'(0));
      follower_value[position*8+:8] = x2_value[source*8+:8];
      follower_take[position] = x2_arithmetic_q && x2_strb_q[lane];
    end
    fill = {8{a_signed && follower_value[a_top_byte*8+7]}};
    for (int position = 0; position < ValueBytes; position++) begin
      if (ValueIndexWidth'(position) > a_top_byte) begin
        follower_value[position*8+:8] = fill;
        follower_take[position] = follower_take[a_top_byte];
      end
    end
  end

  // X2 TO W COPIES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_wmask_q <= '0;
    end else begin
      w_wmask_q <= x2_valid_q ? x2_wmask_q : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    w_new_q   <= x2_new_o;
    w_value_q <= follower_value;
  end

  assign x2_valid_o  = x2_valid_q;
  assign x2_wmask_o  = x2_wmask_q;
  assign x2_result_o = x2_old_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic [StrbWidth-1:0] operand_lanes(input logic [2:0] size,
                                                         input logic [LaneWidth-1:0] offset);
    logic [StrbWidth-1:0] lanes;
    for (int lane = 0; lane < StrbWidth; lane++) begin
      lanes[lane] = lane >= int'(offset) && lane < int'(offset) + (1 << size);
    end
    return lanes;
  endfunction

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(a_valid_i));

  a_op_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) a_valid_i |-> !$isunknown(a_op_i));

  logic [StrbWidth-1:0] a_target_lanes;
  assign a_target_lanes = operand_lanes(a_op_i.size, a_op_i.offset);

  a_atomic_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_valid_i && a_op_i.kind inside {MemAtomicStore, MemAtomicLoad, MemAtomicSwap} |->
      a_op_i.size <= 3'd3 && a_op_i.strb == a_target_lanes);

  a_compare_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_valid_i && a_op_i.kind == MemAtomicCompare |->
      a_op_i.size <= 3'd4 && a_op_i.strb == a_target_lanes);

  a_kind_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_valid_i |-> a_op_i.kind inside {MemRead, MemWrite, MemAtomicStore, MemAtomicLoad,
                                        MemAtomicSwap, MemAtomicCompare});

  a_mask_within_strobes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (x2_wmask_o & ~x2_strb_q) == '0);

  a_mask_only_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !x2_valid_o |-> x2_wmask_o == '0);

  a_read_writes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_valid_i && a_op_i.kind == MemRead |=> ##1 x2_wmask_o == '0);

  a_atomic_writes_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_valid_i && a_op_i.kind inside {MemAtomicStore, MemAtomicLoad, MemAtomicSwap} |=> ##1
      x2_wmask_o == x2_strb_q);

  // Bytes are taken from W only behind an arithmetic atomic
  a_take_value_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    x1_valid_q && x1_take_value_q != '0 |-> x1_late_q && $past(
      x2_arithmetic_q
  ));

  for (genvar lane = 0; lane < StrbWidth; lane++) begin : g_lane_check
    a_unmasked_lane_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      x2_valid_o && !x2_wmask_o[lane] |-> x2_new_o[lane*8+:8] == x2_result_o[lane*8+:8]);
  end
`endif

endmodule
