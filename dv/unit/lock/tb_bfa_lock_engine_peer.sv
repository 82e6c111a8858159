module tb_bfa_lock_engine_peer;
  import bfa_pkg::*;

  // About two and a half times a passing run, so a hang ends well inside the mutant runs' limit
  localparam int unsigned WatchdogCycles = 160000;

  // The proof sizes with as many peer threads as own threads
  function automatic bfa_cfg_t with_peers(input bfa_cfg_t base);
    bfa_cfg_t cfg = base;
    cfg.peer_threads = base.num_threads;
    cfg.fwd_depth = 8;
    return cfg;
  endfunction

  localparam bfa_cfg_t SmallPeerCfg = with_peers(BfaFormalCfg);

  logic       clk;
  logic [1:0] done;
  logic [1:0] passed;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  // Dual-die sizes with the directed cases, and the small build with random traffic only. Nodes
  // past the own threads are sent as peer commands, so both mix in every phase.
  tb_lock_engine_core #(
      .Cfg     (BfaDualDieCfg),
      .Directed(1'b1),
      .Name    ("dual")
  ) u_dual (
      .clk_i   (clk),
      .done_o  (done[0]),
      .passed_o(passed[0])
  );

  tb_lock_engine_core #(
      .Cfg     (SmallPeerCfg),
      .Directed(1'b0),
      .Name    ("small_peer")
  ) u_small (
      .clk_i   (clk),
      .done_o  (done[1]),
      .passed_o(passed[1])
  );

  initial begin
    wait (&done);
    @(negedge clk);
    if (&passed) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "lock engine checks failed");
    end
  end

endmodule
