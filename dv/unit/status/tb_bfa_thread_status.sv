// Self-checking testbench of the thread status at the dual-die size, against its own model.

module tb_bfa_thread_status;
  import bfa_pkg::*;

  localparam bfa_cfg_t Cfg = BfaDualDieCfg;
  localparam int unsigned NumThreads = Cfg.num_threads;
  localparam int unsigned PeerThreads = Cfg.peer_threads;
  localparam int unsigned NumNodes = NumThreads + PeerThreads;
  localparam int unsigned NumReaders = 5;
  localparam int unsigned NumPeerReaders = 2;

  localparam int unsigned RandomCycles = 20000;
  localparam int unsigned ResetCycle = 9000;
  localparam int unsigned WatchdogCycles = 40000;
  localparam int unsigned ReportsMax = 10;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Clock edges since time zero
  function automatic int unsigned cycle();
    return 32'($time / 10);
  endfunction

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  // DUT
  logic                                                 lock_write_valid;
  logic        [   NodeIdWidth-1:0]                     lock_write_node;
  bfa_status_t                                          lock_write;
  logic                                                 barrier_write_valid;
  logic        [ ThreadIdWidth-1:0]                     barrier_write_thread;
  bfa_status_t                                          barrier_write;
  logic        [      NumNodes-1:0]                     grant_wake;
  logic        [      NumNodes-1:0]                     timeout_wake;
  logic        [      NumNodes-1:0][   LockIdWidth-1:0] wake_lock;
  logic        [      NumNodes-1:0]                     wake_shared;
  logic        [    NumThreads-1:0]                     barrier_wake;
  logic        [    NumThreads-1:0][BarrierIdWidth-1:0] wake_barrier;
  logic        [    NumThreads-1:0]                     remote_wake;
  logic                                                 peer_down;
  logic                                                 peer_down_next;
  logic                                                 peer_reset;
  logic        [    NumReaders-1:0][ ThreadIdWidth-1:0] read_thread;
  bfa_status_t [    NumReaders-1:0]                     read_word;
  logic        [NumPeerReaders-1:0][ ThreadIdWidth-1:0] peer_read_thread;
  bfa_status_t [NumPeerReaders-1:0]                     peer_read_word;
  logic        [      NumNodes-1:0]                     thread_waiting;
  logic        [    NumThreads-1:0]                     wake;
  logic        [   PeerThreads-1:0]                     fwd_wake;

  bfa_thread_status #(
      .Cfg           (Cfg),
      .NumReaders    (NumReaders),
      .NumPeerReaders(NumPeerReaders)
  ) u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .lock_write_valid_i    (lock_write_valid),
      .lock_write_node_i     (lock_write_node),
      .lock_write_i          (lock_write),
      .barrier_write_valid_i (barrier_write_valid),
      .barrier_write_thread_i(barrier_write_thread),
      .barrier_write_i       (barrier_write),
      .grant_wake_i          (grant_wake),
      .timeout_wake_i        (timeout_wake),
      .wake_lock_i           (wake_lock),
      .wake_shared_i         (wake_shared),
      .barrier_wake_i        (barrier_wake),
      .wake_barrier_i        (wake_barrier),
      .remote_wake_i         (remote_wake),
      .peer_down_i           (peer_down),
      .peer_down_next_i      (peer_down_next),
      .peer_reset_i          (peer_reset),
      .read_thread_i         (read_thread),
      .read_word_o           (read_word),
      .peer_read_thread_i    (peer_read_thread),
      .peer_read_word_o      (peer_read_word),
      .thread_waiting_o      (thread_waiting),
      .wake_o                (wake),
      .fwd_wake_o            (fwd_wake)
  );

  // REPORTS
  // The flag of the link unit is a register, and its next value reaches the unit a cycle ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) peer_down <= 1'b0;
    else peer_down <= peer_down_next;
  end

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(logic ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= ReportsMax) begin
        $error("cycle %0d: %s", cycle(), text);
      end
    end
  endfunction

  // MODEL
  // Words are kept as the software sees them, reserved bits zero. Within a cycle the
  // immediate writes come first, then a wake of the node, then the clean-up of the peer.
  // While the peer is down, grants and timeouts of peer nodes are dropped, and fwd_wake_o is
  // low, including for wakes that were already on their way to it.
  bfa_status_t [   NumNodes-1:0] model_word;
  logic        [   NumNodes-1:0] model_waiting;
  logic        [ NumThreads-1:0] expect_wake;
  logic        [PeerThreads-1:0] expect_peer_stage;  // peer wakes one cycle after the event
  logic        [PeerThreads-1:0] model_fwd_wake;  // last stage, ahead of the flag's gate

  // Reserved bits of the written word are dropped on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bfa_status_t visible(input bfa_status_t word);
    bfa_status_t shown;
    shown = '0;
    shown.error = word.error;
    shown.index = word.index;
    shown.shared = word.shared;
    shown.barrier = word.barrier;
    shown.state = word.state;
    return shown;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bfa_status_t wake_word(input bfa_status_state_e state,
                                            input logic [LockIdWidth-1:0] index, input logic shared,
                                            input logic barrier);
    bfa_status_t word;
    word = '0;
    word.state = state;
    word.index = index;
    word.shared = shared;
    word.barrier = barrier;
    return word;
  endfunction

  task automatic model_reset();
    model_word = '0;
    model_waiting = '0;
    expect_wake = '1;
    expect_peer_stage = '0;
    model_fwd_wake = '0;
  endtask

  // Applies this cycle's inputs, as the next clock edge will
  task automatic model_step();
    logic [NumNodes-1:0] taken;
    logic [NumNodes-1:0] woken;

    for (int node = 0; node < NumNodes; node++) begin
      taken[node] = node < NumThreads || !peer_down;
      woken[node] = (taken[node] && grant_wake[node]) || timeout_wake[node]
          || (node < NumThreads && barrier_wake[node%NumThreads]);
    end

    for (int node = 0; node < NumNodes; node++) begin
      if (lock_write_valid && int'(lock_write_node) == node) begin
        model_word[node] = visible(lock_write);
        if (lock_write.state == StatusWaiting) model_waiting[node] = 1'b1;
      end
      if (node < NumThreads && barrier_write_valid && int'(barrier_write_thread) == node) begin
        model_word[node] = visible(barrier_write);
        if (barrier_write.state == StatusWaiting) model_waiting[node] = 1'b1;
      end

      if (node < NumThreads && barrier_wake[node%NumThreads]) begin
        model_word[node] =
            wake_word(StatusReleased, LockIdWidth'(wake_barrier[node%NumThreads]), 1'b0, 1'b1);
      end
      if (timeout_wake[node]) begin
        model_word[node] = wake_word(StatusTimeout, wake_lock[node], wake_shared[node], 1'b0);
      end
      if (taken[node] && grant_wake[node]) begin
        model_word[node] = wake_word(StatusGranted, wake_lock[node], wake_shared[node], 1'b0);
      end
      if (woken[node]) model_waiting[node] = 1'b0;

      if (node >= NumThreads && peer_reset) begin
        model_word[node] = '0;
        model_waiting[node] = 1'b0;
      end
    end

    model_fwd_wake = peer_down ? '0 : expect_peer_stage;
    for (int thread = 0; thread < PeerThreads; thread++) begin
      expect_peer_stage[thread] = woken[NumThreads+thread];
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      expect_wake[thread] = woken[thread] || remote_wake[thread];
    end
  endtask

  // STIMULUS
  int unsigned mode;  // traffic mix of the current stretch
  int unsigned down_left;  // further cycles of the current peer-down stretch

  function automatic bfa_status_t random_word();
    bfa_status_t word;
    word = bfa_status_t'($urandom);
    word.state = $urandom_range(3) == 0 ? StatusWaiting : bfa_status_state_e'($urandom_range(6));
    return word;
  endfunction

  task automatic clear_inputs();
    lock_write_valid = 1'b0;
    lock_write_node = '0;
    lock_write = '0;
    barrier_write_valid = 1'b0;
    barrier_write_thread = '0;
    barrier_write = '0;
    grant_wake = '0;
    timeout_wake = '0;
    wake_lock = '0;
    wake_shared = '0;
    barrier_wake = '0;
    wake_barrier = '0;
    remote_wake = '0;
    peer_reset = 1'b0;
    peer_down_next = 1'b0;
  endtask

  // One cycle of traffic that keeps to the unit's input rules: one immediate write, one
  // wake source per node, and no remote wake beside a local wake of the same thread.
  task automatic random_inputs();
    int unsigned chance;
    clear_inputs();
    chance = mode == 0 ? 20 : 4;

    case ($urandom_range(
        3
    ))
      0, 1: begin
        lock_write_valid = 1'b1;
        lock_write_node = NodeIdWidth'($urandom_range(NumNodes - 1));
        lock_write = random_word();
      end
      2: begin
        barrier_write_valid = 1'b1;
        barrier_write_thread = ThreadIdWidth'($urandom_range(NumThreads - 1));
        barrier_write = random_word();
      end
      default: ;
    endcase

    for (int node = 0; node < NumNodes; node++) begin
      wake_lock[node]   = LockIdWidth'($urandom);
      wake_shared[node] = 1'($urandom);
      if ($urandom_range(chance - 1) == 0) begin
        case ($urandom_range(
            2
        ))
          0: grant_wake[node] = 1'b1;
          1: timeout_wake[node] = 1'b1;
          default: if (node < NumThreads) barrier_wake[node%NumThreads] = 1'b1;
        endcase
      end
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      wake_barrier[thread] = BarrierIdWidth'($urandom);
      if (!grant_wake[thread] && !timeout_wake[thread] && !barrier_wake[thread] && $urandom_range(
              chance - 1
          ) == 0) begin
        remote_wake[thread] = 1'b1;
      end
    end

    // Every peer node times out in one cycle
    if ($urandom_range(499) == 0) begin
      grant_wake[NumNodes-1:NumThreads]   = '0;
      timeout_wake[NumNodes-1:NumThreads] = '1;
    end

    peer_reset = $urandom_range(199) == 0;

    // The peer-down flag is a level of 1 to 20 cycles, chosen a cycle ahead as the link unit
    // gives it
    if (down_left > 0) begin
      peer_down_next = 1'b1;
      down_left--;
    end else if ($urandom_range(299) == 0) begin
      peer_down_next = 1'b1;
      down_left = $urandom_range(19);
    end

    // The lock engine sends no peer timeout while the flag is set
    if (peer_down) timeout_wake[NumNodes-1:NumThreads] = '0;

    for (int reader = 0; reader < NumReaders; reader++) begin
      read_thread[reader] = ThreadIdWidth'($urandom_range(NumThreads - 1));
    end
    for (int reader = 0; reader < NumPeerReaders; reader++) begin
      peer_read_thread[reader] = ThreadIdWidth'($urandom_range(PeerThreads - 1));
    end
  endtask

  // CHECKS
  logic        [    NumReaders-1:0][ThreadIdWidth-1:0] read_thread_last;
  logic        [NumPeerReaders-1:0][ThreadIdWidth-1:0] peer_read_thread_last;

  int unsigned                                         local_wakes = 0;
  int unsigned                                         remote_wakes = 0;
  int unsigned                                         peer_wakes = 0;
  int unsigned                                         peer_resets = 0;
  int unsigned                                         dropped_wakes = 0;
  int unsigned                                         waiting_peers = 0;

  task automatic check_outputs();
    check(wake == expect_wake, $sformatf("wake_o %h, expected %h", wake, expect_wake));
    check(fwd_wake == (peer_down ? '0 : model_fwd_wake), $sformatf(
          "fwd_wake_o %h, expected %h", fwd_wake, peer_down ? '0 : model_fwd_wake));
    check(thread_waiting == model_waiting, $sformatf(
          "thread_waiting_o %h, expected %h", thread_waiting, model_waiting));
    for (int reader = 0; reader < NumReaders; reader++) begin
      check(read_word[reader] == model_word[read_thread_last[reader]], $sformatf(
            "reader %0d, thread %0d: word %h, expected %h",
            reader,
            read_thread_last[reader],
            read_word[reader],
            model_word[read_thread_last[reader]]
            ));
    end
    for (int reader = 0; reader < NumPeerReaders; reader++) begin
      check(peer_read_word[reader] == model_word[NumThreads+32'(peer_read_thread_last[reader])],
            $sformatf(
            "peer reader %0d, thread %0d: word %h, expected %h",
            reader,
            peer_read_thread_last[reader],
            peer_read_word[reader],
            model_word[NumThreads+32'(peer_read_thread_last[reader])]
            ));
    end
  endtask

  // Inputs are driven at the falling edge. Their cycle's outputs are checked once they have
  // settled, and the inputs then enter the model, as the next rising edge takes them.
  task automatic next_cycle();
    @(negedge clk);
  endtask

  task automatic commit_inputs();
    #1;
    check_outputs();
    read_thread_last = read_thread;
    peer_read_thread_last = peer_read_thread;
    local_wakes += $countones(
        grant_wake[NumThreads-1:0] | timeout_wake[NumThreads-1:0] | barrier_wake
    );
    remote_wakes += $countones(remote_wake);
    peer_wakes += $countones(
        grant_wake[NumNodes-1:NumThreads] | timeout_wake[NumNodes-1:NumThreads]
    );
    peer_resets += 32'(peer_reset);
    if (peer_down) begin
      dropped_wakes += $countones(grant_wake[NumNodes-1:NumThreads]);
    end
    waiting_peers += $countones(model_waiting[NumNodes-1:NumThreads]) != 0 ? 1 : 0;
    model_step();
  endtask

  // DIRECTED
  // A grant to own thread 5 and to peer thread 5 in one cycle, and a remote wake of own
  // thread 9 in the next: wake_o shows thread 5 one cycle later and thread 9 one cycle after
  // its remote wake, and fwd_wake_o shows peer thread 5 two cycles later.
  task automatic directed_timing();
    int unsigned start;

    next_cycle();
    clear_inputs();
    grant_wake[5] = 1'b1;
    grant_wake[NumThreads+5] = 1'b1;
    wake_lock[5] = 8'd17;
    wake_lock[NumThreads+5] = 8'd18;
    start = cycle();
    commit_inputs();

    next_cycle();
    clear_inputs();
    remote_wake[9] = 1'b1;
    check(wake == NumThreads'(1) << 5, "own grant not on wake_o one cycle later");
    check(fwd_wake == '0, "peer grant on fwd_wake_o too early");
    commit_inputs();

    next_cycle();
    clear_inputs();
    peer_read_thread = '0;
    peer_read_thread[0] = 7'd5;
    read_thread[0] = 7'd5;
    check(wake == NumThreads'(1) << 9, "remote wake not on wake_o one cycle later");
    check(fwd_wake == PeerThreads'(1) << 5, "peer grant not on fwd_wake_o two cycles later");
    check(cycle() == start + 2, "directed timing lost a cycle");
    commit_inputs();

    next_cycle();
    clear_inputs();
    check(wake == '0 && fwd_wake == '0, "wake lines not a single pulse");
    check(read_word[0].state == StatusGranted && read_word[0].index == 8'd17,
          "own thread 5 does not read GRANTED on lock 17");
    check(peer_read_word[0].state == StatusGranted && peer_read_word[0].index == 8'd18,
          "peer thread 5 does not read GRANTED on lock 18");

    // A peer clean-up turns the peer word back to RESET and leaves the own word alone
    peer_reset = 1'b1;
    commit_inputs();

    next_cycle();
    clear_inputs();
    commit_inputs();

    next_cycle();
    clear_inputs();
    check(peer_read_word[0] == '0, "peer thread 5 does not read RESET after the clean-up");
    check(read_word[0].state == StatusGranted, "own thread 5 changed by the peer clean-up");

    // A peer wake just before the peer goes down never reaches fwd_wake_o, even after the
    // flag falls, and a grant while the flag is set changes no word
    grant_wake[NumThreads+3] = 1'b1;
    wake_lock[NumThreads+3] = 8'd30;
    peer_down_next = 1'b1;
    commit_inputs();

    next_cycle();
    clear_inputs();
    grant_wake[NumThreads+4] = 1'b1;
    wake_lock[NumThreads+4] = 8'd31;
    peer_read_thread[0] = 7'd4;
    commit_inputs();

    next_cycle();
    clear_inputs();
    check(fwd_wake == '0, "peer wake from before the flag shown after it");
    commit_inputs();

    next_cycle();
    clear_inputs();
    check(peer_read_word[0] == '0, "grant while the peer is down changed the word");

    // A peer wake already in the last stage when the flag rises is held off fwd_wake_o
    grant_wake[NumThreads+6] = 1'b1;
    commit_inputs();

    next_cycle();
    clear_inputs();
    peer_down_next = 1'b1;
    commit_inputs();

    next_cycle();
    clear_inputs();
    #1;
    check(fwd_wake == '0, "peer wake shown in the first cycle of the flag");
    commit_inputs();

    next_cycle();
    clear_inputs();
    check(fwd_wake == '0, "peer wake shown after the flag");
    commit_inputs();
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    clear_inputs();
    read_thread = '0;
    peer_read_thread = '0;
    read_thread_last = '0;
    peer_read_thread_last = '0;
    mode = 0;
    down_left = 0;
    model_reset();
    repeat (3) @(posedge clk);

    // Every own thread sees a wake in reset and in the first cycle after it, which ends with
    // the next rising edge, and no peer thread does
    @(negedge clk);
    check(wake == '1 && fwd_wake == '0, "wake lines in reset");
    rst_n = 1'b1;
    commit_inputs();

    directed_timing();

    for (int step = 0; step < RandomCycles; step++) begin
      if (step % 1000 == 0) mode = $urandom_range(1);
      next_cycle();

      // A reset in mid-traffic, released between clock edges
      if (step == ResetCycle) begin
        rst_n = 1'b0;
        #1;
        model_reset();
        check(wake == '1 && fwd_wake == '0 && thread_waiting == '0, "outputs in reset");
        @(negedge clk);
        rst_n = 1'b1;
      end

      random_inputs();
      commit_inputs();
    end

    // Every word once more through the readers
    for (int thread = 0; thread < NumThreads; thread++) begin
      next_cycle();
      clear_inputs();
      read_thread = '0;
      peer_read_thread = '0;
      for (int reader = 0; reader < NumReaders; reader++) read_thread[reader] = 7'(thread);
      for (int reader = 0; reader < NumPeerReaders; reader++) begin
        peer_read_thread[reader] = 7'(thread);
      end
      commit_inputs();
    end
    next_cycle();
    clear_inputs();
    commit_inputs();

    $display("checks %0d, local wakes %0d, remote wakes %0d, peer wakes %0d (%0d dropped)", checks,
             local_wakes, remote_wakes, peer_wakes, dropped_wakes);
    $display("peer resets %0d", peer_resets);
    check(
        local_wakes >= 10000 && remote_wakes >= 10000 && peer_wakes >= 10000
            && dropped_wakes >= 500 && peer_resets >= 50 && waiting_peers >= 1000,
        "random traffic too thin");

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d of %0d checks failed", errors, checks);
    end
  end

endmodule
