// APB4 configuration, status and error-capture registers.
module bfa_regs
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDefaultCfg,
    parameter type apb_req_t = bfa_apb_req_t,
    parameter type apb_rsp_t = bfa_apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // PPROT is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp_o,

    output bfa_lock_cfg_t [Cfg.num_locks-1:0]                    lock_cfg_o,
    input  logic          [Cfg.num_locks-1:0]                    lock_busy_i,
    input  logic          [Cfg.num_locks-1:0][SemCountWidth-1:0] lock_count_i,
    output logic                                                 count_load_valid_o,
    output logic          [  LockIdWidth-1:0]                    count_load_lock_o,
    output logic          [SemCountWidth-1:0]                    count_load_value_o,
    output logic          [Cfg.num_pages-1:0]                    page_write_through_o,

    output bfa_barrier_cfg_t   [Cfg.num_barriers-1:0]                barrier_cfg_o,
    input  logic               [Cfg.num_barriers-1:0]                barrier_busy_i,
    input  bfa_barrier_state_t [Cfg.num_barriers-1:0]                barrier_state_i,
    output logic                                                     release_write_valid_o,
    output logic               [  BarrierIdWidth-1:0]                release_write_index_o,
    output logic               [       TimeWidth-1:0]                release_write_time_o,
    input  logic               [Cfg.num_barriers-1:0][TimeWidth-1:0] release_time_i,

    output logic        [ThreadIdWidth-1:0] status_read_thread_o,
    input  bfa_status_t                     status_read_word_i,
    input  bfa_status_t                     peer_status_read_word_i,

    // Die-to-die link
    input logic peer_alive_i,
    input logic peer_ready_i,
    input logic ready_i,
    input logic link_up_i,
    input logic peer_down_i,
    input logic cleanup_i,

    input logic           [NumErrSources-1:0] error_valid_i,
    input bfa_err_event_t [NumErrSources-1:0] error_i,
    input logic                               link_error_valid_i,
    input bfa_err_event_t                     link_error_i,

    output logic irq_o
);

  localparam int unsigned NumLocks = Cfg.num_locks;
  localparam int unsigned NumPages = Cfg.num_pages;
  localparam int unsigned NumBarriers = Cfg.num_barriers;
  localparam int unsigned NumThreads = Cfg.num_threads;
  localparam int unsigned PeerThreads = Cfg.peer_threads;
  localparam int unsigned NumPageWords = (NumPages + 31) / 32;
  localparam int unsigned PageWordWidth = NumPageWords > 1 ? $clog2(NumPageWords) : 1;
  localparam bit HasPeer = PeerThreads != 0;

  // The link's register, class and error source only exist with a peer die
  localparam int unsigned NumClasses = HasPeer ? NumErrClasses + 1 : NumErrClasses;
  localparam int unsigned NumEvents = HasPeer ? NumErrSources + 2 : NumErrSources + 1;

  // APB PHASES
  // The transfer is registered at the end of its setup phase and handled in the first
  // access cycle. PRDATA, PSLVERR and PREADY are registered there and shown in the second.
  // Only the register group is decoded ahead of the register, from compares with
  // constants.
  typedef enum logic [2:0] {
    TargetNone,
    TargetControl,
    TargetPage,
    TargetLockMode,
    TargetStatus,
    TargetLockCount,
    TargetBarrier
  } target_e;

  logic                       setup;
  target_e                    setup_target;
  logic                       handle_q;
  logic                       write_q;
  target_e                    target_q;
  logic    [ApbAddrWidth-1:0] address_q;
  logic    [            31:0] write_data_q;
  logic                       full_strobe_q;
  logic    [ NumBarriers-1:0] setup_barrier_select;
  logic    [ NumBarriers-1:0] barrier_select_q;  // one-hot, for the barrier read mux

  assign setup = apb_req_i.psel && !apb_req_i.penable;

  always_comb begin
    logic [ApbAddrWidth-1:0] paddr;
    paddr = apb_req_i.paddr;
    setup_target = TargetNone;
    if (paddr[1:0] == 2'b00) begin
      if (paddr < 16'h0100) begin
        setup_target = TargetControl;
      end else if (paddr >= RegPageBase && paddr < RegPageBase + 16'(4 * NumPageWords)) begin
        setup_target = TargetPage;
      end else if (paddr >= RegLockModeBase && paddr < RegLockModeBase + 16'(4 * NumLocks)) begin
        setup_target = TargetLockMode;
      end else if (paddr >= RegStatusBase && paddr < RegStatusBase + 16'(4 * NumThreads)) begin
        setup_target = TargetStatus;
      end else if (HasPeer && paddr >= RegPeerStatusBase
                   && paddr < RegPeerStatusBase + 16'(4 * PeerThreads)) begin
        setup_target = TargetStatus;
      end else if (paddr >= RegLockCountBase && paddr < RegLockCountBase + 16'(4 * NumLocks)) begin
        setup_target = TargetLockCount;
      end else if (paddr >= RegBarrierBase
                   && paddr < RegBarrierBase + 16'(RegBarrierStride * NumBarriers)) begin
        setup_target = TargetBarrier;
      end
    end
  end

  for (genvar index = 0; index < NumBarriers; index++) begin : g_barrier_select
    assign setup_barrier_select[index] = apb_req_i.paddr[10:5] == BarrierIdWidth'(index);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handle_q         <= 1'b0;
      barrier_select_q <= '0;
      write_q          <= 1'b0;
      target_q         <= TargetNone;
      address_q        <= '0;
      write_data_q     <= '0;
      full_strobe_q    <= 1'b0;
    end else begin
      handle_q <= setup;
      if (setup) begin
        write_q          <= apb_req_i.pwrite;
        target_q         <= setup_target;
        address_q        <= apb_req_i.paddr;
        write_data_q     <= apb_req_i.pwdata;
        full_strobe_q    <= apb_req_i.pstrb == 4'hF;
        barrier_select_q <= setup_barrier_select;
      end
    end
  end

  // The status word is selected from a register in the thread-status unit, so the thread
  // number is passed on in the setup cycle. Own and peer words share it.
  assign status_read_thread_o = apb_req_i.paddr[2+:ThreadIdWidth];

  // DECODE
  logic [   LockIdWidth-1:0] lock_index;
  logic [ PageWordWidth-1:0] page_word;
  logic [BarrierIdWidth-1:0] barrier_index;
  logic [               4:0] barrier_field;

  assign lock_index = address_q[9:2];
  assign page_word = address_q[2+:PageWordWidth];
  assign barrier_index = address_q[10:5];
  assign barrier_field = address_q[4:0];

  // STORAGE
  bfa_lock_cfg_t      [       NumLocks-1:0] lock_cfg_q;
  logic               [NumPageWords*32-1:0] page_q;
  bfa_barrier_cfg_t   [    NumBarriers-1:0] barrier_cfg_q;
  logic               [               31:0] release_low_q;

  logic               [     NumClasses-1:0] sticky_q;
  logic               [     NumClasses-1:0] enable_q;
  logic               [               31:0] count_q;
  logic                                     record_valid_q;
  bfa_err_event_t                           record_q;

  // BARRIER SELECT
  // The barrier fields are merged by an AND-OR tree on the one-hot select, which keeps the
  // wide read off the fanout of the index bits.
  bfa_barrier_cfg_t                         selected_cfg;
  bfa_barrier_state_t                       selected_state;
  logic               [      TimeWidth-1:0] selected_release;
  logic                                     selected_busy;

  always_comb begin
    selected_cfg     = '0;
    selected_state   = '0;
    selected_release = '0;
    selected_busy    = 1'b0;
    for (int index = 0; index < NumBarriers; index++) begin
      if (barrier_select_q[index]) begin
        selected_cfg     = selected_cfg | barrier_cfg_q[index];
        selected_state   = selected_state | barrier_state_i[index];
        selected_release = selected_release | release_time_i[index];
        selected_busy    = selected_busy | barrier_busy_i[index];
      end
    end
  end

  // LOCK CHECKS
  // Only the addressed lock is checked. A condition variable that names it as its mutex is
  // found by comparing every stored mutex number with the registered address, so the late
  // busy bits of the lock engine pass through one AND-OR tree, as deep as their select.
  bfa_lock_cfg_t                     selected_lock;
  bfa_lock_cfg_t                     written_lock;
  logic          [     NumLocks-1:0] names_selected;
  logic                              mutex_busy;
  logic                              count_moved;
  logic                              lock_busy;
  logic                              lock_value_bad;
  logic          [SemCountWidth-1:0] selected_count;

  assign selected_lock  = lock_cfg_q[lock_index];
  assign selected_count = lock_count_i[lock_index];
  assign written_lock   = bfa_lock_cfg_t'(write_data_q);

  for (genvar index = 0; index < NumLocks; index++) begin : g_names
    assign names_selected[index] = lock_cfg_q[index].mode == LockCondition
        && lock_cfg_q[index].mutex == lock_index;
  end

  assign mutex_busy = |(names_selected & lock_busy_i);
  assign count_moved = selected_lock.mode == LockSemaphore
      && selected_count != selected_lock.initial_count;
  assign lock_busy = lock_busy_i[lock_index] || count_moved || mutex_busy;

  always_comb begin
    lock_value_bad = 1'b0;
    unique case (written_lock.mode)
      LockFifo, LockPriority, LockReaderWriter, LockSemaphore: ;
      LockCondition: begin
        lock_value_bad = 32'(written_lock.mutex) >= NumLocks || written_lock.mutex == lock_index;
      end
      default: lock_value_bad = 1'b1;
    endcase
  end

  // READ AND CHECK
  // Own and peer status words share a target, and the peer range differs from the own one
  // in a single address bit.
  localparam logic [ApbAddrWidth-1:0] PeerStatusMask = RegPeerStatusBase ^ RegStatusBase;

  logic        peer_status;
  logic [31:0] read_data;
  logic        mapped;
  logic        read_only;
  logic        busy;
  logic        bad_value;
  logic [ 3:0] refuse_code;

  assign peer_status = HasPeer && (address_q & PeerStatusMask) != '0;

  always_comb begin
    read_data = '0;
    mapped    = 1'b1;
    read_only = 1'b0;
    busy      = 1'b0;
    bad_value = !full_strobe_q;

    unique case (target_q)
      TargetControl: begin
        unique case (address_q)
          RegId: begin
            read_data = Cfg.id_value;
            read_only = 1'b1;
          end
          RegErrStatus: read_data[NumClasses-1:0] = sticky_q;
          RegErrEnable: read_data[NumClasses-1:0] = enable_q;
          RegErrCount:  read_data = count_q;
          RegErrInfo: begin
            read_data[31]    = record_valid_q;
            read_data[23:16] = record_q.source;
            read_data[11:8]  = record_q.code;
            read_data[2:0]   = record_q.err_class;
          end
          RegErrAddrLow: begin
            read_data = record_q.addr[31:0];
            read_only = 1'b1;
          end
          RegErrAddrHigh: begin
            read_data = 32'(record_q.addr[AddrWidth-1:32]);
            read_only = 1'b1;
          end
          default:      mapped = 1'b0;
        endcase
      end

      TargetPage: read_data = page_q[32*page_word+:32];

      TargetLockMode: begin
        read_data = selected_lock;
        busy      = lock_busy;
        bad_value = bad_value || lock_value_bad;
      end

      TargetLockCount: begin
        if (selected_lock.mode == LockSemaphore) begin
          read_data[SemCountWidth-1:0] = selected_count;
        end
        read_only = 1'b1;
      end

      TargetStatus: begin
        read_data = peer_status ? peer_status_read_word_i : status_read_word_i;
        read_only = 1'b1;
      end

      TargetBarrier: begin
        busy = selected_busy;
        unique case (barrier_field)
          RegBarrierConfig: begin
            read_data[31] = selected_cfg.enable;
            read_data[30] = selected_cfg.timed;
            read_data[7:0] = selected_cfg.count;
            bad_value = bad_value || (write_data_q[31]
                && (write_data_q[7:0] == '0 || 32'(write_data_q[7:0]) > NumThreads));
          end
          RegBarrierState: begin
            read_data[0]    = selected_state.sense;
            read_data[1]    = selected_state.release_pending;
            read_data[15:8] = selected_state.arrived;
            read_only       = 1'b1;
          end
          RegBarrierReleaseLow: read_data = selected_release[31:0];
          RegBarrierReleaseHigh: read_data = selected_release[63:32];
          RegBarrierPeriodLow: read_data = selected_cfg.period[31:0];
          RegBarrierPeriodHigh: read_data = selected_cfg.period[63:32];
          default: mapped = 1'b0;
        endcase
      end

      default: mapped = 1'b0;
    endcase

    // The link status is a control register only with a peer die
    if (HasPeer && target_q == TargetControl && address_q == RegLinkStatus) begin
      mapped       = 1'b1;
      read_only    = 1'b1;
      read_data[0] = peer_alive_i;
      read_data[1] = peer_ready_i;
      read_data[2] = ready_i;
      read_data[3] = link_up_i;
      read_data[4] = peer_down_i;
      read_data[5] = cleanup_i;
    end

    refuse_code = '0;
    if (!mapped) begin
      read_data   = '0;
      refuse_code = ConfigErrUnmapped;
    end else if (write_q) begin
      if (read_only) begin
        refuse_code = ConfigErrReadOnly;
      end else if (busy) begin
        refuse_code = ConfigErrBusy;
      end else if (bad_value) begin
        refuse_code = ConfigErrValue;
      end
    end
  end

  // RESPONSE
  logic        commit;
  logic        pready_q;
  logic [31:0] prdata_q;
  logic        pslverr_q;
  logic [ 3:0] refuse_code_q;

  assign commit = handle_q && write_q && refuse_code == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q      <= 1'b0;
      prdata_q      <= '0;
      pslverr_q     <= 1'b0;
      refuse_code_q <= '0;
    end else begin
      pready_q      <= handle_q;
      prdata_q      <= handle_q && !write_q ? read_data : '0;
      pslverr_q     <= handle_q && refuse_code != '0;
      refuse_code_q <= refuse_code;
    end
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = pready_q;
    apb_rsp_o.prdata  = prdata_q;
    apb_rsp_o.pslverr = pslverr_q;
  end

  // CONFIGURATION WRITES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_cfg_q    <= '0;
      page_q        <= '0;
      barrier_cfg_q <= '0;
      release_low_q <= '0;
    end else if (commit) begin
      unique case (target_q)
        TargetPage: page_q[32*page_word+:32] <= write_data_q;
        TargetLockMode: begin
          lock_cfg_q[lock_index]          <= written_lock;
          lock_cfg_q[lock_index].reserved <= '0;
        end
        TargetBarrier: begin
          unique case (barrier_field)
            RegBarrierConfig: begin
              barrier_cfg_q[barrier_index].enable <= write_data_q[31];
              barrier_cfg_q[barrier_index].timed  <= write_data_q[30];
              barrier_cfg_q[barrier_index].count  <= write_data_q[7:0];
            end
            RegBarrierReleaseLow: release_low_q <= write_data_q;
            RegBarrierPeriodLow: barrier_cfg_q[barrier_index].period[31:0] <= write_data_q;
            RegBarrierPeriodHigh: barrier_cfg_q[barrier_index].period[63:32] <= write_data_q;
            default: ;
          endcase
        end
        default:    ;
      endcase
    end
  end

  // The high half commits the whole 64-bit release time
  // The release write leaves decoded from registers, and the barrier unit drops it while
  // that barrier is busy. Busy is the only late term of its refusal, and the barrier unit
  // has it at hand.
  assign release_write_valid_o = handle_q && write_q && full_strobe_q
      && target_q == TargetBarrier && barrier_field == RegBarrierReleaseHigh;
  assign release_write_index_o = barrier_index;
  assign release_write_time_o = {write_data_q, release_low_q};

  assign lock_cfg_o = lock_cfg_q;

  // COUNT LOAD
  // The count is loaded one edge after the mode, from registers, which keeps the late busy
  // bits of the lock engine off the count's load enable. Nothing reads the count of that lock
  // in between: it was not busy in the first access cycle, so no command on it is in S1 and
  // no walk visits it in the second.
  logic                     load_commit;
  logic                     count_load_valid_q;
  logic [  LockIdWidth-1:0] count_load_lock_q;
  logic [SemCountWidth-1:0] count_load_value_q;

  assign load_commit = commit && target_q == TargetLockMode;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_load_valid_q <= 1'b0;
      count_load_lock_q  <= '0;
      count_load_value_q <= '0;
    end else begin
      count_load_valid_q <= load_commit;
      if (load_commit) begin
        count_load_lock_q  <= lock_index;
        count_load_value_q <= written_lock.initial_count;
      end
    end
  end

  assign count_load_valid_o = count_load_valid_q;
  assign count_load_lock_o = count_load_lock_q;
  assign count_load_value_o = count_load_value_q;

  assign page_write_through_o = page_q[NumPages-1:0];
  assign barrier_cfg_o = barrier_cfg_q;

  // ERROR CAPTURE
  logic           [NumEvents-1:0] event_valid;
  bfa_err_event_t [NumEvents-1:0] event_info;
  bfa_err_event_t                 config_event;

  // A refusal is captured in the cycle in which PSLVERR is shown, while the address is
  // still held for the transfer.
  always_comb begin
    config_event           = '0;
    config_event.err_class = ErrClassConfig;
    config_event.code      = refuse_code_q;
    config_event.addr      = AddrWidth'(address_q);
  end

  // The link clean-up comes last in the capture order
  if (HasPeer) begin : g_link_events
    assign event_valid = {link_error_valid_i, pslverr_q, error_valid_i};
    assign event_info  = {link_error_i, config_event, error_i};
  end else begin : g_no_link_events
    logic unused_link;
    assign unused_link = ^{peer_status_read_word_i, peer_alive_i, peer_ready_i, ready_i,
                           link_up_i, peer_down_i, cleanup_i, link_error_valid_i, link_error_i};

    assign event_valid = {pslverr_q, error_valid_i};
    assign event_info = {config_event, error_i};
  end

  logic                            first_found;
  bfa_err_event_t                  first_event;
  logic           [NumClasses-1:0] class_hits;
  logic           [           3:0] event_count;

  always_comb begin
    first_found = 1'b0;
    first_event = '0;
    class_hits  = '0;
    event_count = '0;
    for (int source = 0; source < NumEvents; source++) begin
      if (event_valid[source]) begin
        if (!first_found) begin
          first_found = 1'b1;
          first_event = event_info[source];
        end
        class_hits[event_info[source].err_class] = 1'b1;
        event_count = event_count + 1'b1;
      end
    end
  end

  // An error in the cycle of a clearing write keeps its sticky bit and its count, but a
  // record clear wins over it.
  logic                  control_write;
  logic                  clear_record;
  logic [NumClasses-1:0] sticky_d;
  logic [NumClasses-1:0] enable_d;
  logic                  irq_q;
  logic [          32:0] count_sum;  // carry out means saturation

  assign control_write = commit && target_q == TargetControl;
  assign clear_record = control_write && address_q == RegErrInfo && write_data_q[31];

  assign count_sum = {1'b0, count_q} + 33'(event_count);

  always_comb begin
    sticky_d = sticky_q | class_hits;
    if (control_write && address_q == RegErrStatus) begin
      sticky_d = (sticky_q & ~write_data_q[NumClasses-1:0]) | class_hits;
    end
    enable_d = enable_q;
    if (control_write && address_q == RegErrEnable) begin
      enable_d = write_data_q[NumClasses-1:0];
    end
  end

  // The interrupt is registered from the next sticky and enable bits, so it stays exactly
  // their AND in every cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_q       <= '0;
      enable_q       <= '0;
      irq_q          <= 1'b0;
      count_q        <= '0;
      record_valid_q <= 1'b0;
      record_q       <= '0;
    end else begin
      sticky_q <= sticky_d;
      enable_q <= enable_d;
      irq_q    <= |(sticky_d & enable_d);

      if (control_write && address_q == RegErrCount) begin
        count_q <= 32'(event_count);
      end else if (!count_sum[32]) begin
        count_q <= count_sum[31:0];
      end else begin
        count_q <= '1;
      end

      if (clear_record) begin
        record_valid_q <= 1'b0;
      end else if (!record_valid_q && first_found) begin
        record_valid_q <= 1'b1;
        record_q       <= first_event;
      end
    end
  end

  assign irq_o = irq_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable);

  a_access_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && !apb_req_i.penable
      |=> $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ));

  a_access_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready
      |=> apb_req_i.psel && apb_req_i.penable && $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ));

  a_one_wait_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && apb_req_i.penable |-> handle_q != pready_q);

  a_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable);

  a_barrier_select_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    handle_q && target_q == TargetBarrier |-> barrier_select_q == NumBarriers'(1) << barrier_index);

  a_release_write_commits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (release_write_valid_o && !barrier_busy_i[barrier_index]) == (commit && target_q == TargetBarrier
      && barrier_field == RegBarrierReleaseHigh));

  a_irq_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(sticky_q & enable_q));

  for (genvar source = 0; source < NumEvents; source++) begin : g_event_check
    a_class_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid[source] |-> 32'(event_info[source].err_class) < NumClasses);
  end

  // The busy check is made in the first access cycle, one cycle before the new value shows.
  // settled_q keeps the checks off the edge after a reset, which can be too short for any
  // sampling edge to see rst_ni low.
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  for (genvar lock = 0; lock < NumLocks; lock++) begin : g_mode_check
    a_no_mode_change_when_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) settled_q && lock_cfg_q[lock] != $past(
        lock_cfg_q[lock]
    ) |-> !$past(
        lock_busy_i[lock]
    ));

    a_mode_defined :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_cfg_q[lock].mode inside {LockFifo, LockPriority, LockReaderWriter, LockSemaphore,
                                    LockCondition} && lock_cfg_q[lock].reserved == '0);

    a_mutex_elsewhere :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_cfg_q[lock].mode == LockCondition |-> lock_cfg_q[lock].mutex != LockIdWidth'(lock)
        && 32'(lock_cfg_q[lock].mutex) < NumLocks);

    // A count load never reaches the mutex of a busy condition variable
    a_load_not_under_condition :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_commit && lock_cfg_q[lock].mode == LockCondition
        && lock_cfg_q[lock].mutex == lock_index |-> !lock_busy_i[lock]);
  end

  a_load_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_commit |-> !lock_busy_i[lock_index]);

  a_load_at_initial_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_commit && selected_lock.mode == LockSemaphore
      |-> selected_count == selected_lock.initial_count);

  a_load_after_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_commit |=> count_load_valid_o && lock_cfg_q[count_load_lock_o].initial_count
      == count_load_value_o && count_load_lock_o == $past(
      lock_index
  ));

  a_load_is_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_load_valid_o |=> !count_load_valid_o);

  for (genvar barrier = 0; barrier < NumBarriers; barrier++) begin : g_barrier_check
    a_no_config_change_when_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      settled_q && barrier_cfg_q[barrier] != $past(
        barrier_cfg_q[barrier]
    ) |-> !$past(
        barrier_busy_i[barrier]
    ));
  end
`endif

endmodule
