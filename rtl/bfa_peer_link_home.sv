// Home half of the die-to-die link: intake of forwarded commands, peer status reads and the
// answer FIFO.
module bfa_peer_link_home
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDualDieCfg,
    parameter type fwd_req_t = bfa_fwd_req_t,
    parameter type fwd_rsp_t = bfa_fwd_rsp_t,

    localparam int unsigned NumEntries = Cfg.fwd_depth,
    localparam int unsigned CountWidth = $clog2(NumEntries + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [StampWidth-1:0] arrival_stamp_i,

    // Link levels and the peer-down flag
    input logic link_up_next_i,
    input logic peer_down_i,
    input logic peer_down_next_i,

    // Incoming fwd req, taken while the link is up
    input logic     request_take_i,
    input fwd_req_t request_i,

    // Fifth source of the sync lane
    output logic          intake_valid_o,
    input  logic          intake_ready_i,
    output bfa_sync_cmd_t intake_cmd_o,

    // Results of S1
    input  logic                             done_valid_i,
    input  bfa_sync_done_t                   done_i,
    input  logic                             status_write_valid_i,
    input  logic           [NodeIdWidth-1:0] status_write_node_i,
    input  bfa_status_t                      status_write_i,
    output logic                             home_done_o,

    // Peer node words of the thread status
    output logic        [ThreadIdWidth-1:0] status_read_thread_o,
    input  bfa_status_t                     status_read_word_i,

    // Outgoing fwd rsp
    output logic     fwd_rsp_valid_o,
    input  logic     fwd_rsp_ready_i,
    output fwd_rsp_t fwd_rsp_o,

    output logic [CountWidth-1:0] answer_count_o
);

  localparam int unsigned NumThreads = Cfg.num_threads;
  localparam int unsigned EntryWidth = NumEntries > 1 ? $clog2(NumEntries) : 1;

  typedef logic [EntryWidth-1:0] entry_id_t;

  function automatic entry_id_t next_entry(input entry_id_t entry);
    return entry == entry_id_t'(NumEntries - 1) ? '0 : entry + 1'b1;
  endfunction

  // INTAKE
  // The message is written into the queue at its handshake, so it is presented in the next
  // cycle. The queue holds F commands because the requester has at most F messages open.
  logic                           intake_push;
  logic                           intake_pop;
  logic                           intake_room;
  logic                           intake_waiting;
  bfa_sync_cmd_t                  intake_entry;
  logic          [CountWidth-1:0] unused_intake_count;

  assign intake_push = request_take_i && !request_i.read;
  assign intake_pop = intake_valid_o && intake_ready_i;
  assign intake_valid_o = intake_waiting && !peer_down_i;

  always_comb begin
    intake_entry          = '0;
    intake_entry.kind     = request_i.kind;
    intake_entry.index    = request_i.index;
    intake_entry.thread   = request_i.thread;
    intake_entry.deadline = request_i.deadline;
    intake_entry.level    = request_i.level;
    intake_entry.peer     = 1'b1;
    intake_entry.tag.slot = RespSlotWidth'(request_i.tag);
    intake_entry.stamp    = arrival_stamp_i + 1'b1;
  end

  bfa_fifo #(
      .Depth(NumEntries),
      .T    (bfa_sync_cmd_t)
  ) u_intake (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (peer_down_next_i),
      .push_valid_i(intake_push),
      .push_ready_o(intake_room),
      .push_data_i (intake_entry),
      .pop_valid_o (intake_waiting),
      .pop_ready_i (intake_pop),
      .pop_data_o  (intake_cmd_o),
      .count_o     (unused_intake_count)
  );

  // STATUS READS
  // The thread is shown to the status unit one cycle after the handshake and the word comes
  // back in the next cycle, when the answer is pushed.
  logic                     read_valid_q;
  logic [ThreadIdWidth-1:0] read_thread_q;
  logic [  FwdTagWidth-1:0] read_tag_q;
  logic                     word_valid_q;
  logic [  FwdTagWidth-1:0] word_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      word_valid_q <= 1'b0;
    end else begin
      read_valid_q <= request_take_i && request_i.read && !peer_down_next_i;
      word_valid_q <= read_valid_q && !peer_down_next_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_take_i && request_i.read) begin
      read_thread_q <= request_i.thread;
      read_tag_q    <= request_i.tag;
    end
    if (read_valid_q) begin
      word_tag_q <= read_tag_q;
    end
  end

  assign status_read_thread_o = read_thread_q;

  // S1 RESULTS
  // A forwarded command writes its node's word at S1 in the cycle of its done. The pair is
  // registered before it enters the FIFO to keep the S1 paths short.
  logic                          done_valid_q;
  logic        [FwdTagWidth-1:0] done_tag_q;
  logic                          done_error_q;
  bfa_status_t                   done_status_q;

  assign home_done_o = done_valid_i && done_i.peer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= home_done_o && !peer_down_i && !peer_down_next_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (home_done_o) begin
      done_tag_q    <= done_i.tag.slot[FwdTagWidth-1:0];
      done_error_q  <= done_i.error;
      done_status_q <= status_write_i;
    end
  end

  // ANSWER FIFO
  // A command's answer and a read's answer can enter in one cycle, the command's first.
  fwd_rsp_t  [NumEntries-1:0] answer_q;
  entry_id_t                  answer_head_q;
  entry_id_t                  answer_tail_q;
  logic      [CountWidth-1:0] answer_count_q;
  logic                       push_command;
  logic                       push_read;
  fwd_rsp_t                   command_answer;
  fwd_rsp_t                   read_answer;
  logic                       answer_pop;

  assign push_command = done_valid_q && !peer_down_i;
  assign push_read = word_valid_q && !peer_down_i;

  always_comb begin
    command_answer        = '0;
    command_answer.tag    = done_tag_q;
    command_answer.error  = done_error_q;
    command_answer.status = done_status_q;
    read_answer           = '0;
    read_answer.tag       = word_tag_q;
    read_answer.status    = status_read_word_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_head_q  <= '0;
      answer_tail_q  <= '0;
      answer_count_q <= '0;
    end else if (peer_down_next_i) begin
      answer_head_q  <= '0;
      answer_tail_q  <= '0;
      answer_count_q <= '0;
    end else begin
      if (push_command && push_read) begin
        answer_tail_q <= next_entry(next_entry(answer_tail_q));
      end else if (push_command || push_read) begin
        answer_tail_q <= next_entry(answer_tail_q);
      end
      if (answer_pop) begin
        answer_head_q <= next_entry(answer_head_q);
      end
      answer_count_q <= answer_count_q + CountWidth'(push_command) + CountWidth'(push_read) -
                        CountWidth'(answer_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_command) begin
      answer_q[answer_tail_q] <= command_answer;
    end
    if (push_read) begin
      answer_q[push_command?next_entry(answer_tail_q) : answer_tail_q] <= read_answer;
    end
  end

  // OUTGOING REGISTER
  logic     out_full_q;
  logic     out_full_d;
  logic     out_valid_q;
  fwd_rsp_t out_q;
  logic     out_fire;

  assign out_fire   = out_valid_q && fwd_rsp_ready_i;
  assign answer_pop = (!out_full_q || out_fire) && answer_count_q != '0 && !peer_down_next_i;

  always_comb begin
    out_full_d = out_full_q;
    if (peer_down_next_i) begin
      out_full_d = 1'b0;
    end else if (answer_pop) begin
      out_full_d = 1'b1;
    end else if (out_fire) begin
      out_full_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_full_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      out_full_q  <= out_full_d;
      out_valid_q <= out_full_d && link_up_next_i && !peer_down_next_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (answer_pop) begin
      out_q <= answer_q[answer_head_q];
    end
  end

  assign fwd_rsp_valid_o = out_valid_q;
  assign fwd_rsp_o = out_q;
  assign answer_count_o = answer_count_q + CountWidth'(out_full_q);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_intake_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    intake_push && !peer_down_next_i |-> intake_room);

  // Each forward-table entry of the peer is a credit for one answer held here
  a_answer_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !peer_down_next_i |-> 32'(answer_count_q) + 32'(push_command) + 32'(push_read) -
                            32'(answer_pop) + 32'(out_full_d) <= NumEntries);

  a_answer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(answer_count_o) <= NumEntries);

  a_home_done_thread :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    home_done_o |-> status_write_valid_i && 32'(status_write_node_i) >= NumThreads &&
                    32'(status_write_node_i) < NumThreads + Cfg.peer_threads &&
                    32'(done_i.tag.slot) < NumEntries && done_i.tag.port == '0);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_q && !fwd_rsp_ready_i && link_up_next_i && !peer_down_next_i |=>
      out_valid_q && $stable(
      out_q
  ));

  a_no_answer_while_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni) peer_down_i |-> !fwd_rsp_valid_o);

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {intake_valid_o, fwd_rsp_valid_o, home_done_o}
  ));
`endif

endmodule
