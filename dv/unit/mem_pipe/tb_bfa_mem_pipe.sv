// Self-checking testbench of the memory pipeline with a home stand-in behind the agent interface.
module tb_bfa_mem_pipe #(
    parameter bit Small = 1'b0  // the formal build's sizes
);

  // The models below are clocked processes written with blocking assignments
  // verilator lint_off BLKSEQ

  import bfa_pkg::*;
  import mem_model_pkg::*;

  // CONFIGURATION
  localparam bfa_cfg_t Cfg = Small ? BfaFormalCfg : BfaDefaultCfg;

  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned NumLines = Cfg.num_lines;
  localparam int unsigned NumOps = Cfg.num_ops;
  localparam int unsigned NumPages = Cfg.num_pages;
  localparam int unsigned Slots = Cfg.resp_slots;
  localparam logic [LineAddrWidth-1:0] LineBase = Cfg.atomic_base[AddrWidth-1:LineOffsetWidth];

  localparam int unsigned WatchdogCycles = 600000;
  localparam int unsigned StallCycles = 6000;
  localparam int unsigned RandomOps = 24000;
  localparam int unsigned ChecksMin = 12000;  // checked responses over the whole run
  localparam int unsigned AcquireBurst = NumTrackers < 16 ? NumTrackers : 16;
  localparam int unsigned SpacedSnoops = NumLines < 12 ? NumLines : 12;
  localparam int unsigned ReportsMax = 20;  // errors printed; the run stops at the next one
  localparam int unsigned SnoopAnswerMax = 24;  // cycles from the snoop handshake to its answer
  localparam int unsigned OwnedLines = NumLines >= 32 ? 16 : NumLines / 2;
  localparam int unsigned StormCycles = 200000;  // the storm phase ends here if work is left

  typedef logic [LineAddrWidth-1:0] line_t;
  typedef logic [LineWidth-1:0] line_data_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // DEVICE UNDER TEST
  logic             [      NumPorts-1:0] req_valid;
  logic             [      NumPorts-1:0] req_ready;
  bfa_mem_req_t     [      NumPorts-1:0] req;
  logic                                  resp_valid;
  bfa_mem_resp_t                         resp;
  logic             [      NumPages-1:0] page_write_through;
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

  bfa_mem_pipe #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .req_valid_i         (req_valid),
      .req_ready_o         (req_ready),
      .req_i               (req),
      .resp_valid_o        (resp_valid),
      .resp_o              (resp),
      .page_write_through_i(page_write_through),
      .acquire_valid_o     (acquire_valid),
      .acquire_ready_i     (acquire_ready),
      .acquire_o           (acquire),
      .write_clean_credit_i(write_clean_credit),
      .write_clean_take_o  (write_clean_take),
      .write_clean_valid_o (write_clean_valid),
      .write_clean_o       (write_clean),
      .fill_arrived_i      (fill_arrived),
      .fill_read_valid_o   (fill_read_valid),
      .fill_read_tracker_o (fill_read_tracker),
      .fill_data_i         (fill_data),
      .tracker_acquiring_o (tracker_acquiring),
      .ack_credit_i        (ack_credit),
      .ack_take_o          (ack_take),
      .comp_ack_valid_o    (comp_ack_valid),
      .comp_ack_o          (comp_ack),
      .snoop_valid_i       (snoop_valid),
      .snoop_ready_o       (snoop_ready),
      .snoop_i             (snoop),
      .snoop_rsp_valid_o   (snoop_rsp_valid),
      .snoop_rsp_o         (snoop_rsp)
  );

  // RESULTS
  int unsigned cycle;
  int unsigned errors = 0;
  int unsigned checks;
  int unsigned accepted;
  int unsigned responses;
  int unsigned outstanding;
  int unsigned last_progress;
  int unsigned wait_share_max;  // longest wait of an operation over one plus its older ones

  function automatic void fail(input string message);
    errors++;
    if (errors <= ReportsMax) begin
      $error("cycle %0d: %s", cycle, message);
    end else begin
      // One mismatch tends to repeat every cycle after it; running on would only cost time.
      $fatal(1, "TEST FAILED: stopped at cycle %0d after %0d errors", cycle, errors);
    end
  endfunction

  // KNOBS
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned acquire_ready_percent;
  int unsigned snoop_per_mille;
  int unsigned write_clean_credits_max;
  int unsigned ack_credits_max;
  int unsigned credit_delay_max;

  // REFERENCE AND HOME MEMORY
  // The reference applies each operation when the dispatcher accepts it. The home
  // memory changes only by evictions, write cleans and snoop answers.
  line_data_t reference[line_t];
  line_data_t home_memory[line_t];

  function automatic line_data_t first_contents(input line_t line);
    line_data_t contents;
    for (int word = 0; word < LineWidth / 32; word++) begin
      contents[word*32+:32] = line[31:0] * 32'h9E37_79B9 + 32'(word) * 32'h0101_0101
          + 32'(line[LineAddrWidth-1:32]);
    end
    return contents;
  endfunction

  function automatic void touch(input line_t line);
    if (!home_memory.exists(line)) begin
      home_memory[line] = first_contents(line);
    end
    if (!reference.exists(line)) begin
      reference[line] = home_memory[line];
    end
  endfunction

  // PORTS
  typedef struct {
    bfa_mem_op_t op;
    int unsigned earliest;
  } pending_t;

  typedef struct {
    bit                   valid;
    bit                   check;
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strb;
    line_t                line;
    int unsigned          accepted_at;
    int unsigned          older;        // operations accepted before it and not yet executed
  } expect_t;

  pending_t port_queue[NumPorts][$];
  logic [Slots-1:0] slot_busy[NumPorts];
  expect_t expected[NumPorts][Slots];
  int unsigned accept_cycle[$];  // of every accepted operation, for rates
  int unsigned acquire_cycle[$];  // of every ACQUIRE_UNIQUE handshake
  int unsigned line_busy[line_t];  // accepted and not yet answered

  function automatic void accept(input int port, input bfa_mem_req_t request);
    logic                         unused_stamp;  // the stamp only orders the arbiter
    line_data_t                   contents;
    logic         [DataWidth-1:0] old_word;
    word_result_t                 outcome;
    expect_t                      entry;
    unused_stamp = ^request.stamp;
    touch(request.op.line);
    contents = reference[request.op.line];
    old_word = contents[request.op.word*DataWidth+:DataWidth];
    outcome = execute(
        request.op.kind,
        request.op.atomic_op,
        request.op.big_endian,
        request.op.size,
        request.op.offset,
        request.op.strb,
        request.op.data,
        request.op.compare,
        old_word
    );
    contents[request.op.word*DataWidth+:DataWidth] =
        merge(old_word, outcome.new_word, outcome.wmask);
    reference[request.op.line] = contents;
    entry.valid = 1'b1;
    entry.check = request.op.kind inside {MemRead, MemAtomicLoad, MemAtomicSwap, MemAtomicCompare};
    entry.data = outcome.result;
    entry.strb = request.op.strb;
    entry.line = request.op.line;
    entry.accepted_at = cycle;
    entry.older = outstanding;
    if (expected[port][int'(request.tag.slot)].valid) begin
      fail($sformatf("port %0d slot %0d accepted twice", port, request.tag.slot));
    end
    expected[port][int'(request.tag.slot)] = entry;
    accepted++;
    outstanding++;
    accept_cycle.push_back(cycle);
    line_busy[request.op.line] = line_busy.exists(request.op.line) ?
        line_busy[request.op.line] + 1 : 1;
  endfunction

  function automatic void check_response(input bfa_mem_resp_t response);
    expect_t entry;
    int      port;
    int      slot;
    port  = int'(response.tag.port);
    slot  = int'(response.tag.slot);
    entry = expected[port][slot];
    if (!entry.valid) begin
      fail($sformatf("response for idle port %0d slot %0d", port, slot));
      return;
    end
    if (entry.check) begin
      checks++;
      if (merge('0, response.data ^ entry.data, entry.strb) != '0) begin
        fail($sformatf(
             "line %h port %0d slot %0d: data %h, expected %h under %h",
             entry.line,
             port,
             slot,
             response.data,
             entry.data,
             entry.strb
             ));
      end
    end
    if ((cycle - entry.accepted_at) / (entry.older + 1) > wait_share_max) begin
      wait_share_max = (cycle - entry.accepted_at) / (entry.older + 1);
    end
    expected[port][slot].valid = 1'b0;
    line_busy[entry.line]--;
    slot_busy[port][slot] = 1'b0;
    responses++;
    outstanding--;
    last_progress = cycle;
  endfunction

  // HOME STAND-IN
  typedef enum int {
    HomeIdle,
    HomeGrant,
    HomeSnoop,
    HomeEvict
  } home_state_e;

  typedef struct {
    bit          owner;
    bit          sharer;
    home_state_e state;
    bit          pending;
    int unsigned tracker;
    int unsigned due;
    bfa_snp_e    snoop_kind;
  } home_line_t;

  typedef struct {
    line_t    line;
    bfa_snp_e kind;
  } snoop_request_t;

  home_line_t home[line_t];
  line_data_t fill_buffer[NumTrackers];
  logic [NumTrackers-1:0] arrived;
  logic [NumTrackers-1:0] granted;
  line_t snoop_line[256];
  bit [255:0] snoop_open;
  logic [7:0] snoop_number;
  snoop_request_t snoop_requests[$];
  int unsigned write_clean_credits;
  int unsigned ack_credits;
  int unsigned write_clean_returns[$];
  int unsigned ack_returns[$];
  int unsigned write_cleans_owed;
  int unsigned snoops_sent;
  int unsigned snoops_answered;
  int unsigned snoop_accept_cycle[256];
  int unsigned snoop_offer_cycle[256];
  int unsigned snoop_latency_max;
  int unsigned other_writes;
  int unsigned other_write_per_mille;
  int unsigned acquire_taken[NumTrackers];
  int unsigned home_latency_max;  // acquire handshake to DATA_UNIQUE
  bit storm;  // a snoop offered in every cycle
  line_t storm_lines[$];

  function automatic home_line_t home_of(input line_t line);
    home_line_t record;
    if (home.exists(line)) begin
      return home[line];
    end
    record.owner = 1'b0;
    record.sharer = 1'b0;
    record.state = HomeIdle;
    record.pending = 1'b0;
    record.tracker = 0;
    record.due = 0;
    record.snoop_kind = SnpInvalidate;
    return record;
  endfunction

  function automatic void take_acquire(input bfa_acquire_t message);
    home_line_t record;
    if (message.evict_valid) begin
      record = home_of(message.evict_line);
      touch(message.evict_line);
      if (!record.owner) begin
        fail($sformatf("eviction of line %h that the unit does not own", message.evict_line));
      end else begin
        if (message.evict_dirty) begin
          home_memory[message.evict_line] = message.evict_data;
        end
        record.owner = 1'b0;
        if (record.state == HomeEvict) begin
          record.state = HomeIdle;
        end
      end
      home[message.evict_line] = record;
    end
    record = home_of(message.line);
    touch(message.line);
    if (record.pending || record.state == HomeGrant) begin
      fail($sformatf("second acquire of line %h", message.line));
    end
    if (record.owner) begin
      fail($sformatf("acquire of line %h that the unit owns", message.line));
    end
    if (!tracker_acquiring[int'(message.tracker)]) begin
      fail($sformatf("acquire from tracker %0d not marked acquiring", message.tracker));
    end
    record.pending = 1'b1;
    record.tracker = 32'(message.tracker);
    acquire_taken[int'(message.tracker)] = cycle;
    record.due = cycle + $urandom_range(latency_max, latency_min);
    home[message.line] = record;
  endfunction

  function automatic void grant_due();
    foreach (home[line]) begin
      if (home[line].pending && home[line].state == HomeIdle && cycle >= home[line].due) begin
        int unsigned tracker;
        tracker = home[line].tracker;
        if (arrived[tracker] || granted[tracker]) begin
          fail($sformatf("tracker %0d granted twice", tracker));
        end
        if (!tracker_acquiring[tracker]) begin
          fail($sformatf("DATA_UNIQUE for tracker %0d that is not acquiring", tracker));
        end
        home[line].pending = 1'b0;
        home[line].owner = 1'b1;
        home[line].sharer = 1'b0;
        home[line].state = HomeGrant;
        fill_buffer[tracker] = home_memory[line];
        arrived[tracker] = 1'b1;
        // The pipeline sees the fill from the next cycle
        if (cycle + 1 - acquire_taken[tracker] > home_latency_max) begin
          home_latency_max = cycle + 1 - acquire_taken[tracker];
        end
        granted[tracker] = 1'b1;
      end
    end
  endfunction

  function automatic void take_snoop_answer(input bfa_snoop_rsp_t answer);
    line_t      line;
    home_line_t record;
    if (!snoop_open[answer.snoop]) begin
      fail($sformatf("answer to snoop %0d that is not open", answer.snoop));
      return;
    end
    snoop_open[answer.snoop] = 1'b0;
    snoops_answered++;
    last_progress = cycle;
    if (cycle - snoop_accept_cycle[answer.snoop] > snoop_latency_max) begin
      snoop_latency_max = cycle - snoop_accept_cycle[answer.snoop];
    end
    if (cycle - snoop_accept_cycle[answer.snoop] > SnoopAnswerMax) begin
      fail($sformatf(
           "snoop %0d answered after %0d cycles",
           answer.snoop,
           cycle - snoop_accept_cycle[answer.snoop]
           ));
    end
    line   = snoop_line[answer.snoop];
    record = home_of(line);
    if (record.state != HomeSnoop) begin
      fail($sformatf("snoop answer for line %h without an open snoop", line));
    end
    record.state = HomeIdle;
    case (answer.kind)
      AckRspIData, AckRspSData: begin
        if (!record.owner) begin
          fail($sformatf("data answer for line %h from a unit that is not owner", line));
        end
        if (answer.kind == AckRspSData && record.snoop_kind != SnpShared) begin
          fail($sformatf("RSP_S_DATA to SNP_INVALIDATE on line %h", line));
        end
        home_memory[line] = answer.data;
        record.owner = 1'b0;
        record.sharer = answer.kind == AckRspSData;
      end
      AckRspS: begin
        if (record.owner || record.snoop_kind != SnpShared) begin
          fail($sformatf("RSP_S for line %h", line));
        end
      end
      AckRspI: begin
        record.sharer = 1'b0;
        if (record.owner) begin
          record.state = HomeEvict;
        end
      end
      default: fail($sformatf("snoop answer kind %0d", answer.kind));
    endcase
    home[line] = record;
  endfunction

  // One snoop at a time on the channel, only to lines the home records the unit holding
  function automatic void offer_snoop(input snoop_request_t request);
    home_line_t record;
    record = home_of(request.line);
    snoop_number++;
    snoop_line[snoop_number] = request.line;
    snoop_offer_cycle[snoop_number] = cycle;
    snoop_open[snoop_number] = 1'b1;
    snoops_sent++;
    record.state = HomeSnoop;
    record.snoop_kind = request.kind;
    home[request.line] = record;
    snoop_valid <= 1'b1;
    snoop.kind  <= request.kind;
    snoop.snoop <= snoop_number;
    snoop.line  <= request.line;
  endfunction

  function automatic bit may_snoop(input line_t line, input bfa_snp_e kind);
    home_line_t record;
    record = home_of(line);
    return record.state == HomeIdle && !record.pending
        && (record.owner || record.sharer && kind == SnpInvalidate);
  endfunction

  // Another agent writes a line that the unit neither holds nor waits for. The
  // reference takes the write at once, since no accepted operation is pending on it.
  function automatic void other_agent_write();
    line_t chosen[$];
    line_t line;
    int    word;
    if ($urandom_range(999, 0) >= other_write_per_mille) begin
      return;
    end
    foreach (home[candidate]) begin
      if (home[candidate].state == HomeIdle && !home[candidate].pending
          && !home[candidate].owner && !home[candidate].sharer
          && (!line_busy.exists(
              candidate
          ) || line_busy[candidate] == 0)) begin
        chosen.push_back(candidate);
      end
    end
    if (chosen.size() == 0) begin
      return;
    end
    line = chosen[$urandom_range(chosen.size()-1, 0)];
    word = $urandom_range(WordsPerLine - 1, 0);
    touch(line);
    home_memory[line][word*DataWidth+:DataWidth] = {$urandom, $urandom, $urandom, $urandom};
    reference[line] = home_memory[line];
    other_writes++;
  endfunction

  // PER-CYCLE MODELS
  // Only this block drives the inputs of the design. Test steps change its queues and
  // knobs at the falling edge.
  bit drop_heads;

  task automatic present_heads();
    for (int port = 0; port < NumPorts; port++) begin
      if (!req_valid[port] || req_ready[port]) begin
        int free_slot;
        free_slot = -1;
        for (int slot = Slots - 1; slot >= 0; slot--) begin
          if (!slot_busy[port][slot]) begin
            free_slot = slot;
          end
        end
        if (port_queue[port].size() > 0 && port_queue[port][0].earliest <= cycle + 1
            && free_slot >= 0) begin
          pending_t head;
          head = port_queue[port].pop_front();
          slot_busy[port][free_slot] = 1'b1;
          req_valid[port]    <= 1'b1;
          req[port].op       <= head.op;
          req[port].tag.port <= PortIdWidth'(port);
          req[port].tag.slot <= RespSlotWidth'(free_slot);
          req[port].stamp    <= StampWidth'(cycle + 1);
        end else begin
          req_valid[port] <= 1'b0;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      // The first edge applies the reset to a design that starts from random state
      if (cycle > 0 && (req_ready != '0 || snoop_ready || acquire_valid || resp_valid
          || write_clean_valid || comp_ack_valid || snoop_rsp_valid || fill_read_valid || ack_take
          || write_clean_take)) begin
        fail("valid or ready output high in reset");
      end
      snoop_valid        <= 1'b0;
      fill_arrived       <= '0;
      acquire_ready      <= 1'b1;
      write_clean_credit <= write_clean_credits > 0;
      ack_credit         <= ack_credits > 0;
      if (drop_heads) begin
        req_valid <= '0;
        drop_heads = 1'b0;
      end else begin
        present_heads();
      end
    end else begin
      int handshakes;

      // Ports
      handshakes = 0;
      for (int port = 0; port < NumPorts; port++) begin
        if (req_valid[port] && req_ready[port]) begin
          accept(port, req[port]);
          handshakes++;
        end
      end
      if (handshakes > 1) begin
        fail("more than one operation accepted in a cycle");
      end
      if (resp_valid) begin
        check_response(resp);
      end

      // Coherence agent side
      if (acquire_valid && acquire_ready) begin
        take_acquire(acquire);
        acquire_cycle.push_back(cycle);
      end
      if (fill_read_valid) begin
        if (!arrived[int'(fill_read_tracker)]) begin
          fail($sformatf("fill read of tracker %0d with no fill", fill_read_tracker));
        end
        fill_data <= fill_buffer[int'(fill_read_tracker)];
        arrived[int'(fill_read_tracker)] = 1'b0;
      end
      if (comp_ack_valid) begin
        home_line_t record;
        record = home_of(comp_ack.line);
        if (record.state != HomeGrant || !granted[int'(comp_ack.tracker)]) begin
          fail($sformatf(
               "COMP_ACK for line %h tracker %0d without a grant (state %s, granted %b)",
               comp_ack.line,
               comp_ack.tracker,
               record.state.name(),
               granted
               ));
        end
        record.state = HomeIdle;
        home[comp_ack.line] = record;
        granted[int'(comp_ack.tracker)] = 1'b0;
        ack_returns.push_back(cycle + $urandom_range(credit_delay_max, 1));
      end
      if (ack_take) begin
        if (ack_credits == 0) begin
          fail("ack credit taken while none was free");
        end else begin
          ack_credits--;
        end
      end
      if (write_clean_take) begin
        if (write_clean_credits == 0) begin
          fail("write-clean credit taken while none was free");
        end else begin
          write_clean_credits--;
        end
        write_cleans_owed++;
      end
      if (write_clean_valid) begin
        home_line_t record;
        record = home_of(write_clean.line);
        if (write_cleans_owed == 0) begin
          fail("write clean without a credit");
        end else begin
          write_cleans_owed--;
        end
        if (!record.owner) begin
          fail($sformatf("write clean of line %h that the unit does not own", write_clean.line));
        end else begin
          touch(write_clean.line);
          for (int lane = 0; lane < LineBytes; lane++) begin
            if (write_clean.mask[lane]) begin
              home_memory[write_clean.line][lane*8+:8] = write_clean.data[lane*8+:8];
            end
          end
        end
        write_clean_returns.push_back(cycle + $urandom_range(credit_delay_max, 1));
      end
      while (ack_returns.size() > 0 && ack_returns[0] <= cycle) begin
        void'(ack_returns.pop_front());
        ack_credits++;
      end
      while (write_clean_returns.size() > 0 && write_clean_returns[0] <= cycle) begin
        void'(write_clean_returns.pop_front());
        write_clean_credits++;
      end

      // Snoops
      if (snoop_valid && snoop_ready) begin
        snoop_valid <= 1'b0;
        snoop_accept_cycle[snoop.snoop] = cycle;
      end
      if (snoop_rsp_valid) begin
        take_snoop_answer(snoop_rsp);
      end
      grant_due();
      other_agent_write();
      if (!snoop_valid || snoop_ready) begin
        if (snoop_requests.size() > 0) begin
          home_line_t record;
          record = home_of(snoop_requests[0].line);
          if (may_snoop(snoop_requests[0].line, snoop_requests[0].kind)) begin
            offer_snoop(snoop_requests.pop_front());
          end else if (record.state == HomeIdle && !record.pending && !record.owner
                       && !record.sharer) begin
            // The line left the unit before its turn came
            void'(snoop_requests.pop_front());
          end
        end else if (storm) begin
          // Any line without an open transaction, held or not, as the home's rules allow
          line_t chosen[$];
          chosen.delete();
          foreach (storm_lines[index]) begin
            home_line_t record;
            record = home_of(storm_lines[index]);
            if (record.state == HomeIdle && !record.pending) begin
              chosen.push_back(storm_lines[index]);
            end
          end
          if (chosen.size() > 0) begin
            snoop_request_t request;
            request.line = chosen[$urandom_range(chosen.size()-1, 0)];
            request.kind = $urandom_range(1, 0) == 1 ? SnpShared : SnpInvalidate;
            offer_snoop(request);
          end
        end else if ($urandom_range(999, 0) < snoop_per_mille) begin
          line_t chosen[$];
          chosen.delete();
          foreach (home[line]) begin
            if (may_snoop(line, SnpInvalidate)) begin
              chosen.push_back(line);
            end
          end
          if (chosen.size() > 0) begin
            snoop_request_t request;
            request.line = chosen[$urandom_range(chosen.size()-1, 0)];
            request.kind = home_of(request.line).owner && $urandom_range(1, 0) == 1 ? SnpShared :
                SnpInvalidate;
            offer_snoop(request);
          end
        end
      end

      present_heads();

      fill_arrived       <= arrived;
      acquire_ready      <= $urandom_range(99, 0) < acquire_ready_percent;
      write_clean_credit <= write_clean_credits > 0;
      ack_credit         <= ack_credits > 0;

      if (outstanding == 0 && snoop_open == '0) begin
        last_progress = cycle;
      end
      if (cycle - last_progress > StallCycles) begin
        $fatal(1, "no response or snoop answer for %0d cycles with %0d outstanding, open %h",
               StallCycles, outstanding, snoop_open);
      end
    end
    cycle <= cycle + 1;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    foreach (snoop_requests[index]) begin
      home_line_t record;
      record = home_of(snoop_requests[index].line);
      $display("waiting snoop to line %h: owner %b sharer %b state %s pending %b",
               snoop_requests[index].line, record.owner, record.sharer, record.state.name(),
               record.pending);
    end
    $fatal(
        1,
        "watchdog expired after %0d cycles: last response at %0d, %0d outstanding, %0d snoops waiting, open %h",
        WatchdogCycles, last_progress, outstanding, snoop_requests.size(), snoop_open);
  end

  // COVERAGE COUNTS
  // Read from the design only to report what the traffic reached.
  int unsigned hits;
  int unsigned joins;
  int unsigned misses_keep;
  int unsigned misses_victim;
  int unsigned eviction_waits;
  int unsigned dirty_victims;
  int unsigned parks;
  int unsigned snoop_marks;
  int unsigned interlock_stalls;
  int unsigned fills;
  int unsigned release_holds;
  int unsigned snoop_yields;
  int unsigned replay_turns;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_dispatch.k_op_done) begin
        if (u_dut.u_dispatch.op_join) joins++;
        else if (u_dut.u_dispatch.op_hit) hits++;
        else if (u_dut.u_dispatch.op_keep) misses_keep++;
        else misses_victim++;
        if (u_dut.u_dispatch.alloc_valid_o && u_dut.u_dispatch.alloc_wait_o) eviction_waits++;
      end
      if (u_dut.u_issue.acquire_select && u_dut.u_issue.item.evict_dirty) dirty_victims++;
      if (u_dut.u_dispatch.k_snoop_valid_q && u_dut.u_dispatch.snoop_park) parks++;
      if (u_dut.u_dispatch.k_snoop_valid_q && u_dut.u_dispatch.snoop_mark) snoop_marks++;
      if (u_dut.u_issue.hit_valid_i && u_dut.u_issue.hit_interlock) interlock_stalls++;
      if (u_dut.u_issue.fill_select) fills++;
      if (u_dut.u_dispatch.snoop_yield) snoop_yields++;
      if (u_dut.u_issue.replay_turn_q) replay_turns++;
      for (int tracker = 0; tracker < NumTrackers; tracker++) begin
        if (u_dut.u_tables.u_line_tracker.valid_q[tracker] && !u_dut.u_tables.u_line_tracker.listed_next[tracker]
            && u_dut.hold[tracker]) begin
          release_holds++;
        end
      end
    end
  end

  // TEST STEPS
  // Steps run at the falling edge, the models at the rising edge.
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic start_reset();
    @(negedge clk);
    rst_n = 1'b0;
    drop_heads = 1'b1;
    for (int port = 0; port < NumPorts; port++) begin
      port_queue[port].delete();
      slot_busy[port] = '0;
      for (int slot = 0; slot < Slots; slot++) begin
        expected[port][slot].valid = 1'b0;
      end
    end
    outstanding = 0;
    line_busy.delete();
    // The unit loses every line, dirty ones too, and the home forgets the unit
    foreach (home_memory[line]) begin
      reference[line] = home_memory[line];
    end
    home.delete();
    arrived = '0;
    granted = '0;
    // Snoops open at the reset are never answered
    snoops_sent -= $countones(snoop_open);
    snoop_open = '0;
    snoop_requests.delete();
    write_clean_credits = write_clean_credits_max;
    ack_credits = ack_credits_max;
    write_clean_returns.delete();
    ack_returns.delete();
    write_cleans_owed = 0;
  endtask

  task automatic apply_reset(input int unsigned count);
    start_reset();
    repeat (count) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic enqueue(input int unsigned port, input bfa_mem_op_t op,
                         input int unsigned earliest);
    pending_t entry;
    if (port >= NumPorts) begin
      $fatal(1, "no port %0d", port);
    end
    entry.op = op;
    entry.earliest = earliest;
    port_queue[port].push_back(entry);
  endtask

  function automatic bit queues_empty();
    for (int port = 0; port < NumPorts; port++) begin
      if (port_queue[port].size() > 0 || req_valid[port]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_idle();
    while (!queues_empty() || outstanding != 0) begin
      @(negedge clk);
    end
    wait_cycles(4);
  endtask

  function automatic line_t line_at(input int unsigned index);
    return LineBase + line_t'(index);
  endfunction

  function automatic bfa_mem_op_t random_op(input line_t line, input int word);
    bfa_mem_op_t op;
    int          choice;
    int          bytes;
    op = '0;
    op.line = line;
    op.word = word[WordIndexWidth-1:0];
    op.big_endian = 1'($urandom_range(1, 0));
    op.atomic_op = bfa_atomic_op_e'($urandom_range(7, 0));
    op.data = {$urandom, $urandom, $urandom, $urandom};
    choice = $urandom_range(99, 0);
    if (choice < 22) begin
      op.kind = MemRead;
      op.size = 3'd4;
      op.strb = 16'($urandom_range(16'hFFFF, 1));
    end else if (choice < 40) begin
      op.kind = MemWrite;
      op.size = 3'd4;
      op.strb = 16'($urandom_range(16'hFFFF, 1));
    end else begin
      if (choice < 60) begin
        op.kind = MemAtomicLoad;
      end else if (choice < 72) begin
        op.kind = MemAtomicStore;
      end else if (choice < 84) begin
        op.kind = MemAtomicSwap;
      end else begin
        op.kind = MemAtomicCompare;
      end
      op.size = 3'($urandom_range(op.kind == MemAtomicCompare ? 4 : 3, 0));
      bytes = 1 << op.size;
      op.offset = 4'($urandom_range(16 / bytes - 1, 0) * bytes);
      op.strb = 16'(((1 << bytes) - 1) << op.offset);
      if (op.kind == MemAtomicCompare) begin
        line_data_t current;
        touch(line);
        current = reference[line];
        op.compare = $urandom_range(1, 0) == 1 ?
            current[word*DataWidth+:DataWidth] : {$urandom, $urandom, $urandom, $urandom};
      end
    end
    return op;
  endfunction

  // Takes back every line the unit holds, then compares the home with the reference
  task automatic drain_and_compare();
    snoop_per_mille = 0;
    other_write_per_mille = 0;
    wait_idle();
    foreach (home[line]) begin
      if (home[line].owner || home[line].sharer) begin
        snoop_request_t request;
        request.line = line;
        request.kind = SnpInvalidate;
        snoop_requests.push_back(request);
      end
    end
    while (snoop_requests.size() > 0 || snoop_valid || snoop_open != '0) begin
      @(negedge clk);
    end
    wait_cycles(4);
    foreach (home[line]) begin
      if (home[line].owner || home[line].sharer || home[line].state != HomeIdle
          || home[line].pending) begin
        fail($sformatf("line %h still held after the drain", line));
      end
    end
    foreach (reference[line]) begin
      if (home_memory[line] != reference[line]) begin
        fail($sformatf("home copy of line %h differs from the reference", line));
      end
    end
    if (u_dut.tracker_valid != '0) begin
      fail("tracker entries left after the drain");
    end
  endtask

  function automatic real rate(input int unsigned count, input int unsigned cycles);
    return cycles == 0 ? 0.0 : real'(count) / real'(cycles);
  endfunction

  // Response rate of the next batch, from its first to its last response
  int unsigned batch_first;
  int unsigned batch_last;
  int unsigned batch_count;
  bit          batch_open;

  always @(posedge clk) begin
    if (rst_n && batch_open && resp_valid) begin
      if (batch_count == 0) begin
        batch_first = cycle;
      end
      batch_last = cycle;
      batch_count++;
    end
  end

  task automatic measure_batch(output real figure);
    batch_count = 0;
    batch_open  = 1'b1;
    wait_idle();
    batch_open = 1'b0;
    figure = batch_count < 2 ? 0.0 : rate(batch_count - 1, batch_last - batch_first);
  endtask

  task automatic default_knobs();
    latency_min = 6;
    latency_max = 40;
    acquire_ready_percent = 80;
    snoop_per_mille = 0;
    other_write_per_mille = 0;
    write_clean_credits_max = Cfg.write_clean_credits;
    ack_credits_max = 2;
    credit_delay_max = 6;
    page_write_through = '0;
  endtask

  // Brings a set of lines into the unit, unique and dirty
  task automatic own_lines(input int unsigned first, input int unsigned count);
    for (int index = 0; index < count; index++) begin
      bfa_mem_op_t op;
      op = random_op(line_at(first + index), 0);
      op.kind = MemWrite;
      enqueue(index % NumPorts, op, 0);
    end
    wait_idle();
  endtask

  // DIRECTED CASES
  task automatic test_first_cycle();
    bfa_mem_op_t op;
    int unsigned accepted_before;
    $display("cycle %0d: first cycle", cycle);
    op = random_op(line_at(3), 1);
    op.kind = MemRead;
    op.strb = '1;
    // Presented while reset is still low, so the first rising edge after reset accepts it
    start_reset();
    @(negedge clk);
    enqueue(0, op, 0);
    @(negedge clk);
    accepted_before = accepted;
    rst_n = 1'b1;
    @(negedge clk);
    if (accepted != accepted_before + 1) begin
      fail("operation in the first cycle after reset was not accepted");
    end
    wait_idle();
  endtask

  task automatic test_owned_throughput(output real figure);
    $display("cycle %0d: owned throughput", cycle);
    own_lines(0, OwnedLines);
    for (int index = 0; index < 400; index++) begin
      bfa_mem_op_t op;
      op = random_op(line_at(index % OwnedLines), (index / OwnedLines) % 4);
      enqueue(index % NumPorts, op, 0);
    end
    measure_batch(figure);
  endtask

  task automatic test_same_word(output real figure);
    $display("cycle %0d: same word", cycle);
    own_lines(0, 1);
    for (int index = 0; index < 200; index++) begin
      bfa_mem_op_t op;
      op = random_op(line_at(0), 0);
      if (index % 3 == 0) begin
        op.kind = MemAtomicLoad;
        op.atomic_op = AtomicSmax;
        op.size = 3'd3;
        op.offset = 4'd0;
        op.strb = 16'h00FF;
      end else if (index % 3 == 1) begin
        op.kind   = MemAtomicCompare;
        op.size   = 3'd4;
        op.offset = 4'd0;
        op.strb   = '1;
      end
      enqueue(index % NumPorts, op, 0);
    end
    measure_batch(figure);
  endtask

  // A miss picks a dirty victim while a write to the victim's line sits in T
  task automatic test_victim_race();
    int unsigned waits_before;
    $display("cycle %0d: victim race", cycle);
    waits_before = eviction_waits;
    for (int round = 0; round < 8; round++) begin
      bfa_mem_op_t op;
      int          offset;
      // Held acquires let the two requests compete for the queue
      offset = round % 4;
      acquire_ready_percent = round < 4 ? 100 : 10;
      apply_reset(3);
      own_lines(100, NumLines);
      op = random_op(line_at(100 + NumLines + offset), 1);
      op.kind = MemWrite;
      enqueue(0, op, cycle + 2);
      op = random_op(line_at(100), 2);
      op.kind = MemAtomicLoad;
      op.atomic_op = AtomicAdd;
      op.size = 3'd3;
      op.offset = 4'd8;
      op.strb = 16'hFF00;
      enqueue(offset == 0 ? 0 : 1, op, cycle + 2 + offset);
      wait_idle();
      op = random_op(line_at(100), 2);
      op.kind = MemRead;
      op.strb = '1;
      enqueue(0, op, 0);
      drain_and_compare();
    end
    if (eviction_waits == waits_before) begin
      fail("victim race never made a miss wait for its eviction");
    end
    default_knobs();
  endtask

  // The last operation of an entry issues while another one to its line is in T
  task automatic test_release_race();
    int unsigned holds_before;
    $display("cycle %0d: release race", cycle);
    holds_before = release_holds;
    latency_min = 30;
    latency_max = 30;
    acquire_ready_percent = 100;
    for (int offset = -3; offset <= 3; offset++) begin
      bfa_mem_op_t op;
      int unsigned start;
      apply_reset(3);
      start = cycle;
      op = random_op(line_at(7), 0);
      op.kind = MemWrite;
      enqueue(0, op, 0);
      // Handshake at t, K at t+2, victim read t+3, X1 push t+5, acquire t+6, fill t+36
      op = random_op(line_at(7), 0);
      op.kind = MemAtomicLoad;
      op.atomic_op = AtomicAdd;
      op.size = 3'd2;
      op.offset = 4'd4;
      op.strb = 16'h00F0;
      enqueue(1, op, start + 36 + offset);
      drain_and_compare();
    end
    if (release_holds == holds_before) begin
      fail("release race never held an entry");
    end
    default_knobs();
  endtask

  // SNP_SHARED on a unique line, then a write to it, at several distances
  task automatic test_shared_snoop_write();
    $display("cycle %0d: shared snoop write", cycle);
    for (int offset = -2; offset <= 4; offset++) begin
      bfa_mem_op_t    op;
      snoop_request_t request;
      apply_reset(3);
      own_lines(20, 1);
      request.line = line_at(20);
      request.kind = SnpShared;
      snoop_requests.push_back(request);
      op = random_op(line_at(20), 3);
      op.kind = MemWrite;
      enqueue(2 % NumPorts, op, cycle + 2 + offset);
      op = random_op(line_at(20), 3);
      op.kind = MemRead;
      op.strb = '1;
      enqueue(2 % NumPorts, op, 0);
      drain_and_compare();
    end
  endtask

  // Four ports fill the op table behind one line while the home snoops it
  task automatic test_full_table_snoop();
    int unsigned parks_before;
    $display("cycle %0d: full table snoop", cycle);
    parks_before = parks;
    apply_reset(3);
    latency_min = 150;
    latency_max = 150;
    acquire_ready_percent = 100;
    for (int index = 0; index < NumOps + 64; index++) begin
      enqueue(index % NumPorts, random_op(line_at(40), $urandom_range(3, 0)), 0);
    end
    // Snoop as soon as the first fill has been acknowledged
    while (home_of(
        line_at(40)
    ).state != HomeGrant) begin
      @(negedge clk);
    end
    latency_min = 20;
    latency_max = 20;
    while (home_of(
        line_at(40)
    ).state == HomeGrant) begin
      @(negedge clk);
    end
    begin
      snoop_request_t request;
      request.line = line_at(40);
      request.kind = SnpInvalidate;
      snoop_requests.push_back(request);
    end
    drain_and_compare();
    if (parks == parks_before) begin
      fail("no snoop parked on the busy entry");
    end
    default_knobs();
  endtask

  // A miss takes the last op-table entry and the next operation to its line waits in K
  // for an entry, so it must keep the entry K allocated a cycle before
  task automatic test_stalled_join();
    int unsigned accepted_before;
    bfa_mem_op_t op;
    $display("cycle %0d: stalled join", cycle);
    // The home answers only after every blocking operation has entered the table
    latency_min = 3 * NumOps + 100;
    latency_max = 3 * NumOps + 100;
    acquire_ready_percent = 100;
    apply_reset(3);
    accepted_before = accepted;
    for (int index = 0; index < NumOps - 1; index++) begin
      enqueue(index % NumPorts, random_op(line_at(80 + index % (NumTrackers - 1)), 0), 0);
    end
    while (accepted != accepted_before + NumOps - 1) begin
      @(negedge clk);
    end
    wait_cycles(4);
    op = random_op(line_at(79), 1);
    op.kind = MemWrite;
    enqueue(0, op, 0);
    op = random_op(line_at(79), 2);
    op.kind = MemAtomicLoad;
    op.atomic_op = AtomicAdd;
    op.size = 3'd2;
    op.offset = 4'd0;
    op.strb = 16'h000F;
    enqueue(0, op, 0);
    drain_and_compare();
    default_knobs();
  endtask

  // A snoop to an owned line that a stream of hits keeps busy
  task automatic test_snoop_under_hits();
    $display("cycle %0d: snoop under hits", cycle);
    for (int round = 0; round < 2; round++) begin
      apply_reset(3);
      own_lines(70, 1);
      for (int index = 0; index < 160; index++) begin
        enqueue(index % NumPorts, random_op(line_at(70), index % WordsPerLine), 0);
      end
      wait_cycles(20);
      begin
        snoop_request_t request;
        request.line = line_at(70);
        request.kind = round == 0 ? SnpShared : SnpInvalidate;
        snoop_requests.push_back(request);
      end
      drain_and_compare();
    end
  endtask

  // Slightly more lines than slots and a slow acquire channel, so evicted lines come
  // back while their evictions still wait
  task automatic test_eviction_churn(input int unsigned count);
    $display("cycle %0d: eviction churn", cycle);
    latency_min = 2;
    latency_max = 30;
    acquire_ready_percent = 15;
    apply_reset(3);
    for (int index = 0; index < count; index++) begin
      int unsigned line_index;
      line_index = 200 + $urandom_range(NumLines + NumLines / 8, 0);
      enqueue($urandom_range(NumPorts - 1, 0), random_op(line_at(line_index), 0), 0);
      if (index % 32 == 31) begin
        while (port_queue[0].size() > 8) begin
          @(negedge clk);
        end
      end
    end
    drain_and_compare();
    default_knobs();
  endtask

  // Every operation a primary miss, 80-cycle home
  task automatic test_miss_throughput(input bit write_through, output real figure);
    int unsigned first;
    int unsigned window_start;
    int unsigned window_end;
    int unsigned count;
    $display("cycle %0d: miss throughput", cycle);
    latency_min = 80;
    latency_max = 80;
    acquire_ready_percent = 100;
    ack_credits_max = 8;
    credit_delay_max = 2;
    write_clean_credits_max = Cfg.write_clean_credits;
    apply_reset(3);
    page_write_through = write_through ? '1 : '0;
    first = write_through ? 8000 : 4000;
    for (int index = 0; index < 2400; index++) begin
      bfa_mem_op_t op;
      op = random_op(line_at(first + index), index % 4);
      if (op.kind == MemRead) begin
        op.kind = MemWrite;
      end
      enqueue(index % NumPorts, op, 0);
    end
    accept_cycle.delete();
    window_start = cycle + 600;
    window_end   = cycle + 2600;
    wait_idle();
    count = 0;
    foreach (accept_cycle[index]) begin
      if (accept_cycle[index] >= window_start && accept_cycle[index] < window_end) begin
        count++;
      end
    end
    figure = rate(count, window_end - window_start);
    default_knobs();
    apply_reset(3);
  endtask

  // Snoops that arrive every other cycle, each answered without data, are taken as they
  // come, because the answer queue always has room for the snoops in T and K.
  task automatic test_snoop_spacing();
    int unsigned first;
    $display("cycle %0d: snoop spacing", cycle);
    apply_reset(3);
    own_lines(80, SpacedSnoops);
    for (int index = 0; index < SpacedSnoops; index++) begin
      snoop_request_t request;
      request.line = line_at(80 + index);
      request.kind = SnpShared;
      snoop_requests.push_back(request);
    end
    wait_cycles(60);
    first = int'(snoop_number) + 1;
    for (int index = 0; index < SpacedSnoops; index++) begin
      snoop_request_t request;
      request.line = line_at(80 + index);
      request.kind = SnpInvalidate;
      snoop_requests.push_back(request);
      wait_cycles(2);
    end
    wait_cycles(20);
    for (int number = first; number < first + SpacedSnoops; number++) begin
      if (snoop_accept_cycle[number%256] != snoop_offer_cycle[number%256] + 1) begin
        fail($sformatf(
             "spaced snoop %0d waited %0d cycles",
             number % 256,
             snoop_accept_cycle[number%256] - snoop_offer_cycle[number%256] - 1
             ));
      end
    end
    drain_and_compare();
  endtask

  // Two beats of one burst to a line the unit does not hold, accepted in consecutive
  // cycles: the second is in T while K allocates for the first, so it must join that entry.
  task automatic test_burst_miss();
    int unsigned joins_before;
    int unsigned misses_before;
    $display("cycle %0d: burst miss", cycle);
    apply_reset(3);
    for (int round = 0; round < 4; round++) begin
      joins_before  = joins;
      misses_before = misses_victim;
      for (int beat = 0; beat < 2; beat++) begin
        bfa_mem_op_t op;
        op = random_op(line_at(13000 + round), beat);
        op.kind = MemWrite;
        enqueue(0, op, 0);
      end
      wait_idle();
      if (joins != joins_before + 1 || misses_victim != misses_before + 1) begin
        fail($sformatf(
             "burst to a missing line made %0d misses and %0d joins",
             misses_victim - misses_before,
             joins - joins_before
             ));
      end
    end
    drain_and_compare();
  endtask

  // Primary misses arriving back to back on an idle unit. Each takes one victim read at I,
  // and these must keep up with the issue budget of two slots per miss, so the ACQUIRE_UNIQUE
  // messages leave at least one every two cycles.
  task automatic test_acquire_burst(output real figure);
    $display("cycle %0d: acquire burst", cycle);
    latency_min = 300;
    latency_max = 300;
    acquire_ready_percent = 100;
    apply_reset(3);
    for (int index = 0; index < AcquireBurst; index++) begin
      bfa_mem_op_t op;
      op = random_op(line_at(12000 + index), index % 4);
      op.kind = MemRead;
      op.strb = '1;
      enqueue(index % NumPorts, op, 0);
    end
    acquire_cycle.delete();
    while (acquire_cycle.size() < AcquireBurst && cycle < 200000) begin
      @(negedge clk);
    end
    figure = acquire_cycle.size() < AcquireBurst ? 0.0 :
        rate(AcquireBurst - 1, acquire_cycle[AcquireBurst-1] - acquire_cycle[0]);
    wait_idle();
    default_knobs();
    apply_reset(3);
  endtask

  // The home offers a snoop in every cycle while the ports send operations to the snooped
  // lines. Every operation must execute within the progress bound of the specification,
  // (older + 1) x (H + G), with H the home's longest answer time in the phase.
  task automatic test_snoop_storm(input int unsigned count);
    int unsigned start;
    int unsigned snoops_before;
    int unsigned progress_cost;
    $display("cycle %0d: snoop storm", cycle);
    latency_min = 4;
    latency_max = 30;
    acquire_ready_percent = 100;
    ack_credits_max = Cfg.ack_queue_depth;
    credit_delay_max = 2;
    apply_reset(3);
    storm_lines.delete();
    for (int index = 0; index < 6; index++) begin
      storm_lines.push_back(line_at(index));
    end
    for (int index = 0; index < 12; index++) begin
      storm_lines.push_back(line_at(400 + index));
    end
    wait_share_max = 0;
    home_latency_max = 0;
    snoops_before = snoops_sent;
    start = cycle;
    storm = 1'b1;
    for (int index = 0; index < count; index++) begin
      int unsigned line_index;
      line_index = $urandom_range(99, 0) < 70 ? $urandom_range(5, 0) : 6 + $urandom_range(40, 0);
      enqueue($urandom_range(NumPorts - 1, 0), random_op(
              line_at(line_index), $urandom_range(WordsPerLine - 1, 0)), 0);
      if (index == count / 2) begin
        page_write_through[0] = 1'b1;
      end
      if (index % 32 == 31) begin
        while (port_queue[0].size() + port_queue[1].size() > 24 && cycle - start < StormCycles) begin
          @(negedge clk);
        end
      end
    end
    while ((!queues_empty() || outstanding != 0) && cycle - start < StormCycles) begin
      @(negedge clk);
    end
    storm = 1'b0;
    progress_cost = home_latency_max + NumTrackers
        * (Cfg.ack_queue_depth + 4 * Cfg.write_clean_credits + 48)
        + 6 * NumLines + 2 * Cfg.ack_queue_depth + Cfg.write_clean_credits + 64;
    $display("snoop storm: %0d snoops in %0d cycles, home answer %0d cycles at most,",
             snoops_sent - snoops_before, cycle - start, home_latency_max);
    $display("  longest wait per older operation %0d cycles against H + G = %0d", wait_share_max,
             progress_cost);
    if (outstanding != 0 || !queues_empty()) begin
      fail($sformatf("%0d operations starved under the snoop storm", outstanding));
    end
    if (wait_share_max > progress_cost) begin
      fail("an operation waited past the progress bound under the snoop storm");
    end
    if ((snoops_sent - snoops_before) * 3 < cycle - start) begin
      fail("the snoop storm sent fewer than one snoop per three cycles");
    end
    page_write_through = '0;
    drain_and_compare();
    default_knobs();
  endtask

  task automatic test_random(input int unsigned count, input bit with_reset);
    $display("cycle %0d: random", cycle);
    latency_min = 4;
    latency_max = 60;
    acquire_ready_percent = 70;
    snoop_per_mille = 40;
    other_write_per_mille = 20;
    write_clean_credits_max = 2;
    credit_delay_max = 10;
    apply_reset(3);
    for (int index = 0; index < count; index++) begin
      int unsigned choice;
      int unsigned line_index;
      choice = $urandom_range(99, 0);
      if (choice < 55) begin
        line_index = $urandom_range(5, 0);
      end else if (choice < 80) begin
        line_index = 6 + $urandom_range(25, 0);
      end else begin
        line_index = 32 + $urandom_range(2 * NumLines, 0);
      end
      // Lines of a page share its attribute, and the pages toggle now and then
      enqueue($urandom_range(NumPorts - 1, 0), random_op(
              line_at(line_index), $urandom_range(line_index < 6 ? 1 : 3, 0)), 0);
      if (index % 64 == 63) begin
        while (port_queue[0].size() + port_queue[1].size() > 40) begin
          @(negedge clk);
          if ($urandom_range(299, 0) == 0) begin
            logic [7:0] page;
            page = 8'($urandom_range(2, 0));
            page_write_through[page] = !page_write_through[page];
          end
        end
      end
      if (with_reset && index == count / 2) begin
        wait_cycles(50);
        apply_reset(4);
      end
    end
    drain_and_compare();
    default_knobs();
  endtask

  // TEST PROGRAM
  real owned_rate;
  real same_word_rate;
  real miss_rate;
  real miss_rate_write_through;
  real acquire_rate;

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    default_knobs();
    snoop_number = '0;
    apply_reset(4);

    test_first_cycle();
    test_owned_throughput(owned_rate);
    test_same_word(same_word_rate);
    drain_and_compare();
    test_victim_race();
    test_release_race();
    test_shared_snoop_write();
    test_full_table_snoop();
    test_stalled_join();
    test_snoop_under_hits();
    test_eviction_churn(4000);
    test_acquire_burst(acquire_rate);
    test_snoop_spacing();
    test_burst_miss();
    test_snoop_storm(3000);
    test_random(RandomOps, 1'b1);
    test_miss_throughput(1'b0, miss_rate);
    test_miss_throughput(1'b1, miss_rate_write_through);

    $display("owned-line atomics: %0.3f per cycle", owned_rate);
    $display("same-word chain: %0.3f per cycle", same_word_rate);
    $display("primary misses accepted, write-back pages: %0.3f per cycle", miss_rate);
    $display("primary misses accepted, write-through pages: %0.3f per cycle",
             miss_rate_write_through);
    $display("acquire burst: %0.3f per cycle", acquire_rate);
    $display("hits %0d joins %0d keep-slot misses %0d victim misses %0d eviction waits %0d", hits,
             joins, misses_keep, misses_victim, eviction_waits);
    $display(
        "dirty victims %0d fills %0d snoops %0d marked %0d parked %0d interlocks %0d holds %0d",
        dirty_victims, fills, snoops_sent, snoop_marks, parks, interlock_stalls, release_holds);
    $display("snoop answer latency at most %0d cycles, %0d writes by other agents",
             snoop_latency_max, other_writes);
    $display("%0d cycles, %0d accepted, %0d responses, %0d data checks, %0d errors", cycle,
             accepted, responses, checks, errors);

    if (owned_rate < 0.95) fail("owned-line rate below one per cycle");
    if (same_word_rate < 0.49) fail("same-word rate below one per two cycles");
    if (!Small && miss_rate < 0.35) fail("miss rate below 0.35 per cycle");
    if (acquire_rate < 0.5) fail("acquire burst below one per two cycles");
    if (snoops_sent != snoops_answered) fail("snoop answers do not match snoops");
    if (checks < ChecksMin) fail($sformatf("only %0d data checks", checks));
    $display("snoop yields at T %0d, replay turns at I %0d", snoop_yields, replay_turns);
    if (hits == 0 || joins == 0 || misses_keep == 0 || dirty_victims == 0 || parks == 0
        || snoop_marks == 0 || interlock_stalls == 0 || other_writes == 0 || snoop_yields == 0
        || replay_turns == 0) begin
      fail("a pipeline case was never reached");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  // verilator lint_on BLKSEQ

endmodule
