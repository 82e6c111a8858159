module tb_bfa_lock_formal;
  import bfa_pkg::*;

  localparam bfa_cfg_t Cfg = BfaFormalCfg;
  localparam int unsigned NumNodes = Cfg.num_threads;  // split evenly between the dies
  localparam int unsigned NumThreads = NumNodes / 2;
  localparam int unsigned Cycles = 20000;

  logic                           clk;
  logic                           rst_n;
  logic                           command_valid;
  bfa_sync_kind_e                 command_kind;
  logic           [          2:0] command_lock;
  logic           [          3:0] command_thread;
  logic                           command_peer;
  logic           [          1:0] command_level;
  logic                           command_timed;
  logic           [          5:0] command_offset;
  logic                           config_write;
  logic           [          1:0] config_lock;
  bfa_lock_mode_e                 config_mode;
  logic           [          1:0] config_count;
  logic                           config_high;
  logic           [          1:0] config_mutex;
  logic           [          1:0] start_mutex;
  logic           [TimeWidth-1:0] timebase_start;
`ifdef PEER_DOWN
  logic peer_down;
`endif
`ifdef FORWARD
  logic                  command_forward;
  logic                  link_up;
  logic [NumThreads-1:0] busy_clear;
`endif

  bfa_lock_formal #(
      .BaseCfg(Cfg)
  ) u_monitor (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .command_valid_i   (command_valid),
      .command_kind_i    (command_kind),
      .command_lock_i    (command_lock),
      .command_thread_i  (command_thread),
      .command_peer_i    (command_peer),
      .command_level_i   (command_level),
      .command_timed_i   (command_timed),
      .command_offset_i  (command_offset),
      .config_write_i    (config_write),
      .config_lock_i     (config_lock),
      .config_mode_i     (config_mode),
      .config_count_i    (config_count),
      .config_high_i     (config_high),
      .config_mutex_i    (config_mutex),
      .start_mutex_i     (start_mutex),
`ifdef PEER_DOWN
      .peer_down_choice_i(peer_down),
`endif
`ifdef FORWARD
      .command_forward_i (command_forward),
      .link_up_choice_i  (link_up),
      .busy_clear_i      (busy_clear),
`endif
      .timebase_choice_i (timebase_start)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  logic last_semaphore_acquire = 1'b0;

  int unsigned grants;
  int unsigned timeouts;
  int unsigned queued;
  int unsigned moves;
  int unsigned requeue_grants;
  int unsigned posts;
  int unsigned broadcasts;
  int unsigned overflows;
  int unsigned peer_grants;
  int unsigned peer_timeouts;
  int unsigned peer_moves;
  int unsigned peer_dropped;
`ifdef PEER_DOWN
  int unsigned cleanups;
`endif
`ifdef FORWARD
  int unsigned forward_sent;
  int unsigned forward_refused;
  int unsigned forward_held;
  int unsigned forward_requeue_held;
  int unsigned forward_revoke_held;
`endif

  // RANDOM STIMULUS
  // Mostly valid threads and locks, so most commands reach the queues. The condition-variable
  // commands go mostly to lock 3, and a WAIT mostly comes from the mutex holder.
  task automatic drive();
    command_valid = $urandom_range(0, 3) != 0;
    command_kind  = bfa_sync_kind_e'($urandom_range(0, 6));
    if (command_kind == SyncArrive) command_kind = SyncAcquire;
    command_lock = $urandom_range(0, 15) == 0 ? 3'($urandom_range(4, 7)) : 3'($urandom_range(0, 3));
    if (command_kind inside {SyncWait, SyncSignal, SyncBroadcast} && $urandom_range(
            0, 7
        ) != 0) begin
      command_lock = 3'd3;
    end
    // Half of the commands come from the peer die, whose threads are numbered from 0 again
    command_thread = $urandom_range(0, 31) == 0 ? 4'($urandom_range(4, 15)) :
        4'($urandom_range(0, 3));
    command_peer = $urandom_range(0, 1) == 0;
    command_level = 2'($urandom);
    command_timed = $urandom_range(0, 31) != 0;
    command_offset = 6'($urandom);
    // Short deadlines on the semaphore, each often followed by a post, leave expired nodes for
    // the post to walk over
    if (command_lock == 3'd2 && $urandom_range(0, 1) == 0) begin
      command_offset = 6'($urandom_range(11, 13));
    end
    // Half of the releases and waits come from a holder, so that hand-offs are frequent
    if (command_kind inside {SyncRelease, SyncWait} && $urandom_range(0, 1) == 0) begin
      int unsigned holders[$];
      for (int unsigned lock = 0; lock < Cfg.num_locks; lock++) begin
        for (int unsigned node = 0; node < NumNodes; node++) begin
          if ((u_monitor.writer_q[lock][node] || u_monitor.reader_q[lock][node]) &&
              (command_kind == SyncRelease || lock == 32'(u_monitor.config_q[3].mutex))) begin
            holders.push_back(lock * NumNodes + node);
          end
        end
      end
      if (holders.size() != 0) begin
        int unsigned pick;
        pick = holders[$urandom_range(0, holders.size()-1)];
        if (command_kind == SyncRelease) command_lock = 3'(pick / NumNodes);
        command_thread = 4'(pick % NumNodes % NumThreads);
        command_peer   = pick % NumNodes >= NumThreads;
      end
    end
    if (last_semaphore_acquire && $urandom_range(0, 1) == 0) begin
      command_kind = SyncRelease;
      command_lock = 3'd2;
    end
    // Posts by idle threads near a full count, so that the count reaches 65,535 and a post meets
    // it
    if (u_monitor.lock_count[2] >= 16'hFFFD && overflows < 8 && $urandom_range(0, 1) == 0) begin
      command_kind = SyncRelease;
      command_lock = 3'd2;
      for (int unsigned node = 0; node < NumNodes; node++) begin
        if (!u_monitor.waiting_q[node]) begin
          command_thread = 4'(node % NumThreads);
          command_peer   = node >= NumThreads;
        end
      end
    end
`ifdef PEER_DOWN
    peer_down = $urandom_range(0, 999) == 0;
`endif
`ifdef FORWARD
    // A quarter of the local commands carry bit 15, but none on the semaphore, because with them
    // there no semaphore walk ended with a post in seeds 1 to 5. The link is down one cycle in
    // eight.
    command_forward = command_lock != 3'd2 && $urandom_range(0, 3) == 0;
    link_up = $urandom_range(0, 7) != 0;
    busy_clear = NumThreads'($urandom) & NumThreads'($urandom);
`endif
    last_semaphore_acquire = command_valid && command_kind == SyncAcquire && command_lock == 3'd2;
    config_write = $urandom_range(0, 15) == 0;
    config_lock = 2'($urandom);
    config_mode = bfa_lock_mode_e'($urandom_range(0, 2));
    config_count = 2'($urandom);
    config_high = overflows < 8 && $urandom_range(0, 3) == 0;
    // A mutex on the semaphore or on the condition variable itself is rare, because WAITs on it
    // fail
    config_mutex = $urandom_range(0, 7) == 0 ? 2'($urandom_range(2, 3)) : 2'($urandom_range(0, 1));
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      grants <= grants + $countones(u_monitor.grant_wake);
      timeouts <= timeouts + $countones(u_monitor.timeout_wake);
      queued <= queued + $countones(u_monitor.fresh);
      moves <= moves + $countones(u_monitor.moved_now);
      requeue_grants <= requeue_grants + $countones(u_monitor.requeue_due & u_monitor.grant_wake);
      posts <= posts + 32'(u_monitor.semaphore_posted);
      overflows <= overflows + 32'(u_monitor.post_checked && u_monitor.post_refused);
      peer_grants <= peer_grants + $countones(u_monitor.grant_wake[NumNodes-1:NumThreads]);
      peer_timeouts <= peer_timeouts + $countones(u_monitor.timeout_wake[NumNodes-1:NumThreads]);
      peer_moves <= peer_moves + $countones(u_monitor.moved_now[NumNodes-1:NumThreads]);
      broadcasts     <= broadcasts + 32'(u_monitor.broadcast_moves_q == 2'd1 &&
                                            u_monitor.broadcast_moved != '0);
`ifdef PEER_DOWN
      if (u_monitor.cleanup_start) begin
        peer_dropped <= peer_dropped + $countones(
            u_monitor.waiting_q[NumNodes-1:NumThreads] & ~u_monitor.wakes[NumNodes-1:NumThreads]
        );
        cleanups <= cleanups + 1;
      end
`endif
`ifdef FORWARD
      forward_sent <= forward_sent + 32'(u_monitor.fwd_send_valid);
      forward_refused <= forward_refused + 32'(u_monitor.fwd_drop &&
                                               u_monitor.forward_error == SyncErrThreadWaiting);
      if (u_monitor.cmd_valid_q && u_monitor.cmd_q.forward && !u_monitor.cmd_ready) begin
        forward_held <= forward_held + 1;
        forward_requeue_held <= forward_requeue_held + 32'(u_monitor.requeue_take);
        forward_revoke_held <= forward_revoke_held + 32'(u_monitor.revoke_take);
      end
`endif
    end
  end

  initial begin
    grants = 0;
    timeouts = 0;
    queued = 0;
    moves = 0;
    requeue_grants = 0;
    posts = 0;
    broadcasts = 0;
    overflows = 0;
    peer_grants = 0;
    peer_timeouts = 0;
    peer_moves = 0;
    peer_dropped = 0;
`ifdef PEER_DOWN
    cleanups = 0;
`endif
`ifdef FORWARD
    forward_sent = 0;
    forward_refused = 0;
    forward_held = 0;
    forward_requeue_held = 0;
    forward_revoke_held = 0;
`endif
    timebase_start = {32'($urandom), 32'($urandom)} >> 2;
    start_mutex = 2'($urandom_range(0, 1));
    drive();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      drive();
    end
    @(negedge clk);
    $display("queued %0d, grant wakes %0d, timeout wakes %0d", queued, grants, timeouts);
    $display("moves %0d, requeue grants %0d, semaphore walk posts %0d, broadcasts of two %0d",
             moves, requeue_grants, posts, broadcasts);
    $display("posts refused at a full count %0d", overflows);
    $display("peer grant wakes %0d, peer timeout wakes %0d, peer moves %0d", peer_grants,
             peer_timeouts, peer_moves);
`ifdef PEER_DOWN
    $display("clean-ups %0d, peer waits ended by a clean-up %0d", cleanups, peer_dropped);
    if (cleanups == 0 || peer_dropped == 0) $fatal(1, "no clean-up met a waiting peer node");
`endif
`ifdef FORWARD
    $display("bit-15 commands sent %0d, refused for a waiting or peer-busy thread %0d, held %0d",
             forward_sent, forward_refused, forward_held);
    $display("bit-15 commands held by a requeue %0d, by a revocation %0d", forward_requeue_held,
             forward_revoke_held);
    if (forward_sent == 0 || forward_refused == 0 || forward_held == 0) begin
      $fatal(1, "bit-15 traffic too thin");
    end
`endif
    if (grants == 0 || timeouts == 0 || queued != grants + timeouts + peer_dropped + $countones(
            u_monitor.waiting_q
        )) begin
      $fatal(1, "lock traffic too thin or wakes lost");
    end
    if (moves == 0 || requeue_grants == 0 || posts == 0 || broadcasts == 0 || overflows == 0) begin
      $fatal(1, "semaphore or condition-variable traffic too thin");
    end
    if (peer_grants == 0 || peer_timeouts == 0 || peer_moves == 0) begin
      $fatal(1, "peer node traffic too thin");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
