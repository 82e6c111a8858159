// Self-checking testbench of the register slice: order, throughput, READY timing and reset.

module tb_bfa_reg_slice;

  localparam int unsigned Cycles = 6000;
  localparam int unsigned ResetCycle = 2500;  // reset in mid-traffic
  localparam int unsigned StreamStart = 4000;  // both sides always willing from here
  localparam int unsigned StreamLength = 500;
  localparam int unsigned ChecksMin = 5000;
  localparam int unsigned ReportsMax = 10;

  typedef struct packed {
    logic [3:0]  tag;
    logic [27:0] value;
  } entry_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // DEVICE UNDER TEST
  logic   in_valid;
  logic   in_ready;
  logic   in_ready_next;
  entry_t in_data;
  logic   out_valid;
  logic   out_ready;
  entry_t out_data;

  bfa_reg_slice #(
      .T(entry_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .in_valid_i     (in_valid),
      .in_ready_o     (in_ready),
      .in_ready_next_o(in_ready_next),
      .in_data_i      (in_data),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_data_o     (out_data)
  );

  // The bench processes keep their own state in blocking assignments
  /* verilator lint_off BLKSEQ */

  // CHECKS
  int unsigned checks;
  int unsigned failures;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= ReportsMax) $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // The model is a plain queue of what went in
  entry_t             expected           [$];
  logic               ready_predicted;
  int                 cycles_since_reset;
  int unsigned        stream_moves;
  int unsigned        taken;
  logic        [27:0] next_value;

  always @(posedge clk) begin
    if (!rst_n) begin
      check(!in_ready && !out_valid, "READY or VALID high in reset");
      expected.delete();
      cycles_since_reset = 0;
    end else begin
      if (cycles_since_reset == 0) begin
        check(!in_ready, "READY high in the first cycle after reset");
      end else begin
        check(in_ready == ready_predicted, "READY differs from the prediction of the cycle before");
      end
      if (cycles_since_reset != 0) begin
        check(in_ready == (expected.size() < 2), "READY low with room, or high without");
      end
      check(out_valid == (expected.size() != 0), "VALID does not match the entries held");
      if (out_valid && expected.size() != 0) begin
        check(out_data == expected[0], "entry out of order or changed");
      end
      if (out_valid && out_ready) begin
        void'(expected.pop_front());
        if (cycle >= StreamStart && cycle < StreamStart + StreamLength) stream_moves++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
        taken++;
      end
      check(expected.size() <= 2, "more than two entries held");
      cycles_since_reset++;
    end
    ready_predicted = in_ready_next;
  end

  // STIMULUS
  // The producer keeps VALID and data until they are taken, as the handshake rule requires
  always @(posedge clk) begin
    bit streaming;
    streaming = cycle >= StreamStart && cycle < StreamStart + StreamLength;
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else if (!in_valid || in_ready) begin
      in_valid <= streaming || ($urandom_range(0, 99) < 60);
      in_data <= '{tag: 4'($urandom), value: next_value};
      next_value <= next_value + 1'b1;
    end
    out_ready <= rst_n && (streaming || $urandom_range(0, 99) < 55);
  end

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    next_value = '0;
    checks = 0;
    failures = 0;
    stream_moves = 0;
    taken = 0;
    out_ready = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int step = 0; step < Cycles; step++) begin
      @(posedge clk);
      cycle <= cycle + 1;
      if (cycle == ResetCycle) begin
        rst_n <= 1'b0;
      end
      if (cycle == ResetCycle + 3) begin
        rst_n <= 1'b1;
      end
    end
    $display("%0d entries taken, %0d checks, %0d moves in %0d streaming cycles", taken, checks,
             stream_moves, StreamLength);
    check(stream_moves >= StreamLength - 2, "slice does not move one entry per cycle");
    if (failures == 0 && checks >= ChecksMin) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d of %0d checks failed (at least %0d needed)", failures, checks, ChecksMin);
    end
    $finish;
  end

  /* verilator lint_on BLKSEQ */

endmodule
