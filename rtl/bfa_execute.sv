// Execute stages R to W around the atomic ALU, with the coherence outputs they produce.
module bfa_execute
  import bfa_pkg::*;
  import bfa_mem_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // R stage
    input logic          r_valid_i,
    input bfa_issue_t    r_item_i,
    input bfa_operands_t r_operands_i,

    // Line RAM
    output logic                   line_read_valid_o,
    output logic [SlotIdWidth-1:0] line_read_slot_o,
    input  logic [  LineWidth-1:0] line_read_data_i,
    output logic                   line_write_valid_o,
    output logic [SlotIdWidth-1:0] line_write_slot_o,
    output logic [  LineWidth-1:0] line_write_data_o,
    output logic [  LineBytes-1:0] line_write_mask_o,

    // Operation table
    output logic                            table_read_valid_o,
    output logic            [OpIdWidth-1:0] table_read_entry_o,
    input  bfa_op_control_t                 table_control_i,
    input  bfa_operands_t                   operands_i,

    input logic [LineWidth-1:0] fill_data_i,

    // Slot states
    output logic                   dirty_set_o,
    output logic [SlotIdWidth-1:0] dirty_slot_o,

    // Results at W
    output logic             resp_valid_o,
    output bfa_mem_resp_t    resp_o,
    output logic             write_clean_valid_o,
    output bfa_write_clean_t write_clean_o,
    output logic             comp_ack_valid_o,
    output bfa_comp_ack_t    comp_ack_o,

    // Acquire queue
    output logic         acquire_valid_o,
    input  logic         acquire_ready_i,
    output bfa_acquire_t acquire_o,
    output logic         acquire_room_o,

    // Snoop answers
    input  logic                              answer_valid_i,
    input  bfa_ack_e                          answer_kind_i,
    input  logic           [SnoopIdWidth-1:0] answer_snoop_i,
    output logic           [             2:0] answer_free_o,
    output logic                              snoop_rsp_valid_o,
    output bfa_snoop_rsp_t                    snoop_rsp_o
);

  localparam int unsigned AcquireDepth = 2;
  localparam int unsigned AnswerDepth = 4;

  typedef logic [WordsPerLine-1:0][DataWidth-1:0] line_words_t;
  typedef logic [WordsPerLine-1:0][StrbWidth-1:0] line_masks_t;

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
  logic                          a_valid_q;
  bfa_issue_t                    a_item_q;
  bfa_operands_t                 a_operands_q;
  line_words_t                   a_fill_line_q;
  logic          [StrbWidth-1:0] a_bypass_mask_q;  // lanes written by W while R read
  logic          [DataWidth-1:0] a_bypass_word_q;
  logic                          a_from_w_q;  // the operation now in W writes this slot
  logic                          a_from_fill_q;  // the operation now in X2 fills this slot
  logic                          a_alu_forward_q;  // and it writes this word

  logic                          x1_valid_q;
  bfa_issue_t                    x1_item_q;
  line_words_t                   x1_fill_line_q;

  logic                          x2_valid_q;
  bfa_issue_t                    x2_item_q;
  line_words_t                   x2_fill_line_q;

  logic                          w_valid_q;
  // Fields used only by earlier stages ride along to W
  // verilator lint_off UNUSEDSIGNAL
  bfa_issue_t                    w_item_q;
  // verilator lint_on UNUSEDSIGNAL
  line_words_t                   w_fill_line_q;
  logic          [DataWidth-1:0] w_new_q;
  logic          [StrbWidth-1:0] w_wmask_q;
  logic          [DataWidth-1:0] w_result_q;

  logic                          r_is_op;
  logic                          a_is_op;
  logic                          x1_is_op;
  logic                          x2_is_op;
  logic                          w_is_op;

  assign r_is_op  = r_valid_i && r_item_i.kind == IssueOp;
  assign a_is_op  = a_valid_q && a_item_q.kind == IssueOp;
  assign x1_is_op = x1_valid_q && x1_item_q.kind == IssueOp;
  assign x2_is_op = x2_valid_q && x2_item_q.kind == IssueOp;
  assign w_is_op  = w_valid_q && w_item_q.kind == IssueOp;

  // W WRITE
  // A fill writes its whole line with the first operation merged in. Other operations
  // write their own word.
  line_words_t w_word_data;
  line_masks_t w_word_mask;

  always_comb begin
    for (int word = 0; word < WordsPerLine; word++) begin
      logic own_word;
      own_word = w_item_q.control.word == WordIndexWidth'(word);
      if (w_item_q.fill) begin
        w_word_data[word] = own_word ? merge_bytes(w_fill_line_q[word], w_new_q, w_wmask_q) :
            w_fill_line_q[word];
        w_word_mask[word] = w_is_op ? '1 : '0;
      end else begin
        w_word_data[word] = w_new_q;
        w_word_mask[word] = w_is_op && own_word ? w_wmask_q : '0;
      end
    end
  end

  assign line_write_valid_o = w_is_op && (w_item_q.fill || |w_wmask_q);
  assign line_write_slot_o  = w_item_q.slot;
  assign line_write_data_o  = w_word_data;
  assign line_write_mask_o  = w_word_mask;

  // R: RAM READS AND FORWARD SELECTS
  // A read in R of the line written in W returns old data, so the written word is kept
  // for A. Every other forward into A is chosen here from registered slots and words.
  line_words_t fill_words;
  bfa_issue_t  r_item;

  assign fill_words = fill_data_i;
  assign line_read_valid_o = r_valid_i && (r_is_op && !r_item_i.fill
      || r_item_i.kind == IssueSnoopRead || r_item_i.kind == IssueAcquire && r_item_i.evict_dirty);
  assign line_read_slot_o = r_item_i.slot;
  assign table_read_valid_o = r_is_op && r_item_i.from_table;
  assign table_read_entry_o = r_item_i.entry;

  // Queued operations take their control fields from the table here
  always_comb begin
    r_item = r_item_i;
    if (r_item_i.from_table) begin
      r_item.control = table_control_i;
    end
  end

  logic r_bypass;
  logic r_from_w;
  logic r_from_fill;
  logic r_alu_forward;

  assign r_bypass = r_is_op && w_is_op && w_item_q.slot == r_item_i.slot;
  assign r_from_w = r_is_op && !r_item_i.fill && x2_is_op && x2_item_q.slot == r_item_i.slot;
  assign r_from_fill = r_is_op && !r_item_i.fill && x1_is_op && x1_item_q.fill
      && x1_item_q.slot == r_item_i.slot;
  assign r_alu_forward = r_is_op && !r_item_i.fill && x1_is_op && x1_item_q.slot == r_item_i.slot
      && x1_item_q.control.word == r_item_i.control.word;

  // A: OLD WORD
  // RAM word, then the word W wrote while R read, then the word W writes now. A fill two
  // ahead replaces all of them with its line, and the ALU adds what it writes in place.
  bfa_operands_t                 operands;
  line_words_t                   read_words;
  logic          [DataWidth-1:0] read_word;
  logic          [DataWidth-1:0] old_word;
  bfa_alu_op_t                   alu_op;

  assign operands   = a_item_q.from_table ? operands_i : a_operands_q;
  assign read_words = line_read_data_i;

  always_comb begin
    read_word = merge_bytes(read_words[a_item_q.control.word], a_bypass_word_q, a_bypass_mask_q);
    if (a_from_w_q) begin
      read_word = merge_bytes(read_word, w_word_data[a_item_q.control.word],
                              w_word_mask[a_item_q.control.word]);
    end
    old_word = a_from_fill_q ? x2_fill_line_q[a_item_q.control.word] : read_word;
  end

  assign alu_op.kind = a_item_q.control.kind;
  assign alu_op.atomic_op = a_item_q.control.atomic_op;
  assign alu_op.big_endian = a_item_q.control.big_endian;
  assign alu_op.size = a_item_q.control.size;
  assign alu_op.offset = a_item_q.control.offset;
  assign alu_op.strb = operands.strb;

  // ALU OUTPUTS
  logic                 alu_valid;
  logic [DataWidth-1:0] alu_new;
  logic [StrbWidth-1:0] alu_wmask;
  logic [DataWidth-1:0] alu_result;

  bfa_atomic_alu #(
      .Cfg(Cfg)
  ) u_alu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .a_valid_i  (a_is_op),
      .a_op_i     (alu_op),
      .a_operand_i(operands.data),
      .a_compare_i(operands.compare),
      .a_old_i    (old_word),
      .a_forward_i(a_alu_forward_q),
      .x2_valid_o (alu_valid),
      .x2_new_o   (alu_new),
      .x2_wmask_o (alu_wmask),
      .x2_result_o(alu_result)
  );

  // PIPELINE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q  <= 1'b0;
      x1_valid_q <= 1'b0;
      x2_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else begin
      a_valid_q  <= r_valid_i;
      x1_valid_q <= a_valid_q;
      x2_valid_q <= x1_valid_q;
      w_valid_q  <= x2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    a_item_q <= r_item;
    a_operands_q <= r_operands_i;
    a_bypass_mask_q <= r_item_i.fill ? '1 : r_bypass ? w_word_mask[r_item_i.control.word] : '0;
    a_bypass_word_q <= r_item_i.fill ? fill_words[r_item_i.control.word] :
        w_word_data[r_item_i.control.word];
    a_from_w_q <= r_from_w;
    a_from_fill_q <= r_from_fill;
    a_alu_forward_q <= r_alu_forward;
    if (r_is_op && r_item_i.fill) begin
      a_fill_line_q <= fill_data_i;
    end

    x1_item_q      <= a_item_q;
    x1_fill_line_q <= a_fill_line_q;

    x2_item_q      <= x1_item_q;
    x2_fill_line_q <= x1_fill_line_q;

    w_item_q       <= x2_item_q;
    w_fill_line_q  <= x2_fill_line_q;
    w_new_q        <= alu_new;
    w_wmask_q      <= alu_valid ? alu_wmask : '0;
    w_result_q     <= alu_result;
  end

  // W OUTPUTS
  assign resp_valid_o = w_is_op;
  assign resp_o.tag   = w_item_q.control.tag;
  assign resp_o.data  = w_result_q;

  // Each taken write-clean credit is spent here, even when nothing was written
  always_comb begin
    write_clean_o.line = w_item_q.line;
    for (int word = 0; word < WordsPerLine; word++) begin
      logic own_word;
      own_word = w_item_q.control.word == WordIndexWidth'(word);
      write_clean_o.data[word*DataWidth+:DataWidth] = own_word ? w_new_q : '0;
      write_clean_o.mask[word*StrbWidth+:StrbWidth] = own_word ? w_wmask_q : '0;
    end
  end

  assign write_clean_valid_o = w_is_op && w_item_q.write_through;
  assign dirty_set_o = w_is_op && |w_wmask_q && !w_item_q.write_through;
  assign dirty_slot_o = w_item_q.slot;

  assign comp_ack_valid_o   = w_is_op && w_item_q.fill;
  assign comp_ack_o.tracker = w_item_q.tracker;
  assign comp_ack_o.line    = w_item_q.line;

  // ACQUIRE QUEUE
  // Room is counted when the victim read issues, so a push in A always finds a place. The
  // entries shift toward the head, so the req output comes straight from a register.
  bfa_acquire_t [      AcquireDepth-1:0] acquire_q;
  logic         [$clog2(AcquireDepth):0] acquire_count_q;
  logic                                  acquire_push;
  logic                                  acquire_pop;
  logic         [$clog2(AcquireDepth):0] acquire_slot;
  bfa_acquire_t                          acquire_entry;

  assign acquire_push              = a_valid_q && a_item_q.kind == IssueAcquire;
  assign acquire_pop               = acquire_valid_o && acquire_ready_i;
  assign acquire_slot              = acquire_count_q - acquire_pop;

  assign acquire_entry.tracker     = a_item_q.tracker;
  assign acquire_entry.line        = a_item_q.line;
  assign acquire_entry.evict_valid = a_item_q.evict_valid;
  assign acquire_entry.evict_line  = a_item_q.evict_line;
  assign acquire_entry.evict_dirty = a_item_q.evict_dirty;
  assign acquire_entry.evict_data  = a_item_q.evict_dirty ? line_read_data_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquire_count_q <= '0;
    end else begin
      acquire_count_q <= acquire_count_q + acquire_push - acquire_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < AcquireDepth; index++) begin
      if (acquire_push && 32'(acquire_slot) == index) begin
        acquire_q[index] <= acquire_entry;
      end else if (acquire_pop && index + 1 < AcquireDepth) begin
        acquire_q[index] <= acquire_q[index+1];
      end
    end
  end

  assign acquire_valid_o = acquire_count_q != '0;
  assign acquire_o       = acquire_q[0];

  logic [$clog2(AcquireDepth)+1:0] acquire_claimed;

  assign acquire_claimed = acquire_count_q + (r_valid_i && r_item_i.kind == IssueAcquire)
      + acquire_push - acquire_pop;
  assign acquire_room_o = 32'(acquire_claimed) < AcquireDepth;

  // SNOOP ANSWERS
  // Data answers from snoop reads go out at once; answers without data wait in a
  // small queue whose room the dispatcher checks before it accepts a snoop.
  typedef struct packed {
    bfa_ack_e                kind;
    logic [SnoopIdWidth-1:0] snoop;
  } answer_t;

  answer_t                                  answer_q       [AnswerDepth];
  logic           [$clog2(AnswerDepth)-1:0] answer_head_q;
  logic           [  $clog2(AnswerDepth):0] answer_count_q;
  logic                                     data_answer;
  logic                                     answer_pop;
  logic                                     rsp_valid_q;
  bfa_snoop_rsp_t                           rsp_q;

  assign data_answer = a_valid_q && a_item_q.kind == IssueSnoopRead;
  assign answer_pop  = !data_answer && answer_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_head_q  <= '0;
      answer_count_q <= '0;
      rsp_valid_q    <= 1'b0;
    end else begin
      if (answer_pop) begin
        answer_head_q <= answer_head_q + 1'b1;
      end
      answer_count_q <= answer_count_q + answer_valid_i - answer_pop;
      rsp_valid_q    <= data_answer || answer_count_q != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (answer_valid_i) begin
      answer_q[answer_head_q+answer_count_q[$clog2(AnswerDepth)-1:0]] <=
          '{kind: answer_kind_i, snoop: answer_snoop_i};
    end
    if (data_answer) begin
      rsp_q.kind  <= a_item_q.snoop_kind == SnpShared ? AckRspSData : AckRspIData;
      rsp_q.snoop <= a_item_q.snoop;
      rsp_q.data  <= line_read_data_i;
    end else begin
      rsp_q.kind  <= answer_q[answer_head_q].kind;
      rsp_q.snoop <= answer_q[answer_head_q].snoop;
      rsp_q.data  <= '0;
    end
  end

  assign answer_free_o     = 3'(AnswerDepth - answer_count_q);
  assign snoop_rsp_valid_o = rsp_valid_q;
  assign snoop_rsp_o       = rsp_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_alu_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alu_valid == x2_is_op);

  a_acquire_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acquire_push |-> 32'(acquire_count_q) < AcquireDepth || acquire_pop);

  a_acquire_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acquire_valid_o && !acquire_ready_i |=> acquire_valid_o && $stable(
      acquire_o
  ));

  a_answer_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer_valid_i |-> 32'(answer_count_q) < AnswerDepth || answer_pop);

  a_fill_writes_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    comp_ack_valid_o |-> line_write_valid_o && line_write_mask_o == '1);

  a_forward_decided_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_is_op && !a_item_q.fill |-> a_from_w_q == (w_is_op && w_item_q.slot == a_item_q.slot)
      && a_alu_forward_q == (x2_is_op && x2_item_q.slot == a_item_q.slot
      && x2_item_q.control.word == a_item_q.control.word));

  // The issue stage keeps one cycle between operations on one word, and two behind an
  // arithmetic atomic unless the follower takes its value whole
  a_same_word_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_is_op && x1_is_op && x1_item_q.slot == a_item_q.slot |->
      !x1_item_q.fill && x1_item_q.control.word != a_item_q.control.word);

  a_table_word_known_at_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_is_op && r_item_i.from_table |-> table_control_i.word == r_item_i.control.word);

  a_line_reads_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_i && r_item_i.kind != IssueOp |-> !(w_valid_q && w_item_q.slot == r_item_i.slot));
`endif

endmodule
