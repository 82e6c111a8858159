// Requester half of the die-to-die link: forward table, outgoing messages and peer-busy bits.
module bfa_peer_link_requester
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDualDieCfg,
    parameter type fwd_req_t = bfa_fwd_req_t,
    parameter type fwd_rsp_t = bfa_fwd_rsp_t,

    localparam int unsigned NumEntries = Cfg.fwd_depth,
    localparam int unsigned CountWidth = $clog2(NumEntries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Link levels
    input logic link_up_i,
    input logic link_up_next_i,
    input logic cleanup_i,       // cycle f + 1 after the peer's alive fell

    // Sync lane
    output logic credit_o,
    input  logic lane_take_i,

    // S1 of the lock engine
    input  logic                                send_valid_i,
    input  bfa_sync_cmd_t                       send_i,
    input  logic                                drop_i,
    output logic          [Cfg.num_threads-1:0] peer_busy_o,

    // Peer status reads of the ports
    input  logic [Cfg.num_ports-1:0]                    read_valid_i,
    output logic [Cfg.num_ports-1:0]                    read_ready_o,
    input  logic [Cfg.num_ports-1:0][ThreadIdWidth-1:0] read_thread_i,
    input  logic [Cfg.num_ports-1:0][RespSlotWidth-1:0] read_slot_i,
    input  logic [Cfg.num_ports-1:0][   StampWidth-1:0] read_stamp_i,

    // Answers to the ports
    output logic               read_done_valid_o,
    output bfa_fwd_read_done_t read_done_o,
    output logic               done_valid_o,
    output bfa_sync_done_t     done_o,

    // Outgoing fwd req
    output logic     fwd_req_valid_o,
    input  logic     fwd_req_ready_i,
    output fwd_req_t fwd_req_o,

    // Incoming fwd rsp, taken while the link is up
    input logic     answer_take_i,
    input fwd_rsp_t answer_i,

    // Peer wakes
    input  logic [Cfg.num_threads-1:0] fwd_wake_i,
    output logic [Cfg.num_threads-1:0] remote_wake_o,

    output logic [CountWidth-1:0] cleanup_count_o
);

  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned NumThreads = Cfg.num_threads;
  localparam int unsigned EntryWidth = NumEntries > 1 ? $clog2(NumEntries) : 1;
  localparam int unsigned RankWidth = $clog2(NumPorts + 2);

  typedef logic [EntryWidth-1:0] entry_id_t;

  typedef enum logic [1:0] {
    EntryFree,
    EntryTaken,    // taken by the lane, not yet at S1
    EntryCommand,  // passed by S1, answer open
    EntryRead      // status read, answer open
  } entry_state_e;

  typedef struct packed {
    logic [ThreadIdWidth-1:0] thread;
    bfa_mem_tag_t             tag;        // port and response slot
    logic                     sets_busy;
    bfa_sync_kind_e           kind;
    logic [LockIdWidth-1:0]   index;
    logic [TimeWidth-1:0]     deadline;
    logic [1:0]               level;
  } entry_t;

  // Stamps wrap, so age is judged on the difference, as in the lane's age pick
  function automatic logic stamp_before(input logic [StampWidth-1:0] first,
                                        input logic [StampWidth-1:0] second);
    logic [StampWidth-1:0] difference;
    difference = second - first;
    return difference != '0 && !difference[StampWidth-1];
  endfunction

  entry_state_e [NumEntries-1:0] state_q;
  entry_state_e [NumEntries-1:0] state_d;
  entry_t       [NumEntries-1:0] entry_q;

  // ANSWER REGISTER
  logic                          answer_valid_q;
  fwd_rsp_t                      answer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= answer_take_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (answer_take_i) begin
      answer_q <= answer_i;
    end
  end

  entry_id_t answer_entry;
  logic      answer_open;
  logic      answer_command;
  logic      answer_read;

  assign answer_entry = answer_q.tag[EntryWidth-1:0];
  assign answer_open = answer_valid_q && 32'(answer_q.tag) < NumEntries;
  assign answer_command = answer_open && state_q[answer_entry] == EntryCommand;
  assign answer_read = answer_open && state_q[answer_entry] == EntryRead;

  // FREE ENTRIES
  logic [NumEntries-1:0]                 free;
  logic [NumEntries-1:0][CountWidth-1:0] free_before;
  logic [CountWidth-1:0]                 free_count;

  always_comb begin
    free_count = '0;
    for (int entry = 0; entry < NumEntries; entry++) begin
      free[entry] = state_q[entry] == EntryFree;
      free_before[entry] = free_count;
      free_count = free_count + CountWidth'(free[entry]);
    end
  end

  assign credit_o = |free;

  // READ ORDER
  // Each read carries the stamp of the cycle after its AR handshake, and equal stamps go in
  // port order.
  logic [NumPorts-1:0][RankWidth-1:0] read_rank;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      read_rank[port] = '0;
      for (int other = 0; other < NumPorts; other++) begin
        if (other != port && read_valid_i[other] && (stamp_before(
                read_stamp_i[other], read_stamp_i[port]
            ) || (read_stamp_i[other] == read_stamp_i[port] && other < port))) begin
          read_rank[port] = read_rank[port] + 1'b1;
        end
      end
    end
  end

  // ENTRY CHOICE
  // The lane is served first and the waiting reads then take the next free entries in age
  // order, so each requester takes the free entry whose count of free entries before it
  // equals its position. Both cases of the lane's take are prepared, because the take comes
  // late in the cycle from the lane's age pick.
  logic      [NumPorts-1:0]                                 read_take;
  logic      [NumPorts-1:0][EntryWidth-1:0]                 read_take_entry;
  logic      [         1:0][  NumPorts-1:0]                 read_take_case;
  logic      [         1:0][  NumPorts-1:0][EntryWidth-1:0] read_entry_case;
  entry_id_t                                                lane_entry;

  always_comb begin
    lane_entry = '0;
    for (int entry = NumEntries - 1; entry >= 0; entry--) begin
      if (free[entry]) begin
        lane_entry = entry_id_t'(entry);
      end
    end

    for (int lane = 0; lane < 2; lane++) begin
      for (int port = 0; port < NumPorts; port++) begin
        read_take_case[lane][port] = link_up_i && read_valid_i[port] &&
                                     32'(read_rank[port]) + lane < 32'(free_count);
        read_entry_case[lane][port] = '0;
        for (int entry = 0; entry < NumEntries; entry++) begin
          if (free[entry] && 32'(free_before[entry]) == 32'(read_rank[port]) + lane) begin
            read_entry_case[lane][port] = entry_id_t'(entry);
          end
        end
      end
    end

    read_take = read_take_case[lane_take_i];
    read_take_entry = read_entry_case[lane_take_i];
  end

  // A read offered while the link is down is answered at its port
  assign read_ready_o = read_take;

  // TAKEN ORDER
  // Bit-15 commands reach S1 in the order the lane took them, so S1 sends or drops the
  // oldest taken entry.
  entry_id_t                  s1_entry;
  logic                       s1_pop;
  logic                       taken_room;
  logic                       taken_waiting;
  logic      [CountWidth-1:0] unused_taken_count;

  assign s1_pop = send_valid_i || drop_i;

  bfa_fifo #(
      .Depth(NumEntries),
      .T    (entry_id_t)
  ) u_taken (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(lane_take_i),
      .push_ready_o(taken_room),
      .push_data_i (lane_entry),
      .pop_valid_o (taken_waiting),
      .pop_ready_i (s1_pop),
      .pop_data_o  (s1_entry),
      .count_o     (unused_taken_count)
  );

  // SEND ORDER
  // Commands leave in S1 order. Reads wait in a bit per entry and go when no command does.
  entry_id_t                  send_entry;
  logic                       send_room;
  logic                       send_waiting;
  logic      [CountWidth-1:0] unused_send_count;
  logic      [NumEntries-1:0] read_unsent_q;
  logic      [NumEntries-1:0] read_unsent_d;

  logic                       out_full_q;
  logic                       out_valid_q;
  fwd_req_t                   out_q;
  logic                       out_fire;
  logic                       out_room;
  logic                       load_command;
  logic                       load_read;
  entry_id_t                  read_pick;
  entry_id_t                  load_entry;

  always_comb begin
    read_pick = '0;
    for (int entry = NumEntries - 1; entry >= 0; entry--) begin
      if (read_unsent_q[entry]) begin
        read_pick = entry_id_t'(entry);
      end
    end
  end

  assign out_fire = out_valid_q && fwd_req_ready_i;
  assign out_room = (!out_full_q || out_fire) && !cleanup_i;
  assign load_command = out_room && send_waiting;
  assign load_read = out_room && !send_waiting && |read_unsent_q;
  assign load_entry = load_command ? send_entry : read_pick;

  // S1 sends nothing in the clean-up cycle, because the link is down there, so the flush
  // loses no command.
  bfa_fifo #(
      .Depth(NumEntries),
      .T    (entry_id_t)
  ) u_send (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (cleanup_i),
      .push_valid_i(send_valid_i),
      .push_ready_o(send_room),
      .push_data_i (s1_entry),
      .pop_valid_o (send_waiting),
      .pop_ready_i (out_room),
      .pop_data_o  (send_entry),
      .count_o     (unused_send_count)
  );

  // OUTGOING REGISTER
  // The message stays in the register while the link is down, and valid follows the link,
  // so a message still offered when the link goes down is withdrawn.
  logic     out_full_d;
  fwd_req_t load_message;

  always_comb begin
    load_message        = '0;
    load_message.read   = load_read;
    load_message.thread = entry_q[load_entry].thread;
    load_message.tag    = FwdTagWidth'(load_entry);
    if (!load_read) begin
      load_message.kind     = entry_q[load_entry].kind;
      load_message.index    = entry_q[load_entry].index;
      load_message.deadline = entry_q[load_entry].deadline;
      load_message.level    = entry_q[load_entry].level;
    end
  end

  always_comb begin
    out_full_d = out_full_q;
    if (cleanup_i) begin
      out_full_d = 1'b0;
    end else if (load_command || load_read) begin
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
      out_valid_q <= out_full_d && link_up_next_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_command || load_read) begin
      out_q <= load_message;
    end
  end

  assign fwd_req_valid_o = out_valid_q;
  assign fwd_req_o = out_q;

  // ENTRY STATE
  logic send_sets_busy;
  logic unused_send;

  assign unused_send = ^{send_i.sense, send_i.peer, send_i.stamp};

  assign send_sets_busy = send_i.kind == SyncAcquire || send_i.kind == SyncAcquireShared ||
                          send_i.kind == SyncWait;

  logic [NumEntries-1:0] cleanup_open;
  logic [CountWidth-1:0] cleanup_count;

  always_comb begin
    cleanup_count = '0;
    for (int entry = 0; entry < NumEntries; entry++) begin
      cleanup_open[entry] = cleanup_i &&
                            (state_q[entry] == EntryCommand || state_q[entry] == EntryRead) &&
                            !(answer_open && answer_entry == entry_id_t'(entry));
      cleanup_count = cleanup_count + CountWidth'(cleanup_open[entry]);
    end
  end

  assign cleanup_count_o = cleanup_count;

  always_comb begin
    state_d = state_q;
    read_unsent_d = read_unsent_q;

    if (load_read) begin
      read_unsent_d[read_pick] = 1'b0;
    end

    if (lane_take_i) begin
      state_d[lane_entry] = EntryTaken;
    end
    for (int port = 0; port < NumPorts; port++) begin
      if (read_take[port]) begin
        state_d[read_take_entry[port]] = EntryRead;
        read_unsent_d[read_take_entry[port]] = 1'b1;
      end
    end

    if (send_valid_i) begin
      state_d[s1_entry] = EntryCommand;
    end else if (drop_i) begin
      state_d[s1_entry] = EntryFree;
    end

    if (answer_command || answer_read) begin
      state_d[answer_entry] = EntryFree;
    end

    for (int entry = 0; entry < NumEntries; entry++) begin
      if (cleanup_open[entry]) begin
        state_d[entry] = EntryFree;
      end
    end
    if (cleanup_i) begin
      read_unsent_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= {NumEntries{EntryFree}};
      read_unsent_q <= '0;
    end else begin
      state_q       <= state_d;
      read_unsent_q <= read_unsent_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (read_take[port]) begin
        entry_q[read_take_entry[port]].thread <= read_thread_i[port];
        entry_q[read_take_entry[port]].tag.port <= PortIdWidth'(port);
        entry_q[read_take_entry[port]].tag.slot <= read_slot_i[port];
        entry_q[read_take_entry[port]].sets_busy <= 1'b0;
      end
    end
    if (send_valid_i) begin
      entry_q[s1_entry].thread    <= send_i.thread;
      entry_q[s1_entry].tag       <= send_i.tag;
      entry_q[s1_entry].sets_busy <= send_sets_busy;
      entry_q[s1_entry].kind      <= send_i.kind;
      entry_q[s1_entry].index     <= send_i.index;
      entry_q[s1_entry].deadline  <= send_i.deadline;
      entry_q[s1_entry].level     <= send_i.level;
    end
  end

  // CLEAN-UP ANSWERS
  // The clean-up answers every open entry at once but the ports take one answer of each
  // kind per cycle, so the answers wait here with their tags while the entries are reused.
  logic         [NumEntries-1:0] pending_q;
  logic         [NumEntries-1:0] pending_read_q;
  bfa_mem_tag_t [NumEntries-1:0] pending_tag_q;
  logic         [NumEntries-1:0] pending_command;
  logic         [NumEntries-1:0] pending_reads;
  entry_id_t                     command_pick;
  entry_id_t                     read_answer_pick;
  logic                          emit_command;
  logic                          emit_read;

  assign pending_command = pending_q & ~pending_read_q;
  assign pending_reads   = pending_q & pending_read_q;

  always_comb begin
    command_pick = '0;
    read_answer_pick = '0;
    for (int entry = NumEntries - 1; entry >= 0; entry--) begin
      if (pending_command[entry]) begin
        command_pick = entry_id_t'(entry);
      end
      if (pending_reads[entry]) begin
        read_answer_pick = entry_id_t'(entry);
      end
    end
  end

  assign emit_command = !answer_command && |pending_command;
  assign emit_read = !answer_read && |pending_reads;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= '0;
      pending_read_q <= '0;
    end else begin
      if (emit_command) begin
        pending_q[command_pick] <= 1'b0;
      end
      if (emit_read) begin
        pending_q[read_answer_pick] <= 1'b0;
      end
      for (int entry = 0; entry < NumEntries; entry++) begin
        if (cleanup_open[entry]) begin
          pending_q[entry]      <= 1'b1;
          pending_read_q[entry] <= state_q[entry] == EntryRead;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      if (cleanup_open[entry]) begin
        pending_tag_q[entry] <= entry_q[entry].tag;
      end
    end
  end

  // DONES
  always_comb begin
    done_valid_o = answer_command || emit_command;
    done_o = '0;
    if (answer_command) begin
      done_o.tag   = entry_q[answer_entry].tag;
      done_o.error = answer_q.error;
    end else begin
      done_o.tag   = pending_tag_q[command_pick];
      done_o.error = 1'b1;
    end
  end

  always_comb begin
    read_done_valid_o = answer_read || emit_read;
    read_done_o = '0;
    if (answer_read) begin
      read_done_o.tag    = entry_q[answer_entry].tag;
      read_done_o.status = answer_q.status;
    end else begin
      read_done_o.tag   = pending_tag_q[read_answer_pick];
      read_done_o.error = 1'b1;
    end
  end

  // PEER-BUSY BITS
  // Only the answer of the command that set a bit, and the thread's peer wakes, change it.
  // A wake that comes before that answer is remembered, and the answer then clears the bit
  // whatever its state.
  logic [   NumThreads-1:0] busy_q;
  logic [   NumThreads-1:0] busy_d;
  logic [   NumThreads-1:0] answered_q;  // WAITING answer taken, wake still to come
  logic [   NumThreads-1:0] answered_d;
  logic [   NumThreads-1:0] remembered_q;  // wake passed to wake_o before the answer
  logic [   NumThreads-1:0] remembered_d;
  logic [   NumThreads-1:0] peer_wake;
  logic [   NumThreads-1:0] cleanup_wake;

  logic                     answer_busy;
  logic [ThreadIdWidth-1:0] answer_thread;
  logic                     answer_waiting;

  assign answer_busy = answer_command && entry_q[answer_entry].sets_busy;
  assign answer_thread = entry_q[answer_entry].thread;
  assign answer_waiting = answer_q.status.state == StatusWaiting;
  assign peer_wake = link_up_i ? fwd_wake_i : '0;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      busy_d[thread] = busy_q[thread];
      answered_d[thread] = answered_q[thread];
      remembered_d[thread] = remembered_q[thread];

      if (busy_q[thread]) begin
        if (answer_busy && answer_thread == ThreadIdWidth'(thread)) begin
          if (answer_waiting && !remembered_q[thread] && !peer_wake[thread]) begin
            answered_d[thread] = 1'b1;
          end else begin
            busy_d[thread] = 1'b0;
            answered_d[thread] = 1'b0;
            remembered_d[thread] = 1'b0;
          end
        end else if (peer_wake[thread]) begin
          if (answered_q[thread]) begin
            busy_d[thread] = 1'b0;
            answered_d[thread] = 1'b0;
          end else begin
            remembered_d[thread] = 1'b1;
          end
        end
      end

      // The clean-up wakes are taken before S1's own setting, which keeps the lock engine's
      // S1 off the wake path. S1 passes nothing while the link is down, as it is in f + 1.
      cleanup_wake[thread] = cleanup_i && busy_d[thread] && !remembered_d[thread];

      if (send_valid_i && send_sets_busy && send_i.thread == ThreadIdWidth'(thread)) begin
        busy_d[thread] = 1'b1;
        answered_d[thread] = 1'b0;
        remembered_d[thread] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      answered_q   <= '0;
      remembered_q <= '0;
    end else if (cleanup_i) begin
      busy_q       <= '0;
      answered_q   <= '0;
      remembered_q <= '0;
    end else begin
      busy_q       <= busy_d;
      answered_q   <= answered_d;
      remembered_q <= remembered_d;
    end
  end

  assign peer_busy_o   = busy_q;
  assign remote_wake_o = peer_wake | cleanup_wake;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lane_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_take_i |-> credit_o);

  a_s1_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_pop |-> taken_waiting && state_q[s1_entry] == EntryTaken);

  a_taken_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_take_i |-> taken_room);

  a_send_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_valid_i |-> send_room);

  a_no_send_in_cleanup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cleanup_i |-> !send_valid_i);

  a_send_or_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(send_valid_i && drop_i));

  a_send_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    send_valid_i |-> send_i.forward && 32'(send_i.thread) < NumThreads);

  a_answer_to_open_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer_valid_q |-> answer_command || answer_read);

  a_read_answer_no_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_read |-> !answer_q.error);

  a_pending_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cleanup_open & pending_q) == '0);

  a_wake_not_busy_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (answered_q & ~busy_q) == '0);

  a_remembered_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (remembered_q & ~busy_q) == '0);

  a_set_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    send_valid_i && send_sets_busy |-> !busy_q[send_i.thread]);

  a_read_ready_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (read_ready_o & ~read_valid_i) == '0);

  a_no_read_while_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_up_i |-> read_ready_o == '0);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_q && !fwd_req_ready_i && link_up_next_i && !cleanup_i |=> out_valid_q && $stable(
      out_q
  ));

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        fwd_req_valid_o,
        done_valid_o,
        read_done_valid_o,
        read_ready_o,
        credit_o,
        peer_busy_o,
        remote_wake_o
      }
  ));
`endif

endmodule
