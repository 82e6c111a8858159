module tb_bfa_lock_formal;
  import bfa_pkg::*;

  localparam bfa_cfg_t Cfg = BfaFormalCfg;
  localparam int unsigned Cycles = 20000;

  logic                               clk;
  logic                               rst_n;
  logic                               command_valid;
  bfa_sync_kind_e                     command_kind;
  logic           [              2:0] command_lock;
  logic           [              3:0] command_thread;
  logic           [              1:0] command_level;
  logic                               command_timed;
  logic           [              5:0] command_offset;
  logic           [Cfg.num_locks-1:0] mode_write;
  bfa_lock_mode_e [Cfg.num_locks-1:0] mode_next;
  logic           [    TimeWidth-1:0] timebase_start;

  bfa_lock_formal #(
      .Cfg(Cfg)
  ) u_monitor (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .command_valid_i  (command_valid),
      .command_kind_i   (command_kind),
      .command_lock_i   (command_lock),
      .command_thread_i (command_thread),
      .command_level_i  (command_level),
      .command_timed_i  (command_timed),
      .command_offset_i (command_offset),
      .mode_write_i     (mode_write),
      .mode_next_i      (mode_next),
      .timebase_choice_i(timebase_start)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // RANDOM STIMULUS
  // Mostly valid threads and locks, so most commands reach the queues
  task automatic drive();
    command_valid = $urandom_range(0, 3) != 0;
    command_kind = bfa_sync_kind_e'($urandom_range(0, 2));
    command_lock = $urandom_range(0, 15) == 0 ? 3'($urandom_range(4, 7)) : 3'($urandom_range(0, 3));
    command_thread = $urandom_range(0, 31) == 0 ? 4'($urandom_range(8, 15)) :
        4'($urandom_range(0, 7));
    command_level = 2'($urandom);
    command_timed = $urandom_range(0, 31) != 0;
    command_offset = 6'($urandom);
    // Half of the releases come from a holder, so that hand-offs are frequent
    if (command_kind == SyncRelease && $urandom_range(0, 1) == 0) begin
      int unsigned holders[$];
      for (int unsigned lock = 0; lock < Cfg.num_locks; lock++) begin
        for (int unsigned thread = 0; thread < Cfg.num_threads; thread++) begin
          if (u_monitor.writer_q[lock][thread] || u_monitor.reader_q[lock][thread]) begin
            holders.push_back(lock * Cfg.num_threads + thread);
          end
        end
      end
      if (holders.size() != 0) begin
        int unsigned pick;
        pick = holders[$urandom_range(0, holders.size()-1)];
        command_lock = 3'(pick / Cfg.num_threads);
        command_thread = 4'(pick % Cfg.num_threads);
      end
    end
    for (int lock = 0; lock < Cfg.num_locks; lock++) begin
      mode_write[lock] = $urandom_range(0, 63) == 0;
      mode_next[lock]  = bfa_lock_mode_e'($urandom_range(0, 2));
    end
  endtask

  int unsigned grants;
  int unsigned timeouts;
  int unsigned queued;

  always @(posedge clk) begin
    if (rst_n) begin
      grants   <= grants + $countones(u_monitor.grant_wake);
      timeouts <= timeouts + $countones(u_monitor.timeout_wake);
      queued   <= queued + $countones(u_monitor.queued);
    end
  end

  initial begin
    grants = 0;
    timeouts = 0;
    queued = 0;
    timebase_start = {32'($urandom), 32'($urandom)} >> 2;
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
    if (grants == 0 || timeouts == 0 || queued != grants + timeouts + $countones(
            u_monitor.waiting_q
        )) begin
      $fatal(1, "lock traffic too thin or wakes lost");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
