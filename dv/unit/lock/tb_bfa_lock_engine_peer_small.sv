module tb_bfa_lock_engine_peer_small;
  import bfa_pkg::*;

  // About two and a half times a passing run, so a hang ends well inside the mutant runs' limit
  localparam int unsigned WatchdogCycles = 125000;

  // The proof sizes with as many peer threads as own threads
  function automatic bfa_cfg_t with_peers(input bfa_cfg_t base);
    bfa_cfg_t cfg = base;
    cfg.peer_threads = base.num_threads;
    cfg.fwd_depth = 8;
    return cfg;
  endfunction

  localparam bfa_cfg_t SmallPeerCfg = with_peers(BfaFormalCfg);

  logic clk;
  logic done;
  logic passed;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  // The small build of tb_bfa_lock_engine_peer on its own. Verilator evaluates an idle
  // dual-die engine's logic in every cycle, so beside it this build ran as slowly as a working
  // dual-die part.
  tb_lock_engine_core #(
      .Cfg     (SmallPeerCfg),
      .Directed(1'b0),
      .Name    ("small_peer")
  ) u_small (
      .clk_i   (clk),
      .done_o  (done),
      .passed_o(passed)
  );

  initial begin
    wait (done);
    @(negedge clk);
    if (passed) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "lock engine checks failed");
    end
  end

endmodule
