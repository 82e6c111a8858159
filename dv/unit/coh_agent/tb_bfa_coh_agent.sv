// Self-checking testbench of the coherence agent between a pipeline model and a home model.
module tb_bfa_coh_agent;
  import bfa_pkg::*;

  localparam bfa_cfg_t Cfg = BfaDefaultCfg;
  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned CleanCredits = Cfg.write_clean_credits;
  localparam int unsigned AckDepth = Cfg.ack_queue_depth;
  localparam int unsigned WordBytes = LineBytes / WordsPerLine;
  localparam int unsigned NumSnoops = 2 ** SnoopIdWidth;

  localparam int unsigned DirectedCycles = 80;
  localparam int unsigned BurstStart = 50;  // directed cycle at which a full req queue drains
  localparam int unsigned RandomCycles = 40000;
  localparam int unsigned ResetAt = 20000;  // random cycle that meets a reset
  localparam int unsigned DrainCycles = 2000;
  localparam int unsigned StormCycles = 4000;  // a snoop offered in every cycle
  localparam int unsigned StormCreditWait = AckDepth + 4;  // longest wait of a fill for its credit
  localparam int unsigned WatchdogCycles = 60000;
  localparam int unsigned ReportsMax = 10;

  // Stall windows: req and ack backpressure, in cycles since the last reset
  localparam int unsigned ReqStallPeriod = 1500;
  localparam int unsigned ReqStallLength = 300;
  localparam int unsigned AckStallPeriod = 1700;
  localparam int unsigned AckStallLength = 80;

  // Protocol error codes of the agent
  localparam logic [3:0] CodeNotAcquiring = 4'd1;
  localparam logic [3:0] CodeFillBuffered = 4'd2;
  localparam logic [3:0] CodeBadTracker = 4'd3;
  localparam logic [3:0] CodeSecondSnoop = 4'd4;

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
  logic                                  coh_req_valid;
  logic                                  coh_req_ready;
  bfa_coh_req_t                          coh_req;
  logic                                  coh_rsp_valid;
  logic                                  coh_rsp_ready;
  bfa_coh_rsp_t                          coh_rsp;
  logic                                  coh_snp_valid;
  logic                                  coh_snp_ready;
  bfa_coh_snp_t                          coh_snp;
  logic                                  coh_ack_valid;
  logic                                  coh_ack_ready;
  bfa_coh_ack_t                          coh_ack;
  logic                                  acquire_valid;
  logic                                  acquire_ready;
  bfa_acquire_t                          acquire;
  logic                                  write_clean_credit;
  logic                                  write_clean_take;
  logic                                  write_clean_valid;
  bfa_write_clean_t                      write_clean;
  logic             [   NumTrackers-1:0] fill_arrived;
  logic                                  fill_read_valid;
  logic             [TrackerIdWidth-1:0] fill_read_tracker;
  logic             [     LineWidth-1:0] fill_data;
  logic             [   NumTrackers-1:0] tracker_acquiring;
  logic                                  ack_credit;
  logic                                  ack_take;
  logic                                  comp_ack_valid;
  bfa_comp_ack_t                         comp_ack;
  logic                                  snoop_valid;
  logic                                  snoop_ready;
  bfa_coh_snp_t                          snoop;
  logic                                  snoop_rsp_valid;
  bfa_snoop_rsp_t                        snoop_rsp;
  logic                                  error_valid;
  bfa_err_event_t                        error_event;
  logic                                  snoop_error_valid;
  bfa_err_event_t                        snoop_error_event;

  bfa_coh_agent #(
      .Cfg(Cfg)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .coh_req_valid_o     (coh_req_valid),
      .coh_req_ready_i     (coh_req_ready),
      .coh_req_o           (coh_req),
      .coh_rsp_valid_i     (coh_rsp_valid),
      .coh_rsp_ready_o     (coh_rsp_ready),
      .coh_rsp_i           (coh_rsp),
      .coh_snp_valid_i     (coh_snp_valid),
      .coh_snp_ready_o     (coh_snp_ready),
      .coh_snp_i           (coh_snp),
      .coh_ack_valid_o     (coh_ack_valid),
      .coh_ack_ready_i     (coh_ack_ready),
      .coh_ack_o           (coh_ack),
      .acquire_valid_i     (acquire_valid),
      .acquire_ready_o     (acquire_ready),
      .acquire_i           (acquire),
      .write_clean_credit_o(write_clean_credit),
      .write_clean_take_i  (write_clean_take),
      .write_clean_valid_i (write_clean_valid),
      .write_clean_i       (write_clean),
      .fill_arrived_o      (fill_arrived),
      .fill_read_valid_i   (fill_read_valid),
      .fill_read_tracker_i (fill_read_tracker),
      .fill_data_o         (fill_data),
      .tracker_acquiring_i (tracker_acquiring),
      .ack_credit_o        (ack_credit),
      .ack_take_i          (ack_take),
      .comp_ack_valid_i    (comp_ack_valid),
      .comp_ack_i          (comp_ack),
      .snoop_valid_o       (snoop_valid),
      .snoop_ready_i       (snoop_ready),
      .snoop_o             (snoop),
      .snoop_rsp_valid_i   (snoop_rsp_valid),
      .snoop_rsp_i         (snoop_rsp),
      .error_valid_o       (error_valid),
      .error_o             (error_event),
      .snoop_error_valid_o (snoop_error_valid),
      .snoop_error_o       (snoop_error_event)
  );

  // BENCH STATE
  typedef struct {
    int unsigned               due;
    logic [TrackerIdWidth-1:0] tracker;
    logic [LineAddrWidth-1:0]  line;
  } comp_ack_item_t;

  typedef struct {
    int unsigned             due;
    logic [SnoopIdWidth-1:0] snoop;
  } answer_item_t;

  typedef struct {
    int unsigned               due;
    logic [TrackerIdWidth-1:0] tracker;
  } fill_item_t;

  // Cycle 0 is the first cycle after reset
  int unsigned cycle;
  int unsigned reset_hold;
  int unsigned resets;
  bit traffic;
  bit directed;
  int req_ready_force;  // -1 random, else the forced value
  int unsigned clean_delay;  // 0 random

  // Pipeline model
  logic [NumTrackers-1:0] acquiring;
  logic [NumTrackers-1:0] release_tracker;
  logic [LineAddrWidth-1:0] tracker_line[NumTrackers];
  logic [NumTrackers-1:0] buffered;
  logic [LineWidth-1:0] buffered_data[NumTrackers];
  int unsigned clean_due[$];
  comp_ack_item_t comp_ack_due[$];
  answer_item_t answer_due[$];
  int unsigned clean_in_use;
  int unsigned ack_reserved;
  bit fill_check;
  logic [LineWidth-1:0] fill_expected;
  bit acquire_done;

  // Home model
  fill_item_t fill_due[$];
  logic [NumSnoops-1:0] snoop_busy;
  bit snoop_sent;
  bit error_expected;
  bit error_late;  // expected in this cycle, from two cycles back
  logic [3:0] error_late_code;
  logic [TrackerIdWidth-1:0] error_late_tracker;
  logic [3:0] error_code;
  logic [TrackerIdWidth-1:0] error_tracker;

  // A snoop is open from its handshake until its answer leaves on ack. A snoop to a line with
  // one open is dropped and reported two cycles after its handshake.
  logic [SnoopIdWidth-1:0] open_snoop_of[logic [LineAddrWidth-1:0]];
  logic [LineAddrWidth-1:0] snoop_line_of[NumSnoops];
  bit snoop_error_expected;
  bit snoop_error_late;
  logic [SnoopIdWidth-1:0] snoop_error_number;
  logic [SnoopIdWidth-1:0] snoop_error_late_number;
  logic [LineAddrWidth-1:0] snoop_error_line;
  logic [LineAddrWidth-1:0] snoop_error_late_line;

  // Scoreboard
  bfa_coh_req_t expected_req[$];
  bfa_coh_ack_t expected_ack[$];
  bfa_coh_snp_t expected_snoop[$];

  int unsigned failures;
  int unsigned requests_checked;
  int unsigned acks_checked;
  int unsigned snoops_checked;
  int unsigned fills_checked;
  int unsigned errors_checked;
  int unsigned second_snoops_checked;
  int unsigned seconds_behind_waiting;  // the first had not reached the pipeline yet
  int unsigned cleans_dropped;
  int unsigned rsp_while_stalled;
  int unsigned snp_while_stalled;
  int unsigned snp_held_for_ack;  // cycles a snoop waits while ack is stalled
  int unsigned early_transfers;
  int unsigned same_cycle_pairs;
  int unsigned order_case_requests;
  int unsigned order_case_pairs;
  int unsigned burst_backlog;
  int unsigned burst_sent;

  function automatic bit chance(input int unsigned one_in);
    return $urandom_range(0, one_in - 1) == 0;
  endfunction

  function automatic logic [LineWidth-1:0] random_line_data();
    logic [LineWidth-1:0] data;
    for (int chunk = 0; chunk < LineWidth / 32; chunk++) data[chunk*32+:32] = $urandom();
    return data;
  endfunction

  function automatic logic [LineAddrWidth-1:0] random_line();
    return LineAddrWidth'({$urandom(), $urandom()});
  endfunction

  function automatic bit req_stall_window();
    return cycle % ReqStallPeriod < ReqStallLength;
  endfunction

  function automatic bit ack_stall_window();
    return cycle % AckStallPeriod < AckStallLength;
  endfunction

  // SNOOP STORM
  // The home offers a snoop in every cycle and takes ack in every cycle, while fills wait for
  // their ack credit. Snoops must leave the last ack entry to the fills.
  bit          storm = 1'b0;
  int unsigned storm_snoops = 0;
  int unsigned storm_fills = 0;
  int unsigned storm_credit_wait = 0;
  int unsigned storm_credit_wait_max = 0;

  task automatic fail(input string message);
    failures++;
    if (failures <= ReportsMax) $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic clear_state();
    acquiring = '0;
    release_tracker = '0;
    buffered = '0;
    clean_due.delete();
    comp_ack_due.delete();
    answer_due.delete();
    fill_due.delete();
    expected_req.delete();
    expected_ack.delete();
    expected_snoop.delete();
    clean_in_use = 0;
    ack_reserved = 0;
    fill_check = 1'b0;
    acquire_done = 1'b0;
    snoop_sent = 1'b0;
    snoop_busy = '0;
    error_expected = 1'b0;
    error_late = 1'b0;
    open_snoop_of.delete();
    snoop_error_expected = 1'b0;
    snoop_error_late = 1'b0;
  endtask

  // MONITOR
  // Samples every handshake at the rising edge, checks what leaves the agent and books
  // what enters it. Messages of one cycle are booked in the agent's order: WRITE_CLEAN
  // before ACQUIRE_UNIQUE, COMP_ACK before a snoop answer.
  initial begin
    forever begin
      @(posedge clk);
      monitor_edge();
    end
  end

  // Outputs are checked from the second edge in reset, because a start in reset gives the
  // registers no falling edge before the first one.
  bit reset_edge_seen = 1'b0;

  task automatic monitor_edge();
    if (!rst_n) begin
      if (reset_edge_seen && (coh_req_valid || coh_rsp_ready || coh_snp_ready || coh_ack_valid ||
          acquire_ready || write_clean_credit || ack_credit || snoop_valid || fill_arrived != '0 ||
          error_valid || snoop_error_valid)) begin
        fail("valid, ready or credit high in reset");
      end
      reset_edge_seen = 1'b1;
    end else begin
      reset_edge_seen = 1'b0;
      monitor_cycle();
      cycle++;
    end
  endtask

  task automatic monitor_cycle();
    bfa_coh_req_t request;
    bfa_coh_ack_t message;
    bfa_coh_snp_t snooped;
    int           tracker;

    // Checks on the state left by earlier cycles. An error event follows its DATA_UNIQUE by
    // two cycles.
    if (error_valid !== error_late) begin
      fail($sformatf("error valid %b, expected %b", error_valid, error_late));
    end else if (error_late) begin
      errors_checked++;
      if (error_event.err_class != ErrClassProtocol || error_event.code != error_late_code ||
          error_event.source != 8'(error_late_tracker)) begin
        fail($sformatf(
             "error %p, expected code %0d tracker %0d",
             error_event,
             error_late_code,
             error_late_tracker
             ));
      end
    end
    error_late = error_expected;
    error_late_code = error_code;
    error_late_tracker = error_tracker;
    error_expected = 1'b0;

    if (snoop_error_valid !== snoop_error_late) begin
      fail($sformatf("snoop error valid %b, expected %b", snoop_error_valid, snoop_error_late));
    end else if (snoop_error_late) begin
      second_snoops_checked++;
      if (snoop_error_event.err_class != ErrClassProtocol ||
          snoop_error_event.code != CodeSecondSnoop ||
          snoop_error_event.source != 8'(snoop_error_late_number) ||
          snoop_error_event.addr != {snoop_error_late_line, 6'b0}) begin
        fail($sformatf(
             "snoop error %p, expected snoop %0d line %h",
             snoop_error_event,
             snoop_error_late_number,
             snoop_error_late_line
             ));
      end
    end
    snoop_error_late = snoop_error_expected;
    snoop_error_late_number = snoop_error_number;
    snoop_error_late_line = snoop_error_line;
    snoop_error_expected = 1'b0;

    if (fill_check) begin
      fills_checked++;
      if (fill_data !== fill_expected) fail("fill data differs");
    end
    fill_check = 1'b0;

    if (fill_arrived !== buffered) begin
      fail($sformatf("fill arrived %h, expected %h", fill_arrived, buffered));
    end
    if (write_clean_credit !== (cycle != 0 && clean_in_use < CleanCredits)) begin
      fail($sformatf("write-clean credit %b with %0d in use", write_clean_credit, clean_in_use));
    end
    if (ack_credit && ack_reserved >= AckDepth) begin
      fail($sformatf("ack credit offered with %0d entries reserved", ack_reserved));
    end
    // Every READY and credit comes from a register that is low in the first cycle after
    // reset, and transfers presented then are taken in the second
    if (cycle == 0) begin
      if (coh_rsp_ready || coh_snp_ready) fail("rsp or snp ready in the first cycle after reset");
      if (acquire_ready || write_clean_credit || ack_credit) begin
        fail("pipeline side ready in the first cycle after reset");
      end
    end else begin
      if (!coh_rsp_ready) fail("rsp not ready");
      if (cycle == 1) begin
        if (!coh_snp_ready) fail("snp not ready in the second cycle after reset");
        if (!acquire_ready || !write_clean_credit || !ack_credit) begin
          fail("pipeline side not ready in the second cycle after reset");
        end
        early_transfers += int'(coh_snp_valid && coh_snp_ready) +
            int'(acquire_valid && acquire_ready) + int'(write_clean_take);
      end
    end

    // Leaving on req
    if (coh_req_valid && coh_req_ready) begin
      if (expected_req.size() == 0) begin
        fail($sformatf("unexpected request %p", coh_req));
      end else begin
        request = expected_req.pop_front();
        requests_checked++;
        if (directed && cycle >= BurstStart && cycle < BurstStart + burst_backlog) burst_sent++;
        if (coh_req !== request) begin
          fail($sformatf(
               "request kind %s line %h tracker %0d, expected kind %s line %h tracker %0d",
               coh_req.kind.name(),
               coh_req.line,
               coh_req.tracker,
               request.kind.name(),
               request.line,
               request.tracker
               ));
        end
        if (request.kind == CohWriteClean) begin
          clean_in_use--;
        end else begin
          fill_due.push_back('{due: cycle + $urandom_range(1, 40), tracker: request.tracker});
        end
      end
    end

    // Leaving on ack
    if (coh_ack_valid && coh_ack_ready) begin
      if (expected_ack.size() == 0) begin
        fail($sformatf("unexpected ack %p", coh_ack));
      end else begin
        message = expected_ack.pop_front();
        acks_checked++;
        ack_reserved--;
        // Data is compared only where the message carries it
        if (coh_ack.kind !== message.kind || coh_ack.tracker !== message.tracker ||
            coh_ack.snoop !== message.snoop ||
            (message.kind == AckCompAck && coh_ack.line !== message.line) ||
            (message.kind inside {AckRspIData, AckRspSData} && coh_ack.data !== message.data))
        begin
          fail($sformatf(
               "ack kind %s tracker %0d snoop %0d, expected kind %s tracker %0d snoop %0d",
               coh_ack.kind.name(),
               coh_ack.tracker,
               coh_ack.snoop,
               message.kind.name(),
               message.tracker,
               message.snoop
               ));
        end
        if (message.kind != AckCompAck) begin
          snoop_busy[message.snoop] = 1'b0;
          open_snoop_of.delete(snoop_line_of[message.snoop]);
        end
      end
    end

    if (storm) begin
      if (fill_arrived != '0 && !ack_credit) begin
        storm_credit_wait++;
        if (storm_credit_wait > storm_credit_wait_max) storm_credit_wait_max = storm_credit_wait;
      end else begin
        storm_credit_wait = 0;
      end
      if (coh_snp_valid && coh_snp_ready) storm_snoops++;
      if (fill_read_valid) storm_fills++;
    end

    // Snoop handed to the pipeline
    if (snoop_valid && snoop_ready) begin
      if (expected_snoop.size() == 0) begin
        fail("unexpected snoop to the pipeline");
      end else begin
        snooped = expected_snoop.pop_front();
        snoops_checked++;
        if (snoop !== snooped) fail($sformatf("snoop %p, expected %p", snoop, snooped));
        ack_reserved++;
        answer_due.push_back('{due: cycle + $urandom_range(1, 8), snoop: snoop.snoop});
      end
    end

    // Entering from the pipeline
    if (write_clean_take) begin
      clean_in_use++;
      clean_due.push_back(cycle + (clean_delay != 0 ? clean_delay : $urandom_range(1, 8)));
    end

    if (write_clean_valid) begin
      if (write_clean.mask == '0) begin
        clean_in_use--;
        cleans_dropped++;
      end else begin
        request = '0;
        request.kind = CohWriteClean;
        request.line = write_clean.line;
        request.mask = write_clean.mask;
        for (int lane = 0; lane < LineBytes; lane++) begin
          if (write_clean.mask[lane]) request.data[lane*8+:8] = write_clean.data[lane*8+:8];
        end
        expected_req.push_back(request);
        if (acquire_valid && acquire_ready) same_cycle_pairs++;
      end
    end

    if (acquire_valid && acquire_ready) begin
      request = '0;
      request.kind = CohAcquireUnique;
      request.line = acquire.line;
      request.tracker = acquire.tracker;
      request.evict_valid = acquire.evict_valid;
      request.evict_line = acquire.evict_line;
      request.evict_dirty = acquire.evict_dirty;
      if (acquire.evict_valid && acquire.evict_dirty) request.data = acquire.evict_data;
      expected_req.push_back(request);
      acquire_done = 1'b1;
    end

    // Entering from the home. With ack stalled, every ack entry ends up reserved, and the
    // snoops behind them must wait at the port rather than reach the pipeline.
    if (coh_snp_valid && !coh_snp_ready && cycle > 1 && ack_stall_window()) snp_held_for_ack++;
    if (coh_snp_valid && coh_snp_ready) begin
      snoop_sent = 1'b1;
      if (open_snoop_of.exists(coh_snp.line)) begin
        snoop_error_expected = 1'b1;
        snoop_error_number = coh_snp.snoop;
        snoop_error_line = coh_snp.line;
        snoop_busy[coh_snp.snoop] = 1'b0;
        foreach (expected_snoop[index]) begin
          if (expected_snoop[index].snoop == open_snoop_of[coh_snp.line]) seconds_behind_waiting++;
        end
      end else begin
        open_snoop_of[coh_snp.line]  = coh_snp.snoop;
        snoop_line_of[coh_snp.snoop] = coh_snp.line;
        expected_snoop.push_back(coh_snp);
        if (!coh_req_ready && coh_req_valid) snp_while_stalled++;
      end
    end

    if (coh_rsp_valid && coh_rsp_ready) begin
      tracker = int'(coh_rsp.tracker);
      if (!coh_req_ready && coh_req_valid) rsp_while_stalled++;
      if (tracker >= NumTrackers) begin
        error_expected = 1'b1;
        error_code = CodeBadTracker;
        error_tracker = coh_rsp.tracker;
      end else if (acquiring[tracker] && !buffered[tracker]) begin
        buffered[tracker] = 1'b1;
        buffered_data[tracker] = coh_rsp.data;
      end else begin
        error_expected = 1'b1;
        error_code = acquiring[tracker] ? CodeFillBuffered : CodeNotAcquiring;
        error_tracker = coh_rsp.tracker;
      end
    end

    // Fill issue, which also takes the ack entry of its COMP_ACK
    if (fill_read_valid) begin
      tracker = int'(fill_read_tracker);
      if (!buffered[tracker]) fail($sformatf("bench read an empty fill %0d", tracker));
      fill_check = 1'b1;
      fill_expected = buffered_data[tracker];
      buffered[tracker] = 1'b0;
      release_tracker[tracker] = 1'b1;
      comp_ack_due.push_back('{due: cycle + $urandom_range(1, 6), tracker: fill_read_tracker,
                             line: tracker_line[tracker]});
    end
    if (ack_take) ack_reserved++;
    if (ack_reserved > AckDepth) fail("more ack entries reserved than exist");

    if (comp_ack_valid) begin
      message = '0;
      message.kind = AckCompAck;
      message.tracker = comp_ack.tracker;
      message.line = comp_ack.line;
      expected_ack.push_back(message);
    end

    if (snoop_rsp_valid) begin
      message = '0;
      message.kind = snoop_rsp.kind;
      message.snoop = snoop_rsp.snoop;
      if (snoop_rsp.kind inside {AckRspIData, AckRspSData}) message.data = snoop_rsp.data;
      expected_ack.push_back(message);
    end
  endtask

  // DRIVER
  // Inputs change only on the falling edge.
  task automatic start_acquire(input logic [TrackerIdWidth-1:0] tracker);
    acquire.tracker = tracker;
    acquire.line = random_line();
    acquire.evict_valid = 1'($urandom());
    acquire.evict_line = random_line();
    acquire.evict_dirty = 1'($urandom());
    acquire.evict_data = random_line_data();
    acquiring[tracker] = 1'b1;
    tracker_line[tracker] = acquire.line;
    acquire_valid = 1'b1;
  endtask

  function automatic int free_tracker();
    int start = $urandom_range(0, NumTrackers - 1);
    for (int step = 0; step < NumTrackers; step++) begin
      if (!acquiring[(start+step)%NumTrackers]) return (start + step) % NumTrackers;
    end
    return -1;
  endfunction

  task automatic start_snoop();
    logic [SnoopIdWidth-1:0] number;
    for (int attempt = 0; attempt < 8; attempt++) begin
      number = SnoopIdWidth'($urandom_range(0, NumSnoops - 1));
      if (!snoop_busy[number]) begin
        snoop_busy[number] = 1'b1;
        coh_snp.kind = bfa_snp_e'($urandom_range(0, 1));
        coh_snp.snoop = number;
        coh_snp.line = random_line();
        // Now and then a second snoop to a line that has one open
        if (!storm && open_snoop_of.size() != 0 && chance(5)) begin
          int unsigned pick = $urandom_range(0, open_snoop_of.size() - 1);
          foreach (open_snoop_of[line]) begin
            if (pick == 0) coh_snp.line = line;
            pick--;
          end
        end
        coh_snp_valid = 1'b1;
        return;
      end
    end
  endtask

  task automatic drive_idle();
    acquire_valid = 1'b0;
    acquire = '0;
    write_clean_take = 1'b0;
    write_clean_valid = 1'b0;
    write_clean = '0;
    fill_read_valid = 1'b0;
    fill_read_tracker = '0;
    tracker_acquiring = '0;
    ack_take = 1'b0;
    comp_ack_valid = 1'b0;
    comp_ack = '0;
    snoop_ready = 1'b0;
    snoop_rsp_valid = 1'b0;
    snoop_rsp = '0;
    coh_req_ready = 1'b0;
    coh_rsp_valid = 1'b0;
    coh_rsp = '0;
    coh_snp_valid = 1'b0;
    coh_snp = '0;
    coh_ack_ready = 1'b0;
  endtask

  // Order case: a WRITE_CLEAN made while req is stalled leaves ahead of a later acquire, and
  // a WRITE_CLEAN and an acquire of one cycle leave in that order. Then every slot of the
  // req queue is filled behind a stall, and must drain at one message per cycle.
  task automatic directed_step();
    if (cycle >= 30 && cycle < 40 && write_clean_credit) write_clean_take = 1'b1;
    case (cycle)
      0: begin
        start_acquire(0);
        start_snoop();
        req_ready_force = 0;
        clean_delay = 3;
      end
      1: write_clean_take = 1'b1;
      5: start_acquire(1);
      6: begin
        write_clean_take = 1'b1;
        clean_delay = 10;
      end
      15: req_ready_force = 1;
      16: if (acquire_ready) start_acquire(2);
      25: begin
        order_case_requests = requests_checked;
        order_case_pairs = same_cycle_pairs;
        req_ready_force = 0;
        clean_delay = 2;
      end
      30: start_acquire(3);
      32: if (acquire_ready) start_acquire(4);
      BurstStart: begin
        burst_backlog = expected_req.size();
        burst_sent = 0;
        req_ready_force = 1;
      end
      default: ;
    endcase
  endtask

  initial begin
    forever begin
      @(negedge clk);
      driver_edge();
    end
  end

  task automatic driver_edge();
    if (reset_hold != 0) begin
      rst_n = 1'b0;
      reset_hold--;
      clear_state();
      drive_idle();
      if (reset_hold == 0) begin
        rst_n = 1'b1;
        cycle = 0;
        resets++;
      end
    end
    if (rst_n) drive_cycle();
  endtask

  task automatic drive_cycle();
    int tracker;
    int start;
    int unsigned word;
    logic [StrbWidth-1:0] strb;

    // Handshakes of the last edge
    if (acquire_done) acquire_valid = 1'b0;
    acquire_done = 1'b0;
    if (snoop_sent) coh_snp_valid = 1'b0;
    snoop_sent = 1'b0;
    acquiring &= ~release_tracker;
    release_tracker = '0;

    write_clean_take = 1'b0;
    write_clean_valid = 1'b0;
    fill_read_valid = 1'b0;
    ack_take = 1'b0;
    comp_ack_valid = 1'b0;
    snoop_rsp_valid = 1'b0;
    coh_rsp_valid = 1'b0;

    if (directed) directed_step();

    if (storm) begin
      if (!acquire_valid && chance(8)) begin
        tracker = free_tracker();
        if (tracker >= 0) start_acquire(TrackerIdWidth'(tracker));
      end
      if (!coh_snp_valid) start_snoop();
    end

    // A reset in random traffic is followed by transfers presented in the first cycle, and a
    // write-clean take in the second, once the credit is there
    if (traffic && cycle == 0) begin
      if (!acquire_valid) start_acquire(TrackerIdWidth'(free_tracker()));
      if (!coh_snp_valid) start_snoop();
    end
    if (traffic && cycle == 1) write_clean_take = 1'b1;

    // New work
    if (traffic) begin
      if (!acquire_valid && chance(3)) begin
        tracker = free_tracker();
        if (tracker >= 0) start_acquire(TrackerIdWidth'(tracker));
      end
      if (write_clean_credit && chance(3)) write_clean_take = 1'b1;
      if (!coh_snp_valid && chance(6)) start_snoop();
    end

    // Scheduled messages
    if (clean_due.size() != 0 && clean_due[0] <= cycle) begin
      void'(clean_due.pop_front());
      word = $urandom_range(0, WordsPerLine - 1);
      // The order case needs every WRITE_CLEAN sent
      strb = chance(8) ? '0 : 16'($urandom());
      if (directed) strb[0] = 1'b1;
      write_clean.line  = random_line();
      write_clean.data  = random_line_data();
      write_clean.mask  = LineBytes'(strb) << (word * WordBytes);
      write_clean_valid = 1'b1;
    end

    if (comp_ack_due.size() != 0 && comp_ack_due[0].due <= cycle) begin
      comp_ack.tracker = comp_ack_due[0].tracker;
      comp_ack.line = comp_ack_due[0].line;
      comp_ack_valid = 1'b1;
      void'(comp_ack_due.pop_front());
    end

    if (answer_due.size() != 0 && answer_due[0].due <= cycle) begin
      snoop_rsp.kind  = bfa_ack_e'($urandom_range(1, 4));
      snoop_rsp.snoop = answer_due[0].snoop;
      snoop_rsp.data  = random_line_data();
      snoop_rsp_valid = 1'b1;
      void'(answer_due.pop_front());
    end

    // Home fills, with an unexpected DATA_UNIQUE now and then
    if (fill_due.size() != 0 && fill_due[0].due <= cycle) begin
      coh_rsp.tracker = fill_due[0].tracker;
      coh_rsp.data = random_line_data();
      coh_rsp_valid = 1'b1;
      void'(fill_due.pop_front());
    end else if (traffic && chance(150)) begin
      start   = $urandom_range(0, NumTrackers - 1);
      tracker = start;
      for (int step = 0; step < NumTrackers; step++) begin
        if (!acquiring[(start+step)%NumTrackers] || buffered[(start+step)%NumTrackers]) begin
          tracker = (start + step) % NumTrackers;
          break;
        end
      end
      // Reduced builds also get tracker numbers past their last tracker
      if (NumTrackers < 2 ** TrackerIdWidth && chance(4)) begin
        tracker = $urandom_range(NumTrackers, 2 ** TrackerIdWidth - 1);
      end
      coh_rsp.tracker = TrackerIdWidth'(tracker);
      coh_rsp.data = random_line_data();
      coh_rsp_valid = 1'b1;
    end

    // Fill issue
    if (ack_credit && (storm || chance(2))) begin
      start = $urandom_range(0, NumTrackers - 1);
      for (int step = 0; step < NumTrackers; step++) begin
        if (fill_arrived[(start+step)%NumTrackers]) begin
          fill_read_valid = 1'b1;
          fill_read_tracker = TrackerIdWidth'((start + step) % NumTrackers);
          ack_take = 1'b1;
          break;
        end
      end
    end

    // Ready signals
    if (req_ready_force >= 0) coh_req_ready = 1'(req_ready_force);
    else coh_req_ready = !req_stall_window() && !chance(4);
    coh_ack_ready = !ack_stall_window() && !chance(4);
    snoop_ready   = !chance(4);
    if (storm) begin
      coh_req_ready = 1'b1;
      coh_ack_ready = 1'b1;
      snoop_ready   = 1'b1;
    end

    tracker_acquiring = acquiring;
  endtask

  // SEQUENCE
  function automatic bit drained();
    return expected_req.size() == 0 && expected_ack.size() == 0 &&
        expected_snoop.size() == 0 && clean_due.size() == 0 && comp_ack_due.size() == 0 &&
        answer_due.size() == 0 && fill_due.size() == 0 && buffered == '0 && acquiring == '0 &&
        !acquire_valid && !coh_snp_valid && !snoop_valid && clean_in_use == 0 &&
        ack_reserved == 0;
  endfunction

  initial begin
    failures = 0;
    requests_checked = 0;
    acks_checked = 0;
    snoops_checked = 0;
    fills_checked = 0;
    errors_checked = 0;
    second_snoops_checked = 0;
    seconds_behind_waiting = 0;
    cleans_dropped = 0;
    rsp_while_stalled = 0;
    snp_while_stalled = 0;
    snp_held_for_ack = 0;
    early_transfers = 0;
    same_cycle_pairs = 0;
    order_case_requests = 0;
    order_case_pairs = 0;
    burst_backlog = 0;
    burst_sent = 0;
    resets = 0;
    cycle = 0;
    traffic = 1'b0;
    directed = 1'b1;
    req_ready_force = -1;
    clean_delay = 0;
    rst_n = 1'b0;
    clear_state();
    drive_idle();
    reset_hold = 3;

    // Directed order case
    wait (resets == 1);
    repeat (DirectedCycles) @(posedge clk);
    directed = 1'b0;
    req_ready_force = -1;
    clean_delay = 0;
    if (order_case_requests != 5 || order_case_pairs != 1) begin
      fail($sformatf(
           "order case sent %0d requests with %0d same-cycle pairs, expected 5 and 1",
           order_case_requests,
           order_case_pairs
           ));
    end
    if (burst_backlog != CleanCredits + 2 || burst_sent != burst_backlog) begin
      fail($sformatf(
           "%0d of %0d queued requests sent in as many cycles, %0d expected queued",
           burst_sent,
           burst_backlog,
           CleanCredits + 2
           ));
    end

    // Random traffic, with a reset in the middle
    traffic = 1'b1;
    repeat (ResetAt) @(posedge clk);
    reset_hold = 3;
    wait (resets == 2);
    repeat (RandomCycles - ResetAt) @(posedge clk);

    // Drain
    traffic = 1'b0;
    for (int unsigned wait_cycle = 0; wait_cycle < DrainCycles && !drained(); wait_cycle++) begin
      @(posedge clk);
    end
    if (!drained()) fail("traffic did not drain");
    repeat (4) @(posedge clk);

    // Snoop storm
    storm = 1'b1;
    repeat (StormCycles) @(posedge clk);
    storm = 1'b0;
    for (int unsigned wait_cycle = 0; wait_cycle < DrainCycles && !drained(); wait_cycle++) begin
      @(posedge clk);
    end
    if (!drained()) fail("the snoop storm did not drain");
    repeat (4) @(posedge clk);
    $display("snoop storm: %0d snoops and %0d fills in %0d cycles, a fill waited %0d cycles",
             storm_snoops, storm_fills, StormCycles, storm_credit_wait_max);
    $display("  at most for its ack credit");
    if (storm_snoops < StormCycles / 2) fail("the snoop storm sent too few snoops");
    if (storm_fills < StormCycles / 20) fail("fills starved under the snoop storm");
    if (storm_credit_wait_max > StormCreditWait) begin
      fail("a fill waited too long for its ack credit under the snoop storm");
    end

    $display("requests %0d, acks %0d, snoops %0d, fills %0d, protocol errors %0d",
             requests_checked, acks_checked, snoops_checked, fills_checked, errors_checked);
    $display("empty write cleans %0d, rsp and snp taken while req stalled %0d and %0d",
             cleans_dropped, rsp_while_stalled, snp_while_stalled);
    $display("transfers taken in the second cycle after reset %0d, resets %0d", early_transfers,
             resets);
    $display("cycles a snoop waited at the port while ack was stalled %0d", snp_held_for_ack);
    $display("second snoops %0d, %0d of them while the first had not reached the pipeline",
             second_snoops_checked, seconds_behind_waiting);

    if (failures != 0) begin
      $fatal(1, "%0d checks failed", failures);
    end else if (requests_checked < 3000 || acks_checked < 3000 || snoops_checked < 1000 ||
                 fills_checked < 2000 || errors_checked < 50 || cleans_dropped < 100 ||
                 rsp_while_stalled < 50 || snp_while_stalled < 50 || snp_held_for_ack < 20 ||
                 early_transfers < 6 || second_snoops_checked < 200 ||
                 seconds_behind_waiting < 10) begin
      $fatal(1, "too little traffic checked");
    end else begin
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
