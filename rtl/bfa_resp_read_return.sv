// R channel of one AXI port: burst and atomic pick, beat issue, slot data RAM and R slice.

module bfa_resp_read_return
  import bfa_pkg::*;
#(
    parameter int unsigned NumSlots = 64,
    parameter int unsigned StatusEntries = 4,

    localparam int unsigned SlotWidth = (NumSlots > 1) ? $clog2(NumSlots) : 1,
    localparam int unsigned CountWidth = 9,
    localparam int unsigned StatusIndexWidth = $clog2(StatusEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot state
    input logic        [  NumSlots-1:0]                busy_i,
    input logic        [  NumSlots-1:0]                done_i,
    input logic        [  NumSlots-1:0]                first_i,
    input logic        [  NumSlots-1:0]                last_i,
    input logic        [  NumSlots-1:0]                read_i,
    input logic        [  NumSlots-1:0]                zero_i,
    input logic        [  NumSlots-1:0]                status_i,
    input logic        [   IdWidth-1:0]                id_i             [     NumSlots],
    input logic        [           1:0]                resp_i           [     NumSlots],
    input logic        [CountWidth-1:0]                count_i          [     NumSlots],
    input bfa_status_t                                 status_word_i    [StatusEntries],
    input logic        [  NumSlots-1:0]                head_i,
    input logic        [  NumSlots-1:0]                linked_i,
    input logic        [  NumSlots-1:0][SlotWidth-1:0] next_i,
    input logic                                        read_alloc_i,
    input logic        [ SlotWidth-1:0]                read_alloc_slot_i,

    // Atomic R beats, in AW order
    input  logic             atomic_valid_i,
    input  bfa_atomic_read_t atomic_i,
    output logic             atomic_pop_o,

    // Slot data written by completions
    input logic                 ram_write_i,
    input logic [SlotWidth-1:0] ram_write_slot_i,
    input logic [DataWidth-1:0] ram_write_data_i,

    // Slot updates of this cycle
    output logic                     read_pop_o,
    output logic [    SlotWidth-1:0] read_pop_slot_o,
    output logic [     NumSlots-1:0] first_clear_o,
    output logic [     NumSlots-1:0] need_r_clear_o,
    output logic [StatusEntries-1:0] status_release_o,

    // R channel
    output logic       r_valid_o,
    input  logic       r_ready_i,
    output bfa_axi_r_t r_o
);

  localparam int unsigned StatusLanes = DataWidth / 32;

  typedef enum logic [1:0] {
    SourceRam,
    SourceZero,
    SourceStatus
  } read_source_e;

  // Beat between issue and the R slice, while its data is read
  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [1:0]         resp;
    logic               last;
    read_source_e       source;
    bfa_status_t        word;
  } beat_t;

  logic [SlotWidth-1:0] atomic_slot;

  assign atomic_slot = atomic_i.slot[SlotWidth-1:0];

  function automatic logic [NumSlots-1:0] decode(input logic [SlotWidth-1:0] index);
    return NumSlots'(1) << index;
  endfunction

  // R START PICK
  logic                 grant_valid_q;
  logic                 grant_atomic_q;
  logic [SlotWidth-1:0] grant_slot_q;
  logic [          7:0] grant_beats_q;
  logic [SlotWidth-1:0] read_last_pick_q;
  logic                 atomic_first_q;  // atomic beats win the next tie

  logic                 locked_q;  // a burst is part way out
  logic                 zero_mode_q;
  logic                 zero_atomic_q;  // the zero run belongs to a refused atomic
  logic                 cont_valid_q;
  logic [SlotWidth-1:0] cont_slot_q;
  logic [          7:0] zero_left_q;

  logic                 out_free;
  logic                 start_issue;
  logic                 pick_enable;
  logic [ NumSlots-1:0] list_requests;
  logic                 list_any;
  logic [SlotWidth-1:0] list_pick;
  logic                 atomic_request;
  logic                 pick_atomic;

  assign start_issue = grant_valid_q && !locked_q && out_free;
  assign pick_enable = !grant_valid_q || start_issue;

  always_comb begin
    list_requests = busy_i & read_i & head_i & first_i & done_i;
    if (grant_valid_q && !grant_atomic_q) begin
      list_requests = list_requests & ~decode(grant_slot_q);
    end
  end

  // Round robin, starting after the last burst picked
  bfa_rotate_pick #(
      .Width(NumSlots)
  ) u_list_pick (
      .request_i(list_requests),
      .pointer_i(read_last_pick_q + 1'b1),
      .found_o  (list_any),
      .index_o  (list_pick)
  );

  assign atomic_request = atomic_valid_i && done_i[atomic_slot] &&
                          !(grant_valid_q && grant_atomic_q);
  assign pick_atomic = atomic_request && (!list_any || atomic_first_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q    <= 1'b0;
      grant_atomic_q   <= 1'b0;
      grant_slot_q     <= '0;
      grant_beats_q    <= '0;
      read_last_pick_q <= '1;
      atomic_first_q   <= 1'b0;
    end else if (pick_enable) begin
      grant_valid_q  <= list_any || atomic_request;
      grant_atomic_q <= pick_atomic;
      grant_slot_q   <= pick_atomic ? atomic_slot : list_pick;
      grant_beats_q  <= atomic_i.extra_beats;
      if (list_any && !pick_atomic) begin
        read_last_pick_q <= list_pick;
      end
      if (list_any && atomic_request) begin
        atomic_first_q <= !pick_atomic;
      end
    end
  end

  // R ISSUE
  logic                         cont_issue;
  logic                         issue;
  logic         [SlotWidth-1:0] issue_slot;
  logic                         issue_atomic;
  logic                         issue_last;
  logic         [          1:0] issue_resp;
  read_source_e                 issue_source;
  logic                         ram_read;

  logic                         locked_d;
  logic                         zero_mode_d;
  logic                         zero_atomic_d;
  logic                         cont_valid_d;
  logic         [SlotWidth-1:0] cont_slot_d;
  logic         [          7:0] zero_left_d;

  assign cont_issue = locked_q && out_free && (zero_mode_q || (cont_valid_q && done_i[cont_slot_q]));
  assign issue = cont_issue || start_issue;
  assign issue_slot = cont_issue ? cont_slot_q : grant_slot_q;
  assign issue_atomic = start_issue && grant_atomic_q;

  always_comb begin
    issue_last       = last_i[issue_slot];
    issue_resp       = resp_i[issue_slot];
    issue_source     = SourceRam;
    ram_read         = 1'b0;
    read_pop_o       = 1'b0;
    read_pop_slot_o  = issue_slot;
    atomic_pop_o     = 1'b0;
    first_clear_o    = '0;
    need_r_clear_o   = '0;
    status_release_o = '0;

    locked_d         = locked_q;
    zero_mode_d      = zero_mode_q;
    zero_atomic_d    = zero_atomic_q;
    cont_valid_d     = cont_valid_q;
    cont_slot_d      = cont_slot_q;
    zero_left_d      = zero_left_q;

    if (issue_atomic) begin
      // Atomic beat, never on a read list
      issue_last     = 1'b1;
      issue_source   = zero_i[issue_slot] ? SourceZero : SourceRam;
      ram_read       = !zero_i[issue_slot];
      atomic_pop_o   = 1'b1;
      need_r_clear_o = decode(issue_slot);
      if (grant_beats_q != '0) begin
        // A refused atomic keeps its slot until the last of its zero beats
        issue_last     = 1'b0;
        need_r_clear_o = '0;
        locked_d       = 1'b1;
        zero_mode_d    = 1'b1;
        zero_atomic_d  = 1'b1;
        cont_slot_d    = issue_slot;
        zero_left_d    = grant_beats_q;
      end
    end else if (start_issue) begin
      first_clear_o = decode(issue_slot);
      if (status_i[issue_slot]) begin
        issue_last       = 1'b1;
        issue_source     = SourceStatus;
        read_pop_o       = 1'b1;
        status_release_o = StatusEntries'(1) << count_i[issue_slot][StatusIndexWidth-1:0];
      end else if (zero_i[issue_slot]) begin
        issue_source = SourceZero;
        issue_last   = count_i[issue_slot] == '0;
        if (issue_last) begin
          read_pop_o = 1'b1;
        end else begin
          locked_d    = 1'b1;
          zero_mode_d = 1'b1;
          cont_slot_d = issue_slot;
          zero_left_d = count_i[issue_slot][7:0];
        end
      end else begin
        ram_read   = 1'b1;
        read_pop_o = 1'b1;
        if (!issue_last) begin
          locked_d     = 1'b1;
          zero_mode_d  = 1'b0;
          cont_valid_d = linked_i[issue_slot] || read_alloc_i;
          cont_slot_d  = linked_i[issue_slot] ? next_i[issue_slot] : read_alloc_slot_i;
        end
      end
    end else if (cont_issue && zero_mode_q) begin
      issue_source = SourceZero;
      issue_last   = zero_left_q == 8'd1;
      zero_left_d  = zero_left_q - 1'b1;
      if (issue_last) begin
        read_pop_o     = !zero_atomic_q;
        need_r_clear_o = zero_atomic_q ? decode(issue_slot) : '0;
        locked_d       = 1'b0;
        zero_atomic_d  = 1'b0;
      end
    end else if (cont_issue) begin
      ram_read   = 1'b1;
      read_pop_o = 1'b1;
      if (issue_last) begin
        locked_d     = 1'b0;
        cont_valid_d = 1'b0;
      end else begin
        cont_valid_d = linked_i[issue_slot] || read_alloc_i;
        cont_slot_d  = linked_i[issue_slot] ? next_i[issue_slot] : read_alloc_slot_i;
      end
    end else if (locked_q && !zero_mode_q && !cont_valid_q && read_alloc_i) begin
      // The next beat of the open burst has just been allocated
      cont_valid_d = 1'b1;
      cont_slot_d  = read_alloc_slot_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q     <= 1'b0;
      zero_mode_q  <= 1'b0;
      cont_valid_q <= 1'b0;
      cont_slot_q  <= '0;
      zero_left_q  <= '0;
    end else begin
      locked_q     <= locked_d;
      zero_mode_q  <= zero_mode_d;
      cont_valid_q <= cont_valid_d;
      cont_slot_q  <= cont_slot_d;
      zero_left_q  <= zero_left_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_atomic_q <= 1'b0;
    end else begin
      zero_atomic_q <= zero_atomic_d;
    end
  end

  // DATA RAM
  logic [DataWidth-1:0] ram_rdata;

  bfa_ram_1r1w #(
      .Depth    (NumSlots),
      .Width    (DataWidth),
      .MaskWidth(1)
  ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ren_i  (ram_read),
      .raddr_i(issue_slot),
      .rdata_o(ram_rdata),
      .wen_i  (ram_write_i),
      .waddr_i(ram_write_slot_i),
      .wdata_i(ram_write_data_i),
      .wmask_i(1'b1)
  );

  // READ STAGE
  // A beat waits here while its data comes out of the RAM. The RAM holds its output until the
  // next read, and the next beat issues only when this one moves on in the same cycle.
  logic       stage_valid_q;
  beat_t      stage_q;
  logic       slice_ready;
  logic       unused_slice_ready_next;
  bfa_axi_r_t stage_beat;

  assign out_free = !stage_valid_q || slice_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_q       <= '0;
    end else if (out_free) begin
      stage_valid_q <= issue;
      if (issue) begin
        stage_q.id     <= id_i[issue_slot];
        stage_q.resp   <= issue_resp;
        stage_q.last   <= issue_last;
        stage_q.source <= issue_source;
        stage_q.word   <= status_word_i[count_i[issue_slot][StatusIndexWidth-1:0]];
      end
    end
  end

  always_comb begin
    stage_beat.id   = stage_q.id;
    stage_beat.resp = stage_q.resp;
    stage_beat.last = stage_q.last;
    unique case (stage_q.source)
      SourceRam:    stage_beat.data = ram_rdata;
      SourceStatus: stage_beat.data = {StatusLanes{stage_q.word}};
      default:      stage_beat.data = '0;
    endcase
  end

  // R SLICE
  bfa_reg_slice #(
      .T(bfa_axi_r_t)
  ) u_r_slice (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (stage_valid_q),
      .in_ready_o     (slice_ready),
      .in_ready_next_o(unused_slice_ready_next),
      .in_data_i      (stage_beat),
      .out_valid_o    (r_valid_o),
      .out_ready_i    (r_ready_i),
      .out_data_o     (r_o)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  ReadIssueReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> busy_i[issue_slot] && done_i[issue_slot]);

  AtomicRunOnlyZero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_atomic && grant_beats_q != '0 |-> zero_i[issue_slot]);

  ReadPopOnReadList :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_pop_o |-> read_i[read_pop_slot_o]);

  IssueHasRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> out_free);

  RamHeldForStage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid_q && !slice_ready |-> !ram_read);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
