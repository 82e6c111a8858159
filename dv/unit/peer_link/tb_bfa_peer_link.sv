// Two link units back to back through a fixed-latency adapter, checked against a model of the
// link rules.

// Bench variables are plain integers, and only their low bits reach the units
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
module tb_bfa_peer_link;
  import bfa_pkg::*;

  localparam bfa_cfg_t Cfg = BfaDualDieCfg;
  localparam int NumThreads = Cfg.num_threads;
  localparam int NumPorts = Cfg.num_ports;
  localparam int NumEntries = Cfg.fwd_depth;
  localparam int AliveHold = 2 * Cfg.link_latency + 2;
  localparam int MaxLatency = 16;
  localparam int WatchdogCycles = 60000;
  localparam int ReportsMax = 10;

  // CLOCK
  logic clk;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  // UNITS
  logic               [1:0]                                       rst_n;
  logic               [1:0][   StampWidth-1:0]                    stamp;
  logic               [1:0]                                       req_valid_o;
  logic               [1:0]                                       req_ready_i;
  bfa_fwd_req_t       [1:0]                                       req_o;
  logic               [1:0]                                       req_valid_i;
  logic               [1:0]                                       req_ready_o;
  bfa_fwd_req_t       [1:0]                                       req_i;
  logic               [1:0]                                       rsp_valid_o;
  logic               [1:0]                                       rsp_ready_i;
  bfa_fwd_rsp_t       [1:0]                                       rsp_o;
  logic               [1:0]                                       rsp_valid_i;
  logic               [1:0]                                       rsp_ready_o;
  bfa_fwd_rsp_t       [1:0]                                       rsp_i;
  logic               [1:0][   NumThreads-1:0]                    wake_i;
  logic               [1:0]                                       alive_o;
  logic               [1:0]                                       alive_i;
  logic               [1:0]                                       ready_o;
  logic               [1:0]                                       ready_i;
  logic               [1:0]                                       credit;
  logic               [1:0]                                       lane_take;
  logic               [1:0]                                       intake_valid;
  logic               [1:0]                                       intake_ready;
  bfa_sync_cmd_t      [1:0]                                       intake_cmd;
  logic               [1:0]                                       send_valid;
  bfa_sync_cmd_t      [1:0]                                       send;
  logic               [1:0]                                       drop;
  logic               [1:0]                                       cleanup_start;
  logic               [1:0]                                       cleanup_done;
  logic               [1:0]                                       done_valid_i;
  bfa_sync_done_t     [1:0]                                       done_i;
  logic               [1:0]                                       status_write_valid;
  logic               [1:0][  NodeIdWidth-1:0]                    status_write_node;
  bfa_status_t        [1:0]                                       status_write;
  logic               [1:0][   NumThreads-1:0]                    peer_busy;
  logic               [1:0]                                       link_up;
  logic               [1:0]                                       peer_down;
  logic               [1:0]                                       peer_down_next;
  logic               [1:0]                                       p_down_next;
  logic               [1:0]                                       home_done;
  logic               [1:0][     NumPorts-1:0]                    read_valid;
  logic               [1:0][     NumPorts-1:0]                    read_ready;
  logic               [1:0][     NumPorts-1:0][ThreadIdWidth-1:0] read_thread;
  logic               [1:0][     NumPorts-1:0][RespSlotWidth-1:0] read_slot;
  logic               [1:0][     NumPorts-1:0][   StampWidth-1:0] read_stamp;
  logic               [1:0]                                       read_done_valid;
  bfa_fwd_read_done_t [1:0]                                       read_done;
  logic               [1:0]                                       done_valid_o;
  bfa_sync_done_t     [1:0]                                       done_o;
  logic               [1:0][   NumThreads-1:0]                    remote_wake;
  logic               [1:0][ThreadIdWidth-1:0]                    status_thread;
  bfa_status_t        [1:0]                                       status_word;
  logic               [1:0]                                       peer_alive;
  logic               [1:0]                                       peer_ready;
  logic               [1:0]                                       cleanup_running;
  logic               [1:0]                                       error_valid;
  bfa_err_event_t     [1:0]                                       error_event;

  for (genvar side = 0; side < 2; side++) begin : g_unit
    bfa_peer_link #(
        .Cfg(Cfg)
    ) u_link (
        .clk_i               (clk),
        .rst_ni              (rst_n[side]),
        .arrival_stamp_i     (stamp[side]),
        .fwd_req_valid_o     (req_valid_o[side]),
        .fwd_req_ready_i     (req_ready_i[side]),
        .fwd_req_o           (req_o[side]),
        .fwd_req_valid_i     (req_valid_i[side]),
        .fwd_req_ready_o     (req_ready_o[side]),
        .fwd_req_i           (req_i[side]),
        .fwd_rsp_valid_o     (rsp_valid_o[side]),
        .fwd_rsp_ready_i     (rsp_ready_i[side]),
        .fwd_rsp_o           (rsp_o[side]),
        .fwd_rsp_valid_i     (rsp_valid_i[side]),
        .fwd_rsp_ready_o     (rsp_ready_o[side]),
        .fwd_rsp_i           (rsp_i[side]),
        .fwd_wake_i          (wake_i[side]),
        .link_alive_o        (alive_o[side]),
        .link_alive_i        (alive_i[side]),
        .link_ready_o        (ready_o[side]),
        .link_ready_i        (ready_i[side]),
        .credit_o            (credit[side]),
        .lane_take_i         (lane_take[side]),
        .intake_valid_o      (intake_valid[side]),
        .intake_ready_i      (intake_ready[side]),
        .intake_cmd_o        (intake_cmd[side]),
        .send_valid_i        (send_valid[side]),
        .send_i              (send[side]),
        .drop_i              (drop[side]),
        .cleanup_start_i     (cleanup_start[side]),
        .cleanup_done_i      (cleanup_done[side]),
        .done_valid_i        (done_valid_i[side]),
        .done_i              (done_i[side]),
        .status_write_valid_i(status_write_valid[side]),
        .status_write_node_i (status_write_node[side]),
        .status_write_i      (status_write[side]),
        .peer_busy_o         (peer_busy[side]),
        .link_up_o           (link_up[side]),
        .peer_down_o         (peer_down[side]),
        .peer_down_next_o    (peer_down_next[side]),
        .home_done_o         (home_done[side]),
        .read_valid_i        (read_valid[side]),
        .read_ready_o        (read_ready[side]),
        .read_thread_i       (read_thread[side]),
        .read_slot_i         (read_slot[side]),
        .read_stamp_i        (read_stamp[side]),
        .read_done_valid_o   (read_done_valid[side]),
        .read_done_o         (read_done[side]),
        .done_valid_o        (done_valid_o[side]),
        .done_o              (done_o[side]),
        .remote_wake_o       (remote_wake[side]),
        .status_read_thread_o(status_thread[side]),
        .status_read_word_i  (status_word[side]),
        .peer_alive_o        (peer_alive[side]),
        .peer_ready_o        (peer_ready[side]),
        .cleanup_o           (cleanup_running[side]),
        .error_valid_o       (error_valid[side]),
        .error_o             (error_event[side])
    );
  end

  // CHECKS
  int errors = 0;
  int checks = 0;

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= ReportsMax) $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // MESSAGES
  // Every forwarded command and read has a record, named by an id that travels with it
  // through the adapter model, so each answer can be traced back to what it answers.
  typedef struct {
    int             side;        // requester
    int             life;        // requester life
    bit             read;
    bfa_sync_kind_e kind;
    int             index;
    int             thread;
    logic [63:0]    deadline;
    int             level;
    int             port;
    int             slot;
    int             tag;
    bit             sent;
    bit             sets_busy;
    bit             accepted;    // taken by the home's lock engine
    int             home_life;
    bit             open;
    bit             lost;        // its requester was reset
    int             home_falls;
  } message_t;

  message_t messages[int];
  int next_id = 1;

  // KNOBS
  int latency;
  int command_percent[2];
  int read_percent[2];
  int req_ready_percent[2];
  int rsp_ready_percent[2];
  int intake_percent[2];
  bit rsp_stall[2];
  bit traffic;
  bit late_adapter;

  // ADAPTER
  // One stage per cycle of latency. Messages in flight are dropped in every cycle in which
  // either side's alive is low.
  typedef struct {
    bit           valid;
    int           id;
    bfa_fwd_req_t req;
    bfa_fwd_rsp_t rsp;
  } flight_t;

  flight_t req_pipe[2][MaxLatency];
  flight_t rsp_pipe[2][MaxLatency];
  logic [NumThreads-1:0] wake_pipe[2][MaxLatency];
  bit alive_pipe[2][MaxLatency];
  bit ready_pipe[2][MaxLatency];

  // BENCH ENGINE STATE
  typedef struct {
    int cycle;
    int id;
  } timed_t;

  int command_queue[2][$];  // ids waiting at the ports for the lane
  timed_t s1_queue[2][$];  // lane commands with their S1 cycle
  int last_s1[2];
  int home_s1_id[2];  // forwarded command in the home's S1 this cycle
  int home_s1_cycle[2];
  int home_life[2];
  int requester_life[2];
  int cleanup_g[2];
  int cleanup_e[2];
  bit cleanup_active[2];
  timed_t home_wakes[2][$];  // peer wakes to send on the home's fwd wake, by peer thread
  bfa_status_t words[2][NumThreads];
  int word_thread_q[2];
  int slot_next[2][NumPorts];

  // Peer status reads at the ports
  int read_id[2][NumPorts];
  int read_shown[2][NumPorts];
  logic [StampWidth-1:0] read_stamp_value[2][NumPorts];

  // MODEL STATE
  // Levels, and the value of each in the cycle before
  int since_reset[2];
  bit m_alive[2];
  bit m_ready[2];
  bit m_flag[2];
  bit m_up[2];
  bit m_seen[2];
  bit p_alive[2];
  bit p_ready[2];
  bit p_flag[2];
  bit p_alive_in[2];
  bit p_ready_in[2];
  bit p_fall[2];
  bit p_cleanup_done[2];
  bit p_out_of_reset[2];
  bit fall_now[2];

  // Forward table: entries in use, with the cycles from which entries become free again
  int in_use[2];
  int frees_at[2][$];

  // Peer-busy bits
  bit busy[2][NumThreads];
  bit remembered[2][NumThreads];
  int answered[2][NumThreads];  // cycle of the WAITING answer, or -1
  int busy_id[2][NumThreads];
  int clear_at[2][NumThreads];
  bit expected_wake[2][NumThreads];

  // Expected answers at the ports
  typedef struct {
    int          id;
    int          port;
    int          slot;
    bit          error;
    bit          exact;   // due in the given cycle, otherwise any cycle up to it
    int          cycle;
    bit          read;
    bfa_status_t status;
  } answer_t;

  answer_t expected_dones[2][$];
  answer_t expected_reads[2][$];

  // Home answers expected on fwd rsp, by tag, and the intake model
  typedef struct {
    int          id;
    bit          read;
    bit          error;
    bfa_status_t status;
  } home_answer_t;

  home_answer_t home_answers[2][$];
  typedef struct {
    int           id;
    bfa_fwd_req_t req;
    int           stamp;
  } intake_t;

  intake_t intake_model[2][$];

  // PEER captures expected
  int capture_due[2];
  int capture_count[2];

  bit p_up_seen[2];
  int pending_take[2];
  int busy_pending[2][NumThreads];
  int sent_id[2];
  int rsp_id[2];
  int home_falls[2];
  int trace_from = -1;

  // Covers
  int cover_no_credit;
  int cover_early_wake;
  int cover_cleanup_answers;
  int cover_down_read;
  int cover_waiting_answer;
  int cover_stale_dropped;
  int cover_fifo_full;
  int cover_relink[2];

  // HELPERS
  function automatic message_t empty_message();
    message_t message;
    message.side = 0;
    message.life = 0;
    message.read = 1'b0;
    message.kind = SyncAcquire;
    message.index = 0;
    message.thread = 0;
    message.deadline = '0;
    message.level = 0;
    message.port = 0;
    message.slot = 0;
    message.tag = -1;
    message.sent = 1'b0;
    message.sets_busy = 1'b0;
    message.accepted = 1'b0;
    message.home_life = 0;
    message.open = 1'b0;
    message.lost = 1'b0;
    message.home_falls = 0;
    return message;
  endfunction

  function automatic int other(input int side);
    return 1 - side;
  endfunction

  function automatic bit sets_busy(input bfa_sync_kind_e kind);
    return kind == SyncAcquire || kind == SyncAcquireShared || kind == SyncWait;
  endfunction

  function automatic int new_slot(input int side, input int port);
    int slot;
    slot = slot_next[side][port];
    slot_next[side][port] = (slot + 1) % 64;
    return slot;
  endfunction

  // Index of the open message of a requester with a tag, or 0
  function automatic int open_with_tag(input int side, input int tag);
    foreach (messages[id]) begin
      if (messages[id].open && messages[id].side == side && messages[id].sent &&
          messages[id].tag == tag) begin
        return id;
      end
    end
    return 0;
  endfunction

  function automatic int open_count(input int side);
    int count;
    count = 0;
    foreach (messages[id]) begin
      if (messages[id].open && messages[id].side == side) count++;
    end
    return count;
  endfunction

  // RESET
  task automatic reset_side(input int side);
    rst_n[side] = 1'b0;
    since_reset[side] = 0;
    requester_life[side]++;
    home_life[side]++;
    command_queue[side].delete();
    s1_queue[side].delete();
    last_s1[side] = 0;
    home_s1_id[side] = 0;
    cleanup_active[side] = 1'b0;
    home_wakes[side].delete();
    in_use[side] = 0;
    frees_at[side].delete();
    for (int thread = 0; thread < NumThreads; thread++) begin
      busy[side][thread] = 1'b0;
      remembered[side][thread] = 1'b0;
      answered[side][thread] = -1;
      clear_at[side][thread] = -1;
    end
    expected_dones[side].delete();
    expected_reads[side].delete();
    home_answers[side].delete();
    intake_model[side].delete();
    capture_due[side] = -1;
    for (int port = 0; port < NumPorts; port++) begin
      read_id[side][port] = 0;
    end
    // Its own messages end with its life, and what it executed for the peer is lost
    foreach (messages[id]) begin
      if (messages[id].side == side && messages[id].open) begin
        messages[id].open = 1'b0;
        messages[id].lost = 1'b1;
        messages[id].home_falls = home_falls[other(side)];
      end
    end
    $display("cycle %0d: reset of side %0d", cycle, side);
  endtask

  // DRIVE
  // Inputs of each cycle are driven at the falling edge from the bench state.
  task automatic drive(input int side);
    int peer;
    peer = other(side);

    // Adapter outputs toward this side
    req_valid_i[side] = req_pipe[peer][latency-1].valid;
    req_i[side] = req_pipe[peer][latency-1].req;
    rsp_valid_i[side] = rsp_pipe[peer][latency-1].valid;
    rsp_i[side] = rsp_pipe[peer][latency-1].rsp;
    wake_i[side] = wake_pipe[peer][latency-1];
    req_ready_i[side] = $urandom_range(99) < req_ready_percent[side];
    rsp_ready_i[side] = !rsp_stall[side] && $urandom_range(99) < rsp_ready_percent[side];

    // Lane
    lane_take[side] = rst_n[side] && command_queue[side].size() != 0 && credit[side] &&
                      $urandom_range(99) < 80;

    // S1 of bit-15 commands
    send_valid[side] = 1'b0;
    drop[side] = 1'b0;
    send[side] = '0;
    if (s1_queue[side].size() != 0 && s1_queue[side][0].cycle == cycle) begin
      message_t message;
      message = messages[s1_queue[side][0].id];
      if (busy[side][message.thread] || !m_up[side]) begin
        drop[side] = 1'b1;
      end else begin
        send_valid[side] = 1'b1;
      end
      send[side].kind = message.kind;
      send[side].index = message.index;
      send[side].thread = message.thread;
      send[side].deadline = message.deadline;
      send[side].level = message.level;
      send[side].forward = 1'b1;
      send[side].tag.port = message.port;
      send[side].tag.slot = message.slot;
    end

    // Home intake and S1
    intake_ready[side] = $urandom_range(99) < intake_percent[side];
    done_valid_i[side] = 1'b0;
    done_i[side] = '0;
    status_write_valid[side] = 1'b0;
    status_write_node[side] = '0;
    status_write[side] = '0;
    if (home_s1_id[side] != 0 && home_s1_cycle[side] == cycle) begin
      message_t message;
      bfa_status_t word;
      message = messages[home_s1_id[side]];
      word = '0;
      word.index = message.index;
      done_valid_i[side] = 1'b1;
      done_i[side].peer = 1'b1;
      done_i[side].tag.slot = message.tag;
      done_i[side].error = $urandom_range(9) == 0;
      if (done_i[side].error) begin
        word.state = StatusError;
        word.error = SyncErrNotHolder;
      end else begin
        case ($urandom_range(
            3
        ))
          0: word.state = StatusGranted;
          1: word.state = StatusTimeout;
          2: word.state = StatusReleased;
          default: word.state = StatusWaiting;
        endcase
        if (!sets_busy(message.kind)) word.state = StatusReleased;
      end
      status_write_valid[side] = 1'b1;
      status_write_node[side] = NumThreads + message.thread;
      status_write[side] = word;
    end else if ($urandom_range(9) == 0) begin
      // A local command's done with its own word, which the link leaves alone
      done_valid_i[side] = 1'b1;
      done_i[side].tag.port = $urandom_range(3);
      done_i[side].tag.slot = $urandom_range(63);
      status_write_valid[side] = 1'b1;
      status_write_node[side] = $urandom_range(NumThreads - 1);
      status_write[side].state = StatusGranted;
    end

    // Home clean-up
    cleanup_start[side] = cleanup_active[side] && cleanup_g[side] == cycle;
    cleanup_done[side]  = cleanup_active[side] && cleanup_e[side] == cycle;

    // Home wake vector onto the link
    status_word[side]   = words[side][word_thread_q[side]];
  endtask

  // Peer wakes that the home sends in this cycle
  logic [1:0][NumThreads-1:0] wake_out;

  task automatic drive_home_wakes(input int side);
    wake_out[side] = '0;
    if (rst_n[side] && !m_flag[side]) begin
      for (int item = home_wakes[side].size() - 1; item >= 0; item--) begin
        if (home_wakes[side][item].cycle <= cycle) begin
          wake_out[side][home_wakes[side][item].id] = 1'b1;
          home_wakes[side].delete(item);
        end
      end
    end
  endtask

  // LEVELS
  // Every level of a cycle follows from the cycle before and the adapter's outputs, so it is
  // known before the bench drives the cycle's inputs.
  task automatic levels(input int side);
    int peer;
    peer = other(side);
    alive_i[side] = alive_pipe[peer][latency-1];
    ready_i[side] = ready_pipe[peer][latency-1];
    if (!rst_n[side]) return;
    since_reset[side]++;
    m_alive[side] = since_reset[side] > AliveHold;
    m_ready[side] = p_alive[side] && p_alive_in[side] && !p_flag[side];
    m_flag[side] = p_fall[side] || (p_flag[side] && !p_cleanup_done[side]);
    m_up[side] = p_ready[side] && p_ready_in[side] && m_seen[side];
    fall_now[side] = !alive_i[side] && p_alive_in[side] && p_out_of_reset[side];

    // The bench's lock engine starts the home clean-up once S1 holds no forwarded command
    if (cleanup_active[side] && cleanup_e[side] < cycle) cleanup_active[side] = 1'b0;
    if (m_flag[side] && (!p_flag[side] || p_cleanup_done[side]) && !cleanup_active[side]) begin
      cleanup_active[side] = 1'b1;
      cleanup_g[side] = cycle + ((home_s1_id[side] != 0 && home_s1_cycle[side] == cycle) ? 1 : 0);
      cleanup_e[side] = cleanup_g[side] + $urandom_range(12);
    end
  endtask

  // MODEL STEP
  task automatic step(input int side);
    int peer;
    bit fall;
    bit s1_forwarded;
    peer = other(side);

    if (!rst_n[side]) begin
      m_alive[side] = 0;
      m_ready[side] = 0;
      m_flag[side] = 0;
      m_up[side] = 0;
      m_seen[side] = 0;
      fall_now[side] = 0;
      check(
          !alive_o[side] && !ready_o[side] && !req_valid_o[side] && !rsp_valid_o[side] &&
            !req_ready_o[side] && !rsp_ready_o[side],
          "link outputs low in reset");
      p_alive[side] = 0;
      p_ready[side] = 0;
      p_flag[side] = 0;
      p_down_next[side] = 0;
      p_alive_in[side] = 0;
      p_ready_in[side] = 0;
      p_fall[side] = 0;
      p_cleanup_done[side] = 0;
      p_out_of_reset[side] = 0;
      return;
    end

    // LEVELS
    fall = fall_now[side];

    check(alive_o[side] == m_alive[side], $sformatf("side %0d alive %0b", side, alive_o[side]));
    check(ready_o[side] == m_ready[side], $sformatf("side %0d ready %0b", side, ready_o[side]));
    check(link_up[side] == m_up[side], $sformatf("side %0d up %0b", side, link_up[side]));
    check(peer_down[side] == m_flag[side], $sformatf("side %0d peer-down %0b", side, peer_down[side]
          ));
    check(peer_down[side] == p_down_next[side], $sformatf(
          "side %0d peer-down %0b, its next value a cycle before %0b",
          side,
          peer_down[side],
          p_down_next[side]
          ));
    p_down_next[side] = peer_down_next[side];
    check(req_ready_o[side] == (since_reset[side] > 1), "fwd req ready from the second cycle");
    check(rsp_ready_o[side] == (since_reset[side] > 1), "fwd rsp ready from the second cycle");
    check(peer_alive[side] == p_alive_in[side] && peer_ready[side] == p_ready_in[side],
          "registered peer levels");
    if (m_up[side] && !p_up_seen[side]) begin
      cover_relink[side]++;
    end
    p_up_seen[side] = m_up[side];

    // FORWARD TABLE
    check(credit[side] == (in_use[side] < NumEntries), $sformatf(
          "side %0d credit %0b with %0d entries in use", side, credit[side], in_use[side]));
    if (!credit[side]) cover_no_credit++;

    // PEER-BUSY BITS
    for (int thread = 0; thread < NumThreads; thread++) begin
      check(peer_busy[side][thread] == busy[side][thread], $sformatf(
            "side %0d thread %0d peer-busy %0b", side, thread, peer_busy[side][thread]));
      expected_wake[side][thread] = wake_i[side][thread] && m_up[side];
    end

    // Wakes from the peer
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (wake_i[side][thread] && m_up[side]) begin
        check(busy[side][thread] && clear_at[side][thread] < 0, $sformatf(
              "side %0d thread %0d peer wake while not peer-busy", side, thread));
        if (busy[side][thread]) begin
          if (answered[side][thread] >= 0 && answered[side][thread] < cycle) begin
            clear_at[side][thread] = cycle + 1;
          end else begin
            remembered[side][thread] = 1'b1;
            cover_early_wake++;
          end
        end
      end
    end

    // ANSWERS TAKEN
    if (rsp_valid_i[side] && rsp_ready_o[side] && m_up[side]) begin
      int id;
      id = rsp_pipe[peer][latency-1].id;
      check(messages.exists(id
            ) && messages[id].open && messages[id].side == side && messages[id].sent &&
                messages[id].tag == rsp_i[side].tag,
            $sformatf("side %0d answer to tag %0d is for no open message", side, rsp_i[side].tag));
      if (messages.exists(id) && messages[id].open) begin
        answer_t  answer;
        message_t message;
        message = messages[id];
        answer.id = id;
        answer.port = message.port;
        answer.slot = message.slot;
        answer.exact = 1'b1;
        answer.cycle = cycle + 1;
        answer.read = message.read;
        if (message.read) begin
          answer.error  = 1'b0;
          answer.status = rsp_i[side].status;
          check(rsp_i[side].status == words[peer][message.thread] && !rsp_i[side].error,
                "peer status word");
          expected_reads[side].push_back(answer);
        end else begin
          answer.error = rsp_i[side].error;
          expected_dones[side].push_back(answer);
          if (message.sets_busy) begin
            int thread;
            thread = message.thread;
            check(busy[side][thread] && busy_id[side][thread] == id, "answer of the busy command");
            if (rsp_i[side].status.state == StatusWaiting && !remembered[side][thread]) begin
              answered[side][thread] = cycle;
              cover_waiting_answer++;
            end else begin
              clear_at[side][thread] = cycle + 2;
            end
          end
        end
        messages[id].open = 1'b0;
        frees_at[side].push_back(cycle + 2);
      end
    end else if (rsp_valid_i[side] && rsp_ready_o[side]) begin
      cover_stale_dropped++;
    end

    // REQUESTER CLEAN-UP
    if (p_fall[side]) begin
      int answered_now;
      answered_now = 0;
      foreach (messages[id]) begin
        if (messages[id].open && messages[id].side == side) begin
          answer_t answer;
          answer.id = id;
          answer.port = messages[id].port;
          answer.slot = messages[id].slot;
          answer.error = 1'b1;
          answer.exact = 1'b0;
          answer.cycle = cycle + 2 * NumEntries + 2;
          answer.read = messages[id].read;
          answer.status = '0;
          if (messages[id].read) expected_reads[side].push_back(answer);
          else expected_dones[side].push_back(answer);
          // A command that a live home has run must never be answered SLVERR
          check(!messages[id].accepted || messages[id].home_life != home_life[peer], $sformatf(
                "side %0d clean-up answers a command that the live home ran", side));
          messages[id].open = 1'b0;
          frees_at[side].push_back(cycle + 1);
          answered_now++;
        end
      end
      if (answered_now != 0) cover_cleanup_answers++;
      capture_count[side] = answered_now;

      for (int thread = 0; thread < NumThreads; thread++) begin
        bit still_set;
        still_set = busy[side][thread] &&
                    !(clear_at[side][thread] >= 0 && clear_at[side][thread] <= cycle + 1);
        if (still_set && !remembered[side][thread]) expected_wake[side][thread] = 1'b1;
        if (busy[side][thread]) clear_at[side][thread] = cycle + 1;
      end
    end

    for (int thread = 0; thread < NumThreads; thread++) begin
      check(remote_wake[side][thread] == expected_wake[side][thread], $sformatf(
            "side %0d thread %0d wake %0b", side, thread, remote_wake[side][thread]));
    end

    // LANE AND S1
    if (lane_take[side]) begin
      int id;
      id = command_queue[side].pop_front();
      begin
        timed_t item;
        item.id = id;
        item.cycle = cycle + 2 + $urandom_range(1);
        if (item.cycle <= last_s1[side]) item.cycle = last_s1[side] + 1;
        last_s1[side] = item.cycle;
        s1_queue[side].push_back(item);
      end
      pending_take[side]++;
    end

    if (send_valid[side] || drop[side]) begin
      int id;
      id = s1_queue[side][0].id;
      void'(s1_queue[side].pop_front());
      if (drop[side]) begin
        frees_at[side].push_back(cycle + 1);
        messages[id].open = 1'b0;
      end else begin
        messages[id].open = 1'b1;
        if (messages[id].sets_busy) begin
          busy_pending[side][messages[id].thread] = id;
        end
      end
    end

    // READS
    begin
      int rank[NumPorts];
      int position;
      for (int port = 0; port < NumPorts; port++) begin
        rank[port] = 0;
        for (int other_port = 0; other_port < NumPorts; other_port++) begin
          if (other_port != port && read_valid[side][other_port] &&
              (read_shown[side][other_port] < read_shown[side][port] ||
               (read_shown[side][other_port] == read_shown[side][port] && other_port < port))) begin
            rank[port]++;
          end
        end
      end
      for (int port = 0; port < NumPorts; port++) begin
        if (!m_up[side]) begin
          check(!read_ready[side][port], $sformatf(
                "side %0d port %0d read taken while the link is down", side, port));
        end else if (!read_valid[side][port]) begin
          check(!read_ready[side][port], "read taken while none waits");
        end else begin
          position = rank[port] + (lane_take[side] ? 1 : 0);
          check(read_ready[side][port] == (position < NumEntries - in_use[side]), $sformatf(
                "side %0d port %0d read take %0b", side, port, read_ready[side][port]));
        end

        // A read offered while the link is down is withdrawn, because its port answers it with
        // zero. Any answer of it on read done is then a stray one.
        if (read_valid[side][port] && !m_up[side]) begin
          messages.delete(read_id[side][port]);
          read_id[side][port] = 0;
          cover_down_read++;
        end else if (read_valid[side][port] && read_ready[side][port]) begin
          messages[read_id[side][port]].open = 1'b1;
          pending_take[side]++;
          read_id[side][port] = 0;
        end
      end
    end

    // DONES AT THE PORTS
    if (done_valid_o[side]) begin
      int match;
      match = -1;
      for (int item = 0; item < expected_dones[side].size(); item++) begin
        answer_t answer;
        answer = expected_dones[side][item];
        if (match < 0 && answer.port == done_o[side].tag.port &&
            answer.slot == done_o[side].tag.slot && answer.error == done_o[side].error &&
            (answer.exact ? answer.cycle == cycle : answer.cycle >= cycle)) begin
          match = item;
        end
      end
      check(match >= 0, $sformatf(
            "side %0d unexpected done port %0d slot %0d error %0b",
            side,
            done_o[side].tag.port,
            done_o[side].tag.slot,
            done_o[side].error
            ));
      if (match >= 0) expected_dones[side].delete(match);
    end
    for (int item = 0; item < expected_dones[side].size(); item++) begin
      check(expected_dones[side][item].cycle > cycle, $sformatf(
            "side %0d done of port %0d slot %0d missing",
            side,
            expected_dones[side][item].port,
            expected_dones[side][item].slot
            ));
    end
    for (int item = expected_dones[side].size() - 1; item >= 0; item--) begin
      if (expected_dones[side][item].cycle <= cycle) expected_dones[side].delete(item);
    end

    if (read_done_valid[side]) begin
      int match;
      match = -1;
      for (int item = 0; item < expected_reads[side].size(); item++) begin
        answer_t answer;
        answer = expected_reads[side][item];
        if (match < 0 && answer.port == read_done[side].tag.port &&
            answer.slot == read_done[side].tag.slot && answer.error == read_done[side].error &&
            answer.status == read_done[side].status &&
            (answer.exact ? answer.cycle == cycle : answer.cycle >= cycle)) begin
          match = item;
        end
      end
      check(match >= 0, $sformatf("side %0d unexpected read answer %p", side, read_done[side]));
      if (match < 0) begin
        for (int item = 0; item < expected_reads[side].size(); item++) begin
          $display("  expected port %0d slot %0d error %0b by cycle %0d",
                   expected_reads[side][item].port, expected_reads[side][item].slot,
                   expected_reads[side][item].error, expected_reads[side][item].cycle);
        end
      end
      if (match >= 0) expected_reads[side].delete(match);
    end
    for (int item = 0; item < expected_reads[side].size(); item++) begin
      check(expected_reads[side][item].cycle > cycle, $sformatf(
            "side %0d read answer of port %0d slot %0d missing",
            side,
            expected_reads[side][item].port,
            expected_reads[side][item].slot
            ));
    end
    for (int item = expected_reads[side].size() - 1; item >= 0; item--) begin
      if (expected_reads[side][item].cycle <= cycle) expected_reads[side].delete(item);
    end

    // OUTGOING FWD REQ
    check(!req_valid_o[side] || m_up[side], "fwd req offered while the link is down");
    if (req_valid_o[side] && req_ready_i[side]) begin
      int id;
      id = 0;
      check(open_with_tag(side, req_o[side].tag) == 0, "fwd req tag of another open message");
      if (req_o[side].read) begin
        foreach (messages[key]) begin
          if (id == 0 && messages[key].open && messages[key].side == side &&
              messages[key].read && !messages[key].sent &&
              messages[key].thread == req_o[side].thread) begin
            id = key;
          end
        end
      end else begin
        foreach (messages[key]) begin
          if (messages[key].open && messages[key].side == side && !messages[key].read &&
              !messages[key].sent && (id == 0 || key < id)) begin
            id = key;
          end
        end
        if (id != 0) begin
          check(
              req_o[side].kind == messages[id].kind && req_o[side].index == messages[id].index &&
                req_o[side].thread == messages[id].thread &&
                req_o[side].deadline == messages[id].deadline &&
                req_o[side].level == messages[id].level,
              $sformatf("side %0d fwd req is not the oldest command passed by S1", side));
        end
      end
      check(id != 0, $sformatf("side %0d fwd req for no open message", side));
      if (id != 0) begin
        messages[id].sent = 1'b1;
        messages[id].tag  = req_o[side].tag;
      end
      sent_id[side] = id;
    end else begin
      sent_id[side] = 0;
    end

    // HOME S1
    s1_forwarded = home_s1_id[side] != 0 && home_s1_cycle[side] == cycle;
    // A forwarded command at S1 has its answer queued unless the flag is set
    if (done_valid_i[side] && status_write_node[side] >= NumThreads) begin
      int id;
      id = home_s1_id[side];
      check(home_done[side], "forwarded done recognised");
      if (!m_flag[side]) begin
        home_answer_t answer;
        answer.id = id;
        answer.read = 1'b0;
        answer.error = done_i[side].error;
        answer.status = status_write[side];
        home_answers[side].push_back(answer);
        if (status_write[side].state == StatusWaiting && messages.exists(id)) begin
          timed_t wake;
          wake.id = messages[id].thread;
          wake.cycle = cycle + 1 + $urandom_range(40);
          home_wakes[side].push_back(wake);
        end
      end
      home_s1_id[side] = 0;
    end else if (done_valid_i[side]) begin
      check(!home_done[side], "local done left to the ports");
    end

    // HOME INTAKE
    check(intake_valid[side] == (intake_model[side].size() != 0 && !m_flag[side]), $sformatf(
          "side %0d intake valid %0b", side, intake_valid[side]));
    if (intake_valid[side] && intake_model[side].size() != 0) begin
      intake_t head;
      head = intake_model[side][0];
      check(
          intake_cmd[side].peer && !intake_cmd[side].forward &&
            intake_cmd[side].kind == head.req.kind && intake_cmd[side].index == head.req.index &&
            intake_cmd[side].thread == head.req.thread &&
            intake_cmd[side].deadline == head.req.deadline &&
            intake_cmd[side].level == head.req.level &&
            intake_cmd[side].tag.slot == head.req.tag &&
            intake_cmd[side].stamp == StampWidth'(head.stamp),
          $sformatf(
          "side %0d intake command %p, expected %p stamp %0d",
          side,
          intake_cmd[side],
          head.req,
          head.stamp
          ));
    end
    if (m_flag[side] && !p_flag[side]) begin
      home_falls[side]++;
      intake_model[side].delete();
      home_answers[side].delete();
      home_wakes[side].delete();
      capture_due[side] = cycle + 4;
    end else if (m_flag[side] && p_cleanup_done[side]) begin
      // The peer fell again in the clean-up's last cycle, so a new one starts
      home_falls[side]++;
      intake_model[side].delete();
      home_answers[side].delete();
      capture_due[side] = cycle + 4;
    end

    if (intake_valid[side] && intake_ready[side]) begin
      int id;
      id = intake_model[side][0].id;
      void'(intake_model[side].pop_front());
      // A command of a requester that was reset may still run until the home sees the fall
      check(messages.exists(id
            ) && (messages[id].open ||
                  (messages[id].lost && messages[id].home_falls == home_falls[side])),
            $sformatf("side %0d home runs a command its requester no longer has open", side));
      if (messages.exists(id)) begin
        messages[id].accepted  = 1'b1;
        messages[id].home_life = home_life[side];
      end
      home_s1_id[side] = id;
      home_s1_cycle[side] = cycle + 1;
    end

    // Messages arriving at the home
    if (req_valid_i[side] && req_ready_o[side] && m_up[side] && !m_flag[side]) begin
      int id;
      id = req_pipe[peer][latency-1].id;
      if (req_i[side].read) begin
        home_answer_t answer;
        answer.id = id;
        answer.read = 1'b1;
        answer.error = 1'b0;
        answer.status = words[side][req_i[side].thread];
        home_answers[side].push_back(answer);
      end else begin
        intake_t item;
        item.id = id;
        item.req = req_i[side];
        item.stamp = stamp[side] + 1;
        intake_model[side].push_back(item);
      end
    end else if (req_valid_i[side] && req_ready_o[side]) begin
      cover_stale_dropped++;
    end

    // Home answers on fwd rsp
    check(!rsp_valid_o[side] || (m_up[side] && !m_flag[side]),
          "fwd rsp offered while the link is down");
    if (home_answers[side].size() >= NumEntries) cover_fifo_full++;
    check(home_answers[side].size() <= NumEntries + 1, "home holds more answers than entries");
    if (rsp_valid_o[side] && rsp_ready_i[side]) begin
      int match;
      match = -1;
      for (int item = 0; item < home_answers[side].size(); item++) begin
        if (match < 0 && messages.exists(
                home_answers[side][item].id
            ) && messages[home_answers[side][item].id].tag == rsp_o[side].tag) begin
          match = item;
        end
      end
      check(match >= 0, $sformatf(
            "side %0d fwd rsp with tag %0d answers nothing", side, rsp_o[side].tag));
      if (match >= 0) begin
        home_answer_t answer;
        answer = home_answers[side][match];
        check(rsp_o[side].error == answer.error && rsp_o[side].status == answer.status, $sformatf(
              "side %0d fwd rsp content", side));
        if (!answer.read) begin
          for (int item = 0; item < match; item++) begin
            check(home_answers[side][item].read, "command answers leave in S1 order");
          end
        end
        rsp_id[side] = answer.id;
        home_answers[side].delete(match);
      end else begin
        rsp_id[side] = 0;
      end
    end else begin
      rsp_id[side] = 0;
    end

    // PEER CAPTURE
    if (error_valid[side]) begin
      check(
          capture_due[side] >= cycle && error_event[side].err_class == ErrClassPeer &&
            error_event[side].code == 4'(SyncErrPeerReset) && error_event[side].source == '0 &&
            error_event[side].addr == AddrWidth'(capture_count[side]),
          $sformatf(
          "side %0d PEER capture addr %0d, expected %0d",
          side,
          error_event[side].addr,
          capture_count[side]
          ));
      capture_due[side] = -1;
    end
    check(capture_due[side] < 0 || capture_due[side] >= cycle, $sformatf(
          "side %0d PEER capture missing", side));

    if (trace_from >= 0 && cycle >= trace_from && cycle < trace_from + 200) begin
      $display(
          "%0d side %0d rst %0b alive %0b ready %0b in %0b%0b flag %0b up %0b seen %0b e %0d act %0b",
          cycle, side, rst_n[side], alive_o[side], ready_o[side], alive_i[side], ready_i[side],
          m_flag[side], m_up[side], m_seen[side], cleanup_e[side], cleanup_active[side]);
    end

    // KEEP FOR THE NEXT CYCLE
    p_alive[side] = m_alive[side];
    p_ready[side] = m_ready[side];
    p_flag[side] = m_flag[side];
    p_alive_in[side] = alive_i[side];
    p_ready_in[side] = ready_i[side];
    p_fall[side] = fall;
    p_cleanup_done[side] = cleanup_done[side];
    p_out_of_reset[side] = 1'b1;
    if (m_alive[side] && !ready_i[side]) m_seen[side] = 1'b1;
    word_thread_q[side] = status_thread[side];
  endtask

  // Entries taken and bits set in a cycle count from the next one
  task automatic settle(input int side);
    in_use[side] += pending_take[side];
    pending_take[side] = 0;
    for (int item = frees_at[side].size() - 1; item >= 0; item--) begin
      if (frees_at[side][item] == cycle + 1) begin
        in_use[side]--;
        frees_at[side].delete(item);
      end
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (clear_at[side][thread] == cycle + 1) begin
        busy[side][thread] = 1'b0;
        remembered[side][thread] = 1'b0;
        answered[side][thread] = -1;
        clear_at[side][thread] = -1;
      end
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (busy_pending[side][thread] != 0) begin
        busy[side][thread] = 1'b1;
        busy_id[side][thread] = busy_pending[side][thread];
        remembered[side][thread] = 1'b0;
        answered[side][thread] = -1;
        clear_at[side][thread] = -1;
        busy_pending[side][thread] = 0;
      end
    end
  endtask

  // TRAFFIC
  task automatic make_traffic(input int side);
    int delay;
    if (!rst_n[side] || !traffic) return;
    if ($urandom_range(99) < command_percent[side] && command_queue[side].size() < 6) begin
      message_t message;
      int kind;
      message = empty_message();
      message.side = side;
      message.life = requester_life[side];
      kind = $urandom_range(5);
      message.kind = kind == 0 ? SyncAcquireShared : kind == 1 ? SyncRelease :
                     kind == 2 ? SyncWait : kind == 3 ? SyncSignal : SyncAcquire;
      message.index = $urandom_range(255);
      message.thread = $urandom_range(15);
      message.deadline = {$urandom, $urandom};
      message.level = $urandom_range(3);
      message.port = $urandom_range(NumPorts - 1);
      message.slot = new_slot(side, message.port);
      message.sets_busy = sets_busy(message.kind);
      messages[next_id] = message;
      command_queue[side].push_back(next_id);
      next_id++;
    end
    for (int port = 0; port < NumPorts; port++) begin
      if (read_id[side][port] == 0 && $urandom_range(99) < read_percent[side]) begin
        message_t message;
        message = empty_message();
        message.side = side;
        message.life = requester_life[side];
        message.read = 1'b1;
        // A fwd req read names only its thread, so two open reads never share one
        message.thread = $urandom_range(NumThreads - 1);
        foreach (messages[id]) begin
          if (messages[id].side == side && messages[id].read &&
              (messages[id].open || read_id[side][messages[id].port] == id) &&
              messages[id].thread == message.thread) begin
            message.thread = -1;
          end
        end
        message.port = port;
        message.slot = new_slot(side, port);
        if (message.thread >= 0) begin
          messages[next_id] = message;
          read_id[side][port] = next_id;
          // A read that waited behind another at its port shows later than its stamp
          delay = $urandom_range(3);
          read_shown[side][port] = cycle + 1 - delay;
          read_stamp_value[side][port] = stamp[side] + 1 - delay;
          next_id++;
        end
      end
    end
  endtask

  task automatic drive_reads(input int side);
    for (int port = 0; port < NumPorts; port++) begin
      read_valid[side][port] = rst_n[side] && read_id[side][port] != 0;
      if (read_id[side][port] != 0) begin
        read_thread[side][port] = messages[read_id[side][port]].thread;
        read_slot[side][port]   = messages[read_id[side][port]].slot;
        read_stamp[side][port]  = read_stamp_value[side][port];
      end else begin
        read_thread[side][port] = '0;
        read_slot[side][port]   = '0;
        read_stamp[side][port]  = '0;
      end
    end
  endtask

  // ADAPTER STEP
  task automatic advance_adapter();
    bit drop_all;
    for (int side = 0; side < 2; side++) begin
      // A late adapter learns of the receiver's reset only from the levels it carries
      drop_all = late_adapter ? !alive_o[side] || !alive_i[side] : !alive_o[0] || !alive_o[1];
      for (int stage = MaxLatency - 1; stage > 0; stage--) begin
        req_pipe[side][stage]   = req_pipe[side][stage-1];
        rsp_pipe[side][stage]   = rsp_pipe[side][stage-1];
        wake_pipe[side][stage]  = wake_pipe[side][stage-1];
        alive_pipe[side][stage] = alive_pipe[side][stage-1];
        ready_pipe[side][stage] = ready_pipe[side][stage-1];
      end
      req_pipe[side][0].valid = req_valid_o[side] && req_ready_i[side];
      req_pipe[side][0].id = sent_id[side];
      req_pipe[side][0].req = req_o[side];
      rsp_pipe[side][0].valid = rsp_valid_o[side] && rsp_ready_i[side];
      rsp_pipe[side][0].id = rsp_id[side];
      rsp_pipe[side][0].rsp = rsp_o[side];
      wake_pipe[side][0] = wake_out[side];
      alive_pipe[side][0] = alive_o[side];
      ready_pipe[side][0] = ready_o[side];
      if (drop_all) begin
        for (int stage = 0; stage < MaxLatency; stage++) begin
          req_pipe[side][stage].valid = 1'b0;
          rsp_pipe[side][stage].valid = 1'b0;
          wake_pipe[side][stage] = '0;
        end
      end
    end
  endtask

  // CYCLE LOOP
  int reset_until[2];

  initial begin
    forever begin
      @(negedge clk);
      for (int side = 0; side < 2; side++) begin
        if (reset_until[side] > cycle) begin
          if (rst_n[side]) reset_side(side);
        end else begin
          rst_n[side] = 1'b1;
        end
      end
      for (int side = 0; side < 2; side++) begin
        stamp[side] = rst_n[side] ? stamp[side] + 1'b1 : '0;
        levels(side);
      end
      for (int side = 0; side < 2; side++) begin
        make_traffic(side);
        drive_reads(side);
        drive_home_wakes(side);
        drive(side);
      end
      #1;
      for (int side = 0; side < 2; side++) begin
        step(side);
      end
      advance_adapter();
      for (int side = 0; side < 2; side++) begin
        settle(side);
      end
      cycle++;
    end
  end

  // SCENARIOS
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_for(input int side, input int length);
    reset_until[side] = cycle + length;
  endtask

  task automatic wait_up(input int limit);
    int waited;
    waited = 0;
    while (!(m_up[0] && m_up[1]) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(m_up[0] && m_up[1], "link up within the limit");
  endtask

  task automatic set_traffic(input int command, input int read, input int req_ready,
                             input int rsp_ready, input int intake);
    for (int side = 0; side < 2; side++) begin
      command_percent[side] = command;
      read_percent[side] = read;
      req_ready_percent[side] = req_ready;
      rsp_ready_percent[side] = rsp_ready;
      intake_percent[side] = intake;
    end
  endtask

  // Wait until nothing is open, queued or in flight, with the home wakes still going out
  task automatic drain(input int limit);
    int waited;
    traffic = 1'b0;
    rsp_stall[0] = 1'b0;
    rsp_stall[1] = 1'b0;
    set_traffic(0, 0, 100, 100, 100);
    waited = 0;
    while (waited < limit && (open_count(
        0
    ) != 0 || open_count(
        1
    ) != 0 || command_queue[0].size() != 0 || command_queue[1].size() != 0 || s1_queue[0].size() !=
        0 || s1_queue[1].size() != 0 || expected_dones[0].size() != 0 || expected_dones[1].size() !=
        0 || expected_reads[0].size() != 0 || expected_reads[1].size() != 0)) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, "everything drained");
  endtask

  initial begin
    if (!$value$plusargs("link_latency=%d", latency)) latency = 3;
    void'($value$plusargs("trace_from=%d", trace_from));
    if (latency < 1 || latency > Cfg.link_latency) $fatal(1, "link latency %0d", latency);
    for (int side = 0; side < 2; side++) begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        words[side][thread] = $urandom;
      end
      rst_n[side] = 1'b0;
      stamp[side] = '0;
      word_thread_q[side] = 0;
      capture_due[side] = -1;
      for (int thread = 0; thread < NumThreads; thread++) answered[side][thread] = -1;
      for (int thread = 0; thread < NumThreads; thread++) clear_at[side][thread] = -1;
    end
    for (int side = 0; side < 2; side++) begin
      for (int stage = 0; stage < MaxLatency; stage++) begin
        req_pipe[side][stage]   = '{default: 0};
        rsp_pipe[side][stage]   = '{default: 0};
        wake_pipe[side][stage]  = '0;
        alive_pipe[side][stage] = 1'b0;
        ready_pipe[side][stage] = 1'b0;
      end
    end
    traffic = 1'b0;
    set_traffic(0, 0, 100, 100, 100);
    reset_for(0, 3);
    reset_for(1, 5);
    wait_up(400);

    // Random traffic both ways with backpressure on both channels
    traffic = 1'b1;
    set_traffic(40, 6, 70, 70, 70);
    wait_cycles(2000);
    drain(2000);

    // fwd rsp stalled at B for longer than F answers: A runs out of entries, early wakes
    traffic = 1'b1;
    set_traffic(60, 8, 90, 90, 90);
    rsp_stall[1] = 1'b1;
    wait_cycles(300);
    rsp_stall[1] = 1'b0;
    wait_cycles(400);
    drain(2000);

    // Home reset shorter than L in mid-traffic, then the requester's reset
    traffic = 1'b1;
    set_traffic(50, 8, 80, 80, 80);
    wait_cycles(200);
    reset_for(1, 2);
    wait_cycles(20);
    wait_up(600);
    wait_cycles(200);
    reset_for(0, 2);
    wait_cycles(20);
    wait_up(600);
    wait_cycles(100);
    drain(2000);

    // Two home resets within 2L, both shorter than L
    traffic = 1'b1;
    set_traffic(80, 8, 90, 90, 90);
    wait_cycles(150);
    reset_for(1, 2);
    wait_cycles(2 + latency);
    reset_for(1, 2);
    wait_cycles(20);
    wait_up(800);
    wait_cycles(150);
    // The same for the requester
    reset_for(0, 2);
    wait_cycles(2 + latency / 2);
    reset_for(0, 1);
    wait_cycles(20);
    wait_up(800);
    wait_cycles(150);
    drain(2000);

    // A long reset of one die while the other's threads wait on it
    traffic = 1'b1;
    set_traffic(50, 6, 80, 80, 80);
    wait_cycles(150);
    reset_for(1, 12 * latency + 40);
    wait_cycles(12 * latency + 60);
    wait_up(800);
    wait_cycles(150);

    // An adapter that learns of a reset only L cycles late, with one-cycle resets of each die
    // under heavy traffic: messages reach a unit whose link is down and are dropped there
    late_adapter = 1'b1;
    for (int round = 0; round < 4; round++) begin
      traffic = 1'b1;
      set_traffic(90, 20, 100, 100, 100);
      wait_cycles(150);
      reset_for(round % 2, 1);
      wait_cycles(20);
      wait_up(800);
    end
    late_adapter = 1'b0;

    // Random resets of either die under traffic
    for (int round = 0; round < 16; round++) begin
      late_adapter = round % 2 == 1;
      set_traffic($urandom_range(20, 80), $urandom_range(10), $urandom_range(40, 100),
                  $urandom_range(30, 100), $urandom_range(40, 100));
      wait_cycles($urandom_range(20, 300));
      reset_for($urandom_range(1), $urandom_range(1, 2 * latency + 4));
      wait_cycles($urandom_range(0, 3 * latency));
      if ($urandom_range(2) == 0) reset_for($urandom_range(1), $urandom_range(1, latency));
      wait_cycles(10);
      wait_up(1000);
    end
    wait_cycles(100);
    drain(3000);

    check(cover_no_credit > 0, "cover: no free forward-table entry");
    check(cover_early_wake > 0, "cover: peer wake before its answer");
    check(cover_waiting_answer > 0, "cover: WAITING answer before its wake");
    check(cover_cleanup_answers > 0, "cover: requester clean-up with open entries");
    check(cover_down_read > 0, "cover: status read withdrawn while the link is down");
    check(cover_relink[0] > 4 && cover_relink[1] > 4, "cover: link up again after resets");
    check(cover_fifo_full > 0, "cover: answer FIFO holding F answers");
    check(latency < 2 || cover_stale_dropped > 0, "cover: message dropped while the link is down");
    $display("covers: no credit %0d, early wake %0d, waiting answer %0d, clean-ups %0d,",
             cover_no_credit, cover_early_wake, cover_waiting_answer, cover_cleanup_answers);
    $display("        down reads withdrawn %0d, stale answers dropped %0d, full answer FIFO %0d",
             cover_down_read, cover_stale_dropped, cover_fifo_full);

    if (errors == 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d of %0d checks failed", errors, checks);
    end
  end

endmodule
