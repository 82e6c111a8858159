module tb_bfa_lock_engine;
  import bfa_pkg::*;

  // About two and a half times a passing run, so a hang ends well inside the mutant runs' limit
  localparam int unsigned WatchdogCycles = 120000;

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

  // Full size with the directed cases, and the proof size with random traffic only
  tb_lock_engine_core #(
      .Cfg     (BfaDefaultCfg),
      .Directed(1'b1),
      .Name    ("full")
  ) u_full (
      .clk_i   (clk),
      .done_o  (done[0]),
      .passed_o(passed[0])
  );

  tb_lock_engine_core #(
      .Cfg     (BfaFormalCfg),
      .Directed(1'b0),
      .Name    ("small")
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
