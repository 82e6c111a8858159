// AXI5 port adapter: decode, beat operations, sync commands and ordered responses.

module bfa_axi_port
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t    Cfg       = BfaDefaultCfg,
    parameter int unsigned PortIndex = 0,
    parameter type         axi_req_t = bfa_axi_req_t,
    parameter type         axi_rsp_t = bfa_axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [StampWidth-1:0] arrival_stamp_i,

    // AXI5 subordinate
    input  axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o,

    // Memory operations
    output logic          mem_valid_o,
    input  logic          mem_ready_i,
    output bfa_mem_req_t  mem_req_o,
    input  logic          mem_resp_valid_i,
    input  bfa_mem_resp_t mem_resp_i,

    // Sync commands
    output logic                                 sync_valid_o,
    input  logic                                 sync_ready_i,
    output bfa_sync_cmd_t                        sync_cmd_o,
    input  logic           [SyncDoneSources-1:0] sync_done_valid_i,
    input  bfa_sync_done_t [SyncDoneSources-1:0] sync_done_i,

    // Status reads
    output logic        [ThreadIdWidth-1:0] status_thread_o,
    input  bfa_status_t                     status_word_i,

    // Status reads of the peer die
    output logic                                   fwd_read_valid_o,
    input  logic                                   fwd_read_ready_i,
    output logic               [ThreadIdWidth-1:0] fwd_read_thread_o,
    output logic               [RespSlotWidth-1:0] fwd_read_slot_o,
    output logic               [   StampWidth-1:0] fwd_read_stamp_o,
    input  logic                                   fwd_read_done_valid_i,
    input  bfa_fwd_read_done_t                     fwd_read_done_i,
    input  logic                                   link_up_i,

    // Errors
    output logic           error_valid_o,
    output bfa_err_event_t error_o
);

  localparam int unsigned SlotWidth = (Cfg.resp_slots > 1) ? $clog2(Cfg.resp_slots) : 1;

  // READ PATH
  logic                           read_op_request;
  logic                           read_op_fire;
  bfa_mem_op_t                    read_op;
  logic           [SlotWidth-1:0] read_op_slot;

  logic                           read_slot_valid;
  logic           [SlotWidth-1:0] read_slot;
  logic                           status_entry_valid;
  logic                           read_alloc;
  logic           [  IdWidth-1:0] read_alloc_id;
  logic                           read_alloc_first;
  logic                           read_alloc_last;
  logic                           read_alloc_zero;
  logic                           read_alloc_status;
  logic                           read_alloc_forward;
  logic                           read_answer_valid;
  logic           [SlotWidth-1:0] read_answer_slot;
  logic                           read_answer_error;
  bfa_status_t                    read_answer_word;
  logic           [          7:0] read_alloc_beats;
  logic           [          1:0] read_alloc_resp;
  bfa_status_t                    read_alloc_word;

  logic                           burst_open;
  logic                           hold_read;

  logic                           read_error_valid;
  bfa_err_event_t                 read_error;
  logic                           read_error_taken;

  bfa_axi_read_path #(
      .Cfg      (Cfg),
      .PortIndex(PortIndex)
  ) u_read_path (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .arrival_stamp_i      (arrival_stamp_i),
      .ar_i                 (axi_req_i.ar),
      .ar_valid_i           (axi_req_i.ar_valid),
      .ar_ready_o           (axi_rsp_o.ar_ready),
      .op_request_o         (read_op_request),
      .op_fire_i            (read_op_fire),
      .op_o                 (read_op),
      .op_slot_o            (read_op_slot),
      .slot_valid_i         (read_slot_valid),
      .slot_i               (read_slot),
      .status_entry_valid_i (status_entry_valid),
      .alloc_o              (read_alloc),
      .alloc_id_o           (read_alloc_id),
      .alloc_first_o        (read_alloc_first),
      .alloc_last_o         (read_alloc_last),
      .alloc_zero_o         (read_alloc_zero),
      .alloc_status_o       (read_alloc_status),
      .alloc_forward_o      (read_alloc_forward),
      .alloc_beats_o        (read_alloc_beats),
      .alloc_resp_o         (read_alloc_resp),
      .alloc_word_o         (read_alloc_word),
      .burst_open_o         (burst_open),
      .hold_start_i         (hold_read),
      .status_thread_o      (status_thread_o),
      .status_word_i        (status_word_i),
      .fwd_read_valid_o     (fwd_read_valid_o),
      .fwd_read_ready_i     (fwd_read_ready_i),
      .fwd_read_thread_o    (fwd_read_thread_o),
      .fwd_read_slot_o      (fwd_read_slot_o),
      .fwd_read_stamp_o     (fwd_read_stamp_o),
      .fwd_read_done_valid_i(fwd_read_done_valid_i),
      .fwd_read_done_i      (fwd_read_done_i),
      .link_up_i            (link_up_i),
      .answer_valid_o       (read_answer_valid),
      .answer_slot_o        (read_answer_slot),
      .answer_error_o       (read_answer_error),
      .answer_word_o        (read_answer_word),
      .error_valid_o        (read_error_valid),
      .error_o              (read_error),
      .error_taken_i        (read_error_taken)
  );

  // WRITE PATH
  logic                           write_lane_next;
  logic                           write_grant_next;
  logic                           write_op_valid;
  bfa_mem_op_t                    write_op;
  logic           [SlotWidth-1:0] write_op_slot;

  logic                           write_slot_valid;
  logic           [SlotWidth-1:0] write_slot;
  logic                           atomic_read_space;
  logic                           write_alloc;
  logic           [  IdWidth-1:0] write_alloc_id;
  logic           [          8:0] write_alloc_ops;
  logic           [          1:0] write_alloc_resp;
  logic                           write_alloc_read;
  logic           [          7:0] write_alloc_beats;
  logic                           write_alloc_zero;
  logic                           write_done;
  logic           [SlotWidth-1:0] write_done_slot;
  logic           [          1:0] write_done_resp;

  logic                           write_error_valid;
  bfa_err_event_t                 write_error;
  logic                           write_error_taken;

  bfa_axi_write_path #(
      .Cfg      (Cfg),
      .PortIndex(PortIndex)
  ) u_write_path (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .arrival_stamp_i    (arrival_stamp_i),
      .aw_i               (axi_req_i.aw),
      .aw_valid_i         (axi_req_i.aw_valid),
      .aw_ready_o         (axi_rsp_o.aw_ready),
      .w_i                (axi_req_i.w),
      .w_valid_i          (axi_req_i.w_valid),
      .w_ready_o          (axi_rsp_o.w_ready),
      .op_lane_next_o     (write_lane_next),
      .op_grant_next_i    (write_grant_next),
      .op_valid_o         (write_op_valid),
      .op_o               (write_op),
      .op_slot_o          (write_op_slot),
      .slot_valid_i       (write_slot_valid),
      .slot_i             (write_slot),
      .atomic_read_space_i(atomic_read_space),
      .burst_open_i       (burst_open),
      .hold_read_o        (hold_read),
      .alloc_o            (write_alloc),
      .alloc_id_o         (write_alloc_id),
      .alloc_ops_o        (write_alloc_ops),
      .alloc_resp_o       (write_alloc_resp),
      .alloc_read_o       (write_alloc_read),
      .alloc_beats_o      (write_alloc_beats),
      .alloc_zero_o       (write_alloc_zero),
      .done_o             (write_done),
      .done_slot_o        (write_done_slot),
      .done_resp_o        (write_done_resp),
      .sync_valid_o       (sync_valid_o),
      .sync_ready_i       (sync_ready_i),
      .sync_cmd_o         (sync_cmd_o),
      .error_valid_o      (write_error_valid),
      .error_o            (write_error),
      .error_taken_i      (write_error_taken)
  );

  // OPERATION LANE
  // One operation per cycle enters the output slice, in the cycle after its data is complete.
  // The lane is given a cycle ahead, so that WREADY comes from a register, and a write keeps it
  // whether or not WVALID comes. When a read was kept waiting, the lane turns to the read.
  logic         lane_write_q;  // the write side owns the lane in this cycle
  logic         lane_write_d;
  logic         queue_space;
  logic         queue_space_next;
  logic         push;
  bfa_mem_req_t push_req;

  assign read_op_fire = queue_space && read_op_request && !lane_write_q;
  assign push = write_op_valid || read_op_fire;
  assign lane_write_d = write_lane_next && !(read_op_request && !read_op_fire && lane_write_q);
  assign write_grant_next = lane_write_d && queue_space_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_write_q <= 1'b0;
    end else begin
      lane_write_q <= lane_write_d;
    end
  end

  always_comb begin
    push_req.op       = lane_write_q ? write_op : read_op;
    push_req.tag.port = PortIdWidth'(PortIndex);
    push_req.tag.slot = RespSlotWidth'(lane_write_q ? write_op_slot : read_op_slot);
    push_req.stamp    = arrival_stamp_i + 1'b1;
  end

  bfa_reg_slice #(
      .T(bfa_mem_req_t)
  ) u_operations (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (push),
      .in_ready_o     (queue_space),
      .in_ready_next_o(queue_space_next),
      .in_data_i      (push_req),
      .out_valid_o    (mem_valid_o),
      .out_ready_i    (mem_ready_i),
      .out_data_o     (mem_req_o)
  );

  // RESPONSE SLOTS
  bfa_resp_slots #(
      .Cfg      (Cfg),
      .PortIndex(PortIndex)
  ) u_slots (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .read_slot_valid_o   (read_slot_valid),
      .read_slot_o         (read_slot),
      .status_entry_valid_o(status_entry_valid),
      .read_alloc_i        (read_alloc),
      .read_alloc_id_i     (read_alloc_id),
      .read_alloc_first_i  (read_alloc_first),
      .read_alloc_last_i   (read_alloc_last),
      .read_alloc_zero_i   (read_alloc_zero),
      .read_alloc_status_i (read_alloc_status),
      .read_alloc_forward_i(read_alloc_forward),
      .read_alloc_beats_i  (read_alloc_beats),
      .read_alloc_resp_i   (read_alloc_resp),
      .read_alloc_word_i   (read_alloc_word),
      .write_slot_valid_o  (write_slot_valid),
      .write_slot_o        (write_slot),
      .atomic_read_space_o (atomic_read_space),
      .write_alloc_i       (write_alloc),
      .write_alloc_id_i    (write_alloc_id),
      .write_alloc_ops_i   (write_alloc_ops),
      .write_alloc_resp_i  (write_alloc_resp),
      .write_alloc_read_i  (write_alloc_read),
      .write_alloc_beats_i (write_alloc_beats),
      .write_alloc_zero_i  (write_alloc_zero),
      .write_done_i        (write_done),
      .write_done_slot_i   (write_done_slot),
      .write_done_resp_i   (write_done_resp),
      .mem_resp_valid_i    (mem_resp_valid_i),
      .mem_resp_i          (mem_resp_i),
      .sync_done_valid_i   (sync_done_valid_i),
      .sync_done_i         (sync_done_i),
      .answer_valid_i      (read_answer_valid),
      .answer_slot_i       (read_answer_slot),
      .answer_error_i      (read_answer_error),
      .answer_word_i       (read_answer_word),
      .b_valid_o           (axi_rsp_o.b_valid),
      .b_ready_i           (axi_req_i.b_ready),
      .b_o                 (axi_rsp_o.b),
      .r_valid_o           (axi_rsp_o.r_valid),
      .r_ready_i           (axi_req_i.r_ready),
      .r_o                 (axi_rsp_o.r)
  );

  // ERROR EVENTS
  // Each path holds one event; when both hold one, they take turns.
  logic           error_token_q;  // write side wins the next tie when set
  logic           error_valid_q;
  bfa_err_event_t error_q;

  assign read_error_taken  = read_error_valid && (!write_error_valid || !error_token_q);
  assign write_error_taken = write_error_valid && !read_error_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_token_q <= 1'b0;
      error_valid_q <= 1'b0;
      error_q       <= '0;
    end else begin
      error_valid_q <= read_error_valid || write_error_valid;
      if (read_error_valid || write_error_valid) begin
        error_q <= read_error_taken ? read_error : write_error;
      end
      if (read_error_valid && write_error_valid) begin
        error_token_q <= !error_token_q;
      end
    end
  end

  assign error_valid_o = error_valid_q;
  assign error_o       = error_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  QuietInReset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !(axi_rsp_o.aw_ready || axi_rsp_o.w_ready || axi_rsp_o.ar_ready ||
                  axi_rsp_o.b_valid || axi_rsp_o.r_valid || mem_valid_o || sync_valid_o ||
                  fwd_read_valid_o || error_valid_o));

  OneOperationPerCycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_op_valid && read_op_fire));

  WriteOwnsLane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_op_valid |-> lane_write_q);

  PushHasSpace :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> queue_space);

  logic mem_stalled;
  assign mem_stalled = mem_valid_o && !mem_ready_i;

  MemHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_stalled |=> mem_valid_o);

  MemStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_stalled |=> $stable(mem_req_o));

  logic sync_stalled;
  assign sync_stalled = sync_valid_o && !sync_ready_i;

  SyncHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_stalled |=> sync_valid_o);

  SyncStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_stalled |=> $stable(sync_cmd_o));

  logic b_stalled;
  assign b_stalled = axi_rsp_o.b_valid && !axi_req_i.b_ready;

  BHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_stalled |=> axi_rsp_o.b_valid);

  BStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_stalled |=> $stable(axi_rsp_o.b));

  logic r_stalled;
  assign r_stalled = axi_rsp_o.r_valid && !axi_req_i.r_ready;

  RHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_stalled |=> axi_rsp_o.r_valid);

  RStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_stalled |=> $stable(axi_rsp_o.r));

  // One B per accepted write, ARLEN+1 R beats per read, and AWLEN+1 per AtomicLoad or
  // AtomicSwap and half that rounded up per AtomicCompare
  logic aw_handshake, b_handshake, ar_handshake, r_handshake;
  logic aw_load_or_swap, aw_compare;
  logic [15:0] writes_open_q;
  logic [15:0] read_beats_open_q;

  assign aw_handshake = axi_req_i.aw_valid && axi_rsp_o.aw_ready;
  assign b_handshake = axi_rsp_o.b_valid && axi_req_i.b_ready;
  assign ar_handshake = axi_req_i.ar_valid && axi_rsp_o.ar_ready;
  assign r_handshake = axi_rsp_o.r_valid && axi_req_i.r_ready;
  assign aw_load_or_swap = axi_req_i.aw.atop[5:4] == AtopLoad || axi_req_i.aw.atop == AtopSwap;
  assign aw_compare = axi_req_i.aw.atop == AtopCompare;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_open_q     <= '0;
      read_beats_open_q <= '0;
    end else begin
      writes_open_q <= writes_open_q + 16'(aw_handshake) - 16'(b_handshake);
      read_beats_open_q <= read_beats_open_q +
          (ar_handshake ? 16'(axi_req_i.ar.len) + 16'd1 : 16'd0) +
          (aw_handshake && aw_load_or_swap ? 16'(axi_req_i.aw.len) + 16'd1 : 16'd0) +
          (aw_handshake && aw_compare ? 16'(axi_req_i.aw.len >> 1) + 16'd1 : 16'd0) -
          16'(r_handshake);
    end
  end

  BOnlyWhenOwed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_handshake |-> writes_open_q != '0);

  ROnlyWhenOwed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_handshake |-> read_beats_open_q != '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
